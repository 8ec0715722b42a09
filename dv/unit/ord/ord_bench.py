"""Cycle-level testbench of ptr_ord: port drivers, monitors and the reference model."""

from collections import deque
from dataclasses import dataclass, field

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from dv.common.ram_backdoor import ram_backdoor

from ord_model import (
    OST_FULL,
    OST_OK,
    OrderModel,
    buckets,
)

CLOCK_PERIOD_PS = 2560
C_SLOT, C_KEY, C_OP, C_X1, C_X2 = 1, 2, 12, 15, 16
CODE_BITS = 39
CODE_W = 39
FAULT_W = 56
FAULT_VALID_BIT, FAULT_GLOBAL_BIT = 55, 54

# Fault bus fields
CAUSE_ECC_SINGLE, CAUSE_ECC_DOUBLE = 0x01, 0x02
CAUSE_AGE_EXPIRED, CAUSE_SLOT_LOST, CAUSE_AGE_LOST = 0x07, 0x08, 0x09
TBL_ORDER, TBL_ORDER_KEY, TBL_FREE_LIST, TBL_AGE = 5, 11, 12, 13
HOP_READ, HOP_WRITE, HOP_INVALIDATE, HOP_CLEAR_WAY = 1, 2, 6, 7
HST_OK, HST_BAD_COMMAND, HST_BAD_INDEX, HST_NOT_FOUND, HST_ECC = 0, 1, 2, 3, 4


@dataclass
class Message:
    """One slot on the order timeline, from its c0."""

    c0: int
    kind: int
    key: tuple
    account: int = 0
    instrument: int = 0
    side: int = 0
    price: int = 0
    quantity: int = 0
    accept: bool = True
    void: bool = False
    generated: bool = False
    status: int = None
    error: int = None
    expected: int = None
    accepted: bool = None
    expect_error: bool = False


@dataclass
class Match:
    """One feedback match request from the cycle it is raised."""

    kind: int
    key: tuple
    quantity: int = 0
    raise_cycle: int = 0
    issue: int = None
    expected: tuple = None
    result: dict = field(default_factory=dict)
    expect: dict = None


@dataclass
class Fault:
    cycle: int
    valid: int
    global_scope: int
    cause: int
    table: int
    account: int
    entry: int
    words: int = 0


# Check-bit masks of the Hsiao (39,32) code, check 0 first
CHECK_MASKS = [0x115894B7, 0x22A9295B, 0x44324E6D, 0x88C4738E, 0x0F0783F0, 0xF007FC00, 0xFFF80000]


def encode(data):
    """Code word of one 32-bit data word."""
    code = data
    for index, mask in enumerate(CHECK_MASKS):
        code |= ((data & mask).bit_count() & 1) << (32 + index)
    return code


def decode_fault(cycle, word):
    return Fault(
        cycle,
        (word >> FAULT_VALID_BIT) & 1,
        (word >> FAULT_GLOBAL_BIT) & 1,
        (word >> 40) & 0xFF,
        (word >> 36) & 0xF,
        (word >> 20) & 0xFFFF,
        word & 0xFFFFF,
        (word >> 48) & 0x3F,
    )


class OutputHandles:
    """Cached handles of the outputs read every cycle."""

    def __init__(self, dut):
        for name in ("ord_status", "ord_error", "match_ready", "mres_valid", "gc_push_valid",
                     "gc_push_session", "gc_push_clord", "gc_push_instrument", "gc_push_side",
                     "gc_push_scope", "fault", "host_rsp_valid", "host_rsp_status", "host_rsp_data",
                     "mc_busy"):
            setattr(self, name, getattr(dut, name))


class OrdBench:
    """Drives every input of ptr_ord cycle by cycle and checks every output.

    Cycle 0 is the first cycle after reset, so even cycles are read cycles.
    Inputs for cycle t are driven at its falling edge, and outputs are read
    after they settle in the same cycle.
    """

    def __init__(self, dut, num_sessions, num_orders, num_instruments=1024):
        self.dut = dut
        self.log = dut._log
        self.num_sessions = num_sessions
        self.num_orders = num_orders
        self.num_instruments = num_instruments
        self.session_w = (num_sessions - 1).bit_length()
        self.bucket_w = (num_orders // 8 - 1).bit_length()
        self.model = OrderModel(num_orders, self.bucket_w)
        self.cycle = 0
        self.errors = []
        self.messages = {}
        self.next_c0 = 0
        self.matches = deque()
        self.match_active = None
        self.pending_results = {}
        self.faults = []
        self.gc_pushes = []
        self.host_responses = []
        self.mc_done_cycles = []
        self.mc_busy_seen = 0
        self.host_request = None
        self.mc_request = None
        self.age_timeout = 0
        self.gc_room = 15
        self.apply_gc_marks = True
        self.mc_scope = None
        self.init_done_cycle = None
        self.stats = {"orders": 0, "matches": 0, "full": 0, "slot_full": 0}
        self.handles = {}
        self.driven = {}
        self.outputs = OutputHandles(dut)

    # ----------------------------------------------------------------- setup

    async def start(self):
        """Start the clock, reset, and wait for the init sweep."""
        dut = self.dut
        for name in (
            "slot_valid", "slot_gen", "fld_session", "fld_clord", "op_valid", "op_kind",
            "op_session", "op_account", "op_clord", "op_instrument", "op_side", "op_price",
            "op_quantity", "commit_valid", "commit_accept", "match_valid", "match_kind",
            "match_session", "match_clord", "match_quantity", "mc_valid", "mc_scope", "mc_index",
            "gc_room", "host_req_valid", "host_req_table", "host_req_op", "host_req_index",
            "host_req_key", "host_req_data", "age_timeout", "phase", "now",
        ):
            self.handles[name] = getattr(dut, name)
            self.handles[name].value = 0
            self.driven[name] = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await self.reset()

    async def reset(self, cycles=4):
        """Hold reset, drop everything in flight, and wait for the init sweep."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.model = OrderModel(self.num_orders, self.bucket_w)
        self.messages.clear()
        self.matches.clear()
        self.match_active = None
        self.pending_results.clear()
        self.host_request = None
        self.mc_request = None
        self.mc_scope = None
        self.mc_busy_seen = 0
        dut.rst_n.value = 1
        self.cycle = 0
        self.drive_cycle()
        await ReadOnly()
        self.observe_cycle()
        while True:
            await self.step()
            if int(self.dut.init_done.value):
                self.init_done_cycle = self.cycle
                break
        self.log.info("init sweep done in %d cycles", self.init_done_cycle)
        self.next_c0 = self.cycle + 2 + (self.cycle & 1)

    async def step(self, count=1):
        """Advance to the next cycle, drive its inputs and check its outputs."""
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive_cycle()
            await ReadOnly()
            self.observe_cycle()

    async def run_until_idle(self, extra=40):
        """Run until every scheduled message and match has finished."""
        while self.messages or self.matches or self.match_active or self.pending_results or self.host_request:
            await self.step()
        await self.step(extra)

    def check(self, condition, text):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {text}")
            self.log.error("cycle %d: %s", self.cycle, text)

    def finish(self):
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"

    # ------------------------------------------------------------- stimulus

    def send_order(self, kind, key, accept=True, account=None, instrument=0, side=0, price=100,
                   quantity=10, void=False, c0=None, generated=False, expect_error=False):
        """Schedule an order message in the next free admission slot."""
        if c0 is None:
            c0 = self.next_c0
        c0 += c0 & 1
        c0 = max(c0, self.next_c0, self.cycle + 2)
        c0 += c0 & 1
        if account is None:
            account = key[0]
        message = Message(c0, kind, key, account, instrument, side, price, quantity, accept, void, generated,
                          expect_error=expect_error)
        self.messages[c0] = message
        self.next_c0 = c0 + 8
        return message

    def send_match(self, kind, key, quantity=0, at=None, expect=None):
        """Raise a feedback match in cycle at, or as soon as the last one issued.

        expect replaces the model's result with fixed field values and leaves
        the model unchanged, for matches that meet an uncorrectable error.
        """
        match = Match(kind, key, quantity, at if at is not None else self.cycle + 1, expect=expect)
        self.matches.append(match)
        return match

    def expected_issue(self, raise_cycle):
        """The first read cycle at least two after the raise that carries no order op."""
        cycle = raise_cycle + 2
        cycle += cycle & 1
        while self.op_cycle(cycle):
            cycle += 2
        return cycle

    def op_cycle(self, cycle):
        message = self.messages.get(cycle - C_OP)
        return message is not None and not message.void and not message.generated

    def host(self, op, index, table=TBL_ORDER, key=0, on_response=None):
        """Send one host command; on_response runs before the outputs of its response cycle are checked."""
        self.host_request = {"op": op, "index": index, "table": table, "key": key, "sent": None, "response": None,
                             "on_response": on_response}
        return self.host_request

    def mass_cancel(self, scope, index):
        self.mc_request = (scope, index)
        self.mc_scope = (scope, index)

    # --------------------------------------------------------------- drivers

    def drive(self, name, value):
        """Write an input only when it changes, which keeps the bench fast."""
        if self.driven.get(name) != value:
            self.driven[name] = value
            self.handles[name].value = value

    def drive_cycle(self):
        drive = self.drive
        t = self.cycle
        drive("phase", t & 1)
        drive("now", t)
        drive("age_timeout", self.age_timeout)
        drive("gc_room", self.gc_room)

        # Slot start and fields
        slot_valid = op_valid = commit_valid = commit_accept = 0
        message = self.messages.get(t - C_SLOT)
        if message is not None:
            slot_valid = 1
            drive("slot_gen", int(message.generated))
            drive("fld_session", message.key[0])
            self.stats["orders"] += 1
        message = self.messages.get(t - C_KEY)
        if message is not None:
            drive("fld_clord", message.key[1])
        message = self.messages.get(t - C_OP)
        if message is not None and not message.void and not message.generated:
            op_valid = 1
            drive("op_kind", message.kind)
            drive("op_session", message.key[0])
            drive("op_clord", message.key[1])
            drive("op_account", message.account)
            drive("op_instrument", message.instrument)
            drive("op_side", message.side)
            drive("op_price", message.price)
            drive("op_quantity", message.quantity)
        message = self.messages.get(t - C_X2)
        if message is not None and not message.void and not message.generated:
            commit_valid = 1
            commit_accept = int(message.accepted)
        drive("slot_valid", slot_valid)
        drive("op_valid", op_valid)
        drive("commit_valid", commit_valid)
        drive("commit_accept", commit_accept)

        # Feedback match, held until ready
        if self.match_active is None and self.matches and self.matches[0].raise_cycle <= t:
            self.match_active = self.matches.popleft()
            self.match_active.raise_cycle = t
        drive("match_valid", int(self.match_active is not None))
        if self.match_active is not None:
            drive("match_kind", self.match_active.kind)
            drive("match_session", self.match_active.key[0])
            drive("match_clord", self.match_active.key[1])
            drive("match_quantity", self.match_active.quantity)

        # Mass cancel and host request pulses
        mc_valid = 0
        if self.mc_request is not None:
            mc_valid = 1
            drive("mc_scope", self.mc_request[0])
            drive("mc_index", self.mc_request[1])
            self.mc_request = None
        drive("mc_valid", mc_valid)
        host_valid = 0
        if self.host_request is not None and self.host_request["sent"] is None:
            host_valid = 1
            drive("host_req_table", self.host_request["table"])
            drive("host_req_op", self.host_request["op"])
            drive("host_req_index", self.host_request["index"])
            drive("host_req_key", self.host_request["key"])
            self.host_request["sent"] = t
        drive("host_req_valid", host_valid)

    def model_order(self, message):
        status = self.model.check(message.kind, message.key, message.instrument, message.side, message.quantity)
        message.expected = status
        message.accepted = message.accept and status == OST_OK and not message.expect_error
        if status == OST_FULL:
            if len(self.model.entries) >= self.num_orders:
                self.stats["slot_full"] += 1
            else:
                self.stats["full"] += 1
        if message.accepted:
            self.model.commit(message.kind, message.key, message.account, message.instrument, message.side,
                              message.price, message.quantity)

    # -------------------------------------------------------------- monitors

    def observe_cycle(self):
        """Check the outputs of this cycle.

        Each op changes the model a fixed number of cycles after it issued:
        a walker mark five (its generated cancel), a match four (its result)
        and an order op three (its c15). An op issued earlier is therefore
        always applied first, which is the order the pipeline serializes.
        """
        dut = self.outputs
        t = self.cycle

        # Host response, first, so that a clear way lands in the model before
        # the ops that issued after it are checked
        if int(dut.host_rsp_valid.value):
            response = (t, int(dut.host_rsp_status.value), int(dut.host_rsp_data.value))
            self.host_responses.append(response)
            if self.host_request is not None:
                self.host_request["response"] = response
                if self.host_request["on_response"] is not None:
                    self.host_request["on_response"](response)
                self.host_request = None

        # Generated cancel of a walker mark issued five cycles ago
        if int(dut.gc_push_valid.value):
            key = (int(dut.gc_push_session.value), int(dut.gc_push_clord.value))
            self.gc_pushes.append((t, key, int(dut.gc_push_scope.value)))
            entry = self.model.entries.get(key)
            self.check(entry is not None, f"generated cancel for unknown order {key}")
            if entry is not None:
                self.check(entry.pending == 0 and not entry.closed,
                           f"generated cancel for {key} with pending {entry.pending} closed {entry.closed}")
                self.check(int(dut.gc_push_instrument.value) == entry.instrument and int(dut.gc_push_side.value) == entry.side,
                           f"generated cancel for {key} carries the wrong instrument or side")
                if self.mc_scope is not None:
                    self.check(self.in_scope(entry, *self.mc_scope), f"generated cancel for {key} outside the scope")
                if self.apply_gc_marks:
                    self.model.mark_cancel(key)

        # Match result four cycles after the issue
        if int(dut.mres_valid.value):
            match = self.pending_results.pop(t, None)
            self.check(match is not None, "mres_valid without a match issued four cycles before")
            if match is not None:
                if match.expect is None:
                    match.expected = self.model.match(match.kind, match.key, match.quantity)
                self.check_result(match)
        elif t in self.pending_results:
            self.check(False, f"no mres_valid four cycles after the match issued in {t - 4}")
            del self.pending_results[t]

        # Table check at c15
        message = self.messages.get(t - C_X1)
        if message is not None and not message.void and not message.generated:
            self.model_order(message)
            message.status = int(dut.ord_status.value)
            message.error = int(dut.ord_error.value)
            if message.expect_error:
                message.expected = message.status
            self.check(message.status == message.expected and message.error == int(message.expect_error),
                       f"order {message.kind} {message.key} at c0 {message.c0}: status {message.status} "
                       f"error {message.error}, expected {message.expected}")
        done = self.messages.get(t - C_X2)
        if done is not None:
            del self.messages[t - C_X2]

        # Match issue
        if self.match_active is not None and int(dut.match_ready.value):
            match = self.match_active
            match.issue = t
            expected_issue = self.expected_issue(match.raise_cycle)
            self.check(t == expected_issue, f"match raised in {match.raise_cycle} issued in {t}, expected {expected_issue}")
            self.stats["matches"] += 1
            self.pending_results[t + 4] = match
            self.match_active = None

        # Faults and mass-cancel completion
        fault = int(dut.fault.value)
        if (fault >> FAULT_VALID_BIT) & 1:
            self.faults.append(decode_fault(t, fault))
        mc_busy = int(dut.mc_busy.value)
        if self.mc_busy_seen and not mc_busy:
            self.mc_done_cycles.append(t)
            self.mc_scope = None
        self.mc_busy_seen = mc_busy

    @staticmethod
    def in_scope(entry, scope, index):
        return (scope == 1 and entry.session == index) or (scope == 2 and entry.account == index) or scope == 3

    def check_result(self, match):
        dut = self.dut
        if match.expect is not None:
            got = {name: int(getattr(dut, f"mres_{name}").value) for name in match.expect}
            match.expected = (None, None, None)
            match.result = got
            self.check(got == match.expect, f"match {match.kind} {match.key} issued {match.issue}: got {got}, expected {match.expect}")
            return
        found, applied, entry = match.expected
        got = {
            "found": int(dut.mres_found.value),
            "applied": int(dut.mres_applied.value),
            "error": int(dut.mres_error.value),
            "account": int(dut.mres_account.value),
            "instrument": int(dut.mres_instrument.value),
            "side": int(dut.mres_side.value),
            "price": int(dut.mres_price.value),
            "quantity": int(dut.mres_quantity.value),
            "executed": int(dut.mres_executed.value),
            "pending": int(dut.mres_pending.value),
            "new_price": int(dut.mres_new_price.value),
            "new_quantity": int(dut.mres_new_quantity.value),
            "closed": int(dut.mres_closed.value),
        }
        match.result = got
        want = {"found": int(found), "applied": int(applied), "error": 0}
        if entry is not None:
            want.update(
                account=entry.account, instrument=entry.instrument, side=entry.side, price=entry.price,
                quantity=entry.total, executed=entry.executed, pending=entry.pending,
                new_price=entry.new_price, new_quantity=entry.new_total, closed=int(entry.closed))
        else:
            want.update(account=0, instrument=0, side=0, price=0, quantity=0, executed=0, pending=0,
                        new_price=0, new_quantity=0, closed=0)
        self.check(got == want, f"match {match.kind} {match.key} issued {match.issue}: got {got}, expected {want}")

    # -------------------------------------------------------------- backdoor

    def macro_word(self, ram, address, column):
        """Signal-like handle of code word column of one RAM word."""
        return ram_backdoor(ram).field(address, CODE_BITS * column, CODE_BITS)

    def data_ram(self):
        return self.dut.u_pipe.u_ram

    def key_ram(self, bank):
        return self.dut.u_keys.g_bank[bank].u_ram

    def peek_entry(self, slot):
        """Data bits of the eight words of one data slot, read by backdoor."""
        ram = self.data_ram()
        return [self.macro_word(ram, slot, word).value.to_unsigned() for word in range(8)]

    def free_ram(self):
        return self.dut.u_free.u_ram

    def age_ram(self):
        return self.dut.u_age.u_ram

    def faults_of(self, cause, table=None, since=0):
        return [fault for fault in self.faults
                if fault.cause == cause and fault.cycle >= since and (table is None or fault.table == table)]

    async def flip(self, ram, address, column, bits):
        """Invert bits of one stored code word, outside the read-only phase."""
        await Timer(1, unit="ps")
        handle = self.macro_word(ram, address, column)
        value = handle.value.to_unsigned()
        for bit in bits:
            value ^= 1 << bit
        handle.value = value

    def scan_tables(self):
        """Compare the data and key tables with the model, by backdoor."""
        entries = {}
        for slot in range(self.num_orders):
            words = [code & 0xFFFFFFFF for code in self.peek_entry(slot)]
            if not (words[0] >> 16) & 1:
                continue
            key = (words[0] & 0xFFFF, words[1])
            self.check(key not in entries, f"key {key} held in slots {entries.get(key, (None,))[0]} and {slot}")
            entries[key] = (slot, words)
        self.check(set(entries) == set(self.model.entries),
                   f"data table holds {len(entries)} orders, model {len(self.model.entries)}; "
                   f"extra {sorted(set(entries) - set(self.model.entries))[:4]} "
                   f"missing {sorted(set(self.model.entries) - set(entries))[:4]}")
        for key, (slot, words) in entries.items():
            entry = self.model.entries.get(key)
            if entry is None:
                continue
            state = words[0]
            got = (state >> 21 & (self.num_sessions - 1), words[2] & (self.num_instruments - 1), state >> 20 & 1,
                   words[3], words[4], words[5], state >> 18 & 3, words[6], words[7], state >> 17 & 1)
            want = (entry.account, entry.instrument, entry.side, entry.price, entry.total, entry.executed,
                    entry.pending, entry.new_price, entry.new_total, int(entry.closed))
            self.check(got == want, f"slot {slot} key {key}: {got}, model {want}")
        # Key ways must sit exactly where the model placed them
        buckets_total = self.num_orders // 8
        placed = {}
        for bank in range(4):
            ram = self.key_ram(bank)
            for bucket in range(buckets_total):
                for way in range(4):
                    clord = self.macro_word(ram, bucket, 2 * way).value.to_unsigned() & 0xFFFFFFFF
                    word1 = self.macro_word(ram, bucket, 2 * way + 1).value.to_unsigned() & 0xFFFFFFFF
                    if not word1 >> 31:
                        continue
                    key = ((word1 >> 16) & 0x3FF, clord)
                    self.check(key not in placed, f"key {key} present twice in the key table")
                    placed[key] = (bank, bucket, way)
                    slot = word1 & 0xFFFF
                    self.check(entries.get(key, (None,))[0] == slot, f"key {key} way names slot {slot}")
        self.check(placed == self.model.keys.where,
                   f"key placement differs from the model in {len(set(placed.items()) ^ set(self.model.keys.where.items()))} ways")
        return entries

    def slot_of(self, key):
        """Data slot of an order, found by backdoor through its key way."""
        for bank, index in enumerate(buckets(key[0], key[1], self.bucket_w)):
            ram = self.key_ram(bank)
            for way in range(4):
                clord = self.macro_word(ram, index, 2 * way).value.to_unsigned() & 0xFFFFFFFF
                word1 = self.macro_word(ram, index, 2 * way + 1).value.to_unsigned() & 0xFFFFFFFF
                if word1 >> 31 and clord == key[1] and ((word1 >> 16) & 0x3FF) == key[0]:
                    return word1 & 0xFFFF, bank, index, way
        return None


def random_key(rng, num_sessions, pool=None):
    if pool:
        return rng.choice(pool)
    return (rng.randrange(num_sessions), rng.getrandbits(32))
