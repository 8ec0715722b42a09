"""Transfers that meet a reset on the APB port and the inbound streams."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from fault_tests import CAUSE_EXPIRED, FaultPlan, ManualExchange, finish, outcome, read_log, recover_command
from fault_tests import reject_new_address
from harness import bring_up, standard_config
from model import messages as msg
from stream_tests import apb_first_cycle_write
from traffic import Client, ExchangeOrder

HOST_RESET_CYCLES = 6
STREAM_RESET_CYCLES = 4
AGE_VALUE = 1427
EXPIRY_SLACK = 40
COMPLETION_LIMIT = 64

# Writable registers written in reset: (name, address, value, read-back mask)
HOST_WRITES = [
    ("IRQ_ENABLE", msg.REG_IRQ_ENABLE, 0x15, 0x1F),
    ("CONTROL", msg.REG_CONTROL, 0x1, 0x1),
    ("TBL_INDEX", msg.REG_TBL_INDEX, 0x25, 0xFFFF),
    ("TBL_DATA3", msg.REG_TBL_DATA + 12, 0x5EED_0003, msg.MASK32),
    ("SESSION_KILL0", msg.REG_SESSION_KILL, 0x0000_0005, msg.MASK32),
]

# Read-only registers read in reset: (name, address, expected value or None for the build's order count)
HOST_READS = [
    ("ID", msg.REG_ID, msg.ID_VALUE),
    ("NUM_ORDERS", msg.REG_NUM_ORDERS, None),
]


class ResetWatch:
    """Samples pready and both inbound treadys in every cycle with rst_n low, from the first on."""

    def __init__(self, tb):
        self.tb = tb
        self.problems = []
        self.resets = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.tb.dut
        index = None
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value):
                index = None
                continue
            if index is None:
                index = 0
                self.resets += 1
            for name, signal, valid in (
                ("s_apb_pready", dut.s_apb_pready, dut.s_apb_psel),
                ("s_ord_tready", dut.s_ord_tready, dut.s_ord_tvalid),
                ("s_fb_tready", dut.s_fb_tready, dut.s_fb_tvalid),
            ):
                if int(signal.value):
                    offered = " with the transfer offered" if int(valid.value) else ""
                    self.note(f"reset {self.resets}: {name} high in R{index}{offered}")
            index += 1

    def note(self, text):
        self.problems.append(text)
        self.tb.log.error("reset watch: %s", text)

    def stop(self):
        self.task.cancel()


async def cycle_after(dut, low):
    """Wait for the rising edge of the first cycle with rst_n at the given level."""
    while True:
        await RisingEdge(dut.clk)
        if bool(int(dut.rst_n.value)) != low:
            return


async def transfer_in_reset(tb, address, write, value=0, before_release=None):
    """Hold rst_n low for six cycles with an APB setup phase in R1 and the access phase from R2.

    Returns (where, pslverr, prdata): where is "R<n>" for a transfer completed in
    reset, the cycle after reset in which it completed, or None.
    """
    dut = tb.dut
    while not tb.apb.idle:
        await tb.cycles(1)
    resetting = cocotb.start_soon(tb.reset(HOST_RESET_CYCLES, before_release=before_release))

    # Drive the setup phase in R1 and the access phase from R2
    await cycle_after(dut, low=True)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_paddr.value = address
    dut.s_apb_pwdata.value = value if write else 0
    dut.s_apb_pstrb.value = 0xF if write else 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1

    # Hold the access phase until pready
    where = None
    slverr = None
    data = None
    reset_index = 2
    after = 0
    for _ in range(HOST_RESET_CYCLES + COMPLETION_LIMIT):
        await RisingEdge(dut.clk)
        low = not int(dut.rst_n.value)
        if int(dut.s_apb_pready.value):
            where = f"R{reset_index}" if low else after
            slverr = int(dut.s_apb_pslverr.value)
            data = int(dut.s_apb_prdata.value)
            break
        if low:
            reset_index += 1
        else:
            after += 1
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_pstrb.value = 0
    await resetting
    return where, slverr, data


def completion_problems(name, where, slverr):
    if where is None:
        return [f"{name}: transfer started in reset never completed"]
    problems = []
    if isinstance(where, str):
        problems.append(f"{name}: transfer completed in {where} with rst_n low, pslverr {slverr}")
    elif where != 0:
        problems.append(f"{name}: transfer started in reset completed in cycle {where}, not in cycle 0")
    if slverr:
        problems.append(f"{name}: pslverr set on completion")
    return problems


def host_config():
    return standard_config(sessions=8, sessions_per_account=1, instruments=4)


@cocotb.test()
async def apb_in_reset(dut):
    config = host_config()
    tb = await bring_up(dut, config, seed=91, watchdog_cycles=None)
    watch = ResetWatch(tb)
    plan = FaultPlan()
    plan.age_timeout = True
    problems = []

    # Write registers from inside a reset and read each back while the init sweep runs
    for name, address, value, mask in HOST_WRITES:
        where, slverr, _ = await transfer_in_reset(tb, address, True, value)
        found = completion_problems(name, where, slverr)
        read = await tb.read(address)
        tb.log.info("%s write of 0x%x started in R1: completed in %s, reads back 0x%x",
                    name, value, where if isinstance(where, str) else f"cycle {where}", read)
        if read & mask != value & mask:
            found.append(f"{name}: reads 0x{read & mask:x} after reset, written 0x{value & mask:x} in reset")
        if name == "CONTROL":
            status = await tb.read(msg.REG_STATUS)
            if not status & msg.STATUS_GLOBAL_KILL:
                found.append(f"CONTROL: STATUS 0x{status:x} shows no global kill")
        for text in found:
            tb.log.error("%s", text)
        problems += found

    # Read from inside a reset
    for name, address, expected in HOST_READS:
        expected = tb.num_orders if expected is None else expected
        where, slverr, data = await transfer_in_reset(tb, address, False)
        found = completion_problems(name, where, slverr)
        tb.log.info("%s read started in R1: completed in %s with 0x%s", name,
                    where if isinstance(where, str) else f"cycle {where}",
                    "--" if data is None else f"{data:x}")
        if where is not None and not isinstance(where, str) and data != expected:
            found.append(f"{name}: read started in reset returned 0x{data:x}, expected 0x{expected:x}")
        for text in found:
            tb.log.error("%s", text)
        problems += found

    # Turn the age check on from inside a reset, then let a request go unanswered
    where, slverr, _ = await transfer_in_reset(tb, msg.REG_AGE_TIMEOUT, True, AGE_VALUE)
    found = completion_problems("AGE_TIMEOUT", where, slverr)
    await tb.wait_init()
    await tb.load_config(config)
    timeout = await tb.read(msg.REG_AGE_TIMEOUT)
    tb.log.info("AGE_TIMEOUT write of %d started in R1: completed in %s, reads %d after the init sweep",
                AGE_VALUE, where if isinstance(where, str) else f"cycle {where}", timeout)
    if timeout != AGE_VALUE:
        found.append(f"AGE_TIMEOUT: reads {timeout} after reset and the init sweep, written {AGE_VALUE} in reset")
    client = Client(tb, tb.rng)
    session = 3
    account = config.sessions[session].account
    request = client.send(client.new(session, 1, msg.BUY, 100, 5))
    await tb.drain()
    c0 = tb.epoch.orders[-1].first
    expiry = c0 + AGE_VALUE
    await tb.wait_cycle(expiry + EXPIRY_SLACK)
    rejecting = await tb.read(reject_new_address(account)) >> account % 32 & 1
    entries = await read_log(tb)
    expired = [entry for entry in entries if entry[0] == CAUSE_EXPIRED and entry[3] == account]
    later = client.send(client.new(session, 1, msg.BUY, 100, 5))
    await tb.drain()
    result = outcome(tb, later)
    tb.log.info("unanswered order with c0 %d: reject-new %d by cycle %d, log %s, next order %s",
                c0, rejecting, expiry + EXPIRY_SLACK, [entry[:5] for entry in entries],
                result if result == "forward" else msg.reason_name(result))
    assert outcome(tb, request) == "forward", "the unanswered order was not forwarded"
    if timeout == AGE_VALUE:
        plan.fault("expired request", account, expiry, expiry + EXPIRY_SLACK)
        if not rejecting or not expired:
            found.append(f"AGE_TIMEOUT: account {account} not in reject-new with an expired request logged "
                         f"{EXPIRY_SLACK} cycles after c0 + AGE_TIMEOUT")
        if result != msg.REJECT_NEW:
            found.append(f"AGE_TIMEOUT: order after the expiry gave {result}, expected reject-new")
    for text in found:
        tb.log.error("%s", text)
    problems += found

    watch.stop()
    await tb.read_state(config)
    problems = watch.problems + problems
    finish(tb, plan)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# Stream resets


def beat_value(data, beat):
    return int.from_bytes(data[8 * beat:8 * beat + 8], "little")


class HandDriver:
    """Drives one inbound stream by hand while its source is idle."""

    def __init__(self, tb, port):
        self.dut = tb.dut
        self.signals = {name: getattr(tb.dut, f"{port}_{name}") for name in ("tdata", "tkeep", "tlast", "tvalid")}
        self.ready = getattr(tb.dut, f"{port}_tready")

    def offer(self, data, beat):
        self.signals["tdata"].value = beat_value(data, beat)
        self.signals["tkeep"].value = msg.FULL_KEEP
        self.signals["tlast"].value = int(beat == msg.BEATS - 1)
        self.signals["tvalid"].value = 1

    def idle(self):
        for name in ("tdata", "tkeep", "tlast", "tvalid"):
            self.signals[name].value = 0


async def cut_frame(tb, port, source, data, taken, before_release):
    """Let beats 0 to taken - 1 of a frame be taken, then assert reset in the cycle that offers beat taken."""
    dut = tb.dut
    driver = HandDriver(tb, port)
    while not source.idle():
        await tb.cycles(1)
    await FallingEdge(dut.clk)
    driver.offer(data, 0)
    beat = 0
    while beat < taken:
        await RisingEdge(dut.clk)
        if int(driver.ready.value):
            beat += 1
            driver.offer(data, beat)
    cut = tb.cycle
    resetting = cocotb.start_soon(tb.reset(STREAM_RESET_CYCLES, before_release=before_release))

    # The source blanks the bus when rst_n falls, so offer the beat again behind it
    await FallingEdge(dut.clk)
    await Timer(1, unit="ps")
    driver.offer(data, beat)
    tb.log.info("%s: beats 0 to %d taken, beat %d offered in the first reset cycle after cycle %d",
                port, taken - 1, taken, cut)
    return resetting


class StreamRound:
    """One reset that cuts a frame, then first-cycle accesses and traffic on a fresh configuration."""

    def __init__(self, tb, config, client, exchange, watch):
        self.tb = tb
        self.config = config
        self.client = client
        self.exchange = exchange
        self.watch = watch
        self.problems = []
        self.cut_clords = []

    async def traffic_before(self, sessions):
        """Open acknowledged orders, then leave requests and feedback in flight."""
        tb, client, exchange = self.tb, self.client, self.exchange
        opened = [client.send(client.new(session, 1, msg.BUY, 100 + session, 10)) for session in sessions]
        await tb.drain()
        books = [ExchangeOrder(message) for message in opened]
        for book in books:
            exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        for session in sessions:
            client.send(client.new(session, 2, msg.SELL, 200, 4))
        for book in books:
            exchange.send(exchange.feedback(msg.FILL, book, price=book.price, quantity=3))
        return books

    def first_cycle_probes(self):
        """Build the frames offered from the first cycle after reset: a new order and a feedback frame."""
        order = self.client.new(0, 1, msg.BUY, 150, 10)
        order.seq = 1
        feedback = msg.Message(type=msg.ACK, session=0, seq=1, clord=order.clord, instrument=1, kind=msg.KIND_NEW)
        return order.encode(), feedback.encode()

    def drive_first_cycle(self, order, feedback):
        dut = self.tb.dut

        def drive():
            for port, data in (("s_ord", order), ("s_fb", feedback)):
                HandDriver(self.tb, port).offer(data, 0)
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = 1
            dut.s_apb_paddr.value = msg.REG_IRQ_ENABLE
            dut.s_apb_pwdata.value = 0x11
            dut.s_apb_pstrb.value = 0xF

        return drive

    async def run(self, port, taken, cut_message):
        tb, client, exchange = self.tb, self.client, self.exchange
        books = await self.traffic_before(sessions=(1, 2, 3))
        data = cut_message(books).encode()
        self.cut_clords.append(msg.decode(data).clord)
        order, feedback = self.first_cycle_probes()
        source = tb.ord_source if port == "s_ord" else tb.fb_source
        before = self.watch.problems[:]

        # Keep the other stream busy while the frame is cut
        while not source.idle():
            await tb.cycles(1)
        if port == "s_ord":
            for book in books[1:]:
                exchange.send(exchange.feedback(msg.FILL, book, price=book.price, quantity=1))
        else:
            for session in (1, 2, 3):
                client.send(client.new(session, 3, msg.SELL, 210, 2))
        resetting = await cut_frame(tb, port, source, data, taken, self.drive_first_cycle(order, feedback))

        # Drop what the sources still hold from before the reset
        await tb.cycles(2)
        tb.ord_source.clear()
        tb.fb_source.clear()
        await resetting
        client.reset()
        exchange.seq = {}
        exchange.book = {}

        # Access every port in the first cycle after reset
        tb.ord_source.send_nowait(tb.frame(order[8:]))
        tb.fb_source.send_nowait(tb.frame(feedback[8:]))
        await apb_first_cycle_write(tb, msg.REG_IRQ_ENABLE, 0x11)
        written = [record for record in tb.epoch.apb if record.write and record.addr == msg.REG_IRQ_ENABLE]
        enabled = await tb.read(msg.REG_IRQ_ENABLE)
        if not written or written[0].cycle != 1 or enabled & 0x1F != 0x11:
            self.problems.append(f"{port} k={taken}: IRQ_ENABLE write with its setup phase in cycle 0 completed in "
                                 f"{[record.cycle for record in written]}, reads 0x{enabled:x}")
        init = await tb.wait_init()
        await tb.drain()
        firsts = {name: frames[0].first if frames else None
                  for name, frames in (("s_ord", tb.epoch.orders), ("s_fb", tb.epoch.feedback))}
        tb.log.info("%s k=%d: frames offered from cycle 0 taken in cycles %s, init done read by cycle %d",
                    port, taken, firsts, init)
        for name, first in firsts.items():
            if first is None or first == 0:
                self.problems.append(f"{port} k={taken}: {name} frame offered from cycle 0 taken in cycle {first}")

        # Recover from the probe feedback's fault and trade again on a fresh configuration
        await tb.load_config(self.config)
        await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
        await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
        await tb.cycles(40)
        new = client.send(client.new(4, 1, msg.BUY, 120, 10))
        await tb.drain()
        book = ExchangeOrder(new)
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        exchange.send(exchange.feedback(msg.FILL, book, price=book.price, quantity=book.total))
        await tb.drain()
        await tb.cycles(40)
        result = outcome(tb, new)
        status, words = await tb.table_read(msg.TBL_EXPOSURE, self.config.sessions[4].account)
        executed = msg.join_words(words[4:6]) if words else None
        tb.log.info("%s k=%d: order after reset %s, executed buy notional %s", port, taken, result, executed)
        if result != "forward" or executed != book.price * book.total:
            self.problems.append(f"{port} k={taken}: order after reset gave {result}, executed buy {executed}")
        await tb.read_state(self.config)
        self.problems += self.watch.problems[len(before):]


def stream_config():
    return standard_config(sessions=8, sessions_per_account=1, instruments=4)


async def stream_resets(dut, port, seed):
    config = stream_config()
    tb = await bring_up(dut, config, seed=seed, watchdog_cycles=400_000)
    watch = ResetWatch(tb)
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)
    problems = []
    cut = []

    def cut_order(books):
        message = client.new(5, 1, msg.BUY, 130, 7, clord=0x7E570000 + len(cut))
        client.stamp(message, advance=False)
        return message

    def cut_feedback(books):
        return exchange.feedback(msg.FILL, books[0], price=books[0].price, quantity=2)

    for taken in range(2, 7):
        round_ = StreamRound(tb, config, client, exchange, watch)
        await round_.run(port, taken, cut_order if port == "s_ord" else cut_feedback)
        cut += round_.cut_clords
        problems += round_.problems

    # Check that nothing of a cut order came out after its reset
    leaked = [(epoch.number, stream) for epoch in tb.epochs for stream in ("m_exch", "m_client")
              for frame in epoch.outputs[stream]
              if port == "s_ord" and msg.decode(frame.data).clord in cut and msg.decode(frame.data).session == 5]
    if leaked:
        problems.append(f"outputs for a cut order in (epoch, stream) {leaked}")
    watch.stop()
    for text in problems:
        tb.log.error("%s", text)
    finish(tb, FaultPlan())
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def order_frame_cut_by_reset(dut):
    await stream_resets(dut, "s_ord", seed=92)


@cocotb.test()
async def feedback_frame_cut_by_reset(dut):
    await stream_resets(dut, "s_fb", seed=93)
