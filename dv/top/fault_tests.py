"""Table errors, fail-closed behaviour and recovery."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

from harness import (
    Account,
    GateConfig,
    Instrument,
    TestbenchError,
    bring_up,
    standard_config,
)
from model import messages as msg
from model.ptr_model import PtrModel
from model.scoreboard import APB_EVENT, Scoreboard
from traffic import Client, Exchange, ExchangeOrder, RandomRequests

MACRO_DEPTH = 2048
CODE_BITS = 39
CODE_MASK = (1 << CODE_BITS) - 1
DATA_MASK = msg.MASK32

CAUSE_UNCORRECTABLE = 0x02
CAUSE_SEQUENCE_GAP = 0x03
CAUSE_EXPIRED = 0x07
CAUSE_MALFORMED = 0x0B

# Words of the order table entry and of the exposure entry
ORDER_SESSION_WORD = 0
ORDER_CLORD_WORD = 1
ORDER_PRICE_WORD = 3
OPEN_SELL_LOW = 2


def counter_address(name):
    return msg.REG_COUNTERS + 4 * msg.COUNTER_NAMES.index(name)


def reject_new_address(account):
    return msg.REG_REJECT_NEW + 4 * (account // 32)


def even(cycle):
    return cycle + (cycle & 1)


# Backdoor access to the table RAMs


def reference_ram(name, bank, index):
    """RAM and word address of a session, instrument or account entry."""
    return f"u_ref.u_{name}.g_bank[{bank}].g_row[{index // MACRO_DEPTH}].u_ram", index % MACRO_DEPTH


EXPOSURE_RAM = "u_exp.u_exposure.u_ram"
INBOUND_SEQ_RAM = "u_ingress.u_seq.u_ram"
THROTTLE_RAM = "u_chk.u_throttle.u_ram"
ORDER_DATA_RAM = "u_ord.u_pipe.u_ram"
FREE_LIST_RAM = "u_ord.u_free.u_ram"
AGE_QUEUE_RAM = "u_ord.u_age.u_ram"
FEEDBACK_SEQ_RAM = "u_fb.u_sequence.u_table"


def position_ram(bank):
    return f"u_exp.u_position.g_bank[{bank}].u_ram"


def key_ram(bank):
    return f"u_ord.u_keys.g_bank[{bank}].u_ram"


def egress_seq_ram(stream):
    return f"u_egress.u_seq.g_table[{stream}].u_ram"


class Backdoor:
    """Reads and bit flips of stored code words, behind the table pipelines."""

    def __init__(self, dut):
        self.dut = dut

    def ram(self, path):
        handle = self.dut
        for part in path.split("."):
            name, _, index = part.partition("[")
            try:
                handle = getattr(handle, name)
                if index:
                    handle = handle[int(index[:-1])]
            except (AttributeError, IndexError) as error:
                raise TestbenchError(f"backdoor: no {path} in this build ({error})") from error
        return handle

    def cell(self, path, address, column):
        """Handle holding one code word, and the code word's offset in it."""
        ram = self.ram(path)
        try:
            macro = ram.g_macro
        except AttributeError:
            macro = None
        if macro is not None:
            row = macro.g_row[address // MACRO_DEPTH]
            return row.g_col[column].u_macro.mem[address % MACRO_DEPTH], 0
        try:
            return ram.g_flop.mem[address], CODE_BITS * column
        except AttributeError as error:
            raise TestbenchError(f"backdoor: {path} keeps its words in flops that are not visible") from error

    def columns(self, path):
        ram = self.ram(path)
        count = 0
        while True:
            try:
                ram.g_macro.g_row[0].g_col[count].u_macro
            except (AttributeError, IndexError):
                return count
            count += 1

    def depth(self, path):
        ram = self.ram(path)
        rows = 0
        while True:
            try:
                ram.g_macro.g_row[rows].g_col[0].u_macro
            except (AttributeError, IndexError):
                return rows * MACRO_DEPTH
            rows += 1

    def peek(self, path, address, column):
        handle, shift = self.cell(path, address, column)
        return handle.value.to_unsigned() >> shift & CODE_MASK

    def flip(self, path, address, column, bits):
        """Invert some bits of one code word; return the word as it was."""
        handle, shift = self.cell(path, address, column)
        word = handle.value.to_unsigned()
        mask = 0
        for bit in bits:
            mask |= 1 << (shift + bit)
        handle.value = word ^ mask
        return word >> shift & CODE_MASK

    def find_order(self, session, clord, slots):
        """Data slot of an open order, found by its session and client order ID words."""
        for slot in range(slots):
            head = self.peek(ORDER_DATA_RAM, slot, ORDER_SESSION_WORD) & DATA_MASK
            if head & 0x1FFFF != (1 << 16 | session):
                continue
            if self.peek(ORDER_DATA_RAM, slot, ORDER_CLORD_WORD) & DATA_MASK == clord:
                return slot
        raise TestbenchError(f"backdoor: no data slot holds order {session}/{clord}")


class Plant:
    """One planted error: where it is, the word before the flip and the cycle of the flip."""

    def __init__(self, label, path, address, column, bits, original, cycle):
        self.label = label
        self.path = path
        self.address = address
        self.column = column
        self.bits = bits
        self.original = original
        self.cycle = cycle
        self.fixed = None


async def plant(tb, backdoor, label, path, address, column, bits):
    """Flip bits in the middle of a cycle, away from the clock edge."""
    await FallingEdge(tb.dut.clk)
    original = backdoor.flip(path, address, column, bits)
    await Timer(1, "ps")
    stored = backdoor.peek(path, address, column)
    if stored == original:
        raise TestbenchError(f"backdoor: flip of {label} did not reach the RAM")
    planted = Plant(label, path, address, column, bits, original, tb.cycle)
    tb.log.info("planted %d-bit error in %s (%s word %d column %d) in cycle %d",
                len(bits), label, path, address, column, tb.cycle)
    return planted


async def scrub_fix(tb, backdoor, planted, limit):
    """Cycle in which a planted error is rewritten by the scrubber."""
    start = tb.cycle
    while backdoor.peek(planted.path, planted.address, planted.column) != planted.original:
        if tb.cycle - start > limit:
            raise AssertionError(f"{planted.label} not corrected within {limit} cycles")
        await tb.cycles(1)
    return tb.cycle


# Scoreboard additions for what the testbench does behind the ports


class FaultPlan:
    """Expectations that come from planted errors and host actions the model cannot see."""

    def __init__(self):
        self.hooks = []
        self.slack = {}
        self.poisoned = {}
        self.instrument_errors = {}
        self.age_timeout = False
        self.live_snapshots = False

    def at(self, cycle, action):
        self.hooks.append((cycle, action))

    def count(self, cycle, name, amount=1):
        def add(board):
            board.model.counters[name] = (board.model.counters[name] + amount) & msg.MASK32

        self.at(cycle, add)

    def fault(self, cause, account, earliest, latest):
        def raise_fault(board):
            # Keep the model from taking this as the second fault of a feedback frame
            board.model.frame_faults = 0
            board.model.raise_fault(cause, account, earliest, latest)

        self.at(earliest, raise_fault)

    def logged(self, cycle):
        """A fault that is logged and counted but puts nothing into reject-new."""

        def log(board):
            model = board.model
            model.counters["CNT_FAULTS"] = (model.counters["CNT_FAULTS"] + 1) & msg.MASK32
            if model.errlog_held < 16:
                model.errlog_held += 1
            else:
                model.counters["CNT_LOG_OVERFLOW"] += 1

        self.at(cycle, log)

    def allow(self, name, extra):
        """Let a counter or ERRLOG_STATUS read up to extra above the model's figure."""
        self.slack[name] = extra


class Hook:
    def __init__(self, action):
        self.action = action


class FaultModel(PtrModel):
    """Transaction model plus the effect of planted uncorrectable errors on order checks."""

    def __init__(self, num_sessions, num_instruments, num_orders, log, plan):
        super().__init__(num_sessions, num_instruments, num_orders, log)
        self.plan = plan

    def check_order(self, message, c0, bank):
        reasons = super().check_order(message, c0, bank)
        if message.type not in (msg.NEW, msg.REPLACE):
            return reasons
        account = bank.session(message.session).account

        # Reject on a poisoned exposure entry, read in c12, until the restore's busy bit clears
        for start, end in self.plan.poisoned.get(account, []):
            if c0 + 12 < start or (end is not None and c0 > end):
                continue
            if end is not None and c0 + 48 > end:
                return [msg.TABLE_ERROR] + reasons
            return [msg.TABLE_ERROR]

        # Reject on an instrument entry with a double-bit error, read in c3, later rewritten as disabled
        planted = self.plan.instrument_errors.get(message.instrument)
        if planted is not None and c0 + 3 > planted[0]:
            lower = [reason for reason in reasons if reason is not None and reason < msg.BAD_INSTRUMENT]
            if lower:
                return lower
            if c0 < planted[1]:
                return [msg.TABLE_ERROR, msg.BAD_INSTRUMENT]
            return [msg.BAD_INSTRUMENT]
        return reasons


class FaultScoreboard(Scoreboard):
    """Scoreboard that also takes a FaultPlan into account."""

    def __init__(self, epoch, num_sessions, num_instruments, num_orders, log, plan):
        super().__init__(epoch, num_sessions, num_instruments, num_orders, log)
        self.model = FaultModel(num_sessions, num_instruments, num_orders, log, plan)
        self.plan = plan
        self.forced_quiet = False
        self.snapshot_model = None
        self.snapshot_read = None

    def run(self):
        for cycle, action in self.plan.hooks:
            self.push(cycle, APB_EVENT, Hook(action))
        return super().run()

    def quiet(self, cycle):
        return self.forced_quiet or super().quiet(cycle)

    def apb_write(self, record):
        if isinstance(record, Hook):
            record.action(self)
            return
        if record.addr == msg.REG_AGE_TIMEOUT and self.plan.age_timeout and not record.slverr:
            self.model.age_timeout = record.data
            return
        super().apb_write(record)

    def poisoned_at(self, account, cycle):
        for start, end in self.plan.poisoned.get(account, []):
            if start <= cycle and (end is None or cycle <= end):
                return True
        return False

    def table_command(self, value, cycle):
        op = value & 0xF
        table = value >> 8 & 0xF
        bank = value >> 16 & 1
        index = (self.tbl_index or 0) & 0xFFFF
        live = self.plan.live_snapshots and op in (msg.OP_SNAPSHOT, msg.OP_RESTORE) and table == msg.TBL_EXPOSURE
        if not live:
            super().table_command(value, cycle)
            self.snapshot_read = None
            if table == msg.TBL_INSTRUMENT and op == msg.OP_READ and bank == 1:
                planted = self.plan.instrument_errors.get(index)
                if planted is not None and cycle > planted[0]:
                    # Only the enabled bit of the rewritten entry is specified
                    self.tbl_known = [True] + [False] * 7
                    self.tbl_data[0] = 0
                    self.tbl_mask = [1] + [0] * 7
            return

        # Snapshot and restore with feedback in flight
        if op == msg.OP_RESTORE and self.snapshot_read is not None:
            # A field the host wrote back as read stands for the value the gate held at the snapshot
            for field in range(4):
                words = slice(2 * field, 2 * field + 2)
                if self.tbl_data[words] == self.snapshot_read[words]:
                    self.tbl_data[words] = self.snapshot_model[words]
        self.forced_quiet = True
        try:
            super().table_command(value, cycle)
        finally:
            self.forced_quiet = False
        if op == msg.OP_SNAPSHOT:
            self.snapshot_model = list(self.tbl_data)
            self.snapshot_read = [None] * 8
            self.tbl_known = [False] * 8
            if self.poisoned_at(index, cycle):
                self.tbl_status = msg.STATUS_UNCORRECTABLE
        else:
            self.snapshot_read = None

    def apb_read(self, record):
        addr = record.addr
        if self.snapshot_read is not None and msg.REG_TBL_DATA <= addr < msg.REG_TBL_DATA + 32:
            self.snapshot_read[(addr - msg.REG_TBL_DATA) // 4] = record.data
        name = None
        if msg.REG_COUNTERS <= addr < msg.REG_COUNTERS + 4 * len(msg.COUNTER_NAMES):
            name = msg.COUNTER_NAMES[(addr - msg.REG_COUNTERS) // 4]
        elif addr == msg.REG_ERRLOG_STATUS:
            name = "ERRLOG_STATUS"
        if name not in self.plan.slack and name not in ("CNT_ECC_SINGLE", "CNT_ECC_DOUBLE"):
            super().apb_read(record)
            return

        # Compare counters with a range of allowed values
        where = f"APB read 0x{addr:04x} at cycle {record.cycle}"
        if not self.quiet(record.cycle):
            self.model.note(f"{where}: {name} read with traffic in flight is not compared")
            return
        model = self.model
        if name == "ERRLOG_STATUS":
            low = model.errlog_held
            value = record.data & 0x1F
        else:
            low = model.counters[name]
            if name == "CNT_FAULTS":
                low -= model.merged_faults
            value = record.data
        high = model.errlog_held if name == "ERRLOG_STATUS" else model.counters[name]
        high += self.plan.slack.get(name, 0)
        if name == "ERRLOG_STATUS":
            high = min(high, 16)
        if not low <= value <= high:
            self.error(f"{where}: {name} is {value}, expected {low} to {high}")


def finish(tb, plan):
    """Replay the run through the model with the plan; fail on any mismatch."""
    errors = list(tb.errors)
    board = None
    for epoch in tb.epochs:
        board = FaultScoreboard(epoch, tb.num_sessions, tb.num_instruments, tb.num_orders, tb.log, plan)
        errors += board.run()
        tb.log.info("epoch %d: %s", epoch.number, board.summary())
        tb.log.info("epoch %d outcomes: %s", epoch.number, board.coverage())
    if tb.watchdog_task is not None:
        tb.watchdog_task.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")
    return board


# Traffic helpers


class ManualExchange(Exchange):
    """Exchange model that answers a cancel with kind 2 and leaves some sessions to the test.

    Orders of the sessions in resting are acknowledged but never filled.
    """

    def __init__(self, tb, rng, manual=(), resting=(), **options):
        self.manual = set(manual)
        self.resting = set(resting)
        super().__init__(tb, rng, **options)

    def on_output(self, stream, frame):
        session = msg.decode(frame.data).session
        if stream == "m_exch" and session in self.manual:
            return
        if session in self.resting:
            fill, self.fill = self.fill, 0.0
            super().on_output(stream, frame)
            self.fill = fill
            return
        super().on_output(stream, frame)

    def act(self, action):
        kind, key, _ = action
        order = self.book.get(key)
        if kind == "cancel" and order is not None and order.live:
            order.live = False
            self.send(self.feedback(msg.CANCEL_ACK, order, kind=msg.KIND_CANCEL))
            return
        super().act(action)


class Background:
    """Random requests kept queued on s_ord, so every admission slot is taken."""

    def __init__(self, tb, client, requests):
        self.tb = tb
        self.client = client
        self.requests = requests
        self.running = True
        self.sent = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while self.running:
            if self.tb.ord_source.count() < 2:
                message, advances = self.requests.next()
                self.client.send(message, advance=advances)
                self.sent += 1
            await self.tb.cycles(4)

    async def stop(self):
        self.running = False
        await self.task
        self.tb.log.info("%d background requests sent by cycle %d", self.sent, self.tb.cycle)


def subset(config, sessions, instruments):
    """Configuration view that random traffic may use."""
    view = GateConfig()
    view.sessions = {index: config.sessions[index] for index in sessions}
    view.instruments = {index: config.instruments[index] for index in instruments}
    view.accounts = config.accounts
    return view


def outcome(tb, message):
    """Reason code of a request's reject, "forward", or None when it has no outcome yet."""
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


async def wait_for_use(tb, after, used, limit=4000, stream="s_ord"):
    """Wait until an input frame that starts after a cycle matches used(message)."""
    start = tb.cycle
    frames = tb.epoch.orders if stream == "s_ord" else tb.epoch.feedback
    while True:
        for frame in reversed(frames):
            if frame.first <= after:
                break
            if used(msg.decode(frame.data)):
                return frame.first
        if tb.cycle - start > limit:
            raise TestbenchError(f"no request used the entry within {limit} cycles")
        await tb.cycles(8)


async def read_log(tb, limit=16):
    """Pop and return every held error log entry as (cause, table, global, account, entry, time)."""
    entries = []
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    for _ in range(min(held, limit)):
        cause = await tb.read(msg.REG_ERRLOG_CAUSE)
        entry = await tb.read(msg.REG_ERRLOG_ENTRY)
        time = await tb.read(msg.REG_ERRLOG_TIME_LO)
        entries.append((cause & 0xFF, cause >> 8 & 0xF, cause >> 12 & 1, cause >> 16, entry, time))
        tb.log.info("error log: cause 0x%02x table %d global %d account %d entry %d at cycle %d",
                    *entries[-1])
        await tb.write(msg.REG_ERRLOG_POP, 0)
    return entries


async def recover_command(tb, value):
    """Write RECOVER_CMD, wait for the command to finish and return RECOVER_STATUS."""
    await tb.write(msg.REG_RECOVER_CMD, value)
    await tb.wait_idle()
    return await tb.read(msg.REG_RECOVER_STATUS) & 1


async def active_bank(tb):
    return await tb.read(msg.REG_STATUS) >> 1 & 1


# Tests


@cocotb.test()
async def ecc_single_under_traffic(dut):
    config = standard_config(
        sessions=16,
        instruments=16,
        instrument=lambda: Instrument(low=50, high=5000, max_quantity=500),
        account=lambda: Account(max_notional=2_000_000),
    )
    tb = await bring_up(dut, config, seed=71)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    probe_session, rest_session, account, instrument = 14, 15, 7, 15
    exchange = ManualExchange(tb, tb.rng, manual=(probe_session, rest_session), delay=(4, 60),
                              reject_new=0.05, fill=0.5)
    requests = RandomRequests(client, subset(config, range(14), range(14)), tb.rng, tb.num_sessions,
                              tb.num_instruments, book=exchange.book, cancel=0.05, replace=0.05, malformed=0.02)
    bank = await active_bank(tb)

    # Rest one acknowledged order whose data slot takes an error later
    resting = client.send(client.new(rest_session, 14, msg.BUY, 60, 400))
    await tb.drain()
    book = ExchangeOrder(resting)
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    slot = backdoor.find_order(rest_session, resting.clord, tb.num_orders)
    tb.log.info("resting order %d of session %d is in data slot %d", resting.clord, rest_session, slot)
    background = Background(tb, client, requests)
    await tb.cycles(200)

    # Pick words on the quiet account, then reference entries that line-rate traffic reads
    def account_of(message):
        return config.sessions[message.session].account if message.session in config.sessions else None

    targets = [
        ("session entry", *reference_ram("session", bank, probe_session), 0, True, None),
        ("instrument entry", *reference_ram("instrument", bank, instrument), 2, True, None),
        ("account entry", *reference_ram("account", bank, account), 0, True, None),
        ("exposure entry", EXPOSURE_RAM, account, 0, False, None),
        ("inbound sequence entry", INBOUND_SEQ_RAM, probe_session, 0, False, None),
        ("order data word", ORDER_DATA_RAM, slot, ORDER_PRICE_WORD, True, None),
        ("busy session entry", *reference_ram("session", bank, 0), 0, True, lambda m: m.session == 0),
        ("busy instrument entry", *reference_ram("instrument", bank, 1), 1, True,
         lambda m: m.type != msg.CANCEL and m.instrument == 1),
        ("busy account entry", *reference_ram("account", bank, 1), 6, True, lambda m: account_of(m) == 1),
    ]
    plants = []
    stable = 0
    fills = 0
    for round_number in range(2):
        for label, path, address, column, unchanged, used in targets:
            bit = tb.rng.randrange(32) if round_number == 0 else 32 + tb.rng.randrange(7)
            planted = await plant(tb, backdoor, label, path, address, column, [bit])
            plants.append(planted)
            plan.count(planted.cycle, "CNT_ECC_SINGLE")

            # Make the traffic read the word
            if label == "order data word":
                fill = exchange.feedback(msg.FILL, book, price=60, quantity=1)
                exchange.send(fill)
                fills += 1
                await wait_for_use(tb, planted.cycle, lambda m, seq=fill.seq: (m.session, m.seq) == (rest_session, seq),
                                   stream="s_fb")
            elif used is None:
                client.send(client.new(probe_session, instrument, msg.BUY, 100, 10))
            else:
                await wait_for_use(tb, planted.cycle, used)
            await tb.cycles(80)

            # Check the write-back of words that the traffic does not change
            if unchanged:
                stable += 1
                now = backdoor.peek(path, address, column)
                assert now == planted.original, (
                    f"{label}: stored word 0x{now:010x} after the traffic read, "
                    f"expected the corrected 0x{planted.original:010x}"
                )
        tb.log.info("round %d: %d errors planted by cycle %d", round_number, len(plants), tb.cycle)
    await background.stop()
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain(limit=40_000)
    tb.log.info("%d unchanged words read back corrected; %d fills on the resting order", stable, fills)
    busy = [frame.first for frame in tb.epoch.orders if plants[0].cycle <= frame.first <= plants[-1].cycle]
    gaps = [b - a for a, b in zip(busy, busy[1:])]
    tb.log.info("%d s_ord frames while planting, %d of them eight cycles after the previous one",
                len(busy), gaps.count(8))
    assert gaps.count(8) >= len(gaps) // 2, "s_ord was not at line rate for half of the planting"

    # Check that every planted error is counted once, with no fault and no reject-new
    single = await tb.read(counter_address("CNT_ECC_SINGLE"))
    double = await tb.read(counter_address("CNT_ECC_DOUBLE"))
    faults = await tb.read(counter_address("CNT_FAULTS"))
    tb.log.info("CNT_ECC_SINGLE %d for %d planted errors, CNT_ECC_DOUBLE %d, CNT_FAULTS %d",
                single, len(plants), double, faults)
    status = await tb.read(msg.REG_STATUS)
    rejecting = [await tb.read(msg.REG_REJECT_NEW + 4 * word) for word in range(2)]
    assert single == len(plants), f"CNT_ECC_SINGLE is {single} after {len(plants)} planted single-bit errors"
    assert double == 0 and faults == 0, f"CNT_ECC_DOUBLE {double}, CNT_FAULTS {faults} after single-bit errors"
    assert not status & msg.STATUS_GLOBAL_REJECT_NEW and not any(rejecting), "reject-new set by single-bit errors"
    await tb.read_state(config)
    finish(tb, plan)


def reject_new_reads(tb, account, start=0):
    """(cycle, bit) of every REJECT_NEW read of an account's word from a cycle on."""
    address = reject_new_address(account)
    return [(r.cycle, r.data >> (account % 32) & 1) for r in tb.epoch.apb
            if not r.write and r.addr == address and r.cycle >= start]


async def poll_until(tb, address, until):
    while tb.cycle < until:
        await tb.read(address)


def table_reaching_cycles(tb):
    return {frame.first + 12 for frame in tb.epoch.orders}


def increase_cycle(tb, frame):
    """First even cycle after a fill's last beat that is not a table-reaching c12."""
    reaching = table_reaching_cycles(tb)
    cycle = even(frame.last + 1)
    while cycle in reaching:
        cycle += 2
    return cycle


async def send_fills(tb, exchange, books, count, price, state):
    """Partial fills of one lot, kept queued so that s_fb takes one every eight cycles."""
    sent = 0
    while sent < count:
        if tb.fb_source.count() < 2:
            exchange.send(exchange.feedback(msg.FILL, books[sent % len(books)], price=price, quantity=1))
            sent += 1
        await tb.cycles(2)
    state["fills"] = sent


@cocotb.test()
async def ecc_double_exposure(dut):
    config = standard_config(
        sessions=8,
        instruments=4,
        instrument=lambda: Instrument(low=10, high=1000, max_quantity=200_000),
        account=lambda: Account(max_notional=1 << 36),
    )
    tb = await bring_up(dut, config, seed=72)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    plan.live_snapshots = True
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)
    account, buy_session, sell_session = 1, 2, 3

    # Rest acknowledged sells and buys on the account
    sells = [client.send(client.new(sell_session, 1, msg.SELL, 100, 10)) for _ in range(4)]
    buys = [client.send(client.new(buy_session, 2, msg.BUY, 50, 100_000)) for _ in range(6)]
    others = [client.send(client.new(session, 3, msg.BUY, 40, 20)) for session in (0, 4, 6)]
    await tb.drain()
    books = [ExchangeOrder(order) for order in sells + buys + others]
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    buy_books = books[len(sells):len(sells) + len(buys)]
    open_sell = sum(order.price * order.quantity for order in sells)
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    assert held == 0, f"error log holds {held} entries before any error"

    # Plant the error, then an order and a fill on the account in adjacent slots
    planted = await plant(tb, backdoor, "exposure entry", EXPOSURE_RAM, account, OPEN_SELL_LOW, [5, 20])
    plan.poisoned[account] = [[planted.cycle, None]]
    start = even(tb.cycle + 40)
    order = client.new(buy_session, 2, msg.BUY, 50, 10)
    fill = exchange.feedback(msg.FILL, buy_books[0], price=49, quantity=1)
    polling = cocotb.start_soon(poll_until(tb, reject_new_address(account), start + 80))
    order_task = cocotb.start_soon(client.send_at(order, start))
    fill_task = cocotb.start_soon(tb.send_feedback_at(fill.encode(), start + 8))
    exchange.sent += 1
    await order_task
    await fill_task
    await polling
    await tb.drain()

    # Find the first access and the cycle the account went into reject-new
    order_frame = next(f for f in tb.epoch.orders if f.first == start)
    fill_frame = next(f for f in tb.epoch.feedback if f.first >= start)
    first_access = min(order_frame.first + 12, increase_cycle(tb, fill_frame))
    plan.count(first_access, "CNT_ECC_DOUBLE")
    plan.fault("uncorrectable exposure entry", account, first_access, first_access + 16)
    reads = reject_new_reads(tb, account, planted.cycle)
    set_at = next((cycle for cycle, bit in reads if bit), None)
    tb.log.info("order c0 %d, fill f0 %d, first access %d; REJECT_NEW first read set in cycle %s (%s cycles after)",
                order_frame.first, fill_frame.first, first_access, set_at,
                None if set_at is None else set_at - first_access)
    assert set_at is not None, "account never read as in reject-new after the double-bit error"
    late = [cycle for cycle, bit in reads if cycle >= first_access + 16 and not bit]
    early = [cycle for cycle, bit in reads if cycle < first_access and bit]
    assert not late, f"REJECT_NEW still clear in cycles {late[:4]}, 16 or more after the first access"
    assert not early, f"REJECT_NEW set in cycles {early[:4]}, before the first access"
    reason = outcome(tb, order)
    assert reason == msg.TABLE_ERROR, f"order on the poisoned entry gave {reason}, expected table error"

    # Check the cause in the error log
    entries = await read_log(tb)
    assert entries, "error log empty after the double-bit error"
    cause, table, scope, owner, index, time = entries[0]
    assert (cause, table, scope, owner, index) == (CAUSE_UNCORRECTABLE, msg.TBL_EXPOSURE, 0, account, account), (
        f"first log entry cause 0x{cause:02x} table {table} global {scope} account {owner} entry {index}"
    )
    tb.log.info("%d log entries; the first logged in cycle %d, first access %d", len(entries), time, first_access)

    # Arm, snapshot and restore under fills at full rate, then clear
    state = {}
    filling = cocotb.start_soon(send_fills(tb, exchange, buy_books[1:], 240, 49, state))
    await tb.cycles(120)
    await recover_command(tb, msg.RECOVER_ARM | account << 16)
    await tb.set_window(account, 0)
    snapshot_cycle = tb.cycle
    status = await tb.command(msg.table_command(msg.OP_SNAPSHOT, msg.TBL_EXPOSURE))
    words = [await tb.read(msg.REG_TBL_DATA + 4 * word) for word in range(8)]
    tb.log.info("snapshot in cycle %d: status %d, words %s", tb.cycle, status, [hex(w) for w in words])
    words[OPEN_SELL_LOW] = open_sell
    for word, value in enumerate(words):
        await tb.write(msg.REG_TBL_DATA + 4 * word, value)
    tb.tbl_data = list(words)
    restore_status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
    restored = tb.cycle
    plan.poisoned[account][0][1] = restored
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    between = sum(1 for frame in tb.epoch.feedback if snapshot_cycle < frame.first < restored)
    tb.log.info("restore status %d by cycle %d, clear refused %d, %d fills between snapshot and restore",
                restore_status, restored, refused, between)
    await filling
    await tb.drain()
    assert status == msg.STATUS_UNCORRECTABLE, f"snapshot of the poisoned entry returned status {status}"
    assert restore_status == msg.STATUS_OK, f"restore returned status {restore_status}"
    assert refused == 0, "clear after the restore was refused"
    await tb.cycles(40)

    # Check that orders on the account are accepted again
    after = [client.send(client.new(session, 2, msg.BUY, 50, 10)) for session in (buy_session, sell_session)]
    await tb.drain()
    results = [outcome(tb, message) for message in after]
    assert results == ["forward"] * len(after), f"orders after the recovery gave {results}"
    await read_log(tb)
    plan.allow("CNT_ECC_DOUBLE", 1000)
    plan.allow("CNT_FAULTS", 1000)
    plan.allow("ERRLOG_STATUS", 16)
    await tb.read_state(config)
    finish(tb, plan)


@cocotb.test()
async def ecc_double_instrument(dut):
    config = standard_config(
        sessions=4,
        sessions_per_account=1,
        instruments=8,
        instrument=lambda: Instrument(low=10, high=1000),
    )
    tb = await bring_up(dut, config, seed=73)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    target = 6
    bank = await active_bank(tb)
    for session in (1, 2):
        client.send(client.new(session, target, msg.BUY, 100, 5))
        client.send(client.new(session, 5, msg.SELL, 100, 5))
    await tb.drain()

    # Plant the error in the active bank, then send orders on the instrument
    planted = await plant(tb, backdoor, "instrument entry", *reference_ram("instrument", bank, target), 1, [2, 9])
    await tb.cycles(40)
    first = client.send(client.new(1, target, msg.BUY, 100, 5))
    await tb.drain()
    first_frame = tb.epoch.orders[-1]
    plan.instrument_errors[target] = (planted.cycle, first_frame.first + 40)
    plan.count(planted.cycle, "CNT_ECC_DOUBLE")
    plan.logged(planted.cycle)
    await tb.cycles(40)
    later = [client.send(client.new(session, target, side, 100, 5)) for session in (1, 2, 3) for side in (0, 1)]
    elsewhere = [client.send(client.new(session, 5, msg.BUY, 100, 5)) for session in (1, 2, 3)]
    await tb.drain()

    # Check outcomes, the log and that no scope is in reject-new
    first_reason = outcome(tb, first)
    later_reasons = {outcome(tb, message) for message in later}
    elsewhere_reasons = {outcome(tb, message) for message in elsewhere}
    tb.log.info("first order on the instrument: %s; later orders: %s; other instrument: %s",
                first_reason, later_reasons, elsewhere_reasons)
    assert first_reason in (msg.TABLE_ERROR, msg.BAD_INSTRUMENT), f"first order gave {first_reason}"
    assert later_reasons == {msg.BAD_INSTRUMENT}, f"later orders gave {later_reasons}"
    assert elsewhere_reasons == {"forward"}, f"orders on another instrument gave {elsewhere_reasons}"
    entries = await read_log(tb)
    assert any(cause == CAUSE_UNCORRECTABLE and table == msg.TBL_INSTRUMENT and index == target
               for cause, table, _, _, index, _ in entries), "no log entry for the instrument error"
    status = await tb.read(msg.REG_STATUS)
    rejecting = [await tb.read(msg.REG_REJECT_NEW + 4 * word) for word in range(2)]
    assert not status & msg.STATUS_GLOBAL_REJECT_NEW, "instrument error set global reject-new"
    assert not any(rejecting), f"instrument error set reject-new words {rejecting}"
    status, words = await tb.table_read(msg.TBL_INSTRUMENT, target, bank=1)
    tb.log.info("active instrument entry reads status %d words %s", status, [hex(w) for w in words])
    assert status == msg.STATUS_OK and not words[0] & 1, "active instrument entry not rewritten as disabled"
    await tb.table_read(msg.TBL_INSTRUMENT, target, bank=0)
    plan.allow("CNT_ECC_DOUBLE", 1)
    plan.allow("CNT_FAULTS", 1)
    plan.allow("ERRLOG_STATUS", 1)
    await tb.read_state(config)
    finish(tb, plan)


@cocotb.test()
async def recovery_rules(dut):
    config = standard_config(sessions=8, instruments=4)
    tb = await bring_up(dut, config, seed=74)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)
    account, first_session, second_session = 2, 4, 5
    arm = msg.RECOVER_ARM | account << 16
    clear = msg.RECOVER_CLEAR | account << 16

    async def check_orders(sessions, expected, label):
        sent = [client.send(client.new(session, 1, msg.BUY, 100, 5)) for session in sessions]
        await tb.drain()
        results = [outcome(tb, message) for message in sent]
        tb.log.info("%s: orders from sessions %s gave %s", label, list(sessions), results)
        assert results == [expected] * len(sent), f"{label}: orders gave {results}, expected {expected}"

    async def snapshot_restore():
        status, words = await tb.table_read(msg.TBL_EXPOSURE, account, op=msg.OP_SNAPSHOT)
        assert status == msg.STATUS_OK, f"snapshot returned status {status}"
        for word, value in enumerate(words):
            await tb.write(msg.REG_TBL_DATA + 4 * word, value)
        tb.tbl_data = list(words)
        status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
        assert status == msg.STATUS_OK, f"restore returned status {status}"

    # Forward two orders, then send a feedback sequence gap on the account
    first = client.send(client.new(first_session, 1, msg.BUY, 100, 5))
    second = client.send(client.new(second_session, 1, msg.BUY, 100, 5))
    await tb.drain()
    exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(first), kind=msg.KIND_NEW, seq=3))
    await tb.drain()
    await tb.cycles(40)
    entries = await read_log(tb)
    assert [(e[0], e[3]) for e in entries] == [(CAUSE_SEQUENCE_GAP, account)], f"log after the gap: {entries}"
    await check_orders([second_session], msg.REJECT_NEW, "after the gap")

    # Check that a clear without an arm and a clear without a restore are refused
    refused = await recover_command(tb, clear)
    assert refused == 1, "clear without an arm was accepted"
    await recover_command(tb, arm)
    refused = await recover_command(tb, clear)
    assert refused == 1, "clear without a restore was accepted"
    await check_orders([first_session], msg.REJECT_NEW, "after the refused clear")

    # Fault the account after the arm, so the clear is refused even after a restore
    await recover_command(tb, arm)
    await snapshot_restore()
    exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(second), kind=msg.KIND_NEW, seq=5))
    await tb.drain()
    await tb.cycles(40)
    refused = await recover_command(tb, clear)
    assert refused == 1, "clear after a fault that followed the arm was accepted"
    await check_orders([first_session, second_session], msg.REJECT_NEW, "after the second gap")
    await read_log(tb)

    # Arm, restore and clear to bring the account back
    await recover_command(tb, arm)
    await snapshot_restore()
    refused = await recover_command(tb, clear)
    assert refused == 0, "clear after arm and restore was refused"
    await tb.cycles(40)
    bits = await tb.read(reject_new_address(account))
    assert not bits >> account & 1, "account still in reject-new after the clear"
    await check_orders([first_session, second_session], "forward", "after the clear")

    # Set global reject-new with a malformed feedback frame
    malformed = exchange.feedback(msg.ACK, ExchangeOrder(first), kind=msg.KIND_NEW)
    malformed.length = 60
    exchange.seq[first_session] -= 1
    exchange.send(malformed)
    await tb.drain()
    await tb.cycles(40)
    status = await tb.read(msg.REG_STATUS)
    assert status & msg.STATUS_GLOBAL_REJECT_NEW, "malformed feedback did not set global reject-new"
    entries = await read_log(tb)
    assert [(e[0], e[2]) for e in entries] == [(CAUSE_MALFORMED, 1)], f"log after the malformed frame: {entries}"
    await check_orders([0, first_session, 6], msg.REJECT_NEW, "in global reject-new")

    # Clear global reject-new with an arm and no restore
    refused = await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
    assert refused == 1, "global clear without an arm was accepted"
    await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
    assert refused == 0, "global clear after an arm was refused"
    await tb.cycles(40)
    status = await tb.read(msg.REG_STATUS)
    assert not status & msg.STATUS_GLOBAL_REJECT_NEW, "global reject-new still set after the clear"
    await check_orders([0, first_session, 6], "forward", "after the global clear")
    await tb.read_state(config)
    finish(tb, plan)


@cocotb.test()
async def age_expiry(dut):
    config = standard_config(sessions=8, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=77)
    plan = FaultPlan()
    plan.age_timeout = True
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)
    timeout = 1500
    await tb.write(msg.REG_AGE_TIMEOUT, timeout)
    assert await tb.read(msg.REG_AGE_TIMEOUT) == timeout, "AGE_TIMEOUT does not read back"

    # Leave orders on accounts 1 to 3 unanswered, acknowledge the one on 4 and reject the one on 5
    start = even(tb.cycle + 40)
    plans = {1: (0, None), 4: (100, msg.ACK), 2: (200, None), 5: (300, msg.EXCH_REJECT), 3: (400, None)}
    orders = {}
    for session, (offset, answer) in sorted(plans.items(), key=lambda item: item[1][0]):
        orders[session] = await client.send_at(client.new(session, 1, msg.BUY, 100, 5), start + offset)
    await tb.cycles(200)
    for session, (offset, answer) in plans.items():
        if answer is not None:
            exchange.send(exchange.feedback(answer, ExchangeOrder(orders[session]), kind=msg.KIND_NEW))
    await tb.drain()

    # Poll REJECT_NEW across every expiry
    await tb.wait_cycle(start + timeout - 60)
    await poll_until(tb, msg.REG_REJECT_NEW, start + 400 + timeout + 100)
    c0 = {session: next(f.first for f in tb.epoch.orders if msg.decode(f.data).session == session)
          for session in plans}
    figures = {}
    for session, (offset, answer) in plans.items():
        account = config.sessions[session].account
        reads = reject_new_reads(tb, account, start)
        expiry = c0[session] + timeout
        set_at = next((cycle for cycle, bit in reads if bit), None)
        if answer is None:
            plan.fault("expired request", account, expiry, expiry + 40)
            figures[account] = None if set_at is None else set_at - expiry
            tb.log.info("account %d: c0 %d, c0 + AGE_TIMEOUT %d, REJECT_NEW first read set in cycle %s (%s after)",
                        account, c0[session], expiry, set_at, figures[account])
            early = [cycle for cycle, bit in reads if bit and cycle < expiry]
            late = [cycle for cycle, bit in reads if not bit and cycle >= expiry + 40]
            assert set_at is not None, f"account {account} never went into reject-new"
            assert not early, f"account {account} in reject-new in cycle {early[0]}, before c0 + AGE_TIMEOUT"
            assert not late, f"account {account} not in reject-new in cycle {late[0]}, 40 after c0 + AGE_TIMEOUT"
        else:
            assert set_at is None, f"account {account} with an answered order went into reject-new at {set_at}"
    tb.log.info("reject-new set this many cycles after c0 + AGE_TIMEOUT, by account: %s", figures)

    # Check that answered orders never expire
    await tb.wait_cycle(start + 3 * timeout)
    bits = await tb.read(msg.REG_REJECT_NEW)
    assert bits & 0x3E == 0x0E, f"REJECT_NEW reads 0x{bits:x} long after every timeout"
    entries = await read_log(tb)
    assert [(e[0], e[3]) for e in entries] == [(CAUSE_EXPIRED, account) for account in (1, 2, 3)], (
        f"log after the expiries: {entries}"
    )
    results = {}
    for session in plans:
        message = client.send(client.new(session, 1, msg.SELL, 100, 5))
        await tb.drain()
        results[session] = outcome(tb, message)
    tb.log.info("orders after the expiries: %s", results)
    assert results == {1: msg.REJECT_NEW, 2: msg.REJECT_NEW, 3: msg.REJECT_NEW, 4: "forward", 5: "forward"}
    await tb.read_state(config)
    finish(tb, plan)


def end_of_tables(tb, backdoor):
    """(label, RAM, word, column) of an entry at the end of every table and bank."""
    last_session = tb.num_sessions - 1
    places = []
    for bank in (0, 1):
        places.append((f"session bank {bank}", *reference_ram("session", bank, last_session), 1))
        places.append((f"instrument bank {bank}", *reference_ram("instrument", bank, tb.num_instruments - 1), 3))
        places.append((f"account bank {bank}", *reference_ram("account", bank, last_session), 7))
    places.append(("inbound sequence", INBOUND_SEQ_RAM, last_session, 0))
    places.append(("throttle", THROTTLE_RAM, last_session, 1))
    places.append(("exposure", EXPOSURE_RAM, last_session, 7))
    for bank in (0, 1):
        ways = backdoor.columns(position_ram(bank)) // 7
        sets = tb.num_instruments // (2 * ways)
        places.append((f"position bank {bank}", position_ram(bank), sets - 1, 7 * (ways - 1) + 1))
    places.append(("order data", ORDER_DATA_RAM, tb.num_orders - 1, 7))
    for bank in range(4):
        ways = backdoor.columns(key_ram(bank)) // 2
        buckets = 2 * tb.num_orders // (4 * ways)
        places.append((f"order key bank {bank}", key_ram(bank), buckets - 1, 2 * (ways - 1) + 1))
    places.append(("free-slot list", FREE_LIST_RAM, tb.num_orders - 1, 0))
    places.append(("age queue", AGE_QUEUE_RAM, backdoor.depth(AGE_QUEUE_RAM) - 1, 0))
    places.append(("feedback sequence", FEEDBACK_SEQ_RAM, last_session, 0))
    for stream, name in enumerate(("exchange", "client")):
        places.append((f"{name} sequence", egress_seq_ram(stream), last_session, 0))
    return places


@cocotb.test()
async def scrub_period(dut):
    config = standard_config(sessions=4, instruments=4, instrument=lambda: Instrument(max_quantity=1 << 31))
    requirement = 1 << 20
    tb = await bring_up(dut, config, seed=80, watchdog_cycles=requirement + 400_000)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)

    # Rest one large acknowledged order for the fills
    order = client.send(client.new(1, 2, msg.BUY, 10, 1_000_000_000))
    await tb.drain()
    book = ExchangeOrder(order)
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()

    # Hold m_client, leave rejects stuck on it and keep s_fb at full rate
    tb.set_backpressure(client=held())
    for session in (0, 2, 3):
        client.send(client.new(session, 7, msg.BUY, 10, 1))
    state = {"running": True}
    feeding = cocotb.start_soon(feed(tb, exchange, book, state))
    await tb.cycles(200)

    # Plant one error at the end of every table and bank
    plants = []
    for label, path, address, column in end_of_tables(tb, backdoor):
        plants.append(await plant(tb, backdoor, label, path, address, column, [tb.rng.randrange(CODE_BITS)]))
    start = tb.cycle

    # Poll the planted words until every one reads back corrected
    step = 1024
    next_report = start + (1 << 17)
    while tb.cycle < start + requirement + (1 << 16):
        await tb.cycles(step)
        for planted in plants:
            if planted.fixed is None:
                if backdoor.peek(planted.path, planted.address, planted.column) == planted.original:
                    planted.fixed = tb.cycle
        left = [planted.label for planted in plants if planted.fixed is None]
        if tb.cycle >= next_report:
            tb.log.info("cycle %d: %d of %d planted errors corrected, %d fills so far",
                        tb.cycle - start, len(plants) - len(left), len(plants), len(tb.epoch.feedback))
            next_report += 1 << 17
        if not left:
            break
    state["running"] = False
    await feeding
    tb.set_backpressure()
    await tb.drain(limit=100_000)

    # Report the figure of every table
    for planted in plants:
        if planted.fixed is None:
            stored = backdoor.peek(planted.path, planted.address, planted.column)
            kept = stored == planted.original ^ 1 << planted.bits[0]
            figure = "not corrected, " + ("the planted flip is still stored" if kept else "word rewritten")
        else:
            figure = f"{planted.fixed - planted.cycle} cycles"
            plan.count(planted.cycle, "CNT_ECC_SINGLE")
        tb.log.info("%-20s %s (word %d, resolution %d cycles)", planted.label, figure, planted.address, step)
    slow = [planted.label for planted in plants
            if planted.fixed is None or planted.fixed - planted.cycle > requirement]
    worst = max((planted.fixed - planted.cycle for planted in plants if planted.fixed is not None), default=None)
    tb.log.info("longest time to correction %s cycles, requirement %d", worst, requirement)
    gaps = [b.first - a.first for a, b in zip(tb.epoch.feedback, tb.epoch.feedback[1:])]
    tb.log.info("%d fills, %d of them eight cycles after the previous one", len(tb.epoch.feedback), gaps.count(8))
    single = await tb.read(counter_address("CNT_ECC_SINGLE"))
    tb.log.info("CNT_ECC_SINGLE %d for %d planted errors", single, len(plants))
    await tb.read_state(config)
    finish(tb, plan)
    assert not slow, f"not corrected within {requirement} cycles: {slow}"


def held():
    while True:
        yield True


async def feed(tb, exchange, book, state):
    """Fills of one lot on an order, kept queued so that s_fb takes one every eight cycles."""
    while state["running"]:
        if tb.fb_source.count() < 3:
            exchange.send(exchange.feedback(msg.FILL, book, price=10, quantity=1))
        await tb.cycles(4)


@cocotb.test()
async def ecc_count_per_word(dut):
    config = standard_config(sessions=4, instruments=4)
    tb = await bring_up(dut, config, seed=78)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    places = {place[0]: place for place in end_of_tables(tb, backdoor)}
    groups = [[f"order key bank {bank}" for bank in range(4)], ["position bank 0", "position bank 1"]]

    # Plant errors at one index of sibling banks, so the scrubber corrects them together
    counted = []
    for group in groups:
        before = await tb.read(counter_address("CNT_ECC_SINGLE"))
        plants = [await plant(tb, backdoor, *places[label], [tb.rng.randrange(CODE_BITS)]) for label in group]
        fixes = [await scrub_fix(tb, backdoor, planted, 1 << 20) for planted in plants]
        await tb.cycles(64)
        # Count each error once it reads back corrected, because the first
        # plant can fall in the cycle of the read before it
        for fixed in fixes:
            plan.count(fixed, "CNT_ECC_SINGLE")
        after = await tb.read(counter_address("CNT_ECC_SINGLE"))
        counted.append(after - before)
        tb.log.info("%d errors in %s corrected by cycles %s; CNT_ECC_SINGLE rose by %d",
                    len(plants), ", ".join(group), fixes, after - before)
    expected = [len(group) for group in groups]
    assert counted == expected, f"CNT_ECC_SINGLE rose by {counted} for {expected} corrected errors"
    await tb.read_state(config)
    finish(tb, plan)
