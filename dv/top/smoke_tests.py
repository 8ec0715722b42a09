"""Smoke test of the whole gate."""

import cocotb

from harness import Account, GateConfig, Harness, Instrument, Session
from model import messages as msg
from traffic import Client


@cocotb.test()
async def smoke(dut):
    tb = Harness(dut, seed=1)
    await tb.start(watchdog_cycles=2 * tb.num_orders + 40_000)

    # Read identity and sizes
    for address in (msg.REG_ID, msg.REG_NUM_SESSIONS, msg.REG_NUM_INSTRUMENTS, msg.REG_NUM_ORDERS):
        value = await tb.read(address)
        tb.log.info("register 0x%04x reads 0x%08x", address, value)
    await tb.wait_init()

    # Configure one session, instrument and account
    config = GateConfig(
        sessions={1: Session(account=1)},
        instruments={5: Instrument(low=100, high=200, max_quantity=1000)},
        accounts={1: Account()},
    )
    await tb.load_config(config)

    # Send one order that passes every check
    client = Client(tb, tb.rng)
    client.send(client.new(1, 5, msg.BUY, 150, 10))
    await tb.drain()
    await tb.read_state(config)

    epoch = tb.epoch
    assert len(epoch.orders) == 1, "order frame not accepted"
    assert len(epoch.outputs["m_exch"]) == 1, "order not forwarded"
    c0 = epoch.orders[0].first
    first = epoch.outputs["m_exch"][0].first
    tb.log.info("order admitted at cycle %d, forwarded at cycle %d (c%d)", c0, first, first - c0)
    assert first == c0 + 24, f"forwarded at c{first - c0}"
    tb.finish()
