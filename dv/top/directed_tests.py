"""Directed tests of interrupts, table indexes, overfills and feedback gaps."""

import cocotb
from cocotb.triggers import RisingEdge

from fault_tests import counter_address, outcome, read_log
from harness import Session, bring_up, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder

IRQ_FAULT = 1 << 0
IRQ_OVERFLOW = 1 << 1
IRQ_COMMAND = 1 << 2
IRQ_MASS_CANCEL = 1 << 3
IRQ_INIT = 1 << 4
IRQ_ALL = 0x1F

CAUSE_OVERFILL = 0x05
CAUSE_MALFORMED = 0x0B
CAUSE_FEEDBACK_SESSION = 0x0C
TABLE_NONE = 15

SESSION_TABLES = {
    msg.TBL_INBOUND_SEQ: "inbound sequence",
    msg.TBL_FEEDBACK_SEQ: "feedback sequence",
    msg.TBL_THROTTLE: "throttle",
    msg.TBL_EXCHANGE_SEQ: "exchange sequence",
    msg.TBL_CLIENT_SEQ: "client sequence",
}

# Cycles for a register change to reach the irq pin
IRQ_SETTLE = 4


async def irq_pin(tb):
    await tb.cycles(IRQ_SETTLE)
    return int(tb.dut.irq.value)


async def expect_irq(tb, status, enable, label):
    """Check IRQ_STATUS and the irq pin against the expected status bits and enable mask."""
    read = await tb.read(msg.REG_IRQ_STATUS) & IRQ_ALL
    pin = await irq_pin(tb)
    tb.log.info("%s: IRQ_STATUS 0x%02x, IRQ_ENABLE 0x%02x, irq %d", label, read, enable, pin)
    assert read == status, f"{label}: IRQ_STATUS reads 0x{read:02x}, expected 0x{status:02x}"
    expected_pin = int(bool(status & enable))
    assert pin == expected_pin, f"{label}: irq is {pin} with status 0x{read:02x} and enable 0x{enable:02x}"


async def set_enable(tb, enable):
    await tb.write(msg.REG_IRQ_ENABLE, enable)
    return enable


def join(words, first, count=2):
    return msg.join_words(words[first : first + count])


def signed64(value):
    return value - (1 << 64) if value >> 63 else value


async def read_exposure(tb, account):
    status, words = await tb.table_read(msg.TBL_EXPOSURE, account)
    assert status == msg.STATUS_OK, f"exposure read of account {account} returned status {status}"
    return [join(words, 2 * field) for field in range(4)]


async def read_position(tb, account, instrument):
    status, words = await tb.table_read(msg.TBL_POSITION, instrument, key=account, words=6)
    assert status == msg.STATUS_OK, f"position read of {account}/{instrument} returned status {status}"
    return [signed64(join(words, 0)), join(words, 2), join(words, 4)]


async def read_entry(tb, table, index):
    status, words = await tb.table_read(table, index, words=2)
    assert status == msg.STATUS_OK, f"{SESSION_TABLES[table]} read of {index} returned status {status}"
    return join(words, 0) if table == msg.TBL_THROTTLE else words[0]


async def write_entry(tb, table, index, value):
    await tb.table_write(table, index, msg.split_words(value, 2) + [0] * 6)


@cocotb.test()
async def irq_status(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=91)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Check the bits left by the init sweep and the configuration commands
    enable = await set_enable(tb, 0)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "after configuration, nothing enabled")
    enable = await set_enable(tb, IRQ_ALL)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "every bit enabled")

    # Send an ack with a bad version for an open order
    new = client.send(client.new(1, 1, msg.BUY, 20, 10))
    await tb.drain()
    bad = exchange.feedback(msg.ACK, ExchangeOrder(new), kind=msg.KIND_NEW)
    bad.version = 7
    exchange.send(bad)
    exchange.seq[1] -= 1
    await tb.drain()
    frame = tb.epoch.feedback[-1]
    await expect_irq(tb, IRQ_FAULT | IRQ_INIT | IRQ_COMMAND, enable, "after the malformed frame")
    status = await tb.read(msg.REG_STATUS)
    assert status & msg.STATUS_GLOBAL_REJECT_NEW, f"STATUS 0x{status:x}: global reject-new not set"
    assert status & msg.STATUS_ERRLOG_NOT_EMPTY, f"STATUS 0x{status:x}: error log reads empty"

    # Clear the fault bit alone
    await tb.write(msg.REG_IRQ_STATUS, IRQ_FAULT)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "fault bit cleared")

    # Follow the enable mask with the remaining bits
    enable = await set_enable(tb, IRQ_FAULT)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "only the fault bit enabled")
    enable = await set_enable(tb, IRQ_INIT)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "only init done enabled")
    enable = await set_enable(tb, IRQ_OVERFLOW | IRQ_MASS_CANCEL)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "only clear bits enabled")

    # Write zeros over set bits
    await tb.write(msg.REG_IRQ_STATUS, 0)
    enable = await set_enable(tb, IRQ_ALL)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "after writing 0")
    await tb.write(msg.REG_IRQ_STATUS, IRQ_FAULT | IRQ_OVERFLOW | IRQ_MASS_CANCEL)
    await expect_irq(tb, IRQ_INIT | IRQ_COMMAND, enable, "after writing 1 to clear bits")

    # Clear init done, then command done
    await tb.write(msg.REG_IRQ_STATUS, IRQ_INIT)
    await expect_irq(tb, IRQ_COMMAND, enable, "init done cleared")
    enable = await set_enable(tb, IRQ_INIT)
    await expect_irq(tb, IRQ_COMMAND, enable, "init done cleared and enabled alone")
    await tb.write(msg.REG_IRQ_STATUS, IRQ_COMMAND)
    enable = await set_enable(tb, IRQ_ALL)
    await expect_irq(tb, 0, enable, "every bit cleared")

    # Check the log entry of the malformed frame and pop it
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    assert held == 1, f"ERRLOG_STATUS holds {held} entries after one fault"
    entries = await read_log(tb)
    cause, table, scope, _, _, time = entries[0]
    assert (cause, table, scope) == (CAUSE_MALFORMED, TABLE_NONE, 1), (
        f"log entry cause 0x{cause:02x} table {table} global {scope}, "
        f"expected cause 0x{CAUSE_MALFORMED:02x} table {TABLE_NONE} global 1"
    )
    assert frame.first <= time <= frame.last + 40, (
        f"log time {time} outside the frame's cycles {frame.first} to {frame.last} + 40"
    )
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    status = await tb.read(msg.REG_STATUS)
    assert held == 0, f"ERRLOG_STATUS holds {held} entries after the pop"
    assert not status & msg.STATUS_ERRLOG_NOT_EMPTY, f"STATUS 0x{status:x}: error log not empty after the pop"
    await expect_irq(tb, 0, enable, "after the pop")

    # Check that a new order sees global reject-new
    probe = client.send(client.new(2, 1, msg.BUY, 20, 10))
    await tb.drain()
    result = outcome(tb, probe)
    assert result == msg.REJECT_NEW, f"new order after the malformed frame gave {result}"

    # Send feedback for a session out of range and check the second entry
    stray = msg.Message(type=msg.ACK, session=tb.num_sessions + 1, seq=1, clord=5, kind=msg.KIND_NEW)
    tb.send_feedback(stray.encode())
    await tb.drain()
    await expect_irq(tb, IRQ_FAULT, enable, "after the out-of-range feedback")
    entries = await read_log(tb)
    assert len(entries) == 1, f"{len(entries)} log entries after one fault"
    # Check cause and scope only, since no table code is defined for a session past the end of the table
    cause, table, scope = entries[0][:3]
    assert (cause, scope) == (CAUSE_FEEDBACK_SESSION, 1), (
        f"log entry cause 0x{cause:02x} global {scope}, expected cause 0x{CAUSE_FEEDBACK_SESSION:02x} global 1"
    )

    # Check that a table command sets command done again
    await tb.write(msg.REG_IRQ_STATUS, IRQ_FAULT)
    await tb.table_read(msg.TBL_INBOUND_SEQ, 1, words=1)
    await expect_irq(tb, IRQ_COMMAND, enable, "after a table read")

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def host_index_errors(dut):
    config = standard_config(sessions=8, sessions_per_account=1, instruments=2)
    config.sessions[3] = Session(account=3, burst=1, interval=1000)
    tb = await bring_up(dut, config, seed=92)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    target = 2

    # Move every entry of sessions 0 and 5 off its reset value; session 3 takes one order per 1,000 cycles
    books = []
    for session in (0, 5, 0, 5, 3):
        new = client.send(client.new(session, 1, msg.SELL, 30, 10))
        books.append(ExchangeOrder(new))
    client.send(client.cancel(5, 999))
    await tb.drain()
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    before = {}
    for table in SESSION_TABLES:
        for session in (0, 5):
            before[(table, session)] = await read_entry(tb, table, session)
    tb.log.info("entries before the out-of-range commands: %s", before)

    # Read and write every per-session table at two indexes past the end
    marker = 0x5A5A0000
    for table, name in SESSION_TABLES.items():
        for index in (tb.num_sessions, tb.num_sessions + 5):
            await tb.set_window(index, 0)
            for word in range(8):
                await tb.write(msg.REG_TBL_DATA + 4 * word, marker + 16 * table + word)
            tb.tbl_data = [None] * 8
            status = await tb.command(msg.table_command(msg.OP_WRITE, table))
            tb.log.info("write of %s entry %d: status %d", name, index, status)
            assert status == msg.STATUS_BAD_INDEX, f"write of {name} entry {index} returned status {status}"
            status = await tb.command(msg.table_command(msg.OP_READ, table))
            tb.log.info("read of %s entry %d: status %d", name, index, status)
            assert status == msg.STATUS_BAD_INDEX, f"read of {name} entry {index} returned status {status}"

    # Check that no entry an index could wrap onto has changed
    for (table, session), value in before.items():
        after = await read_entry(tb, table, session)
        assert after == value, f"{SESSION_TABLES[table]} entry {session} changed from {value} to {after}"

    # Write the inbound number and send sequences 1 and 7
    await write_entry(tb, msg.TBL_INBOUND_SEQ, target, 7)
    value = await read_entry(tb, msg.TBL_INBOUND_SEQ, target)
    assert value == 7, f"inbound sequence of session {target} reads {value} after a write of 7"
    stale = client.new(target, 1, msg.BUY, 25, 10)
    stale.seq = 1
    client.send(stale, stamp=False)
    client.seq[target] = 7
    accepted = client.send(client.new(target, 1, msg.BUY, 25, 10))
    await tb.drain()
    results = [outcome(tb, stale), outcome(tb, accepted)]
    tb.log.info("sequences 1 and 7 after the write: %s", results)
    assert results == [msg.BAD_SEQUENCE, "forward"], f"sequences 1 and 7 after the write gave {results}"
    value = await read_entry(tb, msg.TBL_INBOUND_SEQ, target)
    assert value == 8, f"inbound sequence of session {target} reads {value}, expected 8"

    # Write the feedback number and acknowledge on it
    await write_entry(tb, msg.TBL_FEEDBACK_SEQ, target, 5)
    exchange.seq[target] = 5
    exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(accepted), kind=msg.KIND_NEW))
    await tb.drain()
    value = await read_entry(tb, msg.TBL_FEEDBACK_SEQ, target)
    faults = await tb.read(counter_address("CNT_FAULTS"))
    assert value == 6, f"feedback sequence of session {target} reads {value}, expected 6"
    assert faults == 0, f"CNT_FAULTS is {faults} after an ack on the written number"

    # Write the outbound numbers and check the next forward and reject
    await write_entry(tb, msg.TBL_EXCHANGE_SEQ, target, 100)
    await write_entry(tb, msg.TBL_CLIENT_SEQ, target, 200)
    forward = client.send(client.new(target, 1, msg.BUY, 25, 10))
    reject = client.send(client.cancel(target, 424242))
    await tb.drain()
    sent = [f for f in tb.epoch.outputs["m_exch"]
            if (msg.decode(f.data).session, msg.decode(f.data).clord) == (target, forward.clord)]
    rejected = [f for f in tb.epoch.outputs["m_client"] if msg.field_u32(f.data, 24) == reject.seq
                and msg.decode(f.data).session == target]
    assert len(sent) == 1 and len(rejected) == 1, "forward or reject after the outbound writes is missing"
    numbers = (msg.decode(sent[0].data).seq, msg.decode(rejected[0].data).seq)
    tb.log.info("m_exch and m_client numbers after writes of 100 and 200: %s", numbers)
    assert numbers == (100, 200), f"outbound numbers {numbers}, expected (100, 200)"
    values = (await read_entry(tb, msg.TBL_EXCHANGE_SEQ, target), await read_entry(tb, msg.TBL_CLIENT_SEQ, target))
    assert values == (101, 201), f"outbound entries read {values}, expected (101, 201)"

    # Block the throttled session with a far TAT, then free it
    far = (1 << 33) + 12345
    await write_entry(tb, msg.TBL_THROTTLE, 3, far)
    value = await read_entry(tb, msg.TBL_THROTTLE, 3)
    assert value == far, f"throttle of session 3 reads {value}, expected {far}"
    blocked = client.send(client.new(3, 1, msg.SELL, 30, 10))
    await tb.drain()
    result = outcome(tb, blocked)
    assert result == msg.THROTTLE, f"order with TAT {far} gave {result}"
    await write_entry(tb, msg.TBL_THROTTLE, 3, 0)
    freed = client.send(client.new(3, 1, msg.SELL, 30, 10))
    await tb.drain()
    result = outcome(tb, freed)
    assert result == "forward", f"order with TAT 0 gave {result}"
    first = next(f.first for f in tb.epoch.orders
                 if (msg.decode(f.data).session, msg.decode(f.data).clord) == (3, freed.clord))
    value = await read_entry(tb, msg.TBL_THROTTLE, 3)
    assert value == first + 1000, f"throttle of session 3 reads {value}, expected {first} + 1000"

    # Reset the target session and check its five entries
    await tb.write(msg.REG_SESSION_RESET, target)
    await tb.wait_idle()
    values = [await read_entry(tb, table, target) for table in SESSION_TABLES]
    tb.log.info("entries of session %d after the session reset: %s", target, values)
    assert values == [1, 1, 0, 1, 1], f"session {target} entries after reset: {values}"
    client.seq[target] = 1
    exchange.seq[target] = 1
    since = tb.cycle
    again = client.send(client.new(target, 1, msg.BUY, 25, 10))
    await tb.drain()
    sent = [msg.decode(f.data) for f in tb.epoch.outputs["m_exch"] if f.first > since]
    rejected = [f for f in tb.epoch.outputs["m_client"] if f.first > since]
    assert not rejected and [(m.session, m.clord, m.seq) for m in sent] == [(target, again.clord, 1)], (
        f"order on sequence 1 after the session reset: {len(rejected)} rejects, forwards {sent}"
    )

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def overfill(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=93)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    instrument = 1

    # Open a buy of 100 on account 1 and two sells on account 2
    buy = client.send(client.new(1, instrument, msg.BUY, 50, 100))
    sell = client.send(client.new(2, instrument, msg.SELL, 60, 100))
    rest = client.send(client.new(2, instrument, msg.SELL, 61, 40))
    await tb.drain()
    books = [ExchangeOrder(message) for message in (buy, sell, rest)]
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()

    # Fill the buy with 150, and the first sell with 30 and then 150
    exchange.send(exchange.feedback(msg.FILL, books[0], price=48, quantity=150))
    await tb.drain()
    exchange.send(exchange.feedback(msg.FILL, books[1], price=60, quantity=30))
    await tb.drain()
    exchange.send(exchange.feedback(msg.FILL, books[1], price=62, quantity=150))
    await tb.drain()

    # Check the exposure and position entries against the fills
    buy_exposure = await read_exposure(tb, 1)
    buy_position = await read_position(tb, 1, instrument)
    sell_exposure = await read_exposure(tb, 2)
    sell_position = await read_position(tb, 2, instrument)
    tb.log.info("account 1 exposure %s position %s", buy_exposure, buy_position)
    tb.log.info("account 2 exposure %s position %s", sell_exposure, sell_position)
    assert buy_exposure == [0, 0, 48 * 150, 0], f"account 1 exposure {buy_exposure}"
    assert buy_position == [150, 0, 0], f"account 1 position {buy_position}"
    assert sell_exposure == [0, 61 * 40, 0, 60 * 30 + 62 * 150], f"account 2 exposure {sell_exposure}"
    assert sell_position == [-180, 0, 40], f"account 2 position {sell_position}"

    # Check the log and the reject-new bits of both accounts
    entries = await read_log(tb)
    found = [(cause, scope, account) for cause, _, scope, account, _, _ in entries]
    assert found == [(CAUSE_OVERFILL, 0, 1), (CAUSE_OVERFILL, 0, 2)], f"log entries {found}"
    reject_new = await tb.read(msg.REG_REJECT_NEW)
    assert reject_new & 0xF == 0b0110, f"REJECT_NEW word 0 reads 0x{reject_new:x}"

    # Check the outcomes of later requests
    probes = [
        client.new(1, instrument, msg.BUY, 50, 1),
        client.new(2, instrument, msg.SELL, 60, 1),
        client.new(3, instrument, msg.BUY, 50, 1),
        client.cancel(2, sell.clord),
        client.cancel(2, rest.clord),
    ]
    for probe in probes:
        client.send(probe)
    await tb.drain()
    results = [outcome(tb, probe) for probe in probes]
    tb.log.info("requests after the overfills: %s", results)
    expected = [msg.REJECT_NEW, msg.REJECT_NEW, "forward", msg.UNKNOWN_ORDER, "forward"]
    assert results == expected, f"requests after the overfills gave {results}, expected {expected}"

    await tb.read_state(config)
    tb.finish()


class GappedFeedback:
    """Drives s_fb itself, so that tvalid can drop between chosen beats of a frame."""

    def __init__(self, tb):
        self.tb = tb
        self.frames = 0
        self.gapped = 0
        self.dropped = 0

    async def send(self, frames):
        """Send (data, gaps) pairs back to back; gaps maps a beat to the idle cycles before it."""
        dut = self.tb.dut
        edge = RisingEdge(dut.clk)
        beats = []
        for data, gaps in frames:
            self.tb.note_use(data)
            self.frames += 1
            self.gapped += bool(gaps)
            self.dropped += sum(gaps.values())
            for beat in range(msg.BEATS):
                word = int.from_bytes(data[msg.BEAT_BYTES * beat : msg.BEAT_BYTES * (beat + 1)], "little")
                beats.append((word, beat == msg.BEATS - 1, gaps.get(beat, 0)))

        # Hold each beat until it is taken, and idle for its gap before it
        dut.s_fb_tkeep.value = msg.FULL_KEEP
        index = 0
        hold = 0
        while index < len(beats):
            if hold:
                dut.s_fb_tvalid.value = 0
                offered = False
                hold -= 1
            else:
                word, last, _ = beats[index]
                dut.s_fb_tdata.value = word
                dut.s_fb_tlast.value = int(last)
                dut.s_fb_tvalid.value = 1
                offered = True
            await edge
            if offered and int(dut.s_fb_tready.value):
                index += 1
                if index < len(beats):
                    hold = beats[index][2]
        dut.s_fb_tvalid.value = 0
        dut.s_fb_tlast.value = 0


def random_gaps(rng):
    """One to three gaps of one to five cycles before random beats 1 to 7."""
    beats = rng.sample(range(1, msg.BEATS), rng.randint(1, 3))
    return {beat: rng.randint(1, 5) for beat in beats}


@cocotb.test()
async def feedback_gaps(dut):
    config = standard_config(sessions=8, sessions_per_account=2, instruments=4)
    tb = await bring_up(dut, config, seed=94)
    rng = tb.rng
    client = Client(tb, rng)
    exchange = Exchange(tb, rng, auto=False)
    feed = GappedFeedback(tb)

    # Open three orders on every session
    books = []
    for session in range(8):
        for _ in range(3):
            instrument = rng.randrange(4)
            side = rng.getrandbits(1)
            new = client.send(client.new(session, instrument, side, rng.randint(100, 200), rng.randint(10, 90)))
            books.append(ExchangeOrder(new))
    await tb.drain()

    def frame(message):
        return message.encode(), random_gaps(rng) if rng.random() < 0.85 else {}

    def fill(book, full=False):
        remaining = book.total - book.executed
        quantity = remaining if full else rng.randint(1, remaining - 1)
        book.executed += quantity
        book.live = book.executed < book.total
        return frame(exchange.feedback(msg.FILL, book, price=book.price + rng.randint(-3, 3), quantity=quantity))

    # Acknowledge every order and fill some of them, at the full rate with gaps
    frames = []
    rng.shuffle(books)
    for book in books:
        frames.append(frame(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW)))
        if rng.random() < 0.5:
            frames.append(fill(book))
    await feed.send(frames)
    await tb.drain()
    tb.log.info("first burst: %d feedback frames by cycle %d", len(frames), tb.cycle)

    # Cancel six orders from the client side
    cancelled = books[:6]
    for book in cancelled:
        client.send(client.cancel(book.session, book.clord))
    await tb.drain()

    # Answer the cancels, cancel four more at the exchange, fill others fully or in part
    frames = []
    for number, book in enumerate(cancelled):
        if number % 2 and book.total - book.executed > 1:
            frames.append(fill(book))
        book.live = False
        frames.append(frame(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL)))
    for book in books[6:10]:
        book.live = False
        frames.append(frame(exchange.feedback(msg.CANCEL_ACK, book, kind=0)))
    for number, book in enumerate(books[10:18]):
        if book.total - book.executed > 1:
            frames.append(fill(book, full=number % 2 == 0))
        else:
            frames.append(fill(book, full=True))
    await feed.send(frames)
    await tb.drain()
    tb.log.info("second burst: %d feedback frames by cycle %d", len(frames), tb.cycle)

    # Check that the monitor saw every frame, with gaps, and no fault was raised
    seen = tb.epoch.feedback
    gapped = sum(1 for f in seen if f.gapped)
    tb.log.info("%d feedback frames sent, %d with gaps, %d idle cycles inside frames; monitor saw %d, %d gapped",
                feed.frames, feed.gapped, feed.dropped, len(seen), gapped)
    assert len(seen) == feed.frames, f"monitor saw {len(seen)} feedback frames, {feed.frames} were sent"
    assert all(f.beat_count == msg.BEATS and f.beats[-1][2] for f in seen), "a feedback frame lost its shape"
    assert gapped == feed.gapped, f"monitor saw {gapped} gapped frames, {feed.gapped} were sent"
    faults = await tb.read(counter_address("CNT_FAULTS"))
    received = await tb.read(counter_address("CNT_FB_RX"))
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    reject_new = await tb.read(msg.REG_REJECT_NEW)
    status = await tb.read(msg.REG_STATUS)
    tb.log.info("CNT_FAULTS %d, CNT_FB_RX %d, ERRLOG_STATUS %d, REJECT_NEW 0x%x, STATUS 0x%x",
                faults, received, held, reject_new, status)
    assert faults == 0 and held == 0, f"CNT_FAULTS {faults}, ERRLOG_STATUS {held} after gapped feedback"
    assert received == feed.frames, f"CNT_FB_RX {received}, {feed.frames} frames sent"
    assert reject_new == 0 and not status & msg.STATUS_GLOBAL_REJECT_NEW, "reject-new set by gapped feedback"

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def table_read_unused_words(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=93)
    client = Client(tb, tb.rng)

    # Put one open order in place so the position entry exists
    client.send(client.new(1, 1, msg.BUY, 30, 10))
    await tb.drain()

    # Read one entry of every table with fewer than eight data words
    reads = [
        (msg.TBL_SESSION, 1, 0, 2),
        (msg.TBL_INSTRUMENT, 1, 0, 4),
        (msg.TBL_INBOUND_SEQ, 1, 0, 1),
        (msg.TBL_FEEDBACK_SEQ, 1, 0, 1),
        (msg.TBL_THROTTLE, 1, 0, 2),
        (msg.TBL_EXCHANGE_SEQ, 1, 0, 1),
        (msg.TBL_CLIENT_SEQ, 1, 0, 1),
        (msg.TBL_POSITION, 1, 1, 6),
    ]
    for table, index, key, used in reads:
        # Fill the window with a marker first, so a word the read leaves alone shows
        for word in range(8):
            await tb.write(msg.REG_TBL_DATA + 4 * word, 0xA5A50000 + word)
        tb.tbl_data = [None] * 8
        status, words = await tb.table_read(table, index, key=key)
        tb.log.info("table %d entry %d: status %d, words %s", table, index, status, [hex(w) for w in words])
        assert status == msg.STATUS_OK, f"read of table {table} returned status {status}"
        assert words[used:] == [0] * (8 - used), f"table {table}: words past {used} are {words[used:]}"

    await tb.read_state(config)
    tb.finish()


async def refused_read(tb, table, index, command=None):
    """Fill TBL_DATA with a marker, issue a read that is refused and return its status and words."""
    await tb.set_window(index, 0)
    for word in range(8):
        await tb.write(msg.REG_TBL_DATA + 4 * word, 0xC3C30000 + 16 * table + word)
    tb.tbl_data = [None] * 8
    status = await tb.command(command if command is not None else msg.table_command(msg.OP_READ, table))
    words = [await tb.read(msg.REG_TBL_DATA + 4 * word) for word in range(8)]
    tb.log.info("refused read of table %d entry %d: status %d, words %s", table, index, status,
                [hex(w) for w in words])
    return status, words


@cocotb.test()
async def refused_read_data(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=94)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Move the feedback number of session 1 off its reset value
    book = ExchangeOrder(client.send(client.new(1, 1, msg.BUY, 30, 10)))
    await tb.drain()
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()

    # Read the feedback sequence table past its end
    for index in (tb.num_sessions, tb.num_sessions + 1, 0xFFFF):
        status, words = await refused_read(tb, msg.TBL_FEEDBACK_SEQ, index)
        assert status == msg.STATUS_BAD_INDEX, f"feedback sequence read of {index} returned status {status}"
        assert words == [0] * 8, f"feedback sequence read of {index} left TBL_DATA {[hex(w) for w in words]}"

    # Check that a good read still returns the entry
    value = await read_entry(tb, msg.TBL_FEEDBACK_SEQ, 1)
    assert value == 2, f"feedback sequence of session 1 reads {value} after one frame"

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def refused_command_data(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=95)

    # Read a table code that does not exist
    command = msg.table_command(msg.OP_READ, 12)
    status, words = await refused_read(tb, 12, 1, command)
    assert status == msg.STATUS_BAD_COMMAND, f"read of table 12 returned status {status}"
    assert words == [0] * 8, f"read of table 12 left TBL_DATA {[hex(w) for w in words]}"

    await tb.read_state(config)
    tb.finish()
