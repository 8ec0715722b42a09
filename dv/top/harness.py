"""Top-level testbench of the risk gate."""

import logging
import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from model import messages as msg
from model.scoreboard import ApbRecord, Epoch, PortFrame, Scoreboard

CLOCK_PERIOD_PS = 2560
DEFAULT_SIZES = (1024, 16384, 32768)


def build_sizes():
    """Parameter values of the build under test, passed as plusargs by the runner."""
    args = cocotb.plusargs
    return (
        int(args.get("NUM_SESSIONS", DEFAULT_SIZES[0])),
        int(args.get("NUM_INSTRUMENTS", DEFAULT_SIZES[1])),
        int(args.get("NUM_ORDERS", DEFAULT_SIZES[2])),
    )


def random_pause(rng, busy):
    """Endless pause pattern with the given fraction of paused cycles."""
    while True:
        yield rng.random() < busy


def burst_pause(rng, busy, longest=12):
    """Endless pause pattern in runs, so both short and long stalls occur."""
    while True:
        paused = rng.random() < busy
        for _ in range(rng.randint(1, longest)):
            yield paused


@dataclass
class Session:
    account: int
    enabled: bool = True
    burst: int = 0
    interval: int = 0


@dataclass
class Instrument:
    enabled: bool = True
    restricted: bool = False
    low: int = 1
    high: int = 1_000_000
    max_quantity: int = 1_000_000


@dataclass
class Account:
    buy_limit: int = 1 << 40
    sell_limit: int = 1 << 40
    max_notional: int = 1 << 40
    max_long: int = 1 << 30
    max_short: int = 1 << 30


@dataclass
class GateConfig:
    sessions: dict = field(default_factory=dict)
    instruments: dict = field(default_factory=dict)
    accounts: dict = field(default_factory=dict)


def session_words(entry):
    return [
        (entry.account & 0xFFFF) | (int(entry.enabled) << 16) | ((entry.burst & 0xFF) << 24),
        entry.interval & msg.MASK32,
    ] + [0] * 6


def instrument_words(entry):
    return [int(entry.enabled) | (int(entry.restricted) << 1), entry.low, entry.high, entry.max_quantity] + [0] * 4


def account_words(entry):
    return (
        msg.split_words(entry.buy_limit, 2)
        + msg.split_words(entry.sell_limit, 2)
        + msg.split_words(entry.max_notional, 2)
        + [entry.max_long, entry.max_short]
    )


class TestbenchError(Exception):
    pass


async def bring_up(dut, config, seed=1, watchdog_cycles=None):
    """Start the testbench, wait for the init sweep and load a configuration."""
    tb = Harness(dut, seed)
    await tb.start(watchdog_cycles or 4 * tb.num_orders + 60_000)
    await tb.wait_init()
    await tb.load_config(config)
    return tb


def standard_config(sessions=16, sessions_per_account=2, instruments=32, account=None, instrument=None):
    """Sessions 0 to n-1 on shared accounts, instruments 0 to m-1, all enabled."""
    config = GateConfig()
    for session in range(sessions):
        config.sessions[session] = Session(account=session // sessions_per_account)
        config.accounts.setdefault(session // sessions_per_account, account() if account else Account())
    for index in range(instruments):
        config.instruments[index] = instrument() if instrument else Instrument()
    return config


class Harness:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.num_sessions, self.num_instruments, self.num_orders = build_sizes()
        self.cycle = -1
        self.in_reset = True
        self.reset_cycles = 0
        self.errors = []
        self.epochs = []
        self.epoch = None
        self.listeners = []
        self.cycle_event = Event()
        self.first_beats = 0
        self.outcomes = 0
        self.generated_cancels = 0
        self.watchdog_task = None

        self.tbl_data = [None] * 8
        self.tbl_index = None
        self.tbl_key = None
        self.used_sessions = set()

        self.partial = {}

        def stream(kind, prefix):
            return kind(AxiStreamBus.from_prefix(dut, prefix), dut.clk, dut.rst_n, reset_active_level=False)

        self.ord_source = stream(AxiStreamSource, "s_ord")
        self.fb_source = stream(AxiStreamSource, "s_fb")
        self.exch_sink = stream(AxiStreamSink, "m_exch")
        self.client_sink = stream(AxiStreamSink, "m_client")
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        for name in ("cocotb.ptr_top.s_ord", "cocotb.ptr_top.s_fb", "cocotb.ptr_top.m_exch", "cocotb.ptr_top.m_client"):
            logging.getLogger(name).setLevel(logging.WARNING)
        self.apb.log.setLevel(logging.WARNING)

    # Clock, reset and monitors

    async def start(self, watchdog_cycles, reset_cycles=8):
        self.dut.rst_n.value = 0
        # Start a netlist's clock low, so that no rising edge at time zero loads
        # the X of rst_n into the enable flops
        start_high = not os.environ.get("PTR_CLOCK_START_LOW")
        Clock(self.dut.clk, CLOCK_PERIOD_PS, unit="ps").start(start_high=start_high)
        cocotb.start_soon(self.monitor())
        self.watchdog_task = cocotb.start_soon(self.watchdog(watchdog_cycles))
        self.log.info(
            "sizes: %d sessions, %d instruments, %d orders; watchdog %d cycles",
            self.num_sessions, self.num_instruments, self.num_orders, watchdog_cycles,
        )
        await self.reset(reset_cycles)

    async def watchdog(self, limit):
        total = 0
        while total < limit:
            await ClockCycles(self.dut.clk, 1000)
            total += 1000
        raise TestbenchError(f"watchdog: test still running after {limit} cycles")

    async def reset(self, cycles=8, before_release=None):
        """Hold rst_n low for some cycles and release it on a falling edge."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.tbl_data = [None] * 8
        self.tbl_index = None
        self.tbl_key = None
        if before_release is not None:
            before_release()
        self.dut.rst_n.value = 1
        self.log.info("reset released; cycle 0 starts now")

    def new_epoch(self):
        self.epoch = Epoch(len(self.epochs))
        self.epochs.append(self.epoch)

    async def monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        streams = {
            name: tuple(getattr(dut, f"{name}_{signal}") for signal in ("tvalid", "tready", "tdata", "tkeep", "tlast"))
            for name in ("s_ord", "s_fb", "m_exch", "m_client")
        }
        psel, penable, pready = dut.s_apb_psel, dut.s_apb_penable, dut.s_apb_pready
        stalled = {"m_exch": None, "m_client": None}
        while True:
            await edge
            if not int(dut.rst_n.value):
                if not self.in_reset and self.epoch is not None:
                    self.epoch.ended_by_reset = True
                    self.epoch.end_cycle = self.cycle
                    self.log.info("reset asserted in cycle %d", self.cycle)
                self.in_reset = True
                self.reset_cycles += 1
                self.partial = {}
                stalled = {"m_exch": None, "m_client": None}
                # The edge at time zero comes with the first write of rst_n, and a
                # gate-level model leaves it at X, so idle outputs are checked from
                # the third edge on.
                if self.reset_cycles > 2:
                    for name in ("s_ord", "s_fb"):
                        if int(streams[name][1].value):
                            self.fail_now(f"{name}_tready high in reset")
                    for name in ("m_exch", "m_client"):
                        if int(streams[name][0].value):
                            self.fail_now(f"{name}_tvalid high in reset")
                continue
            if self.in_reset:
                self.in_reset = False
                self.reset_cycles = 0
                self.cycle = -1
                self.first_beats = 0
                self.outcomes = 0
                self.generated_cancels = 0
                self.new_epoch()
            self.cycle += 1
            cycle = self.cycle
            epoch = self.epoch
            event = self.cycle_event
            self.cycle_event = Event()
            event.set()

            # Sample output streams
            for name in ("m_exch", "m_client"):
                valid_sig, ready_sig, data_sig, keep_sig, last_sig = streams[name]
                ready = int(ready_sig.value)
                epoch.ready[name].append(ready)
                if not int(valid_sig.value):
                    if stalled[name] is not None:
                        self.fail_now(f"{name}_tvalid dropped in cycle {cycle} before the beat was taken")
                    stalled[name] = None
                    continue
                beat = (int(data_sig.value), int(keep_sig.value), int(last_sig.value))
                if stalled[name] is not None and stalled[name] != beat:
                    self.fail_now(f"{name} beat changed in cycle {cycle} while stalled")
                if not ready:
                    stalled[name] = beat
                    continue
                stalled[name] = None
                self.take_beat(name, beat, cycle)

            # Sample input streams
            for name in ("s_ord", "s_fb"):
                valid_sig, ready_sig, data_sig, keep_sig, last_sig = streams[name]
                if int(valid_sig.value) and int(ready_sig.value):
                    beat = (int(data_sig.value), int(keep_sig.value), int(last_sig.value))
                    self.take_beat(name, beat, cycle)

            # Sample APB completions
            if int(psel.value) and int(penable.value) and int(pready.value):
                write = bool(int(dut.s_apb_pwrite.value))
                data = int(dut.s_apb_pwdata.value) if write else int(dut.s_apb_prdata.value)
                epoch.apb.append(
                    ApbRecord(cycle, write, int(dut.s_apb_paddr.value), data, bool(int(dut.s_apb_pslverr.value)))
                )

    def fail_now(self, text):
        self.errors.append(text)
        self.log.error("monitor: %s", text)

    def take_beat(self, name, beat, cycle):
        frame = self.partial.get(name)
        if frame is None:
            frame = PortFrame(name)
            self.partial[name] = frame
        frame.beats.append(beat + (cycle,))
        if name == "s_ord" and len(frame.beats) == 1:
            self.first_beats += 1
        if beat[2]:
            del self.partial[name]
            if name == "s_ord":
                self.epoch.orders.append(frame)
            elif name == "s_fb":
                self.epoch.feedback.append(frame)
            else:
                frame.position = len(self.epoch.outputs[name])
                self.epoch.outputs[name].append(frame)
                if not frame.generated:
                    self.outcomes += 1
                elif name == "m_exch":
                    self.generated_cancels += 1
                for listener in self.listeners:
                    listener(name, frame)

    async def wait_first_beats(self, count):
        """Wait until count s_ord first beats have been accepted in this epoch."""
        while self.first_beats < count:
            await self.cycle_event.wait()

    async def wait_cycle(self, target):
        """Return in the time step of the rising edge that ends cycle target."""
        while self.cycle < target or self.in_reset:
            await self.cycle_event.wait()

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Output backpressure

    def set_backpressure(self, exch=None, client=None):
        self.exch_sink.set_pause_generator(exch)
        self.client_sink.set_pause_generator(client)
        if exch is None:
            self.exch_sink.pause = False
        if client is None:
            self.client_sink.pause = False

    # Register access

    async def read(self, addr):
        data = await self.apb.read(addr)
        return int.from_bytes(data, "little")

    async def write(self, addr, value, error_expected=False):
        await self.apb.write(addr, value & msg.MASK32, error_expected=error_expected)

    async def wait_init(self, limit=None):
        limit = limit or self.num_orders * 2 + 2000
        start = self.cycle
        while True:
            status = await self.read(msg.REG_STATUS)
            if status & msg.STATUS_INIT_DONE:
                self.log.info("init sweep done by cycle %d", self.cycle)
                return self.cycle
            if self.cycle - start > limit:
                raise TestbenchError(f"init done not seen within {limit} cycles")
            await self.cycles(64)

    async def command(self, value, error_expected=False, limit=200_000):
        """Write TBL_CMD and poll TBL_STATUS until busy clears; return the status field."""
        await self.write(msg.REG_TBL_CMD, value, error_expected=error_expected)
        return await self.wait_idle(limit)

    async def wait_idle(self, limit=200_000):
        start = self.cycle
        while True:
            status = await self.read(msg.REG_TBL_STATUS)
            if not status & 1:
                return status >> 4 & 0xF
            if self.cycle - start > limit:
                raise TestbenchError(f"table command still busy after {limit} cycles")
            if self.cycle - start > 64:
                await self.cycles(16)

    async def set_window(self, index, key):
        if self.tbl_index != index:
            await self.write(msg.REG_TBL_INDEX, index)
            self.tbl_index = index
        if self.tbl_key != key:
            await self.write(msg.REG_TBL_KEY, key)
            self.tbl_key = key

    async def table_write(self, table, index, words, key=0):
        await self.set_window(index, key)
        for word, value in enumerate(words):
            if self.tbl_data[word] != value:
                await self.write(msg.REG_TBL_DATA + 4 * word, value)
                self.tbl_data[word] = value
        status = await self.command(msg.table_command(msg.OP_WRITE, table))
        if status != msg.STATUS_OK:
            raise TestbenchError(f"write of table {table} entry {index} returned status {status}")

    async def table_read(self, table, index, key=0, bank=1, words=8, op=msg.OP_READ):
        await self.set_window(index, key)
        bank = bank if table in msg.REFERENCE_TABLES else 0
        status = await self.command(msg.table_command(op, table, bank))
        self.tbl_data = [None] * 8
        values = []
        if status == msg.STATUS_OK:
            for word in range(words):
                values.append(await self.read(msg.REG_TBL_DATA + 4 * word))
        return status, values

    async def swap(self):
        status = await self.command(msg.table_command(msg.OP_SWAP, msg.TBL_SESSION))
        if status != msg.STATUS_OK:
            raise TestbenchError(f"swap returned status {status}")

    async def load_config(self, config, swap=True):
        """Write every configured entry to the shadow bank, then make it active."""
        for index, entry in sorted(config.sessions.items()):
            await self.table_write(msg.TBL_SESSION, index, session_words(entry))
        for index, entry in sorted(config.instruments.items()):
            await self.table_write(msg.TBL_INSTRUMENT, index, instrument_words(entry))
        for index, entry in sorted(config.accounts.items()):
            await self.table_write(msg.TBL_ACCOUNT, index, account_words(entry))
        if swap:
            await self.swap()
        self.log.info(
            "configured %d sessions, %d instruments, %d accounts by cycle %d",
            len(config.sessions), len(config.instruments), len(config.accounts), self.cycle,
        )

    # Traffic

    def send_order(self, data, keep=None):
        self.ord_source.send_nowait(self.frame(data, keep))
        self.note_use(data)

    def send_feedback(self, data, keep=None):
        self.fb_source.send_nowait(self.frame(data, keep))
        self.note_use(data)

    def frame(self, data, keep=None):
        frame = AxiStreamFrame(bytes(data))
        if keep is not None:
            frame.tkeep = list(keep)
        return frame

    def note_use(self, data):
        message = msg.decode(data)
        if message.session < self.num_sessions:
            self.used_sessions.add(message.session)

    async def send_order_at(self, data, cycle):
        """Queue a frame on an idle source so that its first beat is offered in the given cycle."""
        await self.wait_cycle(cycle - 2)
        self.send_order(data)

    async def send_feedback_at(self, data, cycle):
        await self.wait_cycle(cycle - 2)
        self.send_feedback(data)

    async def drain(self, limit=20_000, settle=64):
        """Wait until both sources are idle and every inbound frame has its outcome."""
        start = self.cycle
        while True:
            idle = self.ord_source.idle() and self.fb_source.idle() and not self.partial
            if idle and self.outcomes >= len(self.epoch.orders):
                break
            if self.cycle - start > limit:
                raise TestbenchError(
                    f"drain: {len(self.epoch.orders)} frames in, {self.outcomes} outcomes out "
                    f"after {limit} cycles"
                )
            await self.cycles(8)
        await self.cycles(settle)
        self.exch_sink.clear()
        self.client_sink.clear()

    # End-of-test checks

    async def read_state(self, config):
        """Read the registers and tables that the scoreboard compares with the model."""
        accounts = set()
        for session in self.used_sessions:
            entry = config.sessions.get(session)
            if entry is not None:
                accounts.add(entry.account)
        for address in range(msg.REG_COUNTERS, msg.REG_COUNTERS + 4 * len(msg.COUNTER_NAMES), 4):
            await self.read(address)
        await self.read(msg.REG_STATUS)
        held = await self.read(msg.REG_ERRLOG_STATUS) & 0x1F
        for _ in range(min(held, 4)):
            cause = await self.read(msg.REG_ERRLOG_CAUSE)
            entry = await self.read(msg.REG_ERRLOG_ENTRY)
            time = await self.read(msg.REG_ERRLOG_TIME_LO)
            self.log.info(
                "error log: cause 0x%02x table %d global %d account %d entry %d at cycle %d",
                cause & 0xFF, cause >> 8 & 0xF, cause >> 12 & 1, cause >> 16, entry, time,
            )
            await self.write(msg.REG_ERRLOG_POP, 0)
        words = (max(self.num_sessions, 32) + 31) // 32
        for word in range(min(words, msg.KILL_WORDS)):
            await self.read(msg.REG_REJECT_NEW + 4 * word)
        for account in sorted(accounts):
            await self.table_read(msg.TBL_EXPOSURE, account)
        for account, instrument in sorted(self.held_positions(config)):
            await self.table_read(msg.TBL_POSITION, instrument, key=account, words=6)
        for session in sorted(self.used_sessions):
            for table in (msg.TBL_INBOUND_SEQ, msg.TBL_FEEDBACK_SEQ, msg.TBL_EXCHANGE_SEQ, msg.TBL_CLIENT_SEQ):
                await self.table_read(table, session, words=1)
            await self.table_read(msg.TBL_THROTTLE, session, words=2)
        self.log.info(
            "read back %d exposure, %d position and %d sequence entries by cycle %d",
            len(accounts), len(self.held_positions(config)), len(self.used_sessions), self.cycle,
        )

    def held_positions(self, config):
        """Account and instrument pairs that a forwarded request or a fill can have touched."""
        pairs = set()
        frames = self.epoch.outputs["m_exch"] + self.epoch.feedback
        for frame in frames:
            message = msg.decode(frame.data)
            if message.type not in (msg.NEW, msg.REPLACE, msg.FILL) or frame.generated:
                continue
            entry = config.sessions.get(message.session)
            if entry is not None and message.instrument < self.num_instruments:
                pairs.add((entry.account, message.instrument))
        return pairs

    def finish(self):
        """Replay every epoch through the model and fail on any mismatch."""
        errors = list(self.errors)
        for epoch in self.epochs:
            self.log.info(
                "epoch %d: %d order frames, %d feedback frames, %d + %d output frames, %d APB transfers",
                epoch.number, len(epoch.orders), len(epoch.feedback),
                len(epoch.outputs["m_exch"]), len(epoch.outputs["m_client"]), len(epoch.apb),
            )
            board = Scoreboard(epoch, self.num_sessions, self.num_instruments, self.num_orders, self.log)
            errors += board.run()
            self.log.info("epoch %d: %s", epoch.number, board.summary())
            self.log.info("epoch %d outcomes: %s", epoch.number, board.coverage())
            self.last_board = board
        if self.watchdog_task is not None:
            self.watchdog_task.cancel()
        if errors:
            raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")
        return self.last_board
