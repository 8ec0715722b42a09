"""Global mass cancel, error log overflow and the cycle counter registers."""

import cocotb

from directed_tests import IRQ_ALL, IRQ_FAULT, IRQ_MASS_CANCEL, IRQ_OVERFLOW
from fault_tests import outcome
from harness import bring_up, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder

LOG_ENTRIES = 16


async def wait_mass_cancel(tb, limit=60_000):
    start = tb.cycle
    while await tb.read(msg.REG_MC_STATUS) & 1:
        if tb.cycle - start > limit:
            raise AssertionError(f"mass cancel still busy {limit} cycles after the command")
        await tb.cycles(32)
    return tb.cycle


@cocotb.test()
async def global_mass_cancel(dut):
    config = standard_config(sessions=6, sessions_per_account=2, instruments=2)
    tb = await bring_up(dut, config, seed=101)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, reject_new=0.0, fill=0.0, delay=(4, 30))
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_ALL)
    await tb.write(msg.REG_IRQ_STATUS, IRQ_ALL)

    # Open acknowledged orders on every session
    opened = [client.send(client.new(session, session % 2, session % 2, 30 + session, 10))
              for session in range(6) for _ in range(3)]
    await tb.drain()
    while exchange.busy() or not tb.fb_source.idle():
        await tb.cycles(32)
    await tb.drain()
    tb.log.info("%d orders open on six sessions by cycle %d", len(opened), tb.cycle)

    # Read the cycle counter; CYCLE_HI holds the high half captured by the CYCLE_LO read
    low = await tb.read(msg.REG_CYCLE_LO)
    high = await tb.read(msg.REG_CYCLE_HI)
    tb.log.info("CYCLE_LO %d, CYCLE_HI %d in cycle %d", low, high, tb.cycle)
    assert high == 0, f"CYCLE_HI reads {high} after {tb.cycle} cycles"

    # Cancel every open order with one global command, with orders still arriving
    await tb.write(msg.REG_MC_CMD, msg.MC_GLOBAL)
    command_cycle = tb.cycle
    late = [client.send(client.new(session, 1, msg.BUY, 20, 5)) for session in (0, 3, 5)]
    done = await wait_mass_cancel(tb)
    while exchange.busy() or not tb.fb_source.idle():
        await tb.cycles(32)
    await tb.drain()
    tb.log.info("global mass cancel written in cycle %d, done by cycle %d", command_cycle, done)

    # Check one generated cancel and notice per order, the kill and the done interrupt
    keys = sorted((m.session, m.clord) for m in opened)
    generated = sorted((msg.decode(f.data).session, msg.decode(f.data).clord)
                       for f in tb.epoch.outputs["m_exch"] if f.generated)
    notices = [msg.decode(f.data) for f in tb.epoch.outputs["m_client"] if f.generated]
    tb.log.info("%d generated cancels and %d notices for %d orders", len(generated), len(notices), len(keys))
    assert generated == keys, "generated cancels differ from the open orders"
    assert sorted((m.session, m.clord) for m in notices) == keys, "cancel notices differ from the open orders"
    assert {m.kind for m in notices} == {msg.MC_GLOBAL}, "cancel notice scope is not global"
    results = {outcome(tb, message) for message in late}
    assert results == {msg.GLOBAL_KILL}, f"orders after the global command gave {results}"
    status = await tb.read(msg.REG_IRQ_STATUS)
    assert status & IRQ_MASS_CANCEL, f"IRQ_STATUS 0x{status:02x} without mass cancel done"
    await tb.read(msg.REG_STATUS)

    # Clear the global kill and check that orders are forwarded again
    await tb.write(msg.REG_CONTROL, 0)
    await tb.cycles(8)
    again = client.send(client.new(2, 1, msg.SELL, 25, 5))
    await tb.drain()
    result = outcome(tb, again)
    assert result == "forward", f"order after the global kill was cleared gave {result}"
    while exchange.busy() or not tb.fb_source.idle():
        await tb.cycles(32)
    await tb.drain()

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def error_log_overflow(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=103)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_ALL)
    await tb.write(msg.REG_IRQ_STATUS, IRQ_ALL)

    # Open one order so that its acks have something to name
    new = client.send(client.new(1, 1, msg.BUY, 20, 10))
    await tb.drain()
    book = ExchangeOrder(new)

    # Send two more malformed feedback frames than the log holds
    count = LOG_ENTRIES + 2
    for index in range(count):
        bad = exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW)
        bad.version = 2 + index % 5
        exchange.send(bad)
        exchange.seq[1] -= 1
        await tb.drain()
        status = await tb.read(msg.REG_IRQ_STATUS)
        if index == LOG_ENTRIES - 1:
            assert status & IRQ_FAULT and not status & IRQ_OVERFLOW, \
                f"IRQ_STATUS 0x{status:02x} with the log just full"
    tb.log.info("%d malformed feedback frames sent by cycle %d", count, tb.cycle)

    # Check the overflow bit, the held count and the time of the oldest entry
    status = await tb.read(msg.REG_IRQ_STATUS)
    assert status & IRQ_OVERFLOW, f"IRQ_STATUS 0x{status:02x} without log overflow"
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    assert held == LOG_ENTRIES, f"ERRLOG_STATUS holds {held}, expected {LOG_ENTRIES}"
    time_low = await tb.read(msg.REG_ERRLOG_TIME_LO)
    time_high = await tb.read(msg.REG_ERRLOG_TIME_HI)
    tb.log.info("oldest entry logged at cycle %d, high word %d", time_low, time_high)
    assert time_high == 0 and 0 < time_low < tb.cycle, f"oldest entry time {time_high}:{time_low}"
    await tb.write(msg.REG_IRQ_STATUS, IRQ_OVERFLOW)
    status = await tb.read(msg.REG_IRQ_STATUS)
    assert not status & IRQ_OVERFLOW, f"IRQ_STATUS 0x{status:02x}: overflow bit not cleared"

    await tb.read_state(config)
    tb.finish()
