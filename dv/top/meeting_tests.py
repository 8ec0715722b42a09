"""Requests that meet on one entry."""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from fault_tests import CODE_BITS, INBOUND_SEQ_RAM, Backdoor, counter_address, plant
from harness import Account, Instrument, Session, TestbenchError, bring_up, build_sizes, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder

IRQ_FAULT = 1 << 0
IRQ_MASS_CANCEL = 1 << 3
CAUSE_SEQUENCE_GAP = 0x03
CAUSE_UNMATCHED = 0x04
CAUSE_EXPIRED = 0x07
CAUSE_MALFORMED_FEEDBACK = 0x0B
EXPIRY_TIMEOUT = 400

RELEASE_OFFSETS = range(-9, 19, 2)
BUSY_KINDS = ("table write", "recover clear", "session reset")
POP_OFFSETS = range(-4, 5)
ERRLOG_DEPTH = 16
IRQ_OFFSETS = range(-5, 6)
RESTART_OFFSETS = (-64, -16, -7, -5, -3, -1, 1, 3, 16, 64)
AT_BOUNDARY_TRIALS = [
    (0, 0), (-1, 0), (1, 0), (-2, 0), (2, 0), (-3, 0), (3, 0), (-4, 0),
    (0, 1), (-1, 1), (1, 1), (-2, 1), (2, 1), (-3, 1), (3, 1), (-4, 1),
    (4, 0), (5, 0), (4, 1), (5, 1),
]
RESTART_FIRST_SESSION = 8
WINDOW_BEFORE = 8
WINDOW_AFTER = 10
HOST_WRITE_OFFSETS = range(-20, 26, 2)
FAULT_OFFSETS = range(-3, 4)
PAIR_SPACINGS = range(8, 26, 2)
THROTTLE_INTERVAL = 30
THROTTLE_SPACINGS = range(20, 42, 2)
SNAPSHOT_OFFSETS = list(range(-24, 25, 3))
AGE_OFF_OFFSETS = (-40, -4, -3, -2, -1, 0, 1, 2, 3, 4, 40)
RECOVER_OFFSETS = range(-4, 5)


def even(cycle):
    return cycle + (cycle & 1)


def outcome(tb, message):
    """Reason code of a request's reject, "forward", or None while it has no outcome."""
    for frame in tb.epoch.outputs["m_client"]:
        data = frame.data
        if data[2] == msg.REJECT and msg.decode(data).session == message.session \
                and msg.field_u32(data, 24) == message.seq:
            return data[21]
    for frame in tb.epoch.outputs["m_exch"]:
        sent = msg.decode(frame.data)
        if not frame.generated and (sent.type, sent.session, sent.clord) == (message.type, message.session,
                                                                             message.clord):
            return "forward"
    return None


async def apb_raw(tb, address, value=None, cycle=None):
    """Drive one APB transfer by hand and return its completion cycle, read data and pslverr.

    The cocotbext-apb master raises on an unexpected pslverr, and these tests
    write registers whose answer depends on the cycle, so they drive the bus
    themselves. With a cycle given, the transfer completes in exactly that cycle.
    """
    dut = tb.dut
    if cycle is not None:
        if tb.cycle > cycle - 2:
            raise TestbenchError(f"APB transfer for cycle {cycle} asked for in cycle {tb.cycle}")
        await tb.wait_cycle(cycle - 2)

    # Drive the setup phase
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(value is not None)
    dut.s_apb_paddr.value = address
    dut.s_apb_pwdata.value = (value or 0) & msg.MASK32
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_pprot.value = 0

    # Drive the access phase, then take the answer from the port monitor
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    done = tb.cycle + 1
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    await ReadOnly()
    record = next((r for r in reversed(tb.epoch.apb) if r.cycle == done), None)
    if record is None or record.addr != address:
        raise TestbenchError(f"APB transfer to 0x{address:04x} not seen in cycle {done}")
    return done, record.data, record.slverr


def check_monitor(tb):
    if tb.errors:
        raise AssertionError(f"{len(tb.errors)} monitor errors, first: {tb.errors[0]}")


@cocotb.test()
async def release_order_sweep(dut):
    config = standard_config(
        sessions=len(RELEASE_OFFSETS) + 1,
        sessions_per_account=1,
        instruments=4,
        instrument=lambda: Instrument(low=50, high=500, max_quantity=100_000),
        account=lambda: Account(sell_limit=150_000, max_notional=1_000_000),
    )
    tb = await bring_up(dut, config, seed=201)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Rest a sell of 1,000 at 100 on every account and acknowledge it
    resting = {}
    for trial in range(len(RELEASE_OFFSETS)):
        session = trial + 1
        resting[session] = ExchangeOrder(client.send(client.new(session, 3, msg.SELL, 100, 1000)))
    await tb.drain()
    for book in resting.values():
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    tb.log.info("%d resting sells acknowledged by cycle %d", len(resting), tb.cycle)

    # Cancel each resting sell from the exchange while a sell of 60,000 notional arrives
    orders = {}
    for trial, offset in enumerate(RELEASE_OFFSETS):
        session = trial + 1
        c0 = even(tb.cycle + 60)
        cancel = exchange.feedback(msg.CANCEL_ACK, resting[session], kind=0)
        order = client.new(session, 3, msg.SELL, 100, 600)
        feedback_task = cocotb.start_soon(tb.send_feedback_at(cancel.encode(), c0 - offset - 7))
        await client.send_at(order, c0)
        await feedback_task
        orders[session] = order
        await tb.cycles(40)
    await tb.drain()

    # Check the outcomes at the two certain ends of the release window
    reached = {}
    for trial, offset in enumerate(RELEASE_OFFSETS):
        session = trial + 1
        order_frame = next(f for f in tb.epoch.orders if msg.decode(f.data).session == session
                           and msg.decode(f.data).quantity == 600)
        cancel_frame = next(f for f in tb.epoch.feedback if msg.decode(f.data).session == session
                            and msg.decode(f.data).type == msg.CANCEL_ACK)
        distance = order_frame.first - cancel_frame.last
        reached[distance] = outcome(tb, orders[session])
    tb.log.info("c0 minus fL reached, with outcomes: %s",
                ", ".join(f"{d}: {r if r == 'forward' else msg.reason_name(r)}" for d, r in sorted(reached.items())))
    assert set(reached) == set(RELEASE_OFFSETS), f"sweep reached {sorted(reached)}"
    for distance, result in reached.items():
        if distance <= -2:
            assert result == msg.CREDIT, f"order {-distance} cycles before the release's fL gave {result}"
        elif distance >= 14:
            assert result == "forward", f"order {distance} cycles after the release's fL gave {result}"
    await tb.read_state(config)
    tb.finish()


async def busy_profile(tb, first_command, phase):
    """Start a command and read TBL_STATUS every other cycle from phase cycles after it until idle."""
    written, _, error = await apb_raw(tb, msg.REG_TBL_CMD, first_command, cycle=tb.cycle + 4)
    assert not error, f"first command 0x{first_command:x} got pslverr"
    busy = {}
    cycle = written + phase
    while True:
        done, value, _ = await apb_raw(tb, msg.REG_TBL_STATUS, cycle=cycle)
        busy[done - written] = bool(value & 1)
        if not value & 1:
            return busy
        if done - written > 2000:
            raise TestbenchError(f"command 0x{first_command:x} still busy after 2000 cycles")
        cycle = done + 2


async def run_command_busy(dut, strict):
    config = standard_config(sessions=8, instruments=4)
    tb = await bring_up(dut, config, seed=202)
    client = Client(tb, tb.rng)
    session = 2
    first_index = 32

    # Measure the busy cycles of a shadow instrument write, whose window a table write can share
    first_command = msg.table_command(msg.OP_WRITE, msg.TBL_INSTRUMENT)
    await tb.set_window(first_index, 0)
    for word in range(8):
        await tb.write(msg.REG_TBL_DATA + 4 * word, 0)
    tb.tbl_data = [0] * 8
    busy = {}
    for phase in (2, 3, 2, 3):
        for distance, state in (await busy_profile(tb, first_command, phase)).items():
            if busy.setdefault(distance, state) != state:
                raise TestbenchError(f"busy {distance} cycles after the command differs between runs")
        await tb.cycles(20)
    last_busy = max(d for d, state in busy.items() if state)
    assert all(busy[d] for d in busy if d <= last_busy), f"busy profile has a gap: {sorted(busy.items())}"
    tb.log.info("shadow write busy through %d cycles after its TBL_CMD write", last_busy)
    distances = range(2, last_busy + 5)

    # Leave RECOVER_STATUS at 0 and the session's expected number at 2
    async def accepted_global_clear():
        await tb.write(msg.REG_RECOVER_CMD, msg.RECOVER_ARM | 1 << 2)
        await tb.write(msg.REG_RECOVER_CMD, msg.RECOVER_CLEAR | 1 << 2)
        return await tb.read(msg.REG_RECOVER_STATUS) & 1

    assert await accepted_global_clear() == 0, "an armed global clear was refused"
    client.send(client.new(session, 1, msg.BUY, 100, 1))
    await tb.drain()

    # Write each command at every distance from a busy command
    results = []
    for kind in BUSY_KINDS:
        for distance in distances:
            index = first_index + 1 + len(results) % 30
            word = 1000 + len(results)
            await tb.set_window(index, 0)
            await tb.write(msg.REG_TBL_DATA, word)
            tb.tbl_data[0] = word
            written, _, _ = await apb_raw(tb, msg.REG_TBL_CMD, first_command, cycle=tb.cycle + 4)
            if kind == "table write":
                second = (msg.REG_TBL_CMD, msg.table_command(msg.OP_WRITE, msg.TBL_SESSION))
            elif kind == "recover clear":
                second = (msg.REG_RECOVER_CMD, msg.RECOVER_CLEAR | 1 << 2)
            else:
                second = (msg.REG_SESSION_RESET, session)
            done, _, refused = await apb_raw(tb, *second, cycle=written + distance)
            await tb.wait_idle()

            # Find whether the second command took effect
            if kind == "table write":
                status, words = await tb.table_read(msg.TBL_SESSION, index, bank=0, words=1)
                took = status == msg.STATUS_OK and words[0] == word
            elif kind == "recover clear":
                took = await tb.read(msg.REG_RECOVER_STATUS) & 1 == 1
                if took:
                    assert await accepted_global_clear() == 0, "an armed global clear was refused"
            else:
                status, words = await tb.table_read(msg.TBL_INBOUND_SEQ, session, words=1)
                took = words[0] == 1
                client.seq[session] = words[0]
                if took:
                    client.send(client.new(session, 1, msg.BUY, 100, 1))
                    await tb.drain()
            results.append((kind, done - written, refused, took))
            if done - written == last_busy and not refused:
                tb.log.info("%s written in cycle %d, the last busy cycle of a command written in cycle %d, "
                            "was accepted", kind, done, written)

    # Compare pslverr and effect with the measured busy cycles
    for kind in BUSY_KINDS:
        trials = [r for r in results if r[0] == kind]
        tb.log.info("%s: refused at distances %s, taken at %s", kind,
                    [d for _, d, refused, _ in trials if refused], [d for _, d, refused, _ in trials if not refused])
    wrong = [(kind, d, refused, took) for kind, d, refused, took in results
             if refused != busy.get(d, False) or took == refused]
    last_cycle = [entry for entry in wrong if entry[1] == last_busy and not entry[2] and entry[3]]
    if last_cycle:
        tb.log.info("%d commands written in the last cycle that TBL_STATUS reads busy were accepted",
                    len(last_cycle))
    if not strict:
        wrong = [entry for entry in wrong if entry not in last_cycle]
    assert not wrong, f"commands at distances where busy says otherwise, or refused and taken: {wrong[:6]}"

    # Write MC_CMD while a command is busy
    scopes = []
    for distance in (2, last_busy // 2, last_busy):
        target = 40 + len(scopes)
        written, _, _ = await apb_raw(tb, msg.REG_TBL_CMD, first_command, cycle=tb.cycle + 4)
        done, _, refused = await apb_raw(tb, msg.REG_MC_CMD, msg.MC_SESSION | target << 16, cycle=written + distance)
        await tb.wait_idle()
        assert not refused, f"MC_CMD {done - written} cycles after a table command got pslverr"
        scopes.append(target)
    pending = await tb.read(msg.REG_MC_SESSION_PENDING + 4)
    status = await tb.read(msg.REG_MC_STATUS)
    tb.log.info("MC_CMD of sessions %s accepted while busy; pending word 1 0x%08x, MC_STATUS 0x%x",
                scopes, pending, status)
    assert all(pending >> (s - 32) & 1 for s in scopes), f"pending word 1 reads 0x{pending:08x}"
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def command_busy_sweep(dut):
    await run_command_busy(dut, strict=False)


@cocotb.test()
async def command_busy_last_cycle(dut):
    await run_command_busy(dut, strict=True)


async def record_pin(tb, trace, stop):
    """Keep the irq pin level of every cycle, numbered as the port monitor numbers them."""
    while not stop["done"]:
        await RisingEdge(tb.dut.clk)
        await ReadOnly()
        trace[tb.cycle + 1] = int(tb.dut.irq.value)


def first_level(trace, level, after):
    return next((cycle for cycle in sorted(trace) if cycle > after and trace[cycle] == level), None)


async def read_head(tb):
    """Held count, cause word and time of the oldest error log entry."""
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    cause = await tb.read(msg.REG_ERRLOG_CAUSE)
    time = await tb.read(msg.REG_ERRLOG_TIME_LO)
    return held, cause, time


class MalformedFeedback:
    """Feedback frames with a bad version byte, each logged as malformed feedback."""

    def __init__(self, tb, client, exchange):
        self.tb = tb
        self.exchange = exchange
        self.book = ExchangeOrder(client.send(client.new(1, 1, msg.BUY, 20, 10)))

    def frame(self):
        bad = self.exchange.feedback(msg.ACK, self.book, kind=msg.KIND_NEW)
        bad.version = 2
        self.exchange.seq[bad.session] -= 1
        return bad.encode()

    async def send_at(self, cycle):
        await self.tb.send_feedback_at(self.frame(), cycle)

    def last_beat(self, first):
        frame = next(f for f in self.tb.epoch.feedback if f.first == first)
        return frame.last


async def counter_offset(tb):
    """CYCLE_LO minus the monitor's cycle number."""
    done, value, _ = await apb_raw(tb, msg.REG_CYCLE_LO)
    return value - done


@cocotb.test()
async def errlog_pop_sweep(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=203)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    faults = MalformedFeedback(tb, client, exchange)
    await tb.drain()

    # Find the lag from a malformed frame's last beat to its log time
    offset = await counter_offset(tb)
    start = even(tb.cycle + 20)
    await faults.send_at(start)
    await tb.cycles(60)
    held, cause, time = await read_head(tb)
    lag = time - offset - faults.last_beat(start)
    tb.log.info("malformed feedback logged %d cycles after its last beat (cause word 0x%08x)", lag, cause)
    assert held == 1 and cause & 0xFF == CAUSE_MALFORMED_FEEDBACK, f"log holds {held}, cause word 0x{cause:08x}"

    # Pop the one entry held while the next fault is logged, at each offset
    results = []
    for distance in POP_OFFSETS:
        start = even(tb.cycle + 40)
        logged = start + 7 + lag
        sending = cocotb.start_soon(faults.send_at(start))
        popped, _, _ = await apb_raw(tb, msg.REG_ERRLOG_POP, 0, cycle=logged - distance)
        await sending
        await tb.cycles(60)
        held, cause, time = await read_head(tb)
        expected_time = faults.last_beat(start) + lag + offset
        results.append((logged - popped, held, cause & 0xFF, time - expected_time))
    tb.log.info("log time minus pop cycle, held, cause and time error: %s", results)
    assert {r[0] for r in results} == set(POP_OFFSETS), f"offsets reached: {[r[0] for r in results]}"
    wrong = [r for r in results if r[1:] != (1, CAUSE_MALFORMED_FEEDBACK, 0)]
    assert not wrong, f"log not left holding exactly the new fault: {wrong}"

    await tb.read_state(config)
    tb.finish()


async def fill_log(tb, faults, depth):
    """Send malformed frames until the error log holds depth entries."""
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    for _ in range(depth - held):
        await faults.send_at(even(tb.cycle + 10))
    await tb.cycles(60)
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    if held != depth:
        raise TestbenchError(f"error log holds {held} entries, not {depth}")


@cocotb.test()
async def errlog_pop_full_sweep(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=216)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    faults = MalformedFeedback(tb, client, exchange)
    await tb.drain()
    overflow_register = msg.REG_COUNTERS + 4 * msg.COUNTER_NAMES.index("CNT_LOG_OVERFLOW")

    # Find the lag from a malformed frame's last beat to its log time
    offset = await counter_offset(tb)
    start = even(tb.cycle + 20)
    await faults.send_at(start)
    await tb.cycles(60)
    _, _, time = await read_head(tb)
    lag = time - offset - faults.last_beat(start)
    tb.log.info("malformed feedback logged %d cycles after its last beat", lag)

    # Pop a full log at each offset from the arrival of one more fault
    results = []
    for distance in POP_OFFSETS:
        await fill_log(tb, faults, ERRLOG_DEPTH)
        overflows = await tb.read(overflow_register)
        start = even(tb.cycle + 40)
        logged = start + 7 + lag
        sending = cocotb.start_soon(faults.send_at(start))
        popped, _, _ = await apb_raw(tb, msg.REG_ERRLOG_POP, 0, cycle=logged - distance)
        await sending
        await tb.cycles(60)
        held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
        dropped = await tb.read(overflow_register) - overflows
        results.append((logged - popped, held, dropped))
        tb.log.info("log cycle minus pop cycle %+d: %d held, %d dropped", logged - popped, held, dropped)
    assert {r[0] for r in results} == set(POP_OFFSETS), f"offsets reached: {[r[0] for r in results]}"

    # Keep a fault that arrives in the pop's cycle or later, and drop one that arrived before
    # The log time converted with the CYCLE_LO offset names the cycle after the
    # fault's arrival, so a fault that arrives in the pop's cycle shows at distance 1.
    for distance, held, dropped in results:
        expected = (ERRLOG_DEPTH, 0) if distance >= 1 else (ERRLOG_DEPTH - 1, 1)
        assert (held, dropped) == expected, (
            f"pop at distance {distance}: {held} held and {dropped} dropped, expected {expected}")
    check_monitor(tb)


@cocotb.test()
async def irq_clear_sweep(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=204)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    faults = MalformedFeedback(tb, client, exchange)
    await tb.drain()
    trace = {}
    stop = {"done": False}
    cocotb.start_soon(record_pin(tb, trace, stop))
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_FAULT)
    await tb.write(msg.REG_IRQ_STATUS, 0x1F)

    # Find the cycle the pin rises after a frame's last beat, and how long a clear takes to drop it
    start = even(tb.cycle + 20)
    await faults.send_at(start)
    await tb.cycles(60)
    rise = first_level(trace, 1, start)
    rise_lag = rise - faults.last_beat(start)
    cleared, _, _ = await apb_raw(tb, msg.REG_IRQ_STATUS, IRQ_FAULT, cycle=tb.cycle + 4)
    await tb.cycles(8)
    pin_delay = first_level(trace, 0, cleared) - (cleared + 1)
    tb.log.info("irq rises %d cycles after the last beat; a clear reaches the pin %d cycles late", rise_lag, pin_delay)

    # Clear the bit at each offset from the edge that sets it again
    results = []
    for distance in IRQ_OFFSETS:
        start = even(tb.cycle + 40)
        set_edge = start + 7 + rise_lag - 1 - pin_delay
        sending = cocotb.start_soon(faults.send_at(start))
        cleared, _, _ = await apb_raw(tb, msg.REG_IRQ_STATUS, IRQ_FAULT, cycle=set_edge - distance)
        await sending
        await tb.cycles(40)
        status = await tb.read(msg.REG_IRQ_STATUS) & IRQ_FAULT
        pin = trace[tb.cycle]
        reached = faults.last_beat(start) + rise_lag - 1 - pin_delay - cleared
        results.append((reached, status, pin))
        await tb.write(msg.REG_IRQ_STATUS, IRQ_FAULT)
        await tb.cycles(8)
    stop["done"] = True
    tb.log.info("set edge minus clear edge, IRQ_STATUS bit 0 and pin: %s", results)
    assert {r[0] for r in results} == set(IRQ_OFFSETS), f"offsets reached: {[r[0] for r in results]}"
    # A set in the cycle of the clear or later wins
    for reached, status, pin in results:
        assert pin == status, f"offset {reached}: irq pin {pin} with IRQ_STATUS bit 0 at {status}"
        if reached > 0:
            assert status, f"fault logged {reached} cycles after the clear was lost"
        elif reached < 0:
            assert not status, f"clear {-reached} cycles after the fault left the bit set"
        else:
            assert status, "fault logged in the cycle of the clear was lost"

    await tb.read_state(config)
    tb.finish()


async def run_mass_cancel_restart(dut, strict):
    config = standard_config(sessions=4, instruments=2)
    tb = await bring_up(dut, config, seed=205)
    trace = {}
    stop = {"done": False}
    cocotb.start_soon(record_pin(tb, trace, stop))
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_MASS_CANCEL)
    await tb.write(msg.REG_IRQ_STATUS, 0x1F)
    period = 2 * tb.num_orders

    # Find a pass boundary from a scope that holds no order
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | 20 << 16)
    written = tb.epoch.apb[-1].cycle
    while first_level(trace, 1, written) is None:
        if tb.cycle > written + 2 * period + 100:
            raise AssertionError(f"scope of session 20 not done within two passes of cycle {written}")
        await tb.cycles(64)
    boundary = first_level(trace, 1, written)
    await tb.write(msg.REG_IRQ_STATUS, IRQ_MASS_CANCEL)
    tb.log.info("MC_CMD in cycle %d done with the interrupt in cycle %d; passes of %d cycles",
                written, boundary, period)

    # Request every scope in the next pass, then request them again around its end
    targets = {21 + n: delta for n, delta in enumerate(RESTART_OFFSETS)}
    control = 20
    await tb.wait_cycle(boundary + 200)
    for session in list(targets) + [control]:
        await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | session << 16)
    restarts = {}
    for session, delta in targets.items():
        done, _, refused = await apb_raw(tb, msg.REG_MC_CMD, msg.MC_SESSION | session << 16,
                                         cycle=boundary + period + delta)
        assert not refused, f"MC_CMD for pending session {session} got pslverr"
        restarts[session] = done - boundary - period

    # Read the pending word closely around the next two boundaries
    # Each read is kept under its setup cycle, the cycle whose bit it returns. The reads go through
    # apb_raw because the record of a cocotbext-apb read can land after the master returns.
    reads = []
    for ends in (2, 3):
        edge = boundary + ends * period
        await tb.wait_cycle(edge - 40)
        while tb.cycle < edge + 40:
            done, value, _ = await apb_raw(tb, msg.REG_MC_SESSION_PENDING)
            reads.append((done - 1, value))
        await tb.write(msg.REG_IRQ_STATUS, IRQ_MASS_CANCEL)
    stop["done"] = True
    rises = [cycle for cycle in sorted(trace) if trace[cycle] and not trace.get(cycle - 1, 1)]
    tb.log.info("mass cancel interrupt rose in cycles %s", rises)

    # A scope restarted before the boundary ends with the control scope, one restarted after it a pass later
    ends = {}
    for session in list(targets) + [control]:
        clear = [cycle for cycle, value in reads if not value >> session & 1]
        ends[session] = clear[0] if clear else None
    tb.log.info("restart offsets %s; first read with the bit clear %s", restarts, ends)
    # Check each restart against the boundary two cycles before the interrupt
    # The offsets step by two, so no restart falls in the boundary cycle itself (delta -2), and the loose
    # run leaves out the cycle before it (delta -3).
    for session in list(targets) + [control]:
        delta = restarts.get(session, -period)
        if not strict and delta == -3:
            continue
        passes = 2 if delta < -2 else 3
        edge = boundary + passes * period
        before = [cycle for cycle, value in reads if cycle < edge - 1 and not value >> session & 1]
        after = [cycle for cycle, value in reads if cycle >= edge - 1 and cycle <= edge + 40 and value >> session & 1]
        assert not before and not after, (
            f"session {session} restarted {delta} cycles from a boundary's interrupt: clear in {before[:3]}, "
            f"still set in {after[:3]}, expected done in cycle {edge - 1}"
        )
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def mass_cancel_restart(dut):
    await run_mass_cancel_restart(dut, strict=False)


@cocotb.test()
async def mass_cancel_restart_before_boundary(dut):
    await run_mass_cancel_restart(dut, strict=True)


class BoundaryRestart:
    """One scope done at a boundary and requested again close to it."""

    def __init__(self, offset, phase):
        self.offset = offset
        self.phase = phase
        self.session = None
        self.pass_index = None
        self.first_write = None
        self.restart = None

    def done_pass(self):
        return self.pass_index + (2 if self.offset >= 0 else 1)

    def interrupt_passes(self):
        if self.offset >= 0:
            return {self.pass_index, self.done_pass()}
        return {self.done_pass()}

    def label(self):
        return f"session {self.session} restarted {self.offset:+d} cycles from boundary {self.pass_index}"


def schedule_restarts(offsets, first_pass):
    """Give every restart a boundary of its own at which no other scope is done.

    A restart in the boundary cycle or later also ends the earlier command, so
    it sets the interrupt at its own boundary and again two passes on. One
    before the boundary sets it once, a pass on. Each is paired with one of
    the other kind, so a pair takes three passes.
    """
    later = [BoundaryRestart(offset, phase) for offset, phase in offsets if offset >= 0]
    before = [BoundaryRestart(offset, phase) for offset, phase in offsets if offset < 0]
    placed = []
    blocked = set()
    index = first_pass
    previous = None
    while later or before:
        if index in blocked:
            previous = None
            index += 1
            continue
        if previous is not None and previous.offset >= 0 and before:
            trial = before.pop(0)
        elif later:
            trial = later.pop(0)
        else:
            trial = before.pop(0)
        trial.pass_index = index
        trial.session = RESTART_FIRST_SESSION + len(placed)
        blocked |= trial.interrupt_passes()
        placed.append(trial)
        previous = trial
        index += 1
    return placed


def expected_pending(trial, cycle, boundary_of):
    """Pending bit of a trial's session in a cycle, from the rule of the Mass cancel section."""
    boundary = boundary_of(trial.pass_index)
    if cycle <= trial.first_write or cycle > boundary_of(trial.done_pass()):
        return 0
    if trial.offset >= 1 and boundary < cycle <= trial.restart:
        return 0
    return 1


def window_transfers(boundary, phase, trial):
    """Cycles, addresses and write values of the transfers around one boundary, None for a read."""
    transfers = []
    taken = set()
    if trial is not None:
        transfers.append((trial.restart, msg.REG_MC_CMD, msg.MC_SESSION | trial.session << 16))
        taken = {trial.restart - 1, trial.restart, trial.restart + 1}
    for cycle in range(boundary - WINDOW_BEFORE, boundary + WINDOW_AFTER + 1):
        if (cycle - boundary - phase) % 2 == 0 and cycle not in taken:
            transfers.append((cycle, msg.REG_MC_SESSION_PENDING, None))
    return sorted(transfers)


@cocotb.test()
async def mass_cancel_restart_at_boundary(dut):
    config = standard_config(sessions=4, instruments=2)
    period = 2 * build_sizes()[2]
    trials = schedule_restarts(AT_BOUNDARY_TRIALS, 2)
    last_pass = max(trial.done_pass() for trial in trials)
    tb = await bring_up(dut, config, seed=220, watchdog_cycles=(last_pass + 4) * period + 60_000)
    trace = {}
    stop = {"done": False}
    cocotb.start_soon(record_pin(tb, trace, stop))
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_MASS_CANCEL)
    await tb.write(msg.REG_IRQ_STATUS, 0x1F)

    # Find boundary 0 from a scope that holds no order
    locator = 40
    written, _, _ = await apb_raw(tb, msg.REG_MC_CMD, msg.MC_SESSION | locator << 16)
    while first_level(trace, 1, written) is None:
        if tb.cycle > written + 2 * period + 100:
            raise AssertionError(f"scope of session {locator} not done within two passes of cycle {written}")
        await tb.cycles(64)
    origin = first_level(trace, 1, written) - 2
    await tb.write(msg.REG_IRQ_STATUS, IRQ_MASS_CANCEL)
    tb.log.info("boundary 0 in cycle %d; %d restarts over boundaries 2 to %d", origin, len(trials), last_pass)

    def boundary_of(index):
        return origin + index * period

    # Plan the earlier command of each scope in the middle of the pass before its counting pass
    by_pass = {trial.pass_index: trial for trial in trials}
    for trial in trials:
        trial.first_write = boundary_of(trial.pass_index - 2) + period // 2
        trial.restart = boundary_of(trial.pass_index) + trial.offset
    interrupts = set()
    for trial in trials:
        interrupts |= trial.interrupt_passes()
    done_by_pass = {}
    for trial in trials:
        done_by_pass.setdefault(trial.done_pass(), trial)

    # Walk the boundaries in turn
    reads = []
    irq_reads = {}
    for index in range(last_pass + 1):
        boundary = boundary_of(index)
        trial = by_pass.get(index)
        if index > 0:
            if trial is not None:
                phase = trial.phase
            elif index in done_by_pass:
                phase = done_by_pass[index].phase
            else:
                phase = index & 1

            # Poll the pending word around the boundary, with the restart in its cycle
            # A read shows the bit as it stood in its setup cycle, so each is kept under that cycle.
            for cycle, address, value in window_transfers(boundary, phase, trial):
                done, data, refused = await apb_raw(tb, address, value, cycle=cycle)
                if value is None:
                    reads.append((done - 1, data))
                else:
                    assert not refused, f"{trial.label()}: MC_CMD got pslverr"

            # Read and clear the interrupt after the window
            _, status, _ = await apb_raw(tb, msg.REG_IRQ_STATUS, cycle=boundary + WINDOW_AFTER + 2)
            irq_reads[index] = status & IRQ_MASS_CANCEL
            await apb_raw(tb, msg.REG_IRQ_STATUS, IRQ_MASS_CANCEL, cycle=boundary + WINDOW_AFTER + 4)
            if trial is not None:
                tb.log.info("boundary %d in cycle %d: %s, phase %d", index, boundary, trial.label(), trial.phase)

        # Write the earlier command of the scope two boundaries on
        early = by_pass.get(index + 2)
        if early is not None:
            _, _, refused = await apb_raw(tb, msg.REG_MC_CMD, msg.MC_SESSION | early.session << 16,
                                          cycle=early.first_write)
            assert not refused, f"first MC_CMD for session {early.session} got pslverr"

        # Read the pending word once more in the middle of the pass
        done, data, _ = await apb_raw(tb, msg.REG_MC_SESSION_PENDING, cycle=boundary + period // 2 + 8)
        reads.append((done - 1, data))

    await tb.cycles(WINDOW_AFTER + 8)
    stop["done"] = True

    # Compare each read and the interrupt with the rule
    failures = []
    for trial in trials:
        mismatches = []
        for cycle, value in reads:
            expected = expected_pending(trial, cycle, boundary_of)
            if value >> trial.session & 1 != expected:
                mismatches.append((cycle, expected))
        boundary = boundary_of(trial.pass_index)
        clear = [cycle - boundary for cycle, value in reads
                 if boundary - WINDOW_BEFORE <= cycle <= boundary + WINDOW_AFTER and not value >> trial.session & 1]
        after = [cycle for cycle, value in reads if cycle > trial.restart and not value >> trial.session & 1]
        ended = divmod(after[0] - origin, period) if after else None
        tb.log.info("%s, phase %d: clear around it at %s, interrupt there %s, first clear after the restart %s",
                    trial.label(), trial.phase, clear, boundary + 2 in trace and trace[boundary + 2] == 1,
                    f"at boundary {ended[0]} {ended[1]:+d}" if ended else "never")
        for cycle, expected in mismatches:
            failures.append(f"{trial.label()} (MC_CMD in cycle {trial.restart}): pending bit of cycle {cycle} "
                            f"expected {expected}, read {1 - expected} by the transfer completing in cycle {cycle + 1}")
    rises = sorted(cycle for cycle in trace if cycle > origin + 4 and trace[cycle] and not trace.get(cycle - 1, 1))
    expected_rises = sorted(boundary_of(index) + 2 for index in interrupts)
    tb.log.info("interrupt rose in cycles %s, expected %s", rises, expected_rises)
    for cycle in sorted(set(rises) ^ set(expected_rises)):
        index, offset = divmod(cycle - 2 - origin, period)
        suspects = [trial.label() for trial in trials if index in (trial.pass_index, trial.done_pass())]
        failures.append(f"interrupt {'rose' if cycle in rises else 'expected'} in cycle {cycle} "
                        f"(boundary {index} {offset:+d}), scopes near it: {suspects}")
    for index, status in sorted(irq_reads.items()):
        if bool(status) != (index in interrupts):
            failures.append(f"IRQ_STATUS bit 3 read {int(bool(status))} after boundary {index}, "
                            f"expected {int(index in interrupts)}")
    for text in failures:
        tb.log.error("%s", text)
    assert not failures, f"{len(failures)} mismatches with the restart rule, first: {failures[0]}"
    check_monitor(tb)
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def mass_cancel_order_before_boundary(dut):
    """An order that escapes a kill written the cycle before a boundary holds its scope through the next pass."""
    config = standard_config(sessions=4, instruments=2)
    tb = await bring_up(dut, config, seed=207)
    client = Client(tb, tb.rng)
    trace = {}
    stop = {"done": False}
    cocotb.start_soon(record_pin(tb, trace, stop))
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_MASS_CANCEL)
    await tb.write(msg.REG_IRQ_STATUS, 0x1F)
    period = 2 * tb.num_orders
    target, control, empty = 1, 2, 20

    # Find a pass boundary from a scope that holds no order
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | empty << 16)
    written = tb.epoch.apb[-1].cycle
    while first_level(trace, 1, written) is None:
        if tb.cycle > written + 2 * period + 100:
            raise AssertionError(f"scope of session {empty} not done within two passes of cycle {written}")
        await tb.cycles(64)
    rise = first_level(trace, 1, written)
    await tb.write(msg.REG_IRQ_STATUS, IRQ_MASS_CANCEL)
    next_boundary = rise - 2 + period
    tb.log.info("MC_CMD in cycle %d done with the interrupt in cycle %d; next boundary in cycle %d",
                written, rise, next_boundary)

    # Send an order whose op takes the read cycle of the last slot
    # Its commit then lands two cycles before the boundary, which moves out by
    # one read cycle, and its c0 is one admission slot ahead of the kill.
    boundary = next_boundary + 2
    order = client.new(target, 1, msg.BUY, 100, 10)
    sending = cocotb.start_soon(client.send_at(order, next_boundary - 16))

    # Write the control scope two cycles before the target, and the target the cycle before the boundary
    await apb_raw(tb, msg.REG_MC_CMD, msg.MC_SESSION | control << 16, cycle=boundary - 3)
    done, _, refused = await apb_raw(tb, msg.REG_MC_CMD, msg.MC_SESSION | target << 16, cycle=boundary - 1)
    assert not refused, f"MC_CMD for session {target} got pslverr"
    await sending
    c0 = tb.epoch.orders[-1].beats[0][-1]
    tb.log.info("order c0 in cycle %d, target MC_CMD in cycle %d, boundary expected in cycle %d", c0, done, boundary)

    # Read the pending word around the end of the first pass that counts for both
    await tb.wait_cycle(boundary + period + 60)
    pending = await tb.read(msg.REG_MC_SESSION_PENDING)
    result = outcome(tb, order)
    stop["done"] = True
    rises = [cycle for cycle in sorted(trace) if cycle > done and trace[cycle] and not trace.get(cycle - 1, 1)]
    tb.log.info("order outcome %s, pending word 0x%x, interrupt rose in cycles %s", result, pending, rises)
    assert c0 <= done - 15, f"order c0 {c0} is not before the kill written in cycle {done}"
    assert result == "forward", f"order ahead of the kill gave {result}"
    assert rises and rises[0] == boundary + period + 2, (
        f"control scope done with the interrupt in {rises[:1]}, expected {boundary + period + 2}")
    assert not pending >> control & 1, f"control session {control} still pending"
    assert pending >> target & 1, f"session {target} done with its order {order.clord} open"
    await tb.read_state(config)
    tb.finish()


async def host_write_trial(tb, client, session, distance, table, words):
    """Write a live entry with TBL_CMD at a distance from an order's c0 and return the cycles and the order."""
    await tb.set_window(session, 0)
    for word, value in enumerate(words):
        if tb.tbl_data[word] != value:
            await tb.write(msg.REG_TBL_DATA + 4 * word, value)
            tb.tbl_data[word] = value
    c0 = even(tb.cycle + 40)
    order = client.new(session, 1, msg.BUY, 100, 10)
    client.stamp(order, advance=False)
    sending = cocotb.start_soon(tb.send_order_at(order.encode(), c0))
    written, _, refused = await apb_raw(tb, msg.REG_TBL_CMD, msg.table_command(msg.OP_WRITE, table),
                                        cycle=c0 - distance)
    assert not refused, f"write of table {table} entry {session} got pslverr"

    # Find the first cycle that TBL_STATUS reads idle
    while True:
        idle, value, _ = await apb_raw(tb, msg.REG_TBL_STATUS)
        if not value & 1:
            break
    await sending
    await tb.drain()
    assert value >> 4 & 0xF == msg.STATUS_OK, f"write of table {table} entry {session} returned {value >> 4 & 0xF}"
    return c0, written, idle, order


@cocotb.test()
async def host_write_order_sweep(dut):
    distances = list(HOST_WRITE_OFFSETS)
    config = standard_config(sessions=len(distances), sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=206)
    client = Client(tb, tb.rng)
    failures = []
    host_number = 50
    host_open = 5000

    # Write each session's inbound number while an order with the old number arrives
    sequence = []
    for session, distance in enumerate(distances):
        c0, written, idle, order = await host_write_trial(tb, client, session, distance, msg.TBL_INBOUND_SEQ,
                                                          [host_number] + [0] * 7)
        first = outcome(tb, order)
        client.seq[session] = host_number
        check = client.send(client.new(session, 1, msg.BUY, 100, 1))
        await tb.drain()
        second = outcome(tb, check)
        status, words = await tb.table_read(msg.TBL_INBOUND_SEQ, session, words=1)
        client.seq[session] = words[0]
        sequence.append((c0 - written, idle - written, first, second, words[0]))
        if first not in ("forward", msg.BAD_SEQUENCE):
            failures.append(f"sequence: order at offset {c0 - written} gave {first}")
        if c0 > idle and first != msg.BAD_SEQUENCE:
            failures.append(f"sequence: order {c0 - idle} cycles after the idle read gave {first}")
        if c0 <= written and first != "forward":
            failures.append(f"sequence: order at offset {c0 - written} gave {first}, expected forward")
        if second != "forward" or words[0] != host_number + 1:
            failures.append(f"sequence: order at offset {c0 - written} left the entry at {words[0]}, "
                            f"and the next order on {host_number} gave {second}")
    tb.log.info("inbound sequence writes (c0 minus write, idle read minus write, outcomes, entry): %s", sequence)

    # Write each account's open buy notional while an order on it arrives
    exposure = []
    for session, distance in enumerate(distances):
        account = config.sessions[session].account
        c0, written, idle, order = await host_write_trial(tb, client, account, distance, msg.TBL_EXPOSURE,
                                                          [host_open] + [0] * 7)
        result = outcome(tb, order)
        status, words = await tb.table_read(msg.TBL_EXPOSURE, account, words=2)
        open_buy = words[0] | words[1] << 32
        exposure.append((c0 - written, idle - written, result, open_buy))
        allowed = {host_open, host_open + order.price * order.quantity}
        if c0 > idle:
            allowed = {host_open + order.price * order.quantity}
        elif c0 <= written - 10:
            allowed = {host_open}
        if result != "forward" or open_buy not in allowed:
            failures.append(f"exposure: order at offset {c0 - written} gave {result} and left open buy "
                            f"{open_buy}, expected one of {sorted(allowed)}")
    tb.log.info("exposure writes (c0 minus write, idle read minus write, outcome, open buy): %s", exposure)

    # Check that each sweep changes from the old entry to the written one at a single offset
    for name, trials, before in (("sequence", sequence, "forward"), ("exposure", exposure, host_open)):
        seen = [entry[2] == before if name == "sequence" else entry[3] == before for entry in trials]
        crossings = sum(1 for a, b in zip(seen, seen[1:]) if a != b)
        last_before = max((entry[0] for entry, early in zip(trials, seen) if early), default=None)
        tb.log.info("%s: the order's op comes first up to c0 minus write of %s", name, last_before)
        if crossings > 1 or (seen and not seen[0] and crossings):
            failures.append(f"{name}: outcome changes {crossings} times across the sweep")

    # The model applies live host writes at their write cycle, so this test checks its own outcomes
    check_monitor(tb)
    reached = {entry[0] for entry in sequence}
    assert reached == set(distances), f"offsets reached {sorted(reached)}"
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


async def reset_with_first_access(tb, index, word):
    """Reset, write TBL_INDEX from cycle 0, then start a shadow session write during the init sweep."""
    dut = tb.dut

    def setup_phase():
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = msg.REG_TBL_INDEX
        dut.s_apb_pwdata.value = index
        dut.s_apb_pstrb.value = 0xF

    resetting = cocotb.start_soon(tb.reset(10, before_release=setup_phase))
    await tb.cycles(2)
    tb.ord_source.clear()
    tb.fb_source.clear()
    tb.set_backpressure()
    await resetting

    # Finish the first transfer, which completes in cycle 1
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    await ReadOnly()
    first = tb.epoch.apb[0] if tb.epoch.apb else None
    assert first is not None and first.addr == msg.REG_TBL_INDEX and first.cycle == 1, (
        f"first APB transfer after reset: {first}")
    tb.tbl_index = index

    # Start the command and read the identity and status registers during the sweep
    await apb_raw(tb, msg.REG_TBL_DATA, word)
    tb.tbl_data = [word] + [None] * 7
    written, _, refused = await apb_raw(tb, msg.REG_TBL_CMD, msg.table_command(msg.OP_WRITE, msg.TBL_SESSION))
    assert not refused, "table write during the init sweep got pslverr"
    _, identity, _ = await apb_raw(tb, msg.REG_ID)
    _, status, _ = await apb_raw(tb, msg.REG_STATUS)
    _, table_status, _ = await apb_raw(tb, msg.REG_TBL_STATUS)
    tb.log.info("cycle %d after reset: TBL_CMD written, ID 0x%08x, STATUS 0x%x, TBL_STATUS 0x%x",
                written, identity, status, table_status)
    assert identity == msg.ID_VALUE and not status & msg.STATUS_INIT_DONE and table_status & 1, (
        f"during the sweep: ID 0x{identity:08x}, STATUS 0x{status:x}, TBL_STATUS 0x{table_status:x}")

    # Check that the command completes after the sweep and the sweep left its entry alone
    swept = await tb.wait_init()
    command = await tb.wait_idle()
    done = tb.cycle
    status, words = await tb.table_read(msg.TBL_SESSION, index, bank=0, words=1)
    tb.log.info("init done by cycle %d, command idle by %d with status %d, shadow entry %d reads %s",
                swept, done, command, index, [hex(w) for w in words])
    assert command == msg.STATUS_OK and words == [word], f"shadow entry {index} reads {words}, status {command}"


async def check_cleared(tb, label):
    """Read the state that reset must clear."""
    values = {
        "CONTROL": await tb.read(msg.REG_CONTROL),
        "SESSION_KILL": await tb.read(msg.REG_SESSION_KILL),
        "ACCOUNT_KILL": await tb.read(msg.REG_ACCOUNT_KILL),
        "MC_STATUS": await tb.read(msg.REG_MC_STATUS),
        "MC_SESSION_PENDING": await tb.read(msg.REG_MC_SESSION_PENDING),
        "REJECT_NEW": await tb.read(msg.REG_REJECT_NEW),
        "ERRLOG_STATUS": await tb.read(msg.REG_ERRLOG_STATUS),
        "IRQ_ENABLE": await tb.read(msg.REG_IRQ_ENABLE),
        "IRQ_STATUS fault, overflow, mass cancel": await tb.read(msg.REG_IRQ_STATUS) & 0xB,
        "STATUS reject-new, kill, mass cancel, log": await tb.read(msg.REG_STATUS) & 0x78,
    }
    tb.log.info("%s: %s", label, ", ".join(f"{name} 0x{value:x}" for name, value in values.items()))
    left = {name: value for name, value in values.items() if value}
    assert not left, f"{label}: not cleared by reset: {left}"


@cocotb.test()
async def reset_first_access(dut):
    config = standard_config(sessions=8, instruments=4)
    tb = await bring_up(dut, config, seed=207)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Reset a quiet gate
    await reset_with_first_access(tb, 9, 0x0100_0003)
    client.reset()
    await check_cleared(tb, "after a quiet reset")
    await tb.load_config(config)

    # Leave a kill, a pending mass cancel, a log entry and a busy swap, then reset under traffic
    faults = MalformedFeedback(tb, client, exchange)
    books = [ExchangeOrder(client.send(client.new(session, 1, msg.BUY, 100, 5))) for session in range(4)]
    await tb.drain()
    await tb.write(msg.REG_IRQ_ENABLE, 0x1F)
    await tb.write(msg.REG_SESSION_KILL, 1 << 6)
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | 7 << 16)
    await faults.send_at(even(tb.cycle + 10))
    await tb.cycles(60)
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    for _ in range(12):
        client.send(client.new(tb.rng.randrange(4), 1, msg.BUY, 100, 5))
    await tb.wait_first_beats(len(tb.epoch.orders) + 4)
    await apb_raw(tb, msg.REG_TBL_CMD, msg.table_command(msg.OP_SWAP, msg.TBL_SESSION))
    tb.log.info("reset asserted with %d of %d frames admitted and a swap busy in cycle %d",
                tb.first_beats, len(tb.epoch.orders) + 12, tb.cycle)
    await reset_with_first_access(tb, 11, 0x0100_0002)
    client.reset()
    exchange.seq = {}
    await check_cleared(tb, "after a reset under traffic")

    # Check that the sessions killed and cancelled before the reset trade again
    await tb.load_config(config)
    sent = [client.send(client.new(session, 1, msg.BUY, 100, 5)) for session in range(8)]
    await tb.drain()
    results = [outcome(tb, message) for message in sent]
    tb.log.info("orders of sessions 0 to 7 after the reset: %s", results)
    assert results == ["forward"] * 8, f"orders after the reset gave {results}"
    await tb.read_state(config)
    tb.finish()


async def read_log(tb):
    """Pop every error log entry and return (cause, account, global bit, time) for each."""
    entries = []
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    for _ in range(held):
        cause = await tb.read(msg.REG_ERRLOG_CAUSE)
        time = await tb.read(msg.REG_ERRLOG_TIME_LO)
        entries.append((cause & 0xFF, cause >> 16, cause >> 12 & 1, time))
        await tb.write(msg.REG_ERRLOG_POP, 0)
    return entries


async def recover_global(tb):
    await tb.write(msg.REG_RECOVER_CMD, msg.RECOVER_ARM | 1 << 2)
    await tb.write(msg.REG_RECOVER_CMD, msg.RECOVER_CLEAR | 1 << 2)
    refused = await tb.read(msg.REG_RECOVER_STATUS) & 1
    assert not refused, "global clear refused"


@cocotb.test()
async def two_faults_one_cycle(dut):
    config = standard_config(sessions=len(FAULT_OFFSETS) + 3, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=208)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    faults = MalformedFeedback(tb, client, exchange)
    await tb.drain()
    offset = await counter_offset(tb)

    # Find the log lag of a malformed frame and of an expired request
    start = even(tb.cycle + 20)
    await faults.send_at(start)
    await tb.cycles(60)
    malformed_lag = (await read_log(tb))[0][3] - offset - faults.last_beat(start)
    await recover_global(tb)
    await tb.write(msg.REG_AGE_TIMEOUT, EXPIRY_TIMEOUT)
    order = await client.send_at(client.new(2, 1, msg.BUY, 100, 5), even(tb.cycle + 20))
    await tb.cycles(EXPIRY_TIMEOUT + 200)
    c0 = next(f.first for f in tb.epoch.orders if msg.decode(f.data).session == 2)
    entries = await read_log(tb)
    assert [e[0] for e in entries] == [CAUSE_EXPIRED], f"log after an unanswered request: {entries}"
    expiry_lag = entries[0][3] - offset - c0
    tb.log.info("malformed feedback logged %d cycles after its last beat, expiry %d cycles after c0 with "
                "AGE_TIMEOUT %d", malformed_lag, expiry_lag, EXPIRY_TIMEOUT)

    # Log an expiry and a malformed frame at each distance, one account per trial
    results = []
    for trial, distance in enumerate(FAULT_OFFSETS):
        session = 3 + trial
        c0 = even(tb.cycle + 40)
        timeout = EXPIRY_TIMEOUT + ((expiry_lag + distance - malformed_lag - 7) & 1)
        await tb.write(msg.REG_AGE_TIMEOUT, timeout)
        expired = c0 + expiry_lag + timeout - EXPIRY_TIMEOUT
        sending = cocotb.start_soon(faults.send_at(expired + distance - malformed_lag - 7))
        order = await client.send_at(client.new(session, 1, msg.BUY, 100, 5), c0)
        await sending
        await tb.cycles(expired + 100 - tb.cycle)
        entries = await read_log(tb)
        results.append((session, outcome(tb, order), entries))
        await recover_global(tb)
    await tb.write(msg.REG_AGE_TIMEOUT, 0)

    # Both faults are logged, oldest first, and in one cycle the order table's comes first
    reached = []
    for session, result, entries in results:
        causes = sorted((e[0], e[1], e[2]) for e in entries)
        assert result == "forward", f"order of session {session} gave {result}"
        assert causes == [(CAUSE_EXPIRED, config.sessions[session].account, 0), (CAUSE_MALFORMED_FEEDBACK, 0, 1)], (
            f"session {session}: log holds {entries}")
        times = {e[0]: e[3] for e in entries}
        distance = times[CAUSE_MALFORMED_FEEDBACK] - times[CAUSE_EXPIRED]
        reached.append(distance)
        first = entries[0][0]
        if distance == 0:
            assert first == CAUSE_EXPIRED, f"faults of one cycle logged as {entries}"
        else:
            assert entries[0][3] < entries[1][3], f"log not oldest first: {entries}"
    tb.log.info("malformed minus expiry log time reached %s", reached)
    assert 0 in reached, "no trial logged the two faults in one cycle"
    check_monitor(tb)


@cocotb.test()
async def two_faults_one_frame(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=209)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    book = ExchangeOrder(client.send(client.new(2, 1, msg.BUY, 100, 5)))
    await tb.drain()

    # Send a fill that is both a sequence gap and names no order
    book.clord += 77
    exchange.send(exchange.feedback(msg.FILL, book, price=100, quantity=1, seq=5))
    await tb.drain()
    await tb.cycles(40)
    faults = await tb.read(msg.REG_COUNTERS + 4 * msg.COUNTER_NAMES.index("CNT_FAULTS"))
    entries = await read_log(tb)
    tb.log.info("CNT_FAULTS %d, log %s", faults, entries)
    causes = sorted(e[0] for e in entries)
    assert causes == [CAUSE_SEQUENCE_GAP, CAUSE_UNMATCHED] and faults == 2, (
        f"fill with a sequence gap and no order: CNT_FAULTS {faults}, log {entries}")
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def account_pair_spacing(dut):
    spacings = list(PAIR_SPACINGS)
    config = standard_config(sessions=2 * len(spacings), sessions_per_account=1, instruments=2)
    for session in range(len(spacings)):
        config.accounts[session] = Account(buy_limit=15_000, max_long=1_000)
        config.accounts[len(spacings) + session] = Account(buy_limit=1_000_000, max_long=150)
    tb = await bring_up(dut, config, seed=210)
    client = Client(tb, tb.rng)

    # Send two buys on one account and instrument at each spacing, on credit and on position limits
    pairs = []
    for limit, base, expected in (("credit", 0, msg.CREDIT), ("position", len(spacings), msg.POSITION)):
        for trial, spacing in enumerate(spacings):
            session = base + trial
            c0 = even(tb.cycle + 20)
            first = await client.send_at(client.new(session, 1, msg.BUY, 100, 100), c0)
            second = await client.send_at(client.new(session, 1, msg.BUY, 100, 60), c0 + spacing)
            pairs.append((limit, spacing, session, first, second, expected))
            await tb.cycles(40)
    await tb.drain()

    # Check that the later order always sees the earlier one's reservation
    results = []
    for limit, spacing, session, first, second, expected in pairs:
        frames = sorted(f.first for f in tb.epoch.orders if msg.decode(f.data).session == session)
        results.append((limit, frames[1] - frames[0], outcome(tb, first), outcome(tb, second)))
    tb.log.info("limit, c0 spacing and outcomes: %s", results)
    for (limit, spacing, _, _, _, expected), (_, reached, first, second) in zip(pairs, results):
        assert reached == spacing, f"{limit} pair sent {spacing} apart arrived {reached} apart"
        assert first == "forward" and second == expected, (
            f"{limit} pair {spacing} cycles apart gave {first} and {second}")
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def swap_busy_write(dut):
    config = standard_config(sessions=8, instruments=4)
    tb = await bring_up(dut, config, seed=211)
    swap = msg.table_command(msg.OP_SWAP, msg.TBL_SESSION)

    # Measure the busy cycles of a swap with its copy
    busy = {}
    for phase in (2, 3):
        for distance, state in (await busy_profile(tb, swap, phase)).items():
            if busy.setdefault(distance, state) != state:
                raise TestbenchError(f"swap busy {distance} cycles after the command differs between runs")
    last_busy = max(d for d, state in busy.items() if state)
    tb.log.info("swap busy through %d cycles after its TBL_CMD write", last_busy)

    # Write a shadow session entry at distances across the end of the copy
    results = []
    distances = sorted({2, last_busy // 2} | set(range(last_busy - 3, last_busy + 5)))
    for trial, distance in enumerate(distances):
        index = 16 + trial
        word = 2000 + trial
        await tb.set_window(index, 0)
        await tb.write(msg.REG_TBL_DATA, word)
        tb.tbl_data[0] = word
        written, _, _ = await apb_raw(tb, msg.REG_TBL_CMD, swap, cycle=tb.cycle + 4)
        done, _, refused = await apb_raw(tb, msg.REG_TBL_CMD, msg.table_command(msg.OP_WRITE, msg.TBL_SESSION),
                                         cycle=written + distance)
        await tb.wait_idle()
        status, words = await tb.table_read(msg.TBL_SESSION, index, bank=0, words=1)
        results.append((done - written, refused, words[0] == word))
    tb.log.info("shadow write distance from the swap, pslverr and kept: %s", results)
    for distance, refused, kept in results:
        expected = busy.get(distance, False)
        if distance == last_busy and not refused:
            tb.log.info("shadow write in the swap's last busy cycle accepted")
            expected = False
        assert refused == expected and kept != refused, (
            f"shadow write {distance} cycles after the swap: pslverr {refused}, kept {kept}, busy {expected}")
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def throttle_pair_spacing(dut):
    spacings = list(THROTTLE_SPACINGS)
    config = standard_config(sessions=2 * len(spacings), sessions_per_account=1, instruments=2)
    for trial in range(len(spacings)):
        config.sessions[trial] = Session(account=trial, burst=1, interval=THROTTLE_INTERVAL)
        config.sessions[len(spacings) + trial] = Session(account=len(spacings) + trial, burst=2,
                                                         interval=THROTTLE_INTERVAL)
    tb = await bring_up(dut, config, seed=212)
    client = Client(tb, tb.rng)

    # Send two orders at each spacing on a burst of 1, and three on a burst of 2 with the second 8 cycles in
    trials = []
    for burst, base in ((1, 0), (2, len(spacings))):
        for trial, spacing in enumerate(spacings):
            session = base + trial
            c0 = even(tb.cycle + 20)
            times = [0, 8, spacing] if burst == 2 else [0, spacing]
            sent = []
            for offset in times:
                sent.append(await client.send_at(client.new(session, 1, msg.BUY, 100, 1), c0 + offset))
            trials.append((burst, spacing, sent))
            await tb.cycles(THROTTLE_INTERVAL + 40)
    await tb.drain()

    # The last order passes only when the first order's TAT has come
    for burst, spacing, sent in trials:
        results = [outcome(tb, message) for message in sent]
        expected = ["forward"] * (len(sent) - 1) + ["forward" if spacing >= THROTTLE_INTERVAL else msg.THROTTLE]
        assert results == expected, f"burst {burst}, last order {spacing} cycles after the first: {results}"
    tb.log.info("throttle boundary at %d cycles held for bursts 1 and 2 over spacings %d to %d",
                THROTTLE_INTERVAL, spacings[0], spacings[-1])
    await tb.read_state(config)
    tb.finish()


async def snapshot_restore_trial(tb, account, cycles):
    """Snapshot an exposure entry and restore it as read, each command completing in its given cycle."""
    await tb.set_window(account, 0)
    snapshot, _, _ = await apb_raw(tb, msg.REG_TBL_CMD, msg.table_command(msg.OP_SNAPSHOT, msg.TBL_EXPOSURE),
                                   cycle=cycles["snapshot"])
    status = await tb.wait_idle()
    words = [await tb.read(msg.REG_TBL_DATA + 4 * word) for word in range(8)]
    for word, value in enumerate(words):
        await tb.write(msg.REG_TBL_DATA + 4 * word, value)
    tb.tbl_data = list(words)
    restore, _, _ = await apb_raw(tb, msg.REG_TBL_CMD, msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE),
                                  cycle=cycles["restore"])
    restored = await tb.wait_idle()
    return snapshot, restore, status, restored


@cocotb.test()
async def snapshot_fill_sweep(dut):
    offsets = list(SNAPSHOT_OFFSETS)
    config = standard_config(sessions=2 * len(offsets), sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=213)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Rest a buy of 1,000 at 100 on every account
    books = [ExchangeOrder(client.send(client.new(session, 1, msg.BUY, 100, 1000)))
             for session in range(2 * len(offsets))]
    await tb.drain()
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()

    # Fill 10 at 100 across the snapshot, then across the restore
    failures = []
    reached = {"snapshot": [], "restore": []}
    for trial, session in enumerate(range(2 * len(offsets))):
        command = "snapshot" if trial < len(offsets) else "restore"
        distance = offsets[trial % len(offsets)]
        account = config.sessions[session].account
        fill = exchange.feedback(msg.FILL, books[session], price=100, quantity=10)
        start = even(tb.cycle + 200)
        if command == "snapshot":
            cycles = {"snapshot": start + 7 + distance, "restore": start + 200}
        else:
            cycles = {"snapshot": start - 120, "restore": start + 7 + distance}
        sending = cocotb.start_soon(tb.send_feedback_at(fill.encode(), start))
        snapshot, restore, status, restored = await snapshot_restore_trial(tb, account, cycles)
        await sending
        await tb.drain()
        last_beat = next(f.last for f in tb.epoch.feedback if f.first == start)
        reached[command].append((snapshot if command == "snapshot" else restore) - last_beat)
        status_read, words = await tb.table_read(msg.TBL_EXPOSURE, account)
        open_buy = words[0] | words[1] << 32
        executed_buy = words[4] | words[5] << 32
        if (status, restored, open_buy, executed_buy) != (msg.STATUS_OK, msg.STATUS_OK, 99_000, 1_000):
            failures.append(f"{command} {reached[command][-1]} cycles after the fill's fL: status {status} and "
                            f"{restored}, open buy {open_buy}, executed buy {executed_buy}")
    tb.log.info("command minus fL reached: %s", reached)
    for command in reached:
        assert sorted(reached[command]) == offsets, f"{command} offsets reached {reached[command]}"
    check_monitor(tb)
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


@cocotb.test()
async def age_off_sweep(dut):
    config = standard_config(sessions=len(AGE_OFF_OFFSETS) + 2, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=214)
    client = Client(tb, tb.rng)
    offset = await counter_offset(tb)
    await tb.write(msg.REG_AGE_TIMEOUT, EXPIRY_TIMEOUT)

    # Write 0 to AGE_TIMEOUT at each distance from c16 plus the timeout, then time requests again
    results = []
    for trial, distance in enumerate(AGE_OFF_OFFSETS):
        session = 2 + trial
        c0 = even(tb.cycle + 40)
        await client.send_at(client.new(session, 1, msg.BUY, 100, 5), c0)
        expiry = c0 + 16 + EXPIRY_TIMEOUT
        written, _, _ = await apb_raw(tb, msg.REG_AGE_TIMEOUT, 0, cycle=expiry + distance)
        await tb.cycles(40)
        await tb.write(msg.REG_AGE_TIMEOUT, EXPIRY_TIMEOUT)
        await tb.cycles(EXPIRY_TIMEOUT + 200)
        entries = await read_log(tb)
        results.append((written - expiry, [(e[0], e[1]) for e in entries]))
        tb.log.info("write of 0 at c16 + %d %+d: log %s at %s cycles after c16", EXPIRY_TIMEOUT, written - expiry,
                    [(e[0], e[1]) for e in entries], [e[3] - offset - c0 - 16 for e in entries])
    await tb.write(msg.REG_AGE_TIMEOUT, 0)

    # A request dropped by the write never expires, and one that expired first is logged once
    for (distance, entries), session in zip(results, range(2, 2 + len(results))):
        account = config.sessions[session].account
        if distance <= -2:
            assert not entries, f"write of 0 {-distance} cycles before the expiry: log {entries}"
        elif distance >= 2:
            assert entries == [(CAUSE_EXPIRED, account)], f"write of 0 {distance} cycles after the expiry: {entries}"
    check_monitor(tb)


@cocotb.test()
async def recover_arm_sweep(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=215)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    faults = MalformedFeedback(tb, client, exchange)
    await tb.drain()
    offset = await counter_offset(tb)

    # Find the lag from a malformed frame's last beat to its log time
    start = even(tb.cycle + 20)
    await faults.send_at(start)
    await tb.cycles(60)
    lag = (await read_log(tb))[0][3] - offset - faults.last_beat(start)
    await recover_global(tb)

    # Arm the global recovery at each distance from a new global fault, then clear it
    results = []
    for distance in RECOVER_OFFSETS:
        start = even(tb.cycle + 40)
        logged = start + 7 + lag
        sending = cocotb.start_soon(faults.send_at(start))
        armed, _, _ = await apb_raw(tb, msg.REG_RECOVER_CMD, msg.RECOVER_ARM | 1 << 2, cycle=logged - distance)
        await sending
        await tb.cycles(60)
        await tb.write(msg.REG_RECOVER_CMD, msg.RECOVER_CLEAR | 1 << 2)
        refused = await tb.read(msg.REG_RECOVER_STATUS) & 1
        entries = await read_log(tb)
        results.append((entries[0][3] - offset - armed, refused))
        if refused:
            await recover_global(tb)
    tb.log.info("fault log time minus arm cycle, and the clear refused: %s", results)

    # Refuse the clear for a fault that arrives in the arm's cycle or later
    # A CYCLE_LO read returns the counter of the cycle before it completes, so
    # the log time converted with that offset names the cycle after the
    # fault's arrival, and a fault in the arm's cycle shows at distance 1.
    assert sorted(r[0] for r in results) == sorted(RECOVER_OFFSETS), f"offsets reached {results}"
    for distance, refused in results:
        if distance >= 1:
            assert refused, f"fault arriving {distance - 1} cycles after the arm did not refuse the clear"
        else:
            assert not refused, f"fault arriving {1 - distance} cycles before the arm refused the clear"
    check_monitor(tb)


COUNTER_PROFILE_SPAN = range(-6, 72)
COUNTER_ISOLATED_SPAN = range(-3, 3)
ECC_PROFILE_SPAN = range(2, 80)
RESET_TAIL = 16
RESET_INTERVAL = 200_000
RESET_TRAIN = 6
RESET_TRAIN_OFFSETS = (-44, -31, -24, -17, -10, -3, 4, 11)


def counter_reads(tb, address, since):
    """(completion cycle, value) of every read of one counter after a cycle."""
    return [(record.cycle, record.data) for record in tb.epoch.apb
            if not record.write and record.addr == address and record.cycle > since]


def check_step(label, rises):
    """Return the first offset whose read shows the count, after checking the reads form one step."""
    wrong = {offset: rise for offset, rise in rises.items() if rise not in (0, 1)}
    assert not wrong, f"{label}: reads rose by other than 0 or 1: {wrong}"
    shown = [offset for offset, rise in sorted(rises.items()) if rise]
    assert shown, f"{label}: no read showed the count within offsets {min(rises)} to {max(rises)}"
    step = shown[0]
    late = [offset for offset, rise in rises.items() if offset >= step and not rise]
    assert not late, f"{label}: reads at offsets {late} lost the count first shown at offset {step}"
    return step


class OrderCount:
    """A price-collar reject on session 1, counted in CNT_ORD_RX and CNT_REJECTED."""

    def __init__(self, tb, client):
        self.tb = tb
        self.client = client

    async def start(self):
        c0 = even(self.tb.cycle + 24)
        order = self.client.new(1, 1, msg.BUY, 5_000, 10)
        return c0, cocotb.start_soon(self.client.send_at(order, c0))

    async def finish(self, c0, task):
        order = await task
        await self.tb.drain()
        frame = next(f for f in reversed(self.tb.epoch.orders) if msg.decode(f.data).clord == order.clord)
        if frame.first != c0:
            raise TestbenchError(f"order planned for c0 {c0} was accepted in cycle {frame.first}")
        result = outcome(self.tb, order)
        if result != msg.PRICE_COLLAR:
            raise TestbenchError(f"order in c0 {c0} gave {result}, not a price-collar reject")


class HostReadCount:
    """A host read of an inbound sequence entry with a planted single-bit error."""

    def __init__(self, tb, backdoor, session):
        self.tb = tb
        self.backdoor = backdoor
        self.session = session

    async def start(self):
        tb = self.tb
        await tb.set_window(self.session, 0)
        # Hold the write to one phase of the 8-cycle slot, because the table read waits for its window
        written = (tb.cycle + 13) & ~7
        await tb.wait_cycle(written - 4)
        self.planted = await plant(tb, self.backdoor, "inbound sequence", INBOUND_SEQ_RAM, self.session, 0,
                                   [tb.rng.randrange(CODE_BITS)])
        command = msg.table_command(msg.OP_READ, msg.TBL_INBOUND_SEQ, 0)
        done, _, error = await apb_raw(tb, msg.REG_TBL_CMD, command, cycle=written)
        assert not error, "host read of the inbound sequence entry got pslverr"
        return done, None

    async def finish(self, written, task):
        tb = self.tb
        status = await tb.wait_idle()
        if status != msg.STATUS_OK:
            raise TestbenchError(f"host read written in cycle {written} ended with status {status}")
        tb.tbl_data = [None] * 8
        if self.backdoor.peek(self.planted.path, self.planted.address, self.planted.column) != self.planted.original:
            raise TestbenchError(f"planted word not rewritten after the host read written in cycle {written}")


async def host_read_idle(tb, host_read, phase):
    """Poll TBL_STATUS back to back after a host read; return its last busy and first idle setup offsets."""
    written, task = await host_read.start()
    cycle = written + 2 + phase
    last_busy = None
    while True:
        done, value, _ = await apb_raw(tb, msg.REG_TBL_STATUS, cycle=cycle)
        if not value & 1:
            break
        last_busy = done - 1 - written
        if done - written > 2000:
            raise TestbenchError("host read still busy after 2000 cycles")
        cycle = done + 2
    await host_read.finish(written, task)
    return last_busy, done - 1 - written


async def counter_profile(tb, event, address, span, phase):
    """Read a counter back to back around one event; return the rise at each completion offset."""
    base = await tb.read(address)
    anchor, task = await event.start()
    first = anchor + span.start + phase
    if first < tb.cycle + 2:
        first += 2
    cycle = first
    while cycle - anchor < span.stop:
        cycle, _, _ = await apb_raw(tb, address, cycle=cycle)
        cycle += 2
    await event.finish(anchor, task)
    after = await tb.read(address)
    assert (after - base) & msg.MASK32 == 1, f"counter 0x{address:03x} rose by {after - base} for one event"
    rises = {done - anchor: (value - base) & msg.MASK32 for done, value in counter_reads(tb, address, first - 1)
             if done - anchor in span}
    return rises


async def counter_isolated(tb, event, address, offset):
    """Read a counter once, completing at an offset from one event; return the rise."""
    base = await tb.read(address)
    anchor, task = await event.start()
    done, value, _ = await apb_raw(tb, address, cycle=anchor + offset)
    await event.finish(anchor, task)
    return (value - base) & msg.MASK32


async def counter_sweep(tb, label, event, address, span):
    """Find the first read that shows one count, back to back and alone, and return its offset."""
    rises = {}
    for phase in (0, 1):
        profile = await counter_profile(tb, event, address, span, phase)
        rises.update(profile)
    step = check_step(label, rises)
    tb.log.info("%s: back-to-back reads first show the count %+d cycles from the event", label, step)

    # Repeat single reads around the step to show that reading never moves it
    alone = {}
    for offset in COUNTER_ISOLATED_SPAN:
        if step + offset in span:
            alone[step + offset] = await counter_isolated(tb, event, address, step + offset)
    mismatch = {offset: (rise, rises[offset]) for offset, rise in alone.items() if rise != rises[offset]}
    assert not mismatch, f"{label}: single reads (alone, back to back) differ: {mismatch}"
    tb.log.info("%s: single reads at offsets %s rose by %s", label, sorted(alone), [alone[k] for k in sorted(alone)])
    return step


@cocotb.test()
async def counter_read_sweep(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2,
                             instrument=lambda: Instrument(low=50, high=500))
    tb = await bring_up(dut, config, seed=217)
    client = Client(tb, tb.rng)
    backdoor = Backdoor(dut)
    orders = OrderCount(tb, client)

    # Sweep reads of the order counters across a reject
    for name in ("CNT_ORD_RX", "CNT_REJECTED"):
        step = await counter_sweep(tb, name, orders, counter_address(name), COUNTER_PROFILE_SPAN)
        # The first beat is taken at the end of c0, so a read set up in c0 must not see it
        assert step >= 2, f"{name}: a read completing {step} cycles after c0 already shows the order"

    # Sweep reads of CNT_ECC_SINGLE across the host read that corrects a word
    host_read = HostReadCount(tb, backdoor, 2)
    address = counter_address("CNT_ECC_SINGLE")
    step = await counter_sweep(tb, "CNT_ECC_SINGLE", host_read, address, ECC_PROFILE_SPAN)
    assert step >= 3, f"CNT_ECC_SINGLE: a read completing {step} cycles after TBL_CMD already shows the count"

    # Check the count against the busy clear of the host read that found it
    busy = [await host_read_idle(tb, host_read, phase) for phase in (0, 1)]
    idle = min(first_idle for _, first_idle in busy)
    last_busy = max(last for last, _ in busy if last is not None)
    assert last_busy < idle, f"host read busy profile not one step: {busy}"
    tb.log.info("host read busy through setup offset %+d, idle from %+d; count first shown at completion %+d",
                last_busy, idle, step)
    # Busy clears in the first cycle that reads idle, so a read set up in the next cycle must show the count
    assert step - 1 <= idle + 1, f"CNT_ECC_SINGLE first shown by a read set up {step - 1} cycles after TBL_CMD, " \
                                 f"but busy cleared {idle} cycles after it"
    check_monitor(tb)
    tb.watchdog_task.cancel()


def session_outputs(tb, session, stream):
    """(stamped number, frame) of every outcome of a session on one stream, in leaving order."""
    frames = []
    for frame in tb.epoch.outputs[stream]:
        sent = msg.decode(frame.data)
        if sent.session == session and not frame.generated:
            frames.append((sent.seq, frame))
    return frames


def check_one_outcome(tb, session, messages, label, since):
    """Check that each message has exactly one outcome after a cycle and that each stream keeps arrival order."""
    results = []
    for message in messages:
        forwarded = [f for f in tb.epoch.outputs["m_exch"] if not f.generated and f.first > since
                     and (msg.decode(f.data).session, msg.decode(f.data).clord) == (session, message.clord)]
        rejected = [f for f in tb.epoch.outputs["m_client"] if f.data[2] == msg.REJECT and f.first > since
                    and msg.decode(f.data).session == session and msg.field_u32(f.data, 24) == message.seq]
        assert len(forwarded) + len(rejected) == 1, \
            f"{label}: order seq {message.seq} left {len(forwarded)} times on m_exch and {len(rejected)} on m_client"
        results.append(("forward", forwarded[0]) if forwarded else (rejected[0].data[21], rejected[0]))
    for stream in ("m_exch", "m_client"):
        positions = [frame.position for _, frame in results if frame.stream == stream]
        assert positions == sorted(positions), f"{label}: {stream} outcomes left out of arrival order"
    return [result for result, _ in results]


async def session_busy(tb, written):
    """Poll TBL_STATUS back to back after a SESSION_RESET; return the first setup cycle that reads idle."""
    cycle = written + 2
    while True:
        done, value, _ = await apb_raw(tb, msg.REG_TBL_STATUS, cycle=cycle)
        if not value & 1:
            return done - 1
        if done - written > 2000:
            raise TestbenchError("session reset still busy after 2000 cycles")
        cycle = done + 2


async def used_session(tb, client, exchange, session):
    """Move all five session entries away from their reset values."""
    first = client.send(client.new(session, 1, msg.BUY, 100, 10))
    client.send(client.new(session, 1, msg.BUY, 5_000, 10))
    await tb.drain()
    assert outcome(tb, first) == "forward", f"session {session}: first order not forwarded"
    exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(first), kind=msg.KIND_NEW))
    await tb.drain()
    return first


@cocotb.test()
async def session_reset_spacing(dut):
    config = standard_config(sessions=63, sessions_per_account=1, instruments=2,
                             instrument=lambda: Instrument(low=50, high=500))
    for session in config.sessions.values():
        session.burst = 1
        session.interval = RESET_INTERVAL
    tb = await bring_up(dut, config, seed=218)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    faults_address = counter_address("CNT_FAULTS")

    # Measure the busy time of a session reset on a quiet gate
    written, _, _ = await apb_raw(tb, msg.REG_SESSION_RESET, 63, cycle=tb.cycle + 4)
    length = await session_busy(tb, written) - written
    tb.log.info("session reset reads idle from %d cycles after its write", length)
    spacings = range(0, length + 1 + RESET_TAIL)
    if len(spacings) > 62:
        raise TestbenchError(f"{len(spacings)} spacings need more sessions than the build has")

    # Reset a used session and send its next orders at each spacing from the write
    results = []
    for session, spacing in enumerate(spacings, start=1):
        await used_session(tb, client, exchange, session)
        faults = await tb.read(faults_address)
        written = even(tb.cycle + 12) + (spacing & 1)
        c0 = written + spacing
        client.seq[session] = 1
        probe = client.new(session, 1, msg.BUY, 100, 10)
        follower = client.new(session, 1, msg.BUY, 100, 10)
        sending = cocotb.start_soon(client.send_at(probe, c0))
        await apb_raw(tb, msg.REG_SESSION_RESET, session, cycle=written)
        idle = await session_busy(tb, written)
        await sending
        client.send(follower)
        await tb.drain()
        probe_frame = next(f for f in tb.epoch.orders if msg.decode(f.data).session == session
                           and msg.decode(f.data).clord == probe.clord)
        if probe_frame.first != c0:
            raise TestbenchError(f"session {session}: probe planned for cycle {c0} accepted in {probe_frame.first}")
        outcomes = check_one_outcome(tb, session, [probe, follower], f"spacing {spacing}", written)
        after = c0 > idle
        exch = [number for number, frame in session_outputs(tb, session, "m_exch") if frame.first > c0]
        client_numbers = [number for number, frame in session_outputs(tb, session, "m_client") if frame.first > c0]
        results.append((spacing, c0 - idle, outcomes, exch, client_numbers))
        tb.log.info("spacing %2d, c0 minus first idle cycle %+d: outcomes %s, m_exch %s, m_client %s",
                    spacing, c0 - idle, outcomes, exch, client_numbers)
        if not after:
            continue

        # Check the probe and its follower against all five entries reset
        assert outcomes == ["forward", msg.THROTTLE], \
            f"spacing {spacing}: probe and follower gave {outcomes}, expected forward and throttle reject"
        assert exch == [1] and client_numbers == [1], \
            f"spacing {spacing}: stamped m_exch {exch} and m_client {client_numbers}, expected 1 and 1"
        exchange.seq[session] = 1
        exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(probe), kind=msg.KIND_NEW))
        await tb.drain()
        raised = await tb.read(faults_address) - faults
        assert raised == 0, f"spacing {spacing}: feedback number 1 after the reset raised {raised} faults"

    checked = [r for r in results if r[1] > 0]
    tb.log.info("%d spacings, %d checked against full reset", len(results), len(checked))
    assert len(checked) >= RESET_TAIL, f"only {len(checked)} spacings came after the busy clear"
    check_monitor(tb)
    tb.watchdog_task.cancel()


@cocotb.test()
async def session_reset_in_flight(dut):
    config = standard_config(sessions=len(RESET_TRAIN_OFFSETS) + 1, sessions_per_account=1, instruments=2,
                             instrument=lambda: Instrument(low=50, high=500))
    tb = await bring_up(dut, config, seed=219)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Send a train of orders across each session reset, every other one out of the collar
    for session, offset in enumerate(RESET_TRAIN_OFFSETS, start=1):
        await used_session(tb, client, exchange, session)
        start = len(tb.epoch.outputs["m_exch"]), len(tb.epoch.outputs["m_client"])
        written = tb.cycle + 60
        c0 = even(written + offset)
        train = []
        for index in range(RESET_TRAIN):
            price = 100 if index % 2 == 0 else 5_000
            train.append(client.new(session, 1, msg.BUY, price, 10))
            client.stamp(train[-1])
        sending = []
        for index, order in enumerate(train):
            sending.append(cocotb.start_soon(tb.send_order_at(order.encode(), c0 + 8 * index)))
        await apb_raw(tb, msg.REG_SESSION_RESET, session, cycle=written)
        idle = await session_busy(tb, written)
        for task in sending:
            await task
        await tb.drain()

        # Check one outcome each, arrival order, and at most one restart of each stamped number
        outcomes = check_one_outcome(tb, session, train, f"offset {offset}", c0)
        stamps = {}
        for stream, begin in zip(("m_exch", "m_client"), start):
            earlier = [msg.decode(f.data).seq for f in tb.epoch.outputs[stream][:begin]
                       if msg.decode(f.data).session == session and not f.generated]
            numbers = [msg.decode(f.data).seq for f in tb.epoch.outputs[stream][begin:]
                       if msg.decode(f.data).session == session and not f.generated]
            previous = [earlier[-1] if earlier else 0] + numbers[:-1]
            restarts = [i for i, number in enumerate(numbers) if number != previous[i] + 1]
            stamps[stream] = numbers
            assert len(restarts) <= 1 and all(numbers[i] == 1 for i in restarts), \
                f"offset {offset}: {stream} numbers {numbers} after {previous[0]} are not one run, " \
                f"or an old run and then one from 1"

            # Check the entry left after the reset against the numbers that met it
            table = msg.TBL_EXCHANGE_SEQ if stream == "m_exch" else msg.TBL_CLIENT_SEQ
            status, words = await tb.table_read(table, session, words=1)
            expected = numbers[-1] + 1 if restarts else 1
            assert status == msg.STATUS_OK and words[0] == expected, \
                f"offset {offset}: {stream} entry reads {words} (status {status}) after stamps {numbers}, " \
                f"expected {expected}"

        # Check that no order in flight wrote its inbound number back over the reset
        # Every order carries an old number, so one that met the reset entry was rejected and left it at 1.
        for table in (msg.TBL_INBOUND_SEQ, msg.TBL_FEEDBACK_SEQ):
            status, words = await tb.table_read(table, session, words=1)
            assert status == msg.STATUS_OK and words[0] == 1, \
                f"offset {offset}: table {table} entry reads {words} (status {status}) after the reset, expected 1"
        tb.log.info("write minus first c0 %+d, idle at c0 %+d: outcomes %s, stamped %s",
                    -offset, idle - c0, outcomes, stamps)
    check_monitor(tb)
    tb.watchdog_task.cancel()
