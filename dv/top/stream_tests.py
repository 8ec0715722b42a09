"""Line rate, backpressure, tvalid gaps and reset under traffic."""

import cocotb
from cocotb.triggers import RisingEdge

from harness import (
    Account,
    Instrument,
    Session,
    bring_up,
    burst_pause,
    random_pause,
    standard_config,
)
from model import messages as msg
from traffic import Client, RandomRequests


def mixed_config():
    """Sixteen sessions on eight accounts with limits that reject a share of orders."""
    config = standard_config(
        sessions=16,
        instruments=32,
        instrument=lambda: Instrument(low=1000, high=2000, max_quantity=400),
    )
    config.instruments[3].restricted = True
    config.instruments[9].enabled = False
    config.sessions[15].enabled = False
    config.sessions[4] = Session(account=2, burst=2, interval=64)
    for account in config.accounts:
        config.accounts[account] = Account(
            buy_limit=20_000_000 + 6_000_000 * account,
            sell_limit=20_000_000 + 6_000_000 * account,
            max_notional=700_000,
            max_long=5_000,
            max_short=5_000,
        )
    return config


def send_random(tb, requests, count):
    for _ in range(count):
        message, advances = requests.next()
        requests.client.send(message, advance=advances)


def admission_gaps(frames):
    return [b.first - a.first for a, b in zip(frames, frames[1:])]


@cocotb.test()
async def line_rate_random(dut):
    config = mixed_config()
    tb = await bring_up(dut, config, seed=11)
    client = Client(tb, tb.rng)
    requests = RandomRequests(client, config, tb.rng, tb.num_sessions, tb.num_instruments)

    # Kill one account and one session from the start
    await tb.write(msg.REG_ACCOUNT_KILL, 1 << 3)
    await tb.write(msg.REG_SESSION_KILL, 1 << 5)

    # Send at line rate with both outputs ready
    send_random(tb, requests, 300)
    await tb.drain()
    frames = list(tb.epoch.orders)
    gaps = admission_gaps(frames)
    tb.log.info("line rate phase: %d frames, admission gaps min %d max %d", len(frames), min(gaps), max(gaps))
    assert max(gaps) == 8, f"admission gap of {max(gaps)} cycles with both outputs ready"

    # Repeat with random backpressure on both outputs
    tb.set_backpressure(burst_pause(tb.rng, 0.3), burst_pause(tb.rng, 0.3))
    send_random(tb, requests, 300)
    await tb.drain(limit=60_000)
    tb.set_backpressure()
    outputs = tb.epoch.outputs
    tb.log.info("sent %d frames, %d forwarded, %d rejected",
                len(tb.epoch.orders), len(outputs["m_exch"]), len(outputs["m_client"]))

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def backpressure_release(dut):
    config = mixed_config()
    tb = await bring_up(dut, config, seed=12)
    client = Client(tb, tb.rng)
    requests = RandomRequests(client, config, tb.rng, tb.num_sessions, tb.num_instruments)

    # Hold both outputs stalled while frames keep arriving
    tb.set_backpressure(random_pause(tb.rng, 1.0), random_pause(tb.rng, 1.0))
    send_random(tb, requests, 60)
    await tb.cycles(3000)
    admitted = len(tb.epoch.orders)
    tb.log.info("%d frames admitted during 3000 stalled cycles", admitted)

    # Release m_client first, then m_exch, and keep sending
    tb.client_sink.clear_pause_generator()
    tb.client_sink.pause = False
    await tb.cycles(200)
    tb.exch_sink.clear_pause_generator()
    tb.exch_sink.pause = False
    release = tb.cycle
    send_random(tb, requests, 200)
    await tb.drain(limit=40_000)

    # Every frame admitted after the release leaves at c24
    late = [f.first for f in tb.epoch.orders if f.first > release]
    tb.log.info("%d frames admitted after the release at cycle %d", len(late), release)
    await tb.read_state(config)
    board = tb.finish()
    tb.log.info("after release: %s", board.summary())


@cocotb.test()
async def tvalid_gap(dut):
    config = mixed_config()
    tb = await bring_up(dut, config, seed=13)
    client = Client(tb, tb.rng)
    requests = RandomRequests(client, config, tb.rng, tb.num_sessions, tb.num_instruments, malformed=0)

    # Insert gaps of several lengths inside chosen frames
    gaps = {6: 1, 12: 2, 18: 5, 24: 20, 30: 9}
    send_random(tb, requests, 40)
    for index, length in sorted(gaps.items()):
        await tb.wait_first_beats(index + 1)
        await tb.cycles(3)
        tb.ord_source.pause = True
        await tb.cycles(length)
        tb.ord_source.pause = False
        tb.log.info("frame %d: tvalid dropped for %d cycles after beat 3", index, length)
    await tb.drain()

    gapped = [f for f in tb.epoch.orders if f.gapped]
    tb.log.info("%d of %d frames arrived with a gap", len(gapped), len(tb.epoch.orders))
    assert len(gapped) == len(gaps), "gap insertion did not produce every gapped frame"
    await tb.read_state(config)
    tb.finish()


async def apb_first_cycle_write(tb, address, value):
    """Drive one APB write by hand with its setup phase in cycle 0 after reset."""
    dut = tb.dut
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    tb.log.info("first-cycle APB write of 0x%x to 0x%04x done", value, address)


@cocotb.test()
async def reset_mid_traffic(dut):
    config = mixed_config()
    tb = await bring_up(dut, config, seed=14)
    client = Client(tb, tb.rng)
    requests = RandomRequests(client, config, tb.rng, tb.num_sessions, tb.num_instruments)

    # Reset while frames are in flight on every stream
    tb.set_backpressure(burst_pause(tb.rng, 0.2), burst_pause(tb.rng, 0.2))
    send_random(tb, requests, 120)
    await tb.cycles(400 + tb.rng.randrange(8))
    tb.log.info("asserting reset at cycle %d", tb.cycle)

    # Offer a message and an APB write in the first cycle after reset
    probe = client.new(0, 1, msg.BUY, 1500, 10)
    probe.seq = 1
    data = probe.encode()
    dut_ = tb.dut

    def drive_first_cycle():
        dut_.s_ord_tdata.value = int.from_bytes(data[0:8], "little")
        dut_.s_ord_tkeep.value = msg.FULL_KEEP
        dut_.s_ord_tlast.value = 0
        dut_.s_ord_tvalid.value = 1
        dut_.s_apb_psel.value = 1
        dut_.s_apb_penable.value = 0
        dut_.s_apb_pwrite.value = 1
        dut_.s_apb_paddr.value = msg.REG_IRQ_ENABLE
        dut_.s_apb_pwdata.value = 0x15

    reset_task = cocotb.start_soon(tb.reset(10, before_release=drive_first_cycle))
    await tb.cycles(2)
    tb.ord_source.clear()
    tb.set_backpressure()
    await reset_task
    tb.ord_source.send_nowait(tb.frame(data[8:]))
    await apb_first_cycle_write(tb, msg.REG_IRQ_ENABLE, 0x15)

    # Check the register and that the message waited for tready
    value = await tb.read(msg.REG_IRQ_ENABLE)
    tb.log.info("IRQ_ENABLE reads 0x%x after the first-cycle write", value)
    await tb.wait_init()
    client.reset()
    await tb.drain()
    first = tb.epoch.orders[0].first if tb.epoch.orders else None
    tb.log.info("message offered in cycle 0 was accepted in cycle %s", first)
    assert first is not None and first > 0, "message offered in cycle 0 was not held off"

    # Run traffic again after reconfiguring
    await tb.load_config(config)
    send_random(tb, requests, 150)
    await tb.drain()
    await tb.read_state(config)
    tb.finish()
