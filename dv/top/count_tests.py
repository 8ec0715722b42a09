"""Corrected words counted once until rewritten."""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from fault_tests import (
    CODE_BITS,
    DATA_MASK,
    EXPOSURE_RAM,
    FEEDBACK_SEQ_RAM,
    INBOUND_SEQ_RAM,
    ORDER_CLORD_WORD,
    ORDER_DATA_RAM,
    ORDER_SESSION_WORD,
    THROTTLE_RAM,
    Backdoor,
    FaultPlan,
    active_bank,
    counter_address,
    egress_seq_ram,
    even,
    plant,
    reference_ram,
)
from harness import Instrument, TestbenchError, bring_up, standard_config
from meeting_tests import apb_raw
from mixed_tests import StressScoreboard
from model import messages as msg
from model.scoreboard import Scoreboard
from traffic import Client, Exchange, ExchangeOrder

COUNT_ADDRESS = counter_address("CNT_ECC_SINGLE")

# Roles: two sessions on account 0, orders on instrument 1
SESSION = 0
PARTNER = 1
ACCOUNT = 0
INSTRUMENT = 1
PRICE = 100
COLLAR_PRICE = 5000
BIG_QUANTITY = 100_000

# Cycles between a trial's last stimulus and its count read, well past the 32-cycle bound
SETTLE = 120
# Cycles from the plant to the first read it must reach
PLANT_LEAD = 2
# Cycles ahead of a scrub write-back at which its read has surely not started
SCRUB_READ_MARGIN = 16
SCRUB_LIMIT = 20_000

PAIR_OFFSETS = range(-12, 14, 2)
PAIR_GAPS = (8, 10, 12)
SCRUB_OFFSETS = range(-14, 4, 2)
HOST_SPAN = range(-10, 13)

# First-beat offsets of the reads of each message kind, per table
ORDER_READ = {
    "session": 1,
    "inbound sequence": 2,
    "instrument": 3,
    "account": 4,
    "throttle": 4,
    "exposure": 12,
    "order data": 12,
    "exchange sequence": 17,
    "client sequence": 17,
}
FEEDBACK_READ = {
    "session": 2,
    "feedback sequence": 8,
    "exposure": 8,
    "order data": 10,
}
MESSAGE_NAMES = {"order": "request", "feedback": "frame"}
TABLE_CODES = {
    "session": msg.TBL_SESSION,
    "instrument": msg.TBL_INSTRUMENT,
    "account": msg.TBL_ACCOUNT,
    "inbound sequence": msg.TBL_INBOUND_SEQ,
    "feedback sequence": msg.TBL_FEEDBACK_SEQ,
    "exchange sequence": msg.TBL_EXCHANGE_SEQ,
    "client sequence": msg.TBL_CLIENT_SEQ,
    "throttle": msg.TBL_THROTTLE,
    "exposure": msg.TBL_EXPOSURE,
    "order data": msg.TBL_ORDER,
}


class Stimulus:
    """One message or host read of a trial, placed at the cycle its first beat or TBL_CMD write aims at."""

    def __init__(self, name, kind, cycle, build=None, read=0):
        self.name = name
        self.kind = kind
        self.cycle = cycle
        self.build = build
        self.read = read
        self.reached = None


class Trial:
    def __init__(self, case, label):
        self.case = case
        self.label = label
        self.stimuli = []
        self.plant_cycle = None
        # (cycle, code word) of a second flip in the same entry, between two reads
        self.second = None
        self.second_planted = None
        self.scrub_write = None
        self.expected = 1
        self.added = None
        self.rewritten = None
        self.planted = None

    def reads(self):
        reads = [(item.name, item.reached + item.read) for item in self.stimuli if item.reached is not None]
        if self.scrub_write is not None:
            reads.append(("scrub write-back", self.scrub_write))
        return sorted(reads, key=lambda read: read[1])

    def failed(self):
        return self.added != self.expected or not self.rewritten

    def summary(self):
        reads = ", ".join(f"{name} {cycle}" for name, cycle in self.reads())
        # The monitor numbers a cycle at the edge that ends it, so a flip between edges is in the next cycle
        plants = [f"{planted.cycle + 1}" for planted in (self.planted, self.second_planted) if planted]
        note = "" if self.rewritten else ", word not rewritten"
        return (f"{self.case}: {self.label}; plant {' and '.join(plants)}; reads {reads}; "
                f"CNT_ECC_SINGLE up by {self.added}, "
                f"expected {self.expected}{note}")


class CountScoreboard(StressScoreboard):
    """Takes the host reads that meet a message, whose data the tests never read back."""

    def table_command(self, value, cycle):
        if value & 0xF != msg.OP_READ or Scoreboard.quiet(self, cycle):
            super().table_command(value, cycle)
            return
        self.forced_quiet = True
        try:
            super().table_command(value, cycle)
        finally:
            self.forced_quiet = False
        self.tbl_known = [False] * 8


def replay(tb, plan):
    errors = list(tb.errors)
    for epoch in tb.epochs:
        board = CountScoreboard(epoch, tb.num_sessions, tb.num_instruments, tb.num_orders, tb.log, plan)
        errors += board.run()
        tb.log.info("epoch %d: %s", epoch.number, board.summary())
    tb.watchdog_task.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")


class CountBench:
    """Plants single-bit errors and meets reads of the planted entry, one trial at a time."""

    def __init__(self, tb, config):
        self.tb = tb
        self.config = config
        self.plan = FaultPlan()
        self.backdoor = Backdoor(tb.dut)
        self.client = Client(tb, tb.rng)
        self.exchange = Exchange(tb, tb.rng, auto=False)
        self.bank = None
        self.trials = []
        self.big = None
        self.order_slots = {}

    async def start(self):
        self.bank = await active_bank(self.tb)

    # Entries under test

    def place(self, table, slot=None):
        """RAM path, word address and code word of the entry a table's trials corrupt."""
        if table in ("session", "instrument", "account"):
            index = {"session": SESSION, "instrument": INSTRUMENT, "account": ACCOUNT}[table]
            column = {"session": 0, "instrument": 1, "account": 6}[table]
            return (*reference_ram(table, self.bank, index), column)
        return {
            "inbound sequence": (INBOUND_SEQ_RAM, SESSION, 0),
            "feedback sequence": (FEEDBACK_SEQ_RAM, SESSION, 0),
            "exchange sequence": (egress_seq_ram(0), SESSION, 0),
            "client sequence": (egress_seq_ram(1), SESSION, 0),
            "throttle": (THROTTLE_RAM, SESSION, 0),
            "exposure": (EXPOSURE_RAM, ACCOUNT, 2),
            "order data": (ORDER_DATA_RAM, slot, 3),
        }[table]

    def host_index(self, table, slot=None):
        if table == "order data":
            return slot
        return {"instrument": INSTRUMENT, "account": ACCOUNT, "exposure": ACCOUNT}.get(table, SESSION)

    # Messages

    def new(self, session=SESSION, price=PRICE, quantity=5):
        return self.client.new(session, INSTRUMENT, msg.BUY, price, quantity)

    def feedback(self, type_, order, **fields):
        return self.exchange.feedback(type_, order, **fields)

    async def open_orders(self, count, session=SESSION, ack=True):
        """Send new orders and acknowledge them, so that each is open for a cancel or a fill."""
        orders = [ExchangeOrder(self.client.send(self.new(session))) for _ in range(count)]
        await self.tb.drain()
        if ack:
            for order in orders:
                self.exchange.send(self.feedback(msg.ACK, order, kind=msg.KIND_NEW))
                order.acked = True
            await self.tb.drain()
        return orders

    async def big_order(self):
        """Open a large order of the session, to be filled one lot at a time."""
        if self.big is None:
            message = self.client.send(self.new(quantity=BIG_QUANTITY))
            await self.tb.drain()
            self.big = ExchangeOrder(message)
            self.exchange.send(self.feedback(msg.ACK, self.big, kind=msg.KIND_NEW))
            await self.tb.drain()
        return self.big

    def fill(self, order):
        order.executed += 1
        return self.feedback(msg.FILL, order, price=order.price, quantity=1)

    def slots(self, session):
        """Data slot of every valid order of a session, by client order ID, read through the backdoor."""
        found = {}
        for slot in range(self.backdoor.depth(ORDER_DATA_RAM)):
            head = self.backdoor.peek(ORDER_DATA_RAM, slot, ORDER_SESSION_WORD) & DATA_MASK
            if head & 0x1FFFF == 1 << 16 | session:
                found[self.backdoor.peek(ORDER_DATA_RAM, slot, ORDER_CLORD_WORD) & DATA_MASK] = slot
        return found

    # Trials

    async def count(self):
        return await self.tb.read(COUNT_ADDRESS)

    async def host_read(self, item, table):
        written, _, refused = await apb_raw(self.tb, msg.REG_TBL_CMD,
                                            msg.table_command(msg.OP_READ, TABLE_CODES[table], 1),
                                            cycle=item.cycle)
        if refused:
            raise TestbenchError(f"host read of the {table} table written in cycle {written} got pslverr")
        item.reached = written

    async def run(self, trial, table, slot=None, host_index=None):
        """Plant the error, place every stimulus, then read the count once the entry is rewritten."""
        tb = self.tb
        path, address, column = self.place(table, slot)
        if host_index is not None:
            await tb.set_window(host_index, 0)
        before = await self.count()
        orders_before = len(tb.epoch.orders)
        feedback_before = len(tb.epoch.feedback)

        # Start the stimuli in cycle order, so that sequence numbers follow the first beats
        stimuli = sorted(trial.stimuli, key=lambda item: item.cycle)
        if min(item.cycle for item in stimuli) < tb.cycle + 8:
            raise TestbenchError(f"{trial.case}: stimulus at cycle {stimuli[0].cycle} asked for in cycle {tb.cycle}")
        tasks = []
        for item in stimuli:
            if item.kind == "order":
                tasks.append(cocotb.start_soon(self.client.send_at(item.build(), item.cycle)))
            elif item.kind == "feedback":
                message = item.build()
                tasks.append(cocotb.start_soon(tb.send_feedback_at(message.encode(), item.cycle)))
            else:
                tasks.append(cocotb.start_soon(self.host_read(item, table)))

        # Flip one bit just ahead of the first read
        await tb.wait_cycle(trial.plant_cycle - 1)
        trial.planted = await plant(tb, self.backdoor, f"{table} entry", path, address, column,
                                    [tb.rng.randrange(CODE_BITS)])
        corrupted = {column: self.backdoor.peek(path, address, column)}
        self.plan.count(trial.planted.cycle + 1, "CNT_ECC_SINGLE")

        # Flip a second word of the entry after the first read
        if trial.second is not None:
            cycle, second = trial.second
            await tb.wait_cycle(cycle - 1)
            trial.second_planted = await plant(tb, self.backdoor, f"{table} entry", path, address, second,
                                               [tb.rng.randrange(CODE_BITS)])
            corrupted[second] = self.backdoor.peek(path, address, second)
            self.plan.count(trial.second_planted.cycle + 1, "CNT_ECC_SINGLE")
        for task in tasks:
            await task
        if any(item.kind == "host" for item in stimuli):
            status = await tb.wait_idle()
            tb.tbl_data = [None] * 8
            if status != msg.STATUS_OK:
                raise TestbenchError(f"{trial.case}: host read ended with status {status}")
        await tb.drain(settle=SETTLE)

        # Take the first beats the monitor saw
        orders = iter(tb.epoch.orders[orders_before:])
        feedback = iter(tb.epoch.feedback[feedback_before:])
        for item in stimuli:
            if item.kind == "order":
                item.reached = next(orders).first
            elif item.kind == "feedback":
                item.reached = next(feedback).first
        trial.rewritten = all(self.backdoor.peek(path, address, word) != value for word, value in corrupted.items())
        trial.added = (await self.count() - before) & msg.MASK32
        self.trials.append(trial)
        tb.log.info("%s %s", "MISMATCH" if trial.failed() else "ok", trial.summary())
        return trial

    def plant_before(self, trial, *cycles):
        trial.plant_cycle = min(cycles) - PLANT_LEAD

    # Scrub visits

    async def scrub_visit(self, table, slot=None):
        """Plant an error with no other reader and return the cycle in which the scrubber rewrites it."""
        tb = self.tb
        path, address, column = self.place(table, slot)
        before = await self.count()
        trial = Trial(f"{table} scrub alone", "no message")
        trial.planted = await plant(tb, self.backdoor, f"{table} entry", path, address, column,
                                    [tb.rng.randrange(CODE_BITS)])
        corrupted = self.backdoor.peek(path, address, column)
        self.plan.count(trial.planted.cycle + 1, "CNT_ECC_SINGLE")
        start = tb.cycle
        while self.backdoor.peek(path, address, column) == corrupted:
            if tb.cycle - start > SCRUB_LIMIT:
                raise TestbenchError(f"{table} entry not scrubbed within {SCRUB_LIMIT} cycles")
            await FallingEdge(tb.dut.clk)
        trial.scrub_write = tb.cycle
        trial.rewritten = True
        await tb.cycles(SETTLE)
        trial.added = (await self.count() - before) & msg.MASK32
        self.trials.append(trial)
        tb.log.info("%s %s", "MISMATCH" if trial.failed() else "ok", trial.summary())
        return trial.scrub_write

    async def scrub_period(self, table, slot=None):
        first = await self.scrub_visit(table, slot)
        second = await self.scrub_visit(table, slot)
        period = second - first
        self.tb.log.info("%s scrubber visits the entry every %d cycles", table, period)
        return period

    # Checks

    async def finish(self):
        tb = self.tb
        await tb.drain()
        await tb.read_state(self.config)
        failed = [trial for trial in self.trials if trial.failed()]
        tb.log.info("%d trials, %d with a wrong count or a word left corrupted", len(self.trials), len(failed))
        for trial in failed:
            tb.log.info("short case: %s", trial.summary())
        try:
            replay(tb, self.plan)
        finally:
            assert not failed, f"{len(failed)} of {len(self.trials)} trials wrong, first: {failed[0].summary()}"


async def bench_up(dut, seed):
    config = standard_config(sessions=8, sessions_per_account=2, instruments=4,
                             instrument=lambda: Instrument(low=10, high=1000))
    tb = await bring_up(dut, config, seed=seed, watchdog_cycles=600_000)
    bench = CountBench(tb, config)
    await bench.start()
    return bench


# Message pairs


async def order_pairs(bench, table, second_session=SESSION, gaps=PAIR_GAPS, price=PRICE, cancel=False):
    """Two requests read the entry, the second a gap after the first."""
    read = ORDER_READ[table]
    for gap in gaps:
        start = even(bench.tb.cycle + 60)
        trial = Trial(f"{table} order pair", f"second request {gap} cycles after the first")
        first = Stimulus("first request", "order", start, lambda: bench.new(price=price), read)
        if cancel:
            build = lambda: bench.client.cancel(second_session, bench.client.clord[SESSION] - 1)
        else:
            build = lambda: bench.new(second_session, price=price)
        second = Stimulus("second request", "order", start + gap, build, read)
        trial.stimuli = [first, second]
        bench.plant_before(trial, start + read)
        await bench.run(trial, table)


async def feedback_pairs(bench, table, orders, gaps=(8, 10)):
    """Two feedback frames of the session read the entry."""
    read = FEEDBACK_READ[table]
    for gap in gaps:
        start = even(bench.tb.cycle + 60)
        first_order, second_order = orders()
        trial = Trial(f"{table} feedback pair", f"second frame {gap} cycles after the first")
        trial.stimuli = [Stimulus("first frame", "feedback", start, first_order, read),
                         Stimulus("second frame", "feedback", start + gap, second_order, read)]
        bench.plant_before(trial, start + read)
        await bench.run(trial, table)


async def order_feedback_sweep(bench, table, request, frame):
    """A request and a feedback frame that both read the entry, first beats swept past each other."""
    order_read = ORDER_READ[table]
    feedback_read = FEEDBACK_READ[table]
    for offset in PAIR_OFFSETS:
        start = even(bench.tb.cycle + 60)
        build_request, build_frame = request(), frame()
        trial = Trial(f"{table} order and feedback", f"request c0 minus frame f0 {offset}")
        trial.stimuli = [Stimulus("feedback", "feedback", start, build_frame, feedback_read),
                         Stimulus("request", "order", start + offset, build_request, order_read)]
        bench.plant_before(trial, start + feedback_read, start + offset + order_read)
        await bench.run(trial, table)


async def two_word_sweep(bench, table, acks):
    """An order and an ack that read a session entry, each finding a word flipped that the other did not count."""
    for offset in (-4, -2, 2, 4):
        start = even(bench.tb.cycle + 60)
        trial = Trial(f"{table} two words",
                      f"request c0 minus frame f0 {offset}, word 1 flipped after the first read")
        order_read = start + offset + ORDER_READ[table]
        frame_read = start + FEEDBACK_READ[table]
        trial.stimuli = [Stimulus("frame", "feedback", start, acks(), FEEDBACK_READ[table]),
                         Stimulus("request", "order", start + offset, bench.new, ORDER_READ[table])]
        bench.plant_before(trial, order_read, frame_read)
        trial.second = (min(order_read, frame_read) + 1, 1)
        trial.expected = 2
        await bench.run(trial, table)


async def pair_test(dut, table, seed):
    bench = await bench_up(dut, seed)
    if table == "session":
        waiting = deque(await bench.open_orders(len(PAIR_OFFSETS) + 8, ack=False))
        acks = lambda: lambda: bench.feedback(msg.ACK, waiting.popleft(), kind=msg.KIND_NEW)
        await order_feedback_sweep(bench, table, lambda: bench.new, acks)
        await two_word_sweep(bench, table, acks)
        await feedback_pairs(bench, table, lambda: (acks(), acks()))
        await order_pairs(bench, table, gaps=(8, 10))
    elif table in ("instrument", "account"):
        await order_pairs(bench, table, PARTNER)
        await order_pairs(bench, table, SESSION)
    elif table == "throttle":
        await order_pairs(bench, table, gaps=(8, 10, 12, 14, 16))
        await order_pairs(bench, table, gaps=(8, 10, 12), cancel=True)
    elif table == "inbound sequence" or table == "exchange sequence":
        await order_pairs(bench, table, gaps=(8, 10))
    elif table == "client sequence":
        await order_pairs(bench, table, gaps=(8, 10), price=COLLAR_PRICE)
    elif table == "feedback sequence":
        orders = await bench.open_orders(1)
        fills = lambda: lambda: bench.fill(orders[0])
        await feedback_pairs(bench, table, lambda: (fills(), fills()))
    elif table == "exposure":
        big = await bench.big_order()
        await order_feedback_sweep(bench, table, lambda: bench.new, lambda: lambda: bench.fill(big))
        await order_pairs(bench, table, PARTNER, gaps=(8, 10))
        await order_pairs(bench, table, SESSION, gaps=(8, 10))
        await feedback_pairs(bench, table, lambda: (lambda: bench.fill(big), lambda: bench.fill(big)))
    elif table == "order data":
        await order_data_pairs(bench)
    await bench.finish()


async def order_data_pairs(bench):
    """A cancel and a fill of one order, then two fills of it, each on a fresh order."""
    table = "order data"
    count = len(PAIR_OFFSETS) + 2
    orders = await bench.open_orders(count)
    slots = bench.slots(SESSION)
    for index, offset in enumerate(list(PAIR_OFFSETS) + [None, None]):
        order = orders[index]
        slot = slots[order.clord]
        start = even(bench.tb.cycle + 60)
        if offset is None:
            gap = 8 if index == count - 2 else 10
            trial = Trial(f"{table} feedback pair", f"slot {slot}, second fill {gap} cycles after the first")
            trial.stimuli = [
                Stimulus("first fill", "feedback", start, lambda: bench.fill(order), FEEDBACK_READ[table]),
                Stimulus("second fill", "feedback", start + gap, lambda: bench.fill(order), FEEDBACK_READ[table]),
            ]
            bench.plant_before(trial, start + FEEDBACK_READ[table])
        else:
            trial = Trial(f"{table} order and feedback", f"slot {slot}, cancel c0 minus fill f0 {offset}")
            trial.stimuli = [
                Stimulus("fill", "feedback", start, lambda: bench.fill(order), FEEDBACK_READ[table]),
                Stimulus("cancel", "order", start + offset,
                         lambda: bench.client.cancel(SESSION, order.clord), ORDER_READ[table]),
            ]
            bench.plant_before(trial, start + FEEDBACK_READ[table], start + offset + ORDER_READ[table])
        await bench.run(trial, table, slot=slot)


# Scrub visits


def scrub_message(bench, table, orders):
    """Kind, builder and read offset of the message that meets the scrubber, the slot it reads and its order."""
    if table == "feedback sequence":
        return "feedback", lambda: bench.fill(orders[0]), FEEDBACK_READ[table], None, None
    if table == "order data":
        order = orders.popleft()
        return "order", lambda: bench.client.cancel(SESSION, order.clord), ORDER_READ[table], \
            bench.order_slots[order.clord], order
    price = COLLAR_PRICE if table == "client sequence" else PRICE
    return "order", lambda: bench.new(price=price), ORDER_READ[table], None, None


async def scrub_test(dut, table, seed):
    bench = await bench_up(dut, seed)
    tb = bench.tb
    orders = None
    slot = None
    if table == "feedback sequence":
        orders = await bench.open_orders(1)
    elif table == "order data":
        orders = deque(await bench.open_orders(len(SCRUB_OFFSETS)))
        bench.order_slots = bench.slots(SESSION)
        slot = bench.order_slots[orders[0].clord]
    period = await bench.scrub_period(table, slot)

    # Find the scrubber's next visit, then meet it with a message read at each offset
    for offset in SCRUB_OFFSETS:
        kind, build, read, slot, _ = scrub_message(bench, table, orders)
        visit = await bench.scrub_visit(table, slot)
        while visit - SCRUB_READ_MARGIN - read - 20 < tb.cycle + 80:
            visit += period
        first = visit + offset - read
        first -= first & 1
        trial = Trial(f"{table} scrub", f"message read minus scrub write-back {first + read - visit}")
        trial.stimuli = [Stimulus(MESSAGE_NAMES[kind], kind, first, build, read)]
        trial.scrub_write = visit
        bench.plant_before(trial, first + read, visit - SCRUB_READ_MARGIN)
        await bench.run(trial, table, slot=slot)
    await bench.finish()


# Host reads


async def host_sweep(bench, table, orders, frames=None):
    """Sweep a host read past a message read, and past a feedback read next to it when frames are given."""
    tb = bench.tb
    for distance in HOST_SPAN:
        kind, build, read, slot, order = scrub_message(bench, table, orders)
        start = even(tb.cycle + 80)
        written = start + read + distance
        trial = Trial(f"{table} host read", f"TBL_CMD write minus message read {distance}")
        trial.stimuli = [Stimulus(MESSAGE_NAMES[kind], kind, start, build, read),
                         Stimulus("host read (TBL_CMD write)", "host", written)]
        reads = [start + read, written + 2]
        if frames is not None:
            frame_read = FEEDBACK_READ[table]
            frame_start = even(start + read - frame_read)
            trial.case = f"{table} host read and two messages"
            trial.stimuli.append(Stimulus("second frame", "feedback", frame_start, frames(order), frame_read))
            reads.append(frame_start + frame_read)
        bench.plant_before(trial, *reads)
        await bench.run(trial, table, slot=slot, host_index=bench.host_index(table, slot))


async def host_test(dut, table, seed):
    bench = await bench_up(dut, seed)
    orders = None
    if table == "feedback sequence":
        orders = await bench.open_orders(1)
    elif table == "order data":
        orders = deque(await bench.open_orders(2 * len(HOST_SPAN)))
        bench.order_slots = bench.slots(SESSION)
    await host_sweep(bench, table, orders)

    # Add a feedback frame whose read falls next to the request's
    if table == "session":
        waiting = deque(await bench.open_orders(len(HOST_SPAN), ack=False))
        await host_sweep(bench, table, orders,
                         lambda order: lambda: bench.feedback(msg.ACK, waiting.popleft(), kind=msg.KIND_NEW))
    elif table == "exposure":
        big = await bench.big_order()
        await host_sweep(bench, table, orders, lambda order: lambda: bench.fill(big))
    elif table == "order data":
        await host_sweep(bench, table, orders, lambda order: lambda: bench.fill(order))
    await bench.finish()


@cocotb.test()
async def session_pair_count(dut):
    await pair_test(dut, "session", 501)


@cocotb.test()
async def instrument_pair_count(dut):
    await pair_test(dut, "instrument", 502)


@cocotb.test()
async def account_pair_count(dut):
    await pair_test(dut, "account", 503)


@cocotb.test()
async def inbound_sequence_pair_count(dut):
    await pair_test(dut, "inbound sequence", 504)


@cocotb.test()
async def feedback_sequence_pair_count(dut):
    await pair_test(dut, "feedback sequence", 505)


@cocotb.test()
async def exchange_sequence_pair_count(dut):
    await pair_test(dut, "exchange sequence", 506)


@cocotb.test()
async def client_sequence_pair_count(dut):
    await pair_test(dut, "client sequence", 507)


@cocotb.test()
async def throttle_pair_count(dut):
    await pair_test(dut, "throttle", 508)


@cocotb.test()
async def exposure_pair_count(dut):
    await pair_test(dut, "exposure", 509)


@cocotb.test()
async def order_data_pair_count(dut):
    await pair_test(dut, "order data", 510)


@cocotb.test()
async def session_scrub_count(dut):
    await scrub_test(dut, "session", 511)


@cocotb.test()
async def instrument_scrub_count(dut):
    await scrub_test(dut, "instrument", 512)


@cocotb.test()
async def account_scrub_count(dut):
    await scrub_test(dut, "account", 513)


@cocotb.test()
async def inbound_sequence_scrub_count(dut):
    await scrub_test(dut, "inbound sequence", 514)


@cocotb.test()
async def feedback_sequence_scrub_count(dut):
    await scrub_test(dut, "feedback sequence", 515)


@cocotb.test()
async def exchange_sequence_scrub_count(dut):
    await scrub_test(dut, "exchange sequence", 516)


@cocotb.test()
async def client_sequence_scrub_count(dut):
    await scrub_test(dut, "client sequence", 517)


@cocotb.test()
async def throttle_scrub_count(dut):
    await scrub_test(dut, "throttle", 518)


@cocotb.test()
async def exposure_scrub_count(dut):
    await scrub_test(dut, "exposure", 519)


@cocotb.test()
async def order_data_scrub_count(dut):
    await scrub_test(dut, "order data", 520)


@cocotb.test()
async def session_host_count(dut):
    await host_test(dut, "session", 521)


@cocotb.test()
async def instrument_host_count(dut):
    await host_test(dut, "instrument", 522)


@cocotb.test()
async def account_host_count(dut):
    await host_test(dut, "account", 523)


@cocotb.test()
async def inbound_sequence_host_count(dut):
    await host_test(dut, "inbound sequence", 524)


@cocotb.test()
async def feedback_sequence_host_count(dut):
    await host_test(dut, "feedback sequence", 525)


@cocotb.test()
async def exchange_sequence_host_count(dut):
    await host_test(dut, "exchange sequence", 526)


@cocotb.test()
async def client_sequence_host_count(dut):
    await host_test(dut, "client sequence", 527)


@cocotb.test()
async def throttle_host_count(dut):
    await host_test(dut, "throttle", 528)


@cocotb.test()
async def exposure_host_count(dut):
    await host_test(dut, "exposure", 529)


@cocotb.test()
async def order_data_host_count(dut):
    await host_test(dut, "order data", 530)
