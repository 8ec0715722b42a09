"""Cycle driver, monitor and scoreboard of the ptr_exp unit testbench."""

from collections import deque
from dataclasses import dataclass

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.ram_backdoor import ram_backdoor

from exp_model import (
    HOP_READ,
    HOP_RESTORE,
    HOP_SNAPSHOT,
    HOP_WRITE,
    HST_BAD_COMMAND,
    HST_BAD_INDEX,
    OPK_CANCEL,
    TBL_EXPOSURE,
    TBL_POSITION,
    WAY_WORDS,
    ExpModel,
    Fault,
    to_u64,
)

CLOCK_PERIOD_PS = 2560
CODE_WIDTH = 39
FAULT_VALID_BIT = 55
FAULT_GLOBAL_BIT = 54
INPUTS = [
    "phase", "op_valid", "op_kind", "op_account", "op_instrument", "op_side", "op_quantity",
    "op_notional", "op_credit_thr", "op_position_thr", "commit_valid", "commit_accept",
    "inc_valid", "inc_account", "inc_instrument", "inc_side", "inc_notional", "inc_quantity",
    "rel_valid", "rel_account", "rel_instrument", "rel_side", "rel_notional", "rel_quantity",
    "host_req_valid", "host_req_table", "host_req_op", "host_req_index", "host_req_key",
    "host_req_data",
]


@dataclass
class OrderOp:
    kind: int
    account: int
    instrument: int
    side: int
    quantity: int
    notional: int
    credit_thr: int = None
    position_thr: int = None
    accept: object = None
    thresholds: object = None
    earliest: int = 0


@dataclass
class FeedbackOp:
    account: int
    instrument: int
    side: int
    notional: int
    quantity: int
    earliest: int = 0


@dataclass
class HostOp:
    table: int
    op: int
    index: int
    key: int = 0
    data: int = 0
    earliest: int = 0
    check_data: bool = True
    ignored: bool = False


class ExpBench:
    """Drive every request port of ptr_exp and check it against ExpModel."""

    def __init__(self, dut, sessions, instruments, random_source, log):
        self.dut = dut
        self.model = ExpModel(sessions, instruments)
        self.random = random_source
        self.log = log
        self.cycle = 0
        self.orders = deque()
        self.increases = deque()
        self.releases = deque()
        self.hosts = deque()
        self.last_order = -100
        self.order_spacing = 8
        self.order_checks = {}
        self.commits = {}
        self.host_outstanding = None
        self.host_expected = None
        self.host_bad = None
        self.faults_seen = []
        self.faults_expected = []
        self.errors = []
        self.counts = {"order": 0, "increase": 0, "release": 0, "host": 0, "scrub": 0, "x1": 0}
        self.hook = None
        self.merge_paths = {"x2": 0, "write": 0, "sram": 0}
        self.pokes = deque()

    # Reset and init

    async def start(self, reset_cycles=4):
        for name in INPUTS:
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 0
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        await self.reset(reset_cycles)

    async def reset(self, reset_cycles=4):
        """Hold reset, release it and wait for the init sweep."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for name in INPUTS:
            getattr(self.dut, name).value = 0
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.cycle = 0
        self.last_order = -100
        self.order_checks.clear()
        self.commits.clear()
        self.host_outstanding = None
        self.host_expected = None
        self.host_bad = None
        self.model = ExpModel(self.model.sessions, self.model.instruments)
        init_cycles = 0
        while True:
            await self.step()
            init_cycles += 1
            if int(self.dut.init_done.value):
                self.init_cycle = self.cycle - 1
                break
            assert init_cycles < 4 * self.model.sets + 4 * self.model.sessions, "init sweep did not end"
        self.log.info("init sweep done after %d cycles", init_cycles)
        return init_cycles

    # Requests

    def order(self, op, earliest=None):
        op.earliest = self.cycle if earliest is None else earliest
        self.orders.append(op)

    def increase(self, op, earliest=None):
        op.earliest = self.cycle if earliest is None else earliest
        self.increases.append(op)

    def release(self, op, earliest=None):
        op.earliest = self.cycle if earliest is None else earliest
        self.releases.append(op)

    def host(self, op, earliest=None):
        op.earliest = self.cycle if earliest is None else earliest
        self.hosts.append(op)

    def idle(self):
        return not (
            self.orders or self.increases or self.releases or self.hosts
            or self.host_outstanding or self.order_checks or self.commits
        )

    # One cycle

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=2000, settle=12):
        """Run until every request has been served, then a few more cycles."""
        waited = 0
        while not self.idle():
            await self.step()
            waited += 1
            assert waited < limit, "requests not served"
        await self.run(settle)

    def drive(self):
        dut = self.dut
        cycle = self.cycle
        read_cycle = cycle % 2 == 0
        dut.phase.value = cycle % 2
        if self.hook is not None:
            self.hook(self)
        if self.pokes and self.pipelines_empty():
            self.pokes.popleft()(self)

        # Order op, never closer than the c12 spacing
        self.issued_order = None
        dut.op_valid.value = 0
        if (
            self.orders and read_cycle and self.orders[0].earliest <= cycle
            and cycle - self.last_order >= self.order_spacing
        ):
            op = self.orders.popleft()
            self.issued_order = op
            self.last_order = cycle
            dut.op_valid.value = 1
            dut.op_kind.value = op.kind
            dut.op_account.value = op.account
            dut.op_instrument.value = op.instrument
            dut.op_side.value = op.side
            dut.op_quantity.value = op.quantity
            dut.op_notional.value = op.notional
            self.order_thresholds(op)
            dut.op_credit_thr.value = op.credit_thr
            dut.op_position_thr.value = to_u64(op.position_thr)

        # Commit of the order op at X2
        commit = self.commits.pop(cycle, None)
        dut.commit_valid.value = int(commit is not None)
        dut.commit_accept.value = int(bool(commit))

        # Feedback ops held until ready
        self.drive_feedback("inc", self.increases)
        self.drive_feedback("rel", self.releases)

        # Host request, one at a time
        dut.host_req_valid.value = 0
        if self.hosts and self.host_outstanding is None and self.hosts[0].earliest <= cycle:
            op = self.hosts.popleft()
            self.host_outstanding = None if op.ignored else op
            dut.host_req_valid.value = 1
            dut.host_req_table.value = op.table
            dut.host_req_op.value = op.op
            dut.host_req_index.value = op.index
            dut.host_req_key.value = op.key
            dut.host_req_data.value = op.data
            self.host_bad = None if op.ignored else self.model_host_rejects(op)

    def drive_feedback(self, prefix, queue):
        dut = self.dut
        valid = bool(queue) and queue[0].earliest <= self.cycle
        getattr(dut, f"{prefix}_valid").value = int(valid)
        if valid:
            op = queue[0]
            getattr(dut, f"{prefix}_account").value = op.account
            getattr(dut, f"{prefix}_instrument").value = op.instrument
            getattr(dut, f"{prefix}_side").value = op.side
            getattr(dut, f"{prefix}_notional").value = op.notional
            getattr(dut, f"{prefix}_quantity").value = op.quantity

    def order_thresholds(self, op):
        """Pick thresholds now, when the model holds exactly what the op will see."""
        if op.thresholds is not None:
            op.credit_thr, op.position_thr = op.thresholds(self.model, op)
        if op.credit_thr is None:
            op.credit_thr = (1 << 64) - 1
        if op.position_thr is None:
            op.position_thr = (1 << 63) - 1

    def model_host_rejects(self, op):
        """Return the expected answer of a request that never enters a table."""
        model = self.model
        if op.op not in (HOP_READ, HOP_WRITE, HOP_SNAPSHOT, HOP_RESTORE):
            return (HST_BAD_COMMAND, 0)
        if op.table == TBL_EXPOSURE and op.index >= model.sessions:
            return (HST_BAD_INDEX, 0)
        if op.table == TBL_POSITION and (op.index >= model.instruments or op.key >= model.sessions):
            return (HST_BAD_INDEX, 0)
        return None

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        model = self.model

        # Order op issue
        if self.issued_order is not None:
            op = self.issued_order
            if not int(dut.order_issue.value):
                self.error(f"cycle {cycle}: order op not issued in its slot")
            checks = model.order_checks(op.kind, op.account, op.instrument, op.side, op.credit_thr,
                                        op.position_thr)
            passed = checks[0] and checks[1] and not checks[2] and not checks[3]
            if op.accept is None:
                accept = passed and self.random.random() < 0.75
            elif callable(op.accept):
                accept = op.accept(checks)
            else:
                accept = bool(op.accept)
            if accept and op.kind != OPK_CANCEL:
                model.order_commit(op.kind, op.account, op.instrument, op.side, op.quantity, op.notional)
            self.order_checks[cycle + 3] = (op, checks)
            self.commits[cycle + 4] = accept
            self.counts["order"] += 1

        # Feedback handshakes
        if int(dut.inc_valid.value) and int(dut.inc_ready.value):
            op = self.increases.popleft()
            fault = model.increase(op.account, op.instrument, op.side, op.notional, op.quantity)
            if fault is not None:
                self.faults_expected.append(fault)
            self.counts["increase"] += 1
        if int(dut.rel_valid.value) and int(dut.rel_ready.value):
            op = self.releases.popleft()
            model.release(op.account, op.instrument, op.side, op.notional, op.quantity)
            self.counts["release"] += 1

        # Host op issue, seen on the arbiter
        if int(dut.exposure_host.value) or int(dut.position_host.value):
            op = self.host_outstanding
            if op is None or self.host_expected is not None:
                self.error(f"cycle {cycle}: unexpected host issue")
            else:
                self.host_expected = model.host(op.table, op.op, op.index, op.key, op.data)
                self.counts["host"] += 1
        if int(dut.exposure_scrub.value) or int(dut.position_scrub.value):
            self.counts["scrub"] += 1

        # Merge path of every exposure op
        exposure = dut.u_exposure
        if int(exposure.s2_valid_reg.value):
            if int(exposure.forward_x2_reg.value):
                self.merge_paths["x2"] += 1
            elif int(exposure.forward_write_reg.value):
                self.merge_paths["write"] += 1
            else:
                self.merge_paths["sram"] += 1

        # Table checks at X1
        if cycle in self.order_checks:
            op, expected = self.order_checks.pop(cycle)
            observed = (
                bool(int(dut.exp_credit_ok.value)),
                bool(int(dut.exp_position_ok.value)),
                bool(int(dut.exp_full.value)),
                bool(int(dut.exp_error.value)),
            )
            self.counts["x1"] += 1
            # The ok bits of a poisoned value are not defined, and the
            # decision never uses them.
            compared = observed if not expected[3] else observed[2:]
            wanted = tuple(expected) if not expected[3] else tuple(expected[2:])
            if compared != wanted:
                self.error(
                    f"cycle {cycle}: X1 checks (credit, position, full, error) {observed}, expected "
                    f"{tuple(expected)} for {op}"
                )

        # Host response
        if int(dut.host_rsp_valid.value):
            op = self.host_outstanding
            observed = (int(dut.host_rsp_status.value), dut.host_rsp_data.value.to_unsigned())
            if op is None:
                self.error(f"cycle {cycle}: host response with no request")
            else:
                expected = self.host_bad if self.host_bad is not None else self.host_expected
                if expected is None:
                    self.error(f"cycle {cycle}: host response before the op issued")
                elif observed[0] != expected[0] or (op.check_data and observed[1] != expected[1]):
                    self.error(
                        f"cycle {cycle}: host {op.op} table {op.table} index {op.index} key {op.key}: "
                        f"status {observed[0]} data {observed[1]:#x}, expected status {expected[0]} "
                        f"data {expected[1]:#x}"
                    )
            self.host_outstanding = None
            self.host_expected = None
            self.host_bad = None

        # Fault events
        fault = dut.fault.value.to_unsigned()
        if (fault >> FAULT_VALID_BIT) & 1:
            self.faults_seen.append(
                Fault(
                    cause=(fault >> 40) & 0xFF,
                    table=(fault >> 36) & 0xF,
                    account=(fault >> 20) & 0xFFFF,
                    entry=fault & 0xFFFFF,
                    is_global=bool((fault >> FAULT_GLOBAL_BIT) & 1),
                )
            )

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    # Scoreboard

    def check_faults(self):
        seen = sorted(f.key() for f in self.faults_seen)
        expected = sorted(f.key() for f in self.faults_expected)
        if seen != expected:
            self.error(f"faults {seen}, expected {expected}")
        self.faults_seen.clear()
        self.faults_expected.clear()

    def finish(self):
        self.log.info("ops issued %s, exposure merges %s, %d mismatches", self.counts, self.merge_paths,
                      len(self.errors))
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"

    # Backdoor access to the table macros

    def pipelines_empty(self):
        """True when no op is between its read and its write-back."""
        for unit in (self.dut.u_exposure, self.dut.u_position):
            for stage in ("s1", "s2", "s3", "s4", "s5"):
                if int(getattr(unit, f"{stage}_valid_reg").value):
                    return False
        return True

    async def backdoor(self, action, limit=200):
        """Run action(bench) in a cycle with no op in flight, so no write-back undoes it."""
        self.pokes.append(action)
        waited = 0
        while self.pokes:
            await self.step()
            waited += 1
            assert waited < limit, "pipelines never empty"

    def exposure_word(self, account, word):
        return ram_backdoor(self.dut.u_exposure.u_ram).field(account, CODE_WIDTH * word, CODE_WIDTH)

    def position_word(self, bank, index, way, word):
        column = way * WAY_WORDS + word
        return ram_backdoor(self.dut.u_position.g_bank[bank].u_ram).field(index, CODE_WIDTH * column, CODE_WIDTH)

    def peek_exposure(self, account, word):
        return self.exposure_word(account, word).value.to_unsigned()

    def poke_exposure(self, account, word, code):
        self.exposure_word(account, word).value = code

    def peek_position(self, bank, index, way, word):
        return self.position_word(bank, index, way, word).value.to_unsigned()

    def poke_position(self, bank, index, way, word, code):
        self.position_word(bank, index, way, word).value = code
