"""Sequence error and clear way corner cases."""

import cocotb

from command_tests import wait_mass_cancel
from fault_tests import (
    CAUSE_SEQUENCE_GAP,
    CAUSE_UNCORRECTABLE,
    CAUSE_UNMATCHED,
    DATA_MASK,
    SEQUENCE_ACCOUNT,
    SEQUENCE_RAMS,
    SEQUENCE_SESSION,
    SEQUENCE_SIBLING,
    Backdoor,
    Checks,
    FaultPlan,
    ManualExchange,
    active_bank,
    changed_ways,
    check_orders,
    counter_address,
    enter_located,
    first_beat,
    first_set,
    key_image,
    outbound_count,
    plant,
    plant_sequence,
    read_log,
    recover_command,
    reference_ram,
    reject_new_address,
    reject_new_reads,
    restore_exposure,
    sequence_config,
    wait_outcomes,
)
from harness import Account, Instrument, TestbenchError, bring_up, session_words, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder

GLOBAL_ARM = msg.RECOVER_ARM | 1 << 2
GLOBAL_CLEAR = msg.RECOVER_CLEAR | 1 << 2
CAUSE_FB_SESSION = 0x0C


async def poll_scopes(tb, account, until):
    """Read STATUS and the account's REJECT_NEW word in turn until a cycle."""
    while tb.cycle < until:
        await tb.read(msg.REG_STATUS)
        await tb.read(reject_new_address(account))


def global_reads(tb, start):
    return [(r.cycle, r.data >> 3 & 1) for r in tb.epoch.apb
            if not r.write and r.addr == msg.REG_STATUS and r.cycle >= start]


async def recover_global(tb, checks, label):
    await recover_command(tb, GLOBAL_ARM)
    refused = await recover_command(tb, GLOBAL_CLEAR)
    checks.expect(refused == 0, f"{label}: global clear refused")
    await tb.cycles(40)


# Sequence entry errors


@cocotb.test()
async def seq_error_generated_cancel(dut):
    config = sequence_config()
    tb = await bring_up(dut, config, seed=111, watchdog_cycles=200_000)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    session, sibling, account = SEQUENCE_SESSION, SEQUENCE_SIBLING, SEQUENCE_ACCOUNT
    exchange = ManualExchange(tb, tb.rng, manual=(session, sibling), delay=(4, 60), reject_new=0.0, fill=0.0)
    table = msg.TBL_EXCHANGE_SEQ
    path = SEQUENCE_RAMS[table]

    # Open three acknowledged orders on the session
    opened = [client.send(client.new(session, 7, index % 2, 100 + index, 20)) for index in range(3)]
    await tb.drain()
    books = [ExchangeOrder(message) for message in opened]
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()

    # Start the mass cancel and keep the exchange sequence entry uncorrectable until a generated cancel reads it.
    # The scrubber passes every entry once in 192 cycles, while the walker takes thousands of cycles to send the
    # first cancel, so the word is planted again after every scrubber rewrite (which keeps its data as read).
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | session << 16)
    command_cycle = tb.cycle
    expected = outbound_count(tb, table, session) + 1
    scrubbed = []
    entries = []
    while True:
        if tb.cycle - command_cycle > 40_000:
            raise TestbenchError("no generated cancel read the planted entry within 40,000 cycles")
        if sum(1 for frame in tb.epoch.outputs["m_exch"] if frame.generated) == len(opened):
            raise TestbenchError("every generated cancel left without reading a planted entry")
        planted, as_read = await plant_sequence(tb, backdoor, plan, table, session, expected)
        stored = backdoor.peek(path, session, 0)
        # Empty the log while the scrubber is a pass away, so that it never overflows
        entries += await read_log(tb)
        while backdoor.peek(path, session, 0) == stored:
            await tb.cycles(1)
        rewrite = tb.cycle
        if backdoor.peek(path, session, 0) & DATA_MASK != stored & DATA_MASK:
            break
        scrubbed.append(rewrite)
        plan.at(rewrite, lambda board, start=planted.cycle, fix=rewrite:
                board.model.scrub_sequence_error(table, session, start, fix + 16))
        expected = as_read
    tb.log.info("mass cancel written in cycle %d; %d scrubber rewrites before a message read the entry "
                "planted in cycle %d, rewritten in cycle %d", command_cycle, len(scrubbed), planted.cycle, rewrite)

    # Wait for every generated cancel, polling the account's reject-new bit
    polling = cocotb.start_soon(poll_scopes(tb, account, rewrite + 200))
    start = tb.cycle
    while sum(1 for frame in tb.epoch.outputs["m_exch"] if frame.generated) < len(opened):
        if tb.cycle - start > 40_000:
            raise TestbenchError("generated cancels did not leave within 40,000 cycles")
        await tb.cycles(16)
    await polling

    # Check the stamps of the generated cancels and of the notices
    cancels = [frame for frame in tb.epoch.outputs["m_exch"] if frame.generated]
    stamped = [msg.decode(frame.data).seq for frame in cancels if frame.first > planted.cycle]
    notices = [msg.decode(frame.data).seq for frame in tb.epoch.outputs["m_client"] if frame.generated]
    tb.log.info("generated cancels left in cycles %s stamped %s (number as read %d); notices stamped %s",
                [frame.first for frame in cancels], [msg.decode(frame.data).seq for frame in cancels], as_read,
                notices)
    wanted = [(as_read + step) & msg.MASK32 for step in range(len(stamped))]
    checks.expect(stamped and stamped == wanted,
                  f"generated cancels after the last plant stamped {stamped}, expected {wanted}")
    checks.expect(notices == [1, 2, 3], f"cancel notices stamped {notices}, expected 1 to 3")

    # Check that the order's account went into reject-new and that the log names it
    set_at = first_set(reject_new_reads(tb, account, planted.cycle))
    tb.log.info("REJECT_NEW of account %d first read set in cycle %s, %s cycles after the rewrite",
                account, set_at, None if set_at is None else set_at - rewrite)
    checks.expect(set_at is not None, f"account {account} not in reject-new after the generated cancel")
    entries += await read_log(tb)
    found = sorted(entry[:5] for entry in entries)
    wanted = sorted([(CAUSE_UNCORRECTABLE, table, 1, 0, session)] * len(scrubbed)
                    + [(CAUSE_UNCORRECTABLE, table, 0, account, session)])
    checks.expect(found == wanted, f"log entries {found}, expected {len(scrubbed)} global entries from the "
                  f"scrubber and one with global 0 account {account}")
    if scrubbed:
        await recover_global(tb, checks, "after the scrubber rewrites")
    await check_orders(tb, checks, client, (sibling,), msg.REJECT_NEW, "sibling session")
    await check_orders(tb, checks, client, (0, 2, 4), "forward", "other accounts")

    # Answer the cancels and wait for the mass cancel to finish
    for book in books:
        exchange.send(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL))
    done = await wait_mass_cancel(tb)
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()
    tb.log.info("mass cancel done by cycle %d", done)
    status, words = await tb.table_read(msg.TBL_EXCHANGE_SEQ, session, words=1)
    tb.log.info("exchange sequence entry of session %d reads %s with status %d", session, words, status)
    last = (as_read + len(stamped)) & msg.MASK32
    checks.expect(status == msg.STATUS_OK and words == [last],
                  f"exchange sequence entry reads {words} with status {status}, expected {last}")

    # Recover the account, clear the session kill and trade on both sessions
    await recover_command(tb, msg.RECOVER_ARM | account << 16)
    await tb.write(msg.REG_SESSION_RESET, session)
    await tb.wait_idle()
    client.seq[session] = 1
    exchange.seq[session] = 1
    await restore_exposure(tb, account)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    checks.expect(refused == 0, f"clear of account {account} refused after the reset and restore")
    await tb.write(msg.REG_SESSION_KILL, 0)
    await tb.cycles(40)
    await check_orders(tb, checks, client, (session, sibling), "forward", "after the recovery")
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def seq_error_poisoned_session(dut):
    config = sequence_config()
    tb = await bring_up(dut, config, seed=112)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    session, sibling, account = SEQUENCE_SESSION, SEQUENCE_SIBLING, SEQUENCE_ACCOUNT
    exchange = ManualExchange(tb, tb.rng, manual=(session, sibling), delay=(4, 60), fill=0.5)
    active = await active_bank(tb)

    # Poison the session entry in both banks and let the scrubber log it
    plants = []
    for bank, column, bits in ((active, 0, [3, 17]), (1 - active, 1, [0, 30])):
        plants.append(await plant(tb, backdoor, f"session entry, bank {bank}", *reference_ram("session", bank, session),
                                  column, bits))
    await tb.cycles(3 * 8 * tb.num_sessions + 64)
    entries = await read_log(tb)
    found = sorted(entry[:5] for entry in entries)
    checks.expect(found == [(CAUSE_UNCORRECTABLE, msg.TBL_SESSION, 1, 0, session)] * 2,
                  f"log after the scrub passes {found}, expected two global session entry errors")
    for entry in entries:
        plan.count(entry[5], "CNT_ECC_DOUBLE")
        plan.fault(f"session entry {session} found by the scrubber", None, entry[5] - 8, entry[5] + 24)
    plan.poison(msg.TBL_SESSION, session, plants[0].cycle, None, (0, 1))
    await recover_global(tb, checks, "after the scrub")

    # Read an uncorrectable inbound entry, then an uncorrectable client entry for the reject
    inbound = client.next_seq(session)
    for table in (msg.TBL_INBOUND_SEQ, msg.TBL_CLIENT_SEQ):
        since = tb.cycle
        if table == msg.TBL_INBOUND_SEQ:
            expected = inbound
        else:
            expected = outbound_count(tb, table, session) + 1
        reader = client.send(client.new(session, 7, msg.BUY, 100, 5), advance=False)
        await first_beat(tb, "s_ord", session)
        planted, as_read = await plant_sequence(tb, backdoor, plan, table, session, expected)
        await poll_scopes(tb, account, planted.cycle + 120)
        result = (await wait_outcomes(tb, [reader], since))[0]
        frame = next(f for f in tb.epoch.orders if f.first >= since and msg.decode(f.data).session == session)
        c0 = frame.first
        plan.count(c0 + 4, "CNT_ECC_DOUBLE")
        plan.fault("session entry read by an order", None, c0, c0 + 30)
        stamped = [msg.decode(f.data).seq for f in tb.epoch.outputs["m_client"]
                   if f.first > since and msg.decode(f.data).session == session]

        # Check the reject, the global scope and that the session's account stayed out of reject-new
        global_at = first_set(global_reads(tb, planted.cycle))
        account_at = first_set(reject_new_reads(tb, account, planted.cycle))
        tb.log.info("table %d: order c0 %d gave %s, reject stamped %s (number as read %d); global reject-new "
                    "first read set in cycle %s (%s after c0); account %d first read set in cycle %s", table, c0,
                    result, stamped, as_read, global_at, None if global_at is None else global_at - c0, account,
                    account_at)
        checks.expect(result == msg.TABLE_ERROR,
                      f"table {table}: order on the poisoned session gave {result}, expected table error")
        if table == msg.TBL_CLIENT_SEQ:
            checks.expect(stamped == [as_read], f"reject stamped {stamped}, expected the number as read {as_read}")
        checks.expect(global_at is not None, f"table {table}: global reject-new not set by the sequence error")
        checks.expect(account_at is None, f"table {table}: account {account} put into reject-new in cycle "
                      f"{account_at}")
        entries = await read_log(tb)
        found = sorted(entry[:5] for entry in entries)
        wanted = sorted([(CAUSE_UNCORRECTABLE, msg.TBL_SESSION, 1, 0, session),
                         (CAUSE_UNCORRECTABLE, table, 1, 0, session)])
        checks.expect(found == wanted, f"table {table}: log entries {found}, expected {wanted}")
        await check_orders(tb, checks, client, (sibling, 0, 2), msg.REJECT_NEW, "in global reject-new")

        # Clear the global scope only; the session's account must trade without a recovery of its own
        await recover_global(tb, checks, f"after the table {table} error")
        await check_orders(tb, checks, client, (sibling, 0, 2), "forward", "after the global clear")

    # Rewrite the session entry and check that the inbound number was kept as read
    await tb.table_write(msg.TBL_SESSION, session, session_words(config.sessions[session]))
    swap_start = tb.cycle
    await tb.swap()
    plan.reference_errors[(msg.TBL_SESSION, session)] = [(plants[0].cycle, swap_start, {0, 1})]
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()
    status, words = await tb.table_read(msg.TBL_INBOUND_SEQ, session, words=1)
    tb.log.info("inbound sequence entry of session %d reads %s with status %d", session, words, status)
    checks.expect(status == msg.STATUS_OK and words == [inbound],
                  f"inbound sequence entry reads {words} with status {status}, expected {inbound}")
    await check_orders(tb, checks, client, (session,), "forward", "after the rewrite")
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def feedback_poisoned_session(dut):
    config = sequence_config()
    tb = await bring_up(dut, config, seed=113)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    session, account, misread = SEQUENCE_SESSION, SEQUENCE_ACCOUNT, 1
    exchange = ManualExchange(tb, tb.rng, manual=(session, SEQUENCE_SIBLING))
    active = await active_bank(tb)
    counters = ("CNT_FB_RX", "CNT_ECC_DOUBLE", "CNT_FAULTS")

    # Rest one acknowledged buy of 20 at 100 on the session
    resting = client.send(client.new(session, 7, msg.BUY, 100, 20))
    await tb.drain()
    book = ExchangeOrder(resting)
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    before = [await tb.read(counter_address(name)) for name in counters]

    # Send a fill of 5 and plant the error as its first beat arrives. Data bit 1 turns the account
    # field from 3 into 1, so a frame applied anyway would land on account 1.
    since = tb.cycle
    fill = exchange.feedback(msg.FILL, book, price=100, quantity=5)
    exchange.send(fill)
    await first_beat(tb, "s_fb", session)
    planted = await plant(tb, backdoor, f"session entry, bank {active}", *reference_ram("session", active, session),
                          0, [1, 17])
    plan.poison(msg.TBL_SESSION, session, planted.cycle, None, (1,))
    await poll_scopes(tb, account, tb.cycle + 120)
    await tb.drain()
    frame = next(f for f in tb.epoch.feedback if f.first >= since)
    global_at = first_set(global_reads(tb, since))
    account_at = first_set(reject_new_reads(tb, account, since))
    tb.log.info("fill with sequence %d, last beat in cycle %d; global reject-new first read set in cycle %s, "
                "account %d first read set in cycle %s", fill.seq, frame.last, global_at, account, account_at)
    checks.expect(global_at is not None, "global reject-new not set by the fill on the poisoned session")
    checks.expect(account_at is None, f"account {account} put into reject-new in cycle {account_at}")

    # Let the scrubber log the entry too, then check the log and the counters
    await tb.cycles(3 * 8 * tb.num_sessions + 64)
    entries = await read_log(tb)
    found = sorted(entry[:5] for entry in entries)
    wanted = sorted([(CAUSE_UNCORRECTABLE, msg.TBL_SESSION, 1, 0, session)] * 2
                    + [(CAUSE_FB_SESSION, msg.TBL_SESSION, 1, 0, session)])
    checks.expect(found == wanted, f"log entries {found}, expected {wanted}")
    scrubbed = max((entry[5] for entry in entries if entry[0] == CAUSE_UNCORRECTABLE), default=None)
    if scrubbed is not None:
        plan.count(scrubbed, "CNT_ECC_DOUBLE")
        plan.fault(f"session entry {session} found by the scrubber", None, scrubbed - 8, scrubbed + 24)
    after = [await tb.read(counter_address(name)) for name in counters]
    added = [now - then for now, then in zip(after, before)]
    tb.log.info("counters %s went up by %s", counters, added)
    checks.expect(added == [1, 2, 3], f"counters {counters} went up by {added}, expected 1, 2 and 3")

    # Check that the fill reached neither account and left the expected number
    for owner, wanted in ((account, (2000, 0)), (misread, (0, 0))):
        status, words = await tb.table_read(msg.TBL_EXPOSURE, owner)
        held = (words[0] | words[1] << 32, words[4] | words[5] << 32) if words else None
        tb.log.info("exposure of account %d: open and executed buy %s", owner, held)
        checks.expect(status == msg.STATUS_OK and held == wanted,
                      f"exposure of account {owner} read {held} with status {status}, expected {wanted}")
    status, words = await tb.table_read(msg.TBL_FEEDBACK_SEQ, session, words=1)
    checks.expect(status == msg.STATUS_OK and words == [fill.seq],
                  f"feedback sequence entry reads {words} with status {status}, expected {fill.seq}")

    # Rewrite the entry and send a cancel-ack, whose number is one past the expected one
    await tb.table_write(msg.TBL_SESSION, session, session_words(config.sessions[session]))
    swap_start = tb.cycle
    await tb.swap()
    plan.reference_errors[(msg.TBL_SESSION, session)] = [(planted.cycle, swap_start, {1})]
    await recover_global(tb, checks, "after the rewrite")
    exchange.send(exchange.feedback(msg.CANCEL_ACK, book, kind=0))
    await tb.drain()
    entries = await read_log(tb)
    found = [entry[:4] for entry in entries]
    checks.expect(found == [(CAUSE_SEQUENCE_GAP, msg.TBL_FEEDBACK_SEQ, 0, account)],
                  f"log entries {found}, expected one sequence gap of account {account}")
    await tb.read_state(config)
    checks.finish(plan)

# Clear way against order traffic

def race_config():
    return standard_config(
        sessions=24,
        sessions_per_account=1,
        instruments=8,
        instrument=lambda: Instrument(low=50, high=5000, max_quantity=500),
        account=lambda: Account(max_notional=2_000_000),
    )


def match_cycle(tb, frame):
    """Order-table cycle of a feedback frame, for frames sent without gaps on a quiet gate."""
    reaching = {order.first + 12 for order in tb.epoch.orders}
    cycle = frame.last + 3
    cycle += cycle & 1
    while cycle in reaching:
        cycle += 2
    return cycle


def last_record(tb, addr, write):
    return next(r for r in reversed(tb.epoch.apb) if r.addr == addr and r.write == write)


class Race:
    """One clear way against one request or feedback message for the order held in the way."""

    def __init__(self, tb, backdoor, client, exchange, plan, checks, session, kind, offset):
        self.tb = tb
        self.backdoor = backdoor
        self.client = client
        self.exchange = exchange
        self.plan = plan
        self.checks = checks
        self.session = session
        self.kind = kind
        self.offset = offset
        self.label = f"{kind} {'after busy' if offset is None else f'at +{offset}'} (session {session})"

    async def run(self):
        tb, client, exchange = self.tb, self.client, self.exchange
        held_order, book, place = await enter_located(tb, self.backdoor, client, exchange, self.session, msg.BUY)
        place.tell(self.plan, held_order)

        # Free the way first when the new order is to take it again
        if self.kind == "reentry":
            client.send(client.cancel(self.session, held_order.clord))
            await tb.drain()
            exchange.send(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL))
            await tb.drain()

        # Build the racing message
        if self.kind == "cancel":
            message = client.cancel(self.session, held_order.clord)
        elif self.kind == "fill":
            message = exchange.feedback(msg.FILL, book, price=100, quantity=5)
        else:
            message = client.new(self.session, 7, msg.BUY, 110, 20, clord=held_order.clord)
        stream = "s_fb" if self.kind == "fill" else "s_ord"
        await tb.set_window(place.index, place.way)
        before = key_image(tb, self.backdoor)
        since = tb.cycle

        # Issue the clear after the busy bit clears, or a fixed time after the first beat
        command = msg.table_command(msg.OP_CLEAR_WAY, msg.TBL_ORDER_KEY)
        if self.offset is None:
            await tb.write(msg.REG_TBL_CMD, command)
            status = await tb.wait_idle()
            self.send(message)
        else:
            self.send(message)
            first = await first_beat(tb, stream, self.session)
            await tb.wait_cycle(first + self.offset)
            await tb.write(msg.REG_TBL_CMD, command)
            status = await tb.wait_idle()
        written = last_record(tb, msg.REG_TBL_CMD, True).cycle
        idle = last_record(tb, msg.REG_TBL_STATUS, False).cycle
        if stream == "s_ord":
            result = (await wait_outcomes(tb, [message], since))[0]
        else:
            await tb.drain()
            result = None
        await tb.drain()

        # Find which side of the clear the message fell on
        frames = tb.epoch.feedback if stream == "s_fb" else tb.epoch.orders
        frame = next(f for f in frames if f.first > since and msg.decode(f.data).session == self.session)
        op = match_cycle(tb, frame) if stream == "s_fb" else frame.first + 12
        ways = changed_ways(before, key_image(tb, self.backdoor))
        if self.kind == "cancel":
            sides = {"forward": "before", msg.UNKNOWN_ORDER: "after"}
        elif self.kind == "duplicate":
            sides = {msg.DUPLICATE_ID: "before", "forward": "after"}
        elif self.kind == "reentry":
            if ways and ways != [(place.bank, place.bucket, place.way)]:
                raise TestbenchError(f"{self.label}: re-entered key went to ways {ways}, not the cleared one")
            sides = {"forward": "after" if ways else "before"}
        else:
            entries = await read_log(tb)
            unmatched = any(entry[0] == CAUSE_UNMATCHED and entry[3] == self.session for entry in entries)
            result = "unmatched" if unmatched else "applied"
            sides = {"applied": "before", "unmatched": "after"}
        side = sides.get(result)
        tb.log.info("%s: first beat %d, op cycle %d, TBL_CMD written in cycle %d, idle read in cycle %d, "
                    "status %d, outcome %s, so %s the clear", self.label, frame.first, op, written, idle, status,
                    msg.reason_name(result) if isinstance(result, int) else result, side)

        # Check the outcome against the two the clear allows and the cycles that force one
        self.checks.expect(status == msg.STATUS_OK, f"{self.label}: clear way status {status}")
        self.checks.expect(side is not None, f"{self.label}: outcome {result} is neither before nor after the clear")
        if op <= written:
            self.checks.expect(side == "before", f"{self.label}: op cycle {op} is not after the TBL_CMD write "
                               f"in cycle {written}, but the message was after the clear")
        if frame.first > idle:
            self.checks.expect(side == "after", f"{self.label}: first beat {frame.first} follows the idle read "
                               f"in cycle {idle}, but the message was before the clear")
        if side == "before":
            effect = max(op + 1, written + 1)
        else:
            effect = max(op, written + 1)
        self.plan.defer_clear(written, effect, msg.STATUS_OK)

        # Answer a forwarded request, which is unmatched when the clear deleted its order
        if result == "forward":
            reply = exchange.feedback(msg.ACK, ExchangeOrder(message), kind=msg.KIND_NEW) \
                if message.type == msg.NEW else exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL)
            exchange.send(reply)
            await tb.drain()
        return side

    def send(self, message):
        if self.kind == "fill":
            self.exchange.send(message)
        else:
            self.client.send(message)


@cocotb.test()
async def clear_way_race(dut):
    config = race_config()
    tb = await bring_up(dut, config, seed=113)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Race each message kind against the clear, from surely before to surely after
    kinds = ("cancel", "duplicate", "reentry", "fill")
    offsets = (16, 8, 4, 0, None)
    sides = {}
    session = 0
    for kind in kinds:
        for offset in offsets:
            race = Race(tb, backdoor, client, exchange, plan, checks, session, kind, offset)
            sides[race.label] = await race.run()
            session += 1
    for kind in kinds:
        seen = sorted({side for label, side in sides.items() if label.startswith(kind) and side})
        tb.log.info("%s: sides seen %s", kind, seen)
        checks.expect(seen == ["after", "before"], f"{kind}: only {seen} seen across the offsets")

    await tb.read_state(config)
    checks.finish(plan)
