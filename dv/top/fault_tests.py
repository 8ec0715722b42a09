"""Table errors, fail-closed behaviour and recovery."""

import cocotb
from cocotb.triggers import FallingEdge, Timer

from harness import (
    Account,
    GateConfig,
    Instrument,
    Session,
    TestbenchError,
    account_words,
    bring_up,
    session_words,
    standard_config,
)
from model import messages as msg
from model.ptr_model import PtrModel, key_log_entry
from model.scoreboard import APB_EVENT, Scoreboard
from traffic import Client, Exchange, ExchangeOrder, RandomRequests
from dv.common.ram_backdoor import ram_backdoor

# Words per row of the reference tables, each row its own ptr_ram
REF_ROW_DEPTH = 2048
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
    return f"u_ref.u_{name}.g_bank[{bank}].g_row[{index // REF_ROW_DEPTH}].u_ram", index % REF_ROW_DEPTH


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

    def words(self, path):
        """Backdoor of the ptr_ram at path, which holds 39-bit code words side by side."""
        try:
            return ram_backdoor(self.ram(path))
        except AttributeError as error:
            raise TestbenchError(f"backdoor: {path} keeps its words in flops that are not visible") from error

    def cell(self, path, address, column):
        """Signal-like handle of one code word."""
        return self.words(path).field(address, CODE_BITS * column, CODE_BITS)

    def columns(self, path):
        """Code words per RAM word; the pad bits are fewer than one code word."""
        return self.words(path).width // CODE_BITS

    def depth(self, path):
        return self.words(path).depth

    def peek(self, path, address, column):
        return self.cell(path, address, column).value.to_unsigned()

    def flip(self, path, address, column, bits):
        """Invert some bits of one code word; return the word as it was."""
        handle = self.cell(path, address, column)
        word = handle.value.to_unsigned()
        mask = 0
        for bit in bits:
            mask |= 1 << bit
        handle.value = word ^ mask
        return word

    def find_order(self, session, clord, slots, skip=()):
        """Data slot of an open order, found by its session and client order ID words."""
        for slot in range(slots):
            if slot in skip:
                continue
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
        self.position_errors = {}
        self.reference_errors = {}
        self.age_timeout = False
        self.live_snapshots = False
        self.deferred_clears = {}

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

    def poison(self, table, index, start, end, banks):
        """An uncorrectable session or account entry from start to end in key banks (1 active, 0 shadow)."""
        self.reference_errors.setdefault((table, index), []).append((start, end, set(banks)))

    def reference_poisoned(self, table, index, cycle, bank):
        for start, end, banks in self.reference_errors.get((table, index), []):
            if start <= cycle and (end is None or cycle <= end) and bank in banks:
                return True
        return False

    def defer_clear(self, write_cycle, effect_cycle, status):
        """Apply the clear-way command written in write_cycle at the point in the order table's ops it took."""
        self.deferred_clears[write_cycle] = status
        self.at(effect_cycle, lambda board: board.apply_clear(write_cycle))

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
        self.outcome_stamp = False

    def read_sequence(self, table, session, account, earliest, latest):
        # An outcome of a frame whose own session entry is uncorrectable has no known account
        if self.outcome_stamp and self.plan.reference_poisoned(msg.TBL_SESSION, session, earliest + 2, 1):
            account = None
        return super().read_sequence(table, session, account, earliest, latest)

    def arrive(self, frame, c0):
        # A frame whose own session entry is uncorrectable takes no sequence number
        message = msg.decode(frame.data)
        if self.frame_reason(frame) is None and self.plan.reference_poisoned(msg.TBL_SESSION, message.session,
                                                                             c0 + 1, 1):
            self.counters["CNT_ORD_RX"] = (self.counters["CNT_ORD_RX"] + 1) & msg.MASK32
            # Its inbound entry is still read, and an error there has no known account
            if message.session < self.num_sessions:
                self.read_sequence(msg.TBL_INBOUND_SEQ, message.session, None, c0 - 1, c0 + 25)
            return msg.TABLE_ERROR
        return super().arrive(frame, c0)

    def session_entry_uncorrectable(self, session, cycle):
        return self.plan.reference_poisoned(msg.TBL_SESSION, session, cycle, 1)

    def check_order(self, message, c0, bank):
        reasons = super().check_order(message, c0, bank)
        if message.type not in (msg.NEW, msg.REPLACE):
            return reasons
        account = bank.session(message.session).account

        # Reject on an uncorrectable account entry, read in c4
        if self.plan.reference_poisoned(msg.TBL_ACCOUNT, account, c0 + 4, 1):
            return [msg.TABLE_ERROR]

        # Reject on a poisoned exposure entry, read in c12, until the restore's busy bit clears
        for start, end in self.plan.poisoned.get(account, []):
            if c0 + 12 < start or (end is not None and c0 > end):
                continue
            if end is not None and c0 + 48 > end:
                return [msg.TABLE_ERROR] + reasons
            return [msg.TABLE_ERROR]

        # Reject on a poisoned position entry, read in c12, until the host rewrites it
        window = self.plan.position_errors.get((account, message.instrument))
        if window is not None and c0 + 12 >= window[0] and (window[1] is None or c0 <= window[1]):
            return [msg.TABLE_ERROR]

        # Reject on an instrument entry with a double-bit error, read in c3, later rewritten as disabled
        planted = self.plan.instrument_errors.get(message.instrument)
        if planted is not None and c0 + 3 > planted[0]:
            lower = [reason for reason in reasons if reason is not None and reason < msg.BAD_INSTRUMENT]
            # The read that finds the error rejects with table error, which comes before a kill or reject-new
            if lower and c0 < planted[1] and min(lower) > msg.TABLE_ERROR:
                return lower + [msg.TABLE_ERROR]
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
        self.clear_windows = {}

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

    def check_output(self, *args):
        self.model.outcome_stamp = True
        try:
            super().check_output(*args)
        finally:
            self.model.outcome_stamp = False

    def apply_clear(self, write_cycle):
        index, way = self.clear_windows.pop(write_cycle)
        self.model.note(f"clear way {index}/{way} written in cycle {write_cycle} takes effect in cycle {self.now}")
        self.model.clear_way(index, way)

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
        if op == msg.OP_CLEAR_WAY and cycle in self.plan.deferred_clears:
            self.tbl_status = self.plan.deferred_clears[cycle]
            self.clear_windows[cycle] = (index, (self.tbl_key or 0) & 0xFFFF)
            return
        live = self.plan.live_snapshots and op in (msg.OP_SNAPSHOT, msg.OP_RESTORE) and table == msg.TBL_EXPOSURE
        if not live:
            super().table_command(value, cycle)
            self.snapshot_read = None
            if op == msg.OP_READ and self.plan.reference_poisoned(table, index, cycle, bank):
                self.tbl_status = msg.STATUS_UNCORRECTABLE
                self.tbl_known = [False] * 8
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


# Sequence entry errors

CAUSE_UNMATCHED = 0x04
CAUSE_SLOT_LOST = 0x08

SEQUENCE_RAMS = {
    msg.TBL_INBOUND_SEQ: INBOUND_SEQ_RAM,
    msg.TBL_FEEDBACK_SEQ: FEEDBACK_SEQ_RAM,
    msg.TBL_EXCHANGE_SEQ: egress_seq_ram(0),
    msg.TBL_CLIENT_SEQ: egress_seq_ram(1),
}

# Flip two check bits where the number must read back unchanged. The
# outbound tables get a data bit instead of one of them, so that a stamp
# shows the number as read.
SEQUENCE_FLIPS = {
    msg.TBL_INBOUND_SEQ: [33, 36],
    msg.TBL_FEEDBACK_SEQ: [32, 37],
    msg.TBL_EXCHANGE_SEQ: [4, 35],
    msg.TBL_CLIENT_SEQ: [6, 34],
}

SEQUENCE_SESSION, SEQUENCE_SIBLING, SEQUENCE_ACCOUNT = 6, 7, 3
TRADING_SESSIONS = range(6)


def sequence_config():
    return standard_config(
        sessions=8,
        instruments=8,
        instrument=lambda: Instrument(low=50, high=5000, max_quantity=500),
        account=lambda: Account(max_notional=2_000_000),
    )


def outbound_count(tb, table, session):
    """Frames of a session seen so far on the stream that a table numbers."""
    stream = "m_exch" if table == msg.TBL_EXCHANGE_SEQ else "m_client"
    return sum(1 for frame in tb.epoch.outputs[stream] if msg.decode(frame.data).session == session)


def number_as_read(tb, backdoor, table, session, bits, expected):
    """Number that a reader takes from a sequence entry after the planned flips.

    The stored word of a table is its number or the number minus one, so the
    offset is taken from the stored word and the number the testbench expects.
    """
    stored = backdoor.peek(SEQUENCE_RAMS[table], session, 0) & DATA_MASK
    offset = (expected - stored) & DATA_MASK
    if offset not in (0, 1):
        raise TestbenchError(f"table {table} entry {session} stores {stored}, expected number {expected}")
    flipped = stored
    for bit in bits:
        if bit < 32:
            flipped ^= 1 << bit
    return (flipped + offset) & DATA_MASK


async def plant_sequence(tb, backdoor, plan, table, session, expected):
    bits = SEQUENCE_FLIPS[table]
    as_read = number_as_read(tb, backdoor, table, session, bits, expected)
    planted = await plant(tb, backdoor, f"table {table} entry {session}", SEQUENCE_RAMS[table], session, 0, bits)
    plan.at(planted.cycle, lambda board: board.model.plant_sequence_error(table, session, as_read))
    tb.log.info("table %d entry of session %d reads as %d (expected number %d)", table, session, as_read, expected)
    return planted, as_read


class Checks:
    """Failed expectations, logged as they occur and raised together at the end."""

    def __init__(self, tb):
        self.tb = tb
        self.failed = []

    def expect(self, condition, text):
        if not condition:
            self.failed.append(text)
            self.tb.log.error("check: %s", text)
        return condition

    def finish(self, plan):
        try:
            finish(self.tb, plan)
        except AssertionError as error:
            self.failed.append(str(error))
        if self.failed:
            raise AssertionError(f"{len(self.failed)} checks failed, first: {self.failed[0]}")


async def first_beat(tb, stream, session, limit=400):
    """Return once the first beat of a frame of the session has been taken on an input stream.

    Errors are planted in that cycle, so that a scrubber pass is unlikely to
    find them before the frame reads its entry.
    """
    start = tb.cycle
    while True:
        frame = tb.partial.get(stream)
        if frame is not None and len(frame.beats) == 1 and frame.beats[0][0] >> 32 & 0xFFFF == session:
            return frame.beats[0][3]
        if tb.cycle - start > limit:
            raise TestbenchError(f"no {stream} frame of session {session} within {limit} cycles")
        await tb.cycle_event.wait()


def first_set(reads):
    return next((cycle for cycle, bit in reads if bit), None)


async def restore_exposure(tb, account):
    """Snapshot an exposure entry and restore it as read."""
    status, words = await tb.table_read(msg.TBL_EXPOSURE, account, op=msg.OP_SNAPSHOT)
    assert status == msg.STATUS_OK, f"snapshot of account {account} returned status {status}"
    for word, value in enumerate(words):
        await tb.write(msg.REG_TBL_DATA + 4 * word, value)
    tb.tbl_data = list(words)
    status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
    assert status == msg.STATUS_OK, f"restore of account {account} returned status {status}"


async def quiesce(tb, background, exchange):
    """Stop the traffic and wait until the exchange has nothing left to answer."""
    await background.stop()
    while True:
        await tb.drain(limit=40_000)
        last_feedback = max((frame.last for frame in tb.epoch.feedback), default=None)
        # An answer can leave during the drain's own settling time, so drain again after it
        if not exchange.busy() and (last_feedback is None or tb.cycle - last_feedback > 40):
            break
        while exchange.busy():
            await tb.cycles(32)
    last_order = max((frame.first for frame in tb.epoch.orders), default=None)
    tb.log.info("traffic stopped by cycle %d (last s_ord first beat %s, last s_fb last beat %s)",
                tb.cycle, last_order, last_feedback)


def outcome_since(tb, message, since):
    """Outcome of a request sent after a cycle, told apart from earlier requests with its number or ID."""
    for frame in tb.epoch.outputs["m_client"]:
        data = frame.data
        if frame.first > since and data[2] == msg.REJECT and data[22] == message.type \
                and msg.decode(data).session == message.session and msg.field_u32(data, 24) == message.seq \
                and msg.field_u32(data, 12) == message.clord:
            return data[21]
    for frame in tb.epoch.outputs["m_exch"]:
        sent = msg.decode(frame.data)
        if frame.first > since and not frame.generated \
                and (sent.type, sent.session, sent.clord) == (message.type, message.session, message.clord):
            return "forward"
    return None


async def wait_outcomes(tb, messages, since, limit=4000):
    """Wait for the outcome of each request, with other traffic still running."""
    start = tb.cycle
    while any(outcome_since(tb, message, since) is None for message in messages):
        if tb.cycle - start > limit:
            raise TestbenchError(f"no outcome for {len(messages)} requests within {limit} cycles")
        await tb.cycles(8)
    return [outcome_since(tb, message, since) for message in messages]


async def check_orders(tb, checks, client, sessions, expected, label, instrument=1):
    since = tb.cycle
    sent = [client.send(client.new(session, instrument, msg.BUY, 100, 5)) for session in sessions]
    results = await wait_outcomes(tb, sent, since)
    tb.log.info("%s: orders from sessions %s gave %s", label, list(sessions), results)
    checks.expect(results == [expected] * len(sent), f"{label}: orders gave {results}, expected {expected}")


async def sequence_error(dut, table, seed):
    config = sequence_config()
    tb = await bring_up(dut, config, seed=seed)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    session, sibling, account = SEQUENCE_SESSION, SEQUENCE_SIBLING, SEQUENCE_ACCOUNT
    exchange = ManualExchange(tb, tb.rng, manual=(session, sibling), delay=(4, 60), reject_new=0.05, fill=0.5)
    requests = RandomRequests(client, subset(config, TRADING_SESSIONS, range(6)), tb.rng, tb.num_sessions,
                              tb.num_instruments, book=exchange.book, cancel=0.05, replace=0.05, malformed=0.02)

    # Rest one order on the faulted session, left unacknowledged in the feedback case
    resting = client.send(client.new(session, 7, msg.BUY, 100, 20))
    await tb.drain()
    book = ExchangeOrder(resting)
    if table != msg.TBL_FEEDBACK_SEQ:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        await tb.drain()

    # Start traffic on the other accounts
    background = Background(tb, client, requests)
    await tb.cycles(300)

    # Send the message that reads the entry and plant the error as its first beat arrives
    if table == msg.TBL_INBOUND_SEQ:
        expected = client.next_seq(session)
    elif table == msg.TBL_FEEDBACK_SEQ:
        expected = exchange.seq.get(session, 1)
    else:
        expected = outbound_count(tb, table, session) + 1
    since = tb.cycle
    if table == msg.TBL_FEEDBACK_SEQ:
        reader = exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW)
        exchange.send(reader)
    elif table == msg.TBL_CLIENT_SEQ:
        # A collar reject leaves on m_client and advances the inbound number
        reader = client.send(client.new(session, 7, msg.BUY, 9000, 5))
    else:
        reader = client.send(client.new(session, 7, msg.BUY, 100, 5), advance=table != msg.TBL_INBOUND_SEQ)
    await first_beat(tb, "s_fb" if table == msg.TBL_FEEDBACK_SEQ else "s_ord", session)
    planted, as_read = await plant_sequence(tb, backdoor, plan, table, session, expected)
    await poll_until(tb, reject_new_address(account), planted.cycle + 120)

    # Find the reading frame and when the account went into reject-new
    frames = tb.epoch.feedback if table == msg.TBL_FEEDBACK_SEQ else tb.epoch.orders
    frame = next(f for f in frames if f.first >= since and msg.decode(f.data).session == session)
    start = frame.last if table == msg.TBL_FEEDBACK_SEQ else frame.first
    reads = reject_new_reads(tb, account, planted.cycle)
    set_at = first_set(reads)
    tb.log.info("reading frame %s in cycle %d; REJECT_NEW first read set in cycle %s (%s cycles after)",
                "last beat" if table == msg.TBL_FEEDBACK_SEQ else "c0", start, set_at,
                None if set_at is None else set_at - start)
    checks.expect(set_at is not None, f"account {account} not in reject-new after the table {table} error")
    early = [cycle for cycle, bit in reads if bit and cycle < start]
    checks.expect(not early, f"account {account} in reject-new in cycles {early[:4]}, before the reading frame")

    # Check the outcome of the reading message
    if table == msg.TBL_FEEDBACK_SEQ:
        tb.log.info("feedback frame with sequence %d applied to an uncorrectable entry", reader.seq)
    else:
        result = (await wait_outcomes(tb, [reader], since))[0]
        wanted = {msg.TBL_INBOUND_SEQ: msg.TABLE_ERROR, msg.TBL_EXCHANGE_SEQ: "forward",
                  msg.TBL_CLIENT_SEQ: msg.PRICE_COLLAR}[table]
        tb.log.info("reading message gave %s, expected %s", result, wanted)
        checks.expect(result == wanted, f"reading message gave {result}, expected {wanted}")
    if table in (msg.TBL_EXCHANGE_SEQ, msg.TBL_CLIENT_SEQ):
        stream = "m_exch" if table == msg.TBL_EXCHANGE_SEQ else "m_client"
        stamped = [(f.first, msg.decode(f.data).seq) for f in tb.epoch.outputs[stream]
                   if f.first > planted.cycle and msg.decode(f.data).session == session]
        left = stamped[0][0] if stamped else None
        stamped = [number for _, number in stamped]
        tb.log.info("%s numbers of session %d after the error: %s; first beat in cycle %s, "
                    "REJECT_NEW first read set %s cycles after it", stream, session, stamped, left,
                    None if set_at is None or left is None else set_at - left)
        checks.expect(stamped[:1] == [as_read],
                      f"{stream} stamped {stamped[:1]}, expected the number as read {as_read}")

    # Check that the account rejects new orders and the others still trade
    await check_orders(tb, checks, client, (session, sibling), msg.REJECT_NEW, "faulted account")
    await check_orders(tb, checks, client, (0, 2, 4), "forward", "other accounts")

    # Check the log entry
    entries = await read_log(tb)
    found = [(cause, logged, scope, owner, index) for cause, logged, scope, owner, index, _ in entries]
    checks.expect(found == [(CAUSE_UNCORRECTABLE, table, 0, account, session)], (
        f"log entries {found}, expected cause 0x02 table {table} global 0 account {account} entry {session}"
    ))
    double = await tb.read(counter_address("CNT_ECC_DOUBLE"))
    tb.log.info("CNT_ECC_DOUBLE %d after the error", double)

    # Recover the account: arm, rewrite the entry, restore its exposure, clear
    await quiesce(tb, background, exchange)
    await recover_command(tb, msg.RECOVER_ARM | account << 16)
    if table == msg.TBL_INBOUND_SEQ:
        await tb.table_write(table, session, [client.next_seq(session)] + [0] * 7)
    else:
        await tb.write(msg.REG_SESSION_RESET, session)
        await tb.wait_idle()
        client.seq[session] = 1
        exchange.seq[session] = 1
    await restore_exposure(tb, account)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    checks.expect(refused == 0, f"clear of account {account} refused after the rewrite and restore")
    await tb.cycles(40)
    await check_orders(tb, checks, client, (session, sibling), "forward", "after the recovery")
    await tb.drain()
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def seq_error_inbound(dut):
    await sequence_error(dut, msg.TBL_INBOUND_SEQ, 91)


@cocotb.test()
async def seq_error_feedback(dut):
    await sequence_error(dut, msg.TBL_FEEDBACK_SEQ, 92)


@cocotb.test()
async def seq_error_outbound(dut):
    await sequence_error(dut, msg.TBL_EXCHANGE_SEQ, 93)


@cocotb.test()
async def seq_error_outbound_client(dut):
    await sequence_error(dut, msg.TBL_CLIENT_SEQ, 94)


@cocotb.test()
async def seq_error_scrub(dut):
    config = sequence_config()
    tb = await bring_up(dut, config, seed=95)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, delay=(4, 60), reject_new=0.05, fill=0.5)
    requests = RandomRequests(client, subset(config, TRADING_SESSIONS, range(6)), tb.rng, tb.num_sessions,
                              tb.num_instruments, book=exchange.book, cancel=0.05, replace=0.05, malformed=0.02)
    background = Background(tb, client, requests)
    await tb.cycles(300)

    # Plant one error in each table, on sessions that carry no traffic
    quiet = {table: tb.num_sessions - 1 - number for number, table in enumerate(msg.SEQUENCE_TABLES)}
    plants = {}
    for table, session in quiet.items():
        plants[table] = await plant_sequence(tb, backdoor, plan, table, session, 1)

    # Wait for the scrubber to rewrite each entry with its data as read, polling STATUS meanwhile
    limit = 3 * 64 * tb.num_sessions + 1000
    first_plant = min(planted.cycle for planted, _ in plants.values())
    watching = {"running": True}

    async def watch_status():
        while watching["running"]:
            await tb.read(msg.REG_STATUS)

    polling = cocotb.start_soon(watch_status())
    fixes = await scrub_rewrites(tb, backdoor, [planted for planted, _ in plants.values()], limit)
    await tb.cycles(24)
    watching["running"] = False
    await polling
    status_reads = [(r.cycle, r.data >> 3 & 1) for r in tb.epoch.apb
                    if not r.write and r.addr == msg.REG_STATUS and r.cycle >= first_plant]
    set_at = first_set(status_reads)
    first_fix = min((fix for fix in fixes if fix is not None), default=None)
    tb.log.info("global reject-new first read set in cycle %s; first rewrite in cycle %s", set_at, first_fix)
    if first_fix is not None:
        checks.expect(set_at is not None and set_at <= first_fix + 18,
                      f"global reject-new read set in cycle {set_at}, first rewrite in cycle {first_fix}")
    for (table, (planted, _)), fix in zip(plants.items(), fixes):
        if not checks.expect(fix is not None, f"table {table} entry {quiet[table]} not rewritten in {limit} cycles"):
            fix = tb.cycle
        plan.at(fix, lambda board, table=table, session=quiet[table], start=planted.cycle, fix=fix:
                board.model.scrub_sequence_error(table, session, start, fix + 16))
        tb.log.info("table %d entry %d rewritten in cycle %d, %d after the flip",
                    table, quiet[table], fix, fix - planted.cycle)
    await tb.cycles(40)
    status = await tb.read(msg.REG_STATUS)
    checks.expect(status & msg.STATUS_GLOBAL_REJECT_NEW, "scrubbed sequence errors did not set global reject-new")
    await check_orders(tb, checks, client, (0, 3, 6), msg.REJECT_NEW, "in global reject-new")

    # Check one log entry per table, each global and naming the session
    entries = await read_log(tb)
    found = sorted((cause, table, scope, index) for cause, table, scope, _, index, _ in entries)
    wanted = sorted((CAUSE_UNCORRECTABLE, table, 1, session) for table, session in quiet.items())
    checks.expect(found == wanted, f"log entries {found}, expected {wanted}")

    # Clear global reject-new and trade again
    await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
    checks.expect(refused == 0, "global clear refused after the scrubbed errors")
    await tb.cycles(40)
    await check_orders(tb, checks, client, (0, 3, 6), "forward", "after the global clear")
    await quiesce(tb, background, exchange)
    for table, session in quiet.items():
        status, words = await tb.table_read(table, session, words=1)
        tb.log.info("table %d entry %d reads %s after the scrub", table, session, words)
    await tb.read_state(config)
    checks.finish(plan)


async def scrub_rewrites(tb, backdoor, plants, limit):
    """Cycles in which planted double-bit errors are first rewritten."""
    start = tb.cycle
    stored = []
    for planted in plants:
        flipped = planted.original
        for bit in planted.bits:
            flipped ^= 1 << bit
        stored.append(flipped)
    fixes = [None] * len(plants)
    while None in fixes and tb.cycle - start <= limit:
        await tb.cycles(1)
        for number, planted in enumerate(plants):
            if fixes[number] is None and backdoor.peek(planted.path, planted.address, planted.column) != stored[number]:
                fixes[number] = tb.cycle
    return fixes


# Order-key ways

def key_image(tb, backdoor):
    """Every stored code word of the order key table, by (bank, bucket, column)."""
    image = {}
    for bank in range(msg.KEY_BANKS):
        path = key_ram(bank)
        columns = backdoor.columns(path)
        words = backdoor.words(path)
        for bucket in range(tb.num_orders // 8):
            stored = words.read(bucket)
            for column in range(columns):
                image[(bank, bucket, column)] = stored >> (CODE_BITS * column) & CODE_MASK
    return image


def changed_ways(before, after):
    """(bank, bucket, way) of every way whose words differ between two images."""
    return sorted({(bank, bucket, column // 2) for (bank, bucket, column), word in after.items()
                   if before[(bank, bucket, column)] != word})


def way_index(tb, bank, bucket):
    return bank * (tb.num_orders // 8) + bucket


class KeyPlace:
    """Where one order's key and data are stored, found by entering the order alone."""

    def __init__(self, tb, backdoor, before, after, message):
        ways = changed_ways(before, after)
        if len(ways) != 1:
            raise TestbenchError(f"entering order {message.session}/{message.clord} changed key ways {ways}")
        self.bank, self.bucket, self.way = ways[0]
        self.index = way_index(tb, self.bank, self.bucket)
        self.slot = backdoor.find_order(message.session, message.clord, tb.num_orders)
        self.words = [after[(self.bank, self.bucket, 2 * self.way + word)] for word in range(2)]
        self.empty = [before[(self.bank, self.bucket, 2 * self.way + word)] for word in range(2)]
        self.spare = next((way for way in range(msg.KEY_WAYS) if way != self.way and
                           [after[(self.bank, self.bucket, 2 * way + word)] for word in range(2)] == self.empty),
                          None)
        clord_words = [word for word in range(2) if self.words[word] & DATA_MASK == message.clord]
        if len(clord_words) != 1:
            raise TestbenchError(f"no single key word holds client order ID {message.clord}: "
                                 f"{[hex(word) for word in self.words]}")
        self.clord_word = clord_words[0]
        tb.log.info("order %d/%d: key in bank %d bucket %d way %d (index %d), data slot %d, key words %s",
                    message.session, message.clord, self.bank, self.bucket, self.way, self.index, self.slot,
                    [hex(word) for word in self.words])

    def tell(self, plan, message):
        index, way, slot, key = self.index, self.way, self.slot, (message.session, message.clord)
        plan.at(0, lambda board: board.model.place_key(index, way, *key))
        plan.at(0, lambda board: board.model.order_slots.__setitem__(slot, key))


async def enter_located(tb, backdoor, client, exchange, session, side):
    """Enter and acknowledge one order with no other traffic, and find its key way and data slot."""
    before = key_image(tb, backdoor)
    message = client.send(client.new(session, 7, side, 100, 20))
    await tb.drain()
    book = ExchangeOrder(message)
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    place = KeyPlace(tb, backdoor, before, key_image(tb, backdoor), message)
    return message, book, place


async def read_poisoned(tb, checks, backdoor, client, plan, place, session, message, slot_readable):
    """Plant an error in a key way, read it with a cancel of its order and return the log entries."""
    word = place.clord_word if slot_readable else 1 - place.clord_word
    since = tb.cycle
    cancel = client.send(client.cancel(session, message.clord))
    await first_beat(tb, "s_ord", session)
    planted = await plant(tb, backdoor, "order key way", key_ram(place.bank), place.bucket,
                          2 * place.way + word, [3, 17])
    plan.at(planted.cycle, lambda board: board.model.plant_key_error(place.index, place.way, slot_readable))
    await poll_until(tb, msg.REG_STATUS, planted.cycle + 120)
    reason = (await wait_outcomes(tb, [cancel], since))[0]
    frame = next(f for f in tb.epoch.orders if f.first >= since and msg.decode(f.data).session == session)
    status_reads = [(r.cycle, r.data >> 3 & 1) for r in tb.epoch.apb
                    if not r.write and r.addr == msg.REG_STATUS and r.cycle >= planted.cycle]
    set_at = first_set(status_reads)
    tb.log.info("cancel c0 %d gave %s; global reject-new first read set in cycle %s (%s cycles after c0)",
                frame.first, reason, set_at, None if set_at is None else set_at - frame.first)
    checks.expect(reason == msg.TABLE_ERROR,
                  f"cancel reading the poisoned way gave {reason}, expected table error")
    checks.expect(set_at is not None, "global reject-new not set after the key error")
    entries = await read_log(tb)
    by_cancel = [entry for entry in entries
                 if entry[:3] == (CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY, 1)
                 and entry[4] == key_log_entry([(place.index, place.way)])
                 and frame.first - 4 <= entry[5] <= frame.first + 44]
    found = [entry[:5] for entry in entries]
    checks.expect(by_cancel, f"log entries {found}, expected cause 0x02 table 11 global 1 entry "
                  f"0x{key_log_entry([(place.index, place.way)]):x} "
                  "from the cancel")
    return entries, by_cancel


async def clear_way(tb, index, way):
    await tb.set_window(index, way)
    return await tb.command(msg.table_command(msg.OP_CLEAR_WAY, msg.TBL_ORDER_KEY))


@cocotb.test()
async def clear_way_under_traffic(dut):
    config = sequence_config()
    tb = await bring_up(dut, config, seed=96)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    session, sibling, account = SEQUENCE_SESSION, SEQUENCE_SIBLING, SEQUENCE_ACCOUNT
    exchange = ManualExchange(tb, tb.rng, manual=(session, sibling), delay=(4, 60), reject_new=0.05, fill=0.5)
    requests = RandomRequests(client, subset(config, TRADING_SESSIONS, range(6)), tb.rng, tb.num_sessions,
                              tb.num_instruments, book=exchange.book, cancel=0.05, replace=0.05, malformed=0.02)

    # Enter the two target orders alone and find their key ways and data slots
    target, book, place = await enter_located(tb, backdoor, client, exchange, session, msg.BUY)
    second, second_book, second_place = await enter_located(tb, backdoor, client, exchange, sibling, msg.SELL)
    place.tell(plan, target)
    second_place.tell(plan, second)

    # Poison the word that holds the client order ID, so the slot number stays readable
    background = Background(tb, client, requests)
    await tb.cycles(300)
    entries, by_cancel = await read_poisoned(tb, checks, backdoor, client, plan, place, session, target, True)
    walker = [entry for entry in entries if entry[2] and entry not in by_cancel]

    # Clear the way under traffic, then an empty way and an index past the table
    status = await clear_way(tb, place.index, place.way)
    cleared = [backdoor.peek(key_ram(place.bank), place.bucket, 2 * place.way + word) for word in range(2)]
    tb.log.info("clear way %d/%d: status %d, way now %s (empty ways hold %s)",
                place.index, place.way, status, [hex(w) for w in cleared], [hex(w) for w in place.empty])
    checks.expect(status == msg.STATUS_UNCORRECTABLE,
                  f"clear of the poisoned way returned status {status}, expected 4")
    checks.expect(cleared == place.empty, "cleared way does not read as an empty way")
    if place.spare is not None:
        status = await clear_way(tb, place.index, place.spare)
        tb.log.info("clear of empty way %d/%d: status %d", place.index, place.spare, status)
        checks.expect(status == msg.STATUS_OK, f"clear of an empty way returned status {status}")
    outside = msg.KEY_BANKS * tb.num_orders // 8
    for index, way in ((outside, 0), (place.index, msg.KEY_WAYS)):
        status = await clear_way(tb, index, way)
        tb.log.info("clear of index %d way %d: status %d", index, way, status)
        checks.expect(status == msg.STATUS_BAD_INDEX,
                      f"clear of index {index} way {way} returned status {status}, expected 2")

    # Fill the deleted order, which must find no order
    exchange.send(exchange.feedback(msg.FILL, book, price=100, quantity=5))
    await tb.cycles(120)
    entries = await read_log(tb)
    found = [(cause, scope, owner) for cause, _, scope, owner, _, _ in entries]
    checks.expect((CAUSE_UNMATCHED, 0, account) in found,
                  f"fill of the deleted order logged {found}, expected unmatched")
    walker += [entry for entry in entries if entry[2] and entry[1] == msg.TBL_ORDER_KEY]

    # Poison the slot number word of the second way, so that its clear loses the slot
    entries, by_cancel = await read_poisoned(tb, checks, backdoor, client, plan, second_place, sibling, second,
                                             False)
    walker += [entry for entry in entries if entry[2] and entry not in by_cancel]
    status = await clear_way(tb, second_place.index, second_place.way)
    tb.log.info("clear way %d/%d with its slot number unreadable: status %d",
                second_place.index, second_place.way, status)
    checks.expect(status == msg.STATUS_UNCORRECTABLE,
                  f"clear of the way with an unreadable slot returned status {status}, expected 4")
    exchange.send(exchange.feedback(msg.FILL, second_book, price=100, quantity=5))
    await tb.cycles(120)
    entries = await read_log(tb)
    found = [(cause, scope, owner) for cause, _, scope, owner, _, _ in entries]
    lost = [entry[:5] for entry in entries if entry[0] == CAUSE_SLOT_LOST]
    checks.expect([(entry[1], entry[4]) for entry in lost] == [(msg.TBL_ORDER_KEY, second_place.index)],
                  f"free slot lost entries {lost}, expected one with table 11 entry {second_place.index}")
    checks.expect((CAUSE_UNMATCHED, 0, account) in found,
                  f"fill of the order in the lost slot logged {found}, expected unmatched")
    walker += [entry for entry in entries if entry[2] and entry[1] == msg.TBL_ORDER_KEY]
    for entry in walker:
        plan.fault("order key found by the walker", None, entry[5] - 24, entry[5] + 16)

    # Stop traffic, check the data slot and bring the account back
    await quiesce(tb, background, exchange)
    status, words = await tb.table_read(msg.TBL_ORDER, place.slot)
    tb.log.info("data slot %d after the clear: status %d, word 0 0x%08x",
                place.slot, status, words[0] if words else 0)
    checks.expect(status == msg.STATUS_OK and not words[0] >> 16 & 1,
                  f"data slot {place.slot} read status {status}, or still valid after the clear")
    await recover_command(tb, msg.RECOVER_ARM | account << 16)
    await restore_exposure(tb, account)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    checks.expect(refused == 0, f"clear of account {account} refused after the restore")
    await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
    checks.expect(refused == 0, "global clear refused")
    await tb.cycles(40)

    # Reuse both client order IDs under traffic and find where their keys went
    background = Background(tb, client, requests)
    before = key_image(tb, backdoor)
    since = tb.cycle
    reuses = [client.send(client.new(session, 7, msg.SELL, 120, 10, clord=target.clord)),
              client.send(client.new(sibling, 7, msg.BUY, 110, 10, clord=second.clord))]
    results = await wait_outcomes(tb, reuses, since)
    tb.log.info("new orders reusing IDs %d and %d gave %s", target.clord, second.clord, results)
    checks.expect(results == ["forward", "forward"], f"new orders reusing the deleted orders' IDs gave {results}")
    await quiesce(tb, background, exchange)
    tb.log.info("key ways changed while the IDs were reused: %s", changed_ways(before, key_image(tb, backdoor)))

    # Find the new orders' data slots, passing over the lost slot that still holds the old order
    moved = {}
    for message in reuses:
        if outcome_since(tb, message, since) == "forward":
            slot = backdoor.find_order(message.session, message.clord, tb.num_orders, skip=(second_place.slot,))
            moved[slot] = (message.session, message.clord)

    def relocate(board):
        board.model.order_slots = dict(moved)

    plan.at(tb.cycle, relocate)
    for message in reuses:
        exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(message), kind=msg.KIND_NEW))
    await tb.drain()
    for slot in list(moved) + [second_place.slot]:
        await tb.table_read(msg.TBL_ORDER, slot)
    plan.allow("CNT_ECC_DOUBLE", 8)
    plan.allow("CNT_FAULTS", 8)
    plan.allow("ERRLOG_STATUS", 8)
    await tb.read_state(config)
    checks.finish(plan)


async def measure_scrub_pass(tb, backdoor, plan, path, address):
    """Cycles between two scrub corrections of one word, with the second error planted just after the first fix."""
    fixes = []
    for _ in range(2):
        planted = await plant(tb, backdoor, "spare session entry", path, address, 0, [tb.rng.randrange(32)])
        fixes.append(await scrub_fix(tb, backdoor, planted, 1 << 16))
        plan.count(fixes[-1], "CNT_ECC_SINGLE")
    return fixes[1] - fixes[0]


@cocotb.test()
async def ref_poison_logged_once(dut):
    config = standard_config(
        sessions=12,
        instruments=8,
        instrument=lambda: Instrument(low=50, high=5000, max_quantity=500),
        account=lambda: Account(max_notional=2_000_000),
    )
    tb = await bring_up(dut, config, seed=81)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, delay=(4, 60), fill=0.5)
    requests = RandomRequests(client, subset(config, range(8), range(8)), tb.rng, tb.num_sessions,
                              tb.num_instruments, book=exchange.book, cancel=0.05, replace=0.05, malformed=0.02)
    poisoned_session, account, account_session, spare_session = 10, 4, 8, tb.num_sessions - 1
    active = await active_bank(tb)
    shadow = 1 - active
    global_arm = msg.RECOVER_ARM | 1 << 2
    global_clear = msg.RECOVER_CLEAR | 1 << 2

    async def recover_global():
        await recover_command(tb, global_arm)
        refused = await recover_command(tb, global_clear)
        assert refused == 0, "global clear after an arm was refused"

    async def order(session, advance=True):
        """Send one order and return its reason code or "forward", and its c0."""
        seen = {stream: len(tb.epoch.outputs[stream]) for stream in ("m_exch", "m_client")}
        message = client.send(client.new(session, 1, msg.BUY, 100, 5), advance=advance)
        await tb.drain()
        for frame in tb.epoch.outputs["m_client"][seen["m_client"]:]:
            if frame.data[2] == msg.REJECT and msg.decode(frame.data).session == session:
                return frame.data[21], tb.epoch.orders[-1].first
        for frame in tb.epoch.outputs["m_exch"][seen["m_exch"]:]:
            if not frame.generated and msg.decode(frame.data).clord == message.clord:
                return "forward", tb.epoch.orders[-1].first
        raise TestbenchError(f"no outcome for order {message.clord} of session {session}")

    async def check_quiet(label, logged, double):
        entries = await read_log(tb)
        count = await tb.read(counter_address("CNT_ECC_DOUBLE"))
        tb.log.info("%s: %d new log entries, CNT_ECC_DOUBLE %d", label, len(entries), count)
        assert len(entries) == logged, f"{label}: {len(entries)} new log entries, expected {logged}: {entries}"
        assert count == double, f"{label}: CNT_ECC_DOUBLE is {count}, expected {double}"
        return entries

    # Plant double-bit errors in the session entry in both banks and in the account entry of the shadow bank
    targets = [
        ("session entry, active bank", msg.TBL_SESSION, active, poisoned_session, 0, [3, 17]),
        ("session entry, shadow bank", msg.TBL_SESSION, shadow, poisoned_session, 1, [0, 30]),
        ("account entry, shadow bank", msg.TBL_ACCOUNT, shadow, account, 6, [8, 33]),
    ]
    plants = []
    for label, table, bank, index, column, bits in targets:
        name = "session" if table == msg.TBL_SESSION else "account"
        plants.append(await plant(tb, backdoor, label, *reference_ram(name, bank, index), column, bits))

    # Let the scrubber pass every entry three times, at one read every four cycles in each bank
    await tb.cycles(3 * 8 * tb.num_sessions + 64)
    entries = await check_quiet("after three scrub passes", 3, 3)
    expected = sorted([(CAUSE_UNCORRECTABLE, msg.TBL_SESSION, 1, 0, poisoned_session)] * 2
                      + [(CAUSE_UNCORRECTABLE, msg.TBL_ACCOUNT, 0, account, account)])
    assert sorted(entry[:5] for entry in entries) == expected, f"log after three scrub passes: {entries}"
    for cause, table, scope, owner, index, time in entries:
        plan.count(time, "CNT_ECC_DOUBLE")
        plan.fault(f"table {table} entry {index} found by the scrubber", None if scope else owner, time - 8,
                   time + 24)
    plan.poison(msg.TBL_SESSION, poisoned_session, plants[0].cycle, None, (0, 1))
    plan.poison(msg.TBL_ACCOUNT, account, plants[2].cycle, None, (0,))
    await recover_global()

    # Run traffic on other sessions for several scrub passes
    background = Background(tb, client, requests)
    traffic_start = tb.cycle
    spare_path, spare_address = reference_ram("session", active, spare_session)
    scrub_pass = await measure_scrub_pass(tb, backdoor, plan, spare_path, spare_address)
    tb.log.info("scrub pass of the session table measured at %d cycles under traffic (%d entries, two banks)",
                scrub_pass, tb.num_sessions)
    await tb.wait_cycle(traffic_start + 4 * scrub_pass)
    await background.stop()
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain(limit=40_000)
    passes = (tb.cycle - traffic_start) // scrub_pass
    tb.log.info("traffic ran %d cycles, %d scrub passes, %d requests", tb.cycle - traffic_start, passes,
                background.sent)
    assert passes >= 2, f"traffic ran for {passes} scrub passes only"
    await check_quiet("after the traffic", 0, 3)

    # Check that host reads return the error and log nothing
    status, _ = await tb.table_read(msg.TBL_SESSION, poisoned_session, bank=1)
    assert status == msg.STATUS_UNCORRECTABLE, f"host read of the active session entry returned status {status}"
    status, _ = await tb.table_read(msg.TBL_ACCOUNT, account, bank=0)
    assert status == msg.STATUS_UNCORRECTABLE, f"host read of the shadow account entry returned status {status}"
    await check_quiet("after the host reads", 0, 3)

    # Send an order on the poisoned session and one on the account still in reject-new
    first, c0 = await order(poisoned_session, advance=False)
    plan.count(c0 + 4, "CNT_ECC_DOUBLE")
    plan.fault("session entry read by an order", None, c0, c0 + 30)
    blocked, _ = await order(account_session)
    results = [first, blocked]
    tb.log.info("before the swap: order on session %d gave %s, on account %d gave %s",
                poisoned_session, results[0], account, results[1])
    assert results == [msg.TABLE_ERROR, msg.REJECT_NEW], f"orders before the swap gave {results}"
    await check_quiet("after the order on the session entry", 1, 4)

    # Swap, so the copy carries the poisoned account entry into the other bank without logging it
    swap_start = tb.cycle
    await tb.swap()
    tb.log.info("swap done by cycle %d", tb.cycle)
    plan.reference_errors[(msg.TBL_ACCOUNT, account)] = [(plants[2].cycle, swap_start, {0}),
                                                         (tb.cycle, None, {0, 1})]
    status, _ = await tb.table_read(msg.TBL_ACCOUNT, account, bank=0)
    assert status == msg.STATUS_UNCORRECTABLE, f"host read of the copied account entry returned status {status}"
    await check_quiet("after the swap", 0, 4)

    # Check that orders reading either entry are rejected with table error
    after_session, c0 = await order(poisoned_session, advance=False)
    plan.count(c0 + 4, "CNT_ECC_DOUBLE")
    plan.fault("session entry read by an order", None, c0, c0 + 30)
    after_account, c0 = await order(account_session)
    plan.count(c0 + 4, "CNT_ECC_DOUBLE")
    plan.fault("account entry read by an order", account, c0, c0 + 30)
    results = [after_session, after_account]
    tb.log.info("after the swap: orders on the poisoned entries gave %s", results)
    assert results == [msg.TABLE_ERROR] * 2, f"orders on the poisoned entries gave {results}"
    await check_quiet("after the orders on the entries", 2, 6)

    # Rewrite both entries and swap, then recover the global scope and the account
    await tb.table_write(msg.TBL_SESSION, poisoned_session, session_words(config.sessions[poisoned_session]))
    await tb.table_write(msg.TBL_ACCOUNT, account, account_words(config.accounts[account]))
    swap_start = tb.cycle
    await tb.swap()
    for (table, index), windows in plan.reference_errors.items():
        windows[-1] = (windows[-1][0], swap_start, windows[-1][2])
    for table, index in ((msg.TBL_SESSION, poisoned_session), (msg.TBL_ACCOUNT, account)):
        for bank in (0, 1):
            status, _ = await tb.table_read(table, index, bank=bank)
            assert status == msg.STATUS_OK, f"read of table {table} entry {index} key bank {bank} returned {status}"
    await recover_global()
    await recover_command(tb, msg.RECOVER_ARM | account << 16)
    status, words = await tb.table_read(msg.TBL_EXPOSURE, account, op=msg.OP_SNAPSHOT)
    assert status == msg.STATUS_OK, f"snapshot returned status {status}"
    for word, value in enumerate(words):
        await tb.write(msg.REG_TBL_DATA + 4 * word, value)
    tb.tbl_data = list(words)
    status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
    assert status == msg.STATUS_OK, f"restore returned status {status}"
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    assert refused == 0, "account clear after arm and restore was refused"
    await tb.cycles(40)

    # Check that both entries work again
    results = [(await order(session))[0] for session in (poisoned_session, account_session)]
    tb.log.info("after the rewrite: orders gave %s", results)
    assert results == ["forward"] * 2, f"orders after the rewrite gave {results}"
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()
    await check_quiet("after the rewrite", 0, 6)

    # Plant an error in a shadow account entry just before a swap, so the copy or the scrubber finds it
    copied_account = 3
    bank = 1 - await active_bank(tb)
    planted = await plant(tb, backdoor, "account entry before a swap", *reference_ram("account", bank, copied_account),
                          2, [5, 36])
    swap_start = tb.cycle
    await tb.swap()
    plan.poison(msg.TBL_ACCOUNT, copied_account, planted.cycle, swap_start, (0,))
    plan.poison(msg.TBL_ACCOUNT, copied_account, tb.cycle, None, (0, 1))
    await tb.cycles(3 * 8 * tb.num_sessions + 64)
    entries = await check_quiet("three scrub passes after the swap", 1, 7)
    cause, table, scope, owner, index, time = entries[0]
    assert (cause, table, scope, owner, index) == (CAUSE_UNCORRECTABLE, msg.TBL_ACCOUNT, 0, copied_account,
                                                   copied_account), f"log after the swap: {entries}"
    tb.log.info("account entry %d logged in cycle %d, %d after the swap command was started",
                copied_account, time, time - swap_start)
    plan.count(time, "CNT_ECC_DOUBLE")
    plan.fault("account entry found by the copy or the scrubber", copied_account, time - 8, time + 24)
    for bank in (0, 1):
        status, _ = await tb.table_read(msg.TBL_ACCOUNT, copied_account, bank=bank)
        assert status == msg.STATUS_UNCORRECTABLE, f"read of the copied entry in key bank {bank} returned {status}"
    await check_quiet("after reading both banks", 0, 7)
    await tb.read_state(config)
    finish(tb, plan)


@cocotb.test()
async def ref_lookup_repairs_close(dut):
    # Each pair is a feedback session, an order session and the order's start
    # after the ack's. Offset 0 puts the order's session lookup one cycle
    # before the ack's, offset 2 one cycle after.
    pairs = [(56, 57, 0), (58, 59, 2), (60, 61, 0), (62, 63, 2)]
    config = standard_config(sessions=8, instruments=4)
    for feedback_session, order_session, _ in pairs:
        for session in (feedback_session, order_session):
            config.sessions[session] = Session(account=(session - 56) // 2)
    tb = await bring_up(dut, config, seed=83)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    copied = range(pairs[0][0])

    # Rest one order on every feedback session, so that its ack matches
    resting = {}
    for feedback_session, _, _ in pairs:
        resting[feedback_session] = ExchangeOrder(client.send(client.new(feedback_session, 1, msg.BUY, 100, 5)))
    await tb.drain()

    # Plant errors in the shadow entries that the swap copy reads before the pairs
    shadow = 1 - await active_bank(tb)
    for session in copied:
        planted = await plant(tb, backdoor, f"session {session}, shadow bank",
                              *reference_ram("session", shadow, session), 0, [tb.rng.randrange(32)])
        plan.count(planted.cycle, "CNT_ECC_SINGLE")

    # Start the swap and wait for the flip
    swap_start = tb.cycle
    await tb.write(msg.REG_TBL_CMD, msg.table_command(msg.OP_SWAP, msg.TBL_SESSION))
    while await active_bank(tb) != shadow:
        if tb.cycle - swap_start > 400:
            raise TestbenchError("active bank did not flip within 400 cycles of the swap command")
    tb.log.info("active bank flipped to %d by cycle %d; the copy repairs %d entries first",
                shadow, tb.cycle, len(copied))

    # Plant errors in the pair entries of the new active bank, and one in the
    # new shadow bank that shows when the copy gets past them
    plants = []
    for feedback_session, order_session, _ in pairs:
        for session in (feedback_session, order_session):
            planted = await plant(tb, backdoor, f"session {session}, active bank",
                                  *reference_ram("session", shadow, session), 0, [tb.rng.randrange(32)])
            plan.count(planted.cycle, "CNT_ECC_SINGLE")
            plants.append(planted)
    probe = await plant(tb, backdoor, "copy probe", *reference_ram("session", 1 - shadow, copied[-1]), 0, [7])

    # Send each pair while the copy repairs entries and the scrubber pauses
    start = even(tb.cycle + 8)
    tasks = []
    for number, (feedback_session, order_session, offset) in enumerate(pairs):
        at = start + 16 * number
        ack = exchange.feedback(msg.ACK, resting[feedback_session], kind=msg.KIND_NEW)
        tasks.append(cocotb.start_soon(tb.send_feedback_at(ack.encode(), at)))
        tasks.append(cocotb.start_soon(client.send_at(client.new(order_session, 1, msg.BUY, 100, 5), at + offset)))
        tb.log.info("pair %d: ack on session %d and order on session %d offered in cycles %d and %d",
                    number, feedback_session, order_session, at, at + offset)
    for task in tasks:
        await task
    await tb.wait_cycle(start + 16 * len(pairs) + 40)

    # Check that every pair entry reads back corrected before the copy reaches it
    unrepaired = [planted.label for planted in plants
                  if backdoor.peek(planted.path, planted.address, planted.column) != planted.original]
    copy_past = backdoor.peek(probe.path, probe.address, probe.column) == probe.original
    tb.log.info("cycle %d: %d of %d pair entries corrected, copy %s entry %d",
                tb.cycle, len(plants) - len(unrepaired), len(plants), "past" if copy_past else "not yet at",
                probe.address)
    if copy_past:
        raise TestbenchError("the copy reached the pair entries before the check")
    assert not unrepaired, f"lookup repairs not written back: {', '.join(unrepaired)}"

    # Check that every planted error is counted once
    await tb.wait_idle()
    await tb.drain()
    single = await tb.read(counter_address("CNT_ECC_SINGLE"))
    planted_count = len(copied) + len(plants)
    tb.log.info("swap done by cycle %d; CNT_ECC_SINGLE %d for %d planted errors", tb.cycle, single, planted_count)
    assert single == planted_count, f"CNT_ECC_SINGLE is {single} after {planted_count} planted single-bit errors"
    assert backdoor.peek(probe.path, probe.address, probe.column) == probe.original, "copy probe not overwritten"
    await tb.read_state(config)
    finish(tb, plan)
