"""Exposure and position word errors."""

import cocotb

from dv.unit.exp.exp_model import encode
from fault_tests import (
    CAUSE_UNCORRECTABLE,
    CODE_MASK,
    DATA_MASK,
    EXPOSURE_RAM,
    Backdoor,
    Checks,
    FaultPlan,
    counter_address,
    even,
    first_beat,
    increase_cycle,
    plant,
    read_log,
    reject_new_address,
    wait_outcomes,
)
from harness import Account, Instrument, TestbenchError, bring_up, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder
from way_tests import (
    INCREASE_START,
    NET_LOW,
    OPEN_BUY_LOW,
    POSITION_WAY_WORDS,
    changed_position_ways,
    column_of,
    counters,
    next_visit,
    poll_until,
    position_config,
    position_image,
    position_places,
    scrub_visits,
    shared_set,
    start_pair,
    status_reads,
)

# Exposure columns, in host data order
EXPOSURE_WORDS = 8
OPEN_BUY = 0
OPEN_SELL, OPEN_SELL_HIGH = 2, 3
EXECUTED_SELL, EXECUTED_SELL_HIGH = 6, 7


def valid_code(word):
    return encode(word & DATA_MASK) == word & CODE_MASK


def exposure_row(backdoor, account):
    return [backdoor.peek(EXPOSURE_RAM, account, column) for column in range(EXPOSURE_WORDS)]


def exposure_image(tb, backdoor):
    return {(account, column): word for account in range(tb.num_sessions)
            for column, word in enumerate(exposure_row(backdoor, account))}


def split_fields(fields):
    return [word for value in fields for word in msg.split_words(value, 2)]


async def watch_word(tb, backdoor, path, address, column, until, ignore=0):
    """(cycle, old, new) of every change of a word's data bits, leaving out the bits in ignore."""
    changes = []
    last = backdoor.peek(path, address, column) & DATA_MASK & ~ignore
    while tb.cycle < until:
        await tb.cycle_event.wait()
        value = backdoor.peek(path, address, column) & DATA_MASK & ~ignore
        if value != last:
            changes.append((tb.cycle, last, value))
            last = value
    return changes


def change_cycle(changes, delta):
    """First cycle in which a watched word moved by delta."""
    return next((cycle for cycle, old, new in changes if new - old == delta), None)


# Exposure words beside fills and cancel-acks


def exposure_config():
    return standard_config(sessions=4, sessions_per_account=1, instruments=2,
                           instrument=lambda: Instrument(low=10, high=1000, max_quantity=1000),
                           account=lambda: Account(sell_limit=10_000_000))


@cocotb.test()
async def exposure_single_neighbours(dut):
    config = exposure_config()
    tb = await bring_up(dut, config, seed=131)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    session = account = 1
    price, resting_quantity, order_quantity = 100, 10, 2
    order_notional = price * order_quantity

    # Rest acknowledged sells on the account
    resting = [client.send(client.new(session, 1, msg.SELL, price, resting_quantity)) for _ in range(8)]
    await tb.drain()
    books = [ExchangeOrder(message) for message in resting]
    for book in books:
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    open_sell = len(resting) * price * resting_quantity
    executed_sell = 0

    # Time an order's update from its c12 to the RAM. The specification bounds a release only loosely, so its
    # table op is taken as the cycle it reaches the RAM less that latency.
    c0 = even(tb.cycle + 40)
    sending = cocotb.start_soon(client.send_at(client.new(session, 1, msg.SELL, price, order_quantity), c0))
    changes = await watch_word(tb, backdoor, EXPOSURE_RAM, account, OPEN_SELL, c0 + 60)
    await sending
    await tb.drain()
    order_written = change_cycle(changes, order_notional)
    if order_written is None:
        raise TestbenchError(f"order reservation not seen in the open sell word: {changes}")
    latency = order_written - (c0 + 12)
    open_sell += order_notional

    # Find where a cancel-ack's release lands from its last beat
    cancelled = books.pop()
    client.send(client.cancel(cancelled.session, cancelled.clord))
    await tb.drain()
    f0 = even(tb.cycle + 40)
    ack = exchange.feedback(msg.CANCEL_ACK, cancelled, kind=msg.KIND_CANCEL)
    sending = cocotb.start_soon(tb.send_feedback_at(ack.encode(), f0))
    exchange.sent += 1
    changes = await watch_word(tb, backdoor, EXPOSURE_RAM, account, OPEN_SELL, f0 + 80)
    await sending
    await tb.drain()
    release_written = change_cycle(changes, -price * resting_quantity)
    if release_written is None:
        raise TestbenchError(f"cancel-ack release not seen in the open sell word: {changes}")
    release_lead = release_written - latency - tb.epoch.feedback[-1].last
    open_sell -= price * resting_quantity
    tb.log.info("order update reaches the RAM %d cycles after c12; a release lands %d cycles after its last beat",
                latency, release_lead)

    # (feedback, landing from the order's c12, errored column)
    rounds = [
        ("fill", -2, EXECUTED_SELL),
        ("fill", 2, EXECUTED_SELL_HIGH),
        ("fill", 4, EXECUTED_SELL),
        ("cancel-ack", -2, OPEN_SELL),
        ("cancel-ack", 2, OPEN_SELL_HIGH),
        ("cancel-ack", 4, OPEN_SELL),
    ]
    start = await counters(tb)
    for number, (kind, offset, column) in enumerate(rounds):
        book = books.pop(0)
        if kind == "cancel-ack":
            client.send(client.cancel(book.session, book.clord))
            await tb.drain()
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        before = exposure_image(tb, backdoor)
        since = tb.cycle

        # Send a sell on the account and a fill or cancel-ack that lands beside its table read
        reader = client.new(session, 1, msg.SELL, price, order_quantity)
        if kind == "fill":
            fill_price = price + number
            feedback = exchange.feedback(msg.FILL, book, price=fill_price, quantity=1)
            feedback_start = INCREASE_START[offset]
            watched, delta = EXECUTED_SELL, fill_price
        else:
            feedback = exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL)
            feedback_start = 12 + offset - release_lead - 7
            feedback_start -= feedback_start & 1
            watched, delta = OPEN_SELL, -price * resting_quantity
        c0, order_task, feedback_task = await start_pair(tb, client, exchange, reader, feedback, feedback_start)

        # Flip a high data bit, which would fail the credit check if the order used the word as stored
        bit = tb.rng.randrange(24, 32)
        ignore = 1 << bit
        order_watch = cocotb.start_soon(watch_word(tb, backdoor, EXPOSURE_RAM, account, OPEN_SELL, c0 + 80,
                                                   ignore if column == OPEN_SELL else 0))
        feedback_watch = order_watch if watched == OPEN_SELL else cocotb.start_soon(
            watch_word(tb, backdoor, EXPOSURE_RAM, account, watched, c0 + 80, ignore if column == watched else 0))
        await first_beat(tb, "s_ord", reader.session)
        planted = await plant(tb, backdoor, f"exposure word {column}", EXPOSURE_RAM, account, column, [bit])
        plan.count(planted.cycle, "CNT_ECC_SINGLE")
        order_changes = await order_watch
        feedback_changes = await feedback_watch

        # Read the entry before the scrubber is likely to pass it, so that a missing write-back shows
        row = exposure_row(backdoor, account)
        await order_task
        await feedback_task
        result = (await wait_outcomes(tb, [reader], since))[0]
        await tb.drain()

        # Find where each update landed
        order_landed = change_cycle(order_changes, order_notional)
        feedback_landed = change_cycle(feedback_changes, delta)
        if kind == "fill":
            frame = next(f for f in tb.epoch.feedback if f.first >= since)
            aimed = increase_cycle(tb, frame) - c0 - 12
            open_sell -= price
            executed_sell += fill_price
        else:
            aimed = offset
            open_sell -= price * resting_quantity
        open_sell += order_notional
        landed = [None if cycle is None else cycle - latency - c0 - 12 for cycle in (order_landed, feedback_landed)]

        # Check the outcome, the stored entry and the count
        expected = split_fields([0, open_sell, 0, executed_sell])
        others = sorted({entry for entry, word in exposure_image(tb, backdoor).items()
                         if entry[0] != account and before[entry] != word})
        rise = await tb.read(counter_address("CNT_ECC_SINGLE")) - counted
        tb.log.info("round %d, %s: order c0 %d gave %s; error in column %d bit %d planted in cycle %d; order update "
                    "at c12 %s, %s at c12 %s (aimed %+d); CNT_ECC_SINGLE rose by %d", number, kind, c0,
                    msg.reason_name(result) if isinstance(result, int) else result, column, bit, planted.cycle,
                    landed[0], kind, landed[1], aimed, rise)
        checks.expect(landed[0] == 0, f"round {number}: order update seen at c12 {landed[0]}")
        checks.expect(landed[1] == aimed == offset, f"round {number}: {kind} landed at c12 {landed[1]}, "
                      f"aimed at {aimed}, wanted {offset:+d}")
        checks.expect(result == "forward", f"round {number}: order gave {result}")
        checks.expect([word & DATA_MASK for word in row] == expected,
                      f"round {number}: entry holds {[hex(w & DATA_MASK) for w in row]}, expected "
                      f"{[hex(w) for w in expected]}")
        checks.expect(all(valid_code(word) for word in row), f"round {number}: entry holds a bad code word, "
                      f"{[hex(w) for w in row]}")
        checks.expect(rise == 1, f"round {number}: CNT_ECC_SINGLE rose by {rise} for one error")
        checks.expect(not others, f"round {number}: exposure words {others} of other accounts changed")

    # Check that the errors raised no fault
    end = await counters(tb)
    totals = {name: end[name] - start[name] for name in end}
    rejecting = await tb.read(reject_new_address(account))
    tb.log.info("%d rounds; counters rose by %s", len(rounds), totals)
    checks.expect(totals == {"CNT_ECC_SINGLE": len(rounds), "CNT_ECC_DOUBLE": 0, "CNT_FAULTS": 0},
                  f"counters rose by {totals} for {len(rounds)} single-bit errors")
    checks.expect(rejecting == 0, f"REJECT_NEW reads 0x{rejecting:x} after single-bit errors")
    await tb.read_state(config)
    checks.finish(plan)


# Double-bit errors found by the scrubber


async def rest_orders(tb, client, exchange, orders):
    sent = [client.send(client.new(session, instrument, side, 100, quantity))
            for session, instrument, side, quantity in orders]
    await tb.drain()
    for message in sent:
        exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(message), kind=msg.KIND_NEW))
    await tb.drain()
    return sent


async def scrub_double(dut, table, seed, check_index=True):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=4)
    tb = await bring_up(dut, config, seed=seed)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    account, other, instrument = 1, 2, 3
    await rest_orders(tb, client, exchange, [(account, instrument, msg.BUY, 30), (account, 2, msg.SELL, 20),
                                             (other, instrument, msg.BUY, 10)])

    # Pick the open buy word of the account's exposure or of its position on the instrument
    if table == msg.TBL_EXPOSURE:
        label = f"exposure entry {account} open buy"
        path, address, column = EXPOSURE_RAM, account, OPEN_BUY
        entry = account
        own = {(account, word) for word in range(EXPOSURE_WORDS)}
    else:
        places = position_places(position_image(tb, backdoor))
        label = f"position {account}/{instrument} open buy"
        path, address, column = column_of(places, (account, instrument), OPEN_BUY_LOW)
        entry = instrument
        first = column - column % POSITION_WAY_WORDS
        own = {(path, address, word) for word in range(first, first + POSITION_WAY_WORDS)}
    visit, period = await scrub_visits(tb, backdoor, plan, label, path, address, column)
    if period < 400:
        raise TestbenchError(f"scrub period {period} too short to read the counters within one pass")
    start = await counters(tb)
    outputs = {stream: len(frames) for stream, frames in tb.epoch.outputs.items()}
    exposure_before = exposure_image(tb, backdoor)
    position_before = position_image(tb, backdoor)

    # Plant the error ahead of the scrubber's next visit, on a quiet gate
    visit = next_visit(tb, visit, period)
    await tb.wait_cycle(visit - 40)
    planted = await plant(tb, backdoor, label, path, address, column, [5, 20])
    if table == msg.TBL_EXPOSURE:
        plan.poisoned[account] = [[planted.cycle, None]]
    else:
        plan.position_errors[(account, instrument)] = [planted.cycle, None]
    plan.count(visit, "CNT_ECC_DOUBLE")
    plan.fault(f"uncorrectable {label} found by the scrubber", account, planted.cycle, visit + 16)
    await poll_until(tb, [reject_new_address(account), msg.REG_STATUS], visit + 60)

    # Check reject-new, the counters and the log within the same pass
    reads = [(r.cycle, r.data) for r in tb.epoch.apb
             if not r.write and r.addr == reject_new_address(account) and r.cycle >= planted.cycle]
    set_at = next((cycle for cycle, bits in reads if bits >> account & 1), None)
    others = sorted({bit for _, bits in reads for bit in range(32) if bit != account and bits >> bit & 1})
    global_set = [cycle for cycle, bit in status_reads(tb, planted.cycle) if bit]
    rises = {name: value - start[name] for name, value in (await counters(tb)).items()}
    entries = await read_log(tb)
    found = [entry[:5] for entry in entries]
    tb.log.info("expected scrubber visit in cycle %d; account %d first read in reject-new in cycle %s; "
                "counters rose by %s; log %s", visit, account, set_at, rises, found)
    checks.expect(set_at is not None and set_at <= visit + 16,
                  f"account {account} first read in reject-new in cycle {set_at}, scrubber visit {visit}")
    checks.expect(not others and not global_set, f"other accounts {others} or the global scope (cycles "
                  f"{global_set[:4]}) in reject-new")
    checks.expect(rises == {"CNT_ECC_SINGLE": 0, "CNT_ECC_DOUBLE": 1, "CNT_FAULTS": 1},
                  f"counters rose by {rises} for one double-bit error found by the scrubber")
    checks.expect([logged[:4] for logged in found] == [(CAUSE_UNCORRECTABLE, table, 0, account)],
                  f"log entries {found}, expected one with cause 0x02 table {table} global 0 account {account}")
    if check_index:
        checks.expect([logged[4] for logged in found] == [entry],
                      f"log entries {found} name entry {[logged[4] for logged in found]}, expected {entry}")

    # Check that no other entry changed
    before = {**exposure_before, **position_before}
    after = {**exposure_image(tb, backdoor), **position_image(tb, backdoor)}
    changed = sorted((key for key, word in after.items() if before[key] != word), key=str)
    outside = [key for key in changed if key not in own]
    sent = {stream: len(frames) - outputs[stream] for stream, frames in tb.epoch.outputs.items()}
    for key in changed:
        tb.log.info("word %s of the %s entry was 0x%010x, now 0x%010x", key,
                    "poisoned" if key in own else "other", before[key], after[key])
    tb.log.info("words changed outside the poisoned entry %s; frames sent %s", outside, sent)
    checks.expect(not outside, f"words {outside} outside the poisoned entry changed")
    checks.expect(not any(sent.values()), f"frames sent {sent} with no traffic")

    # Let the scrubber pass the word again, for the record only
    await tb.wait_cycle(visit + period + 60)
    again = {name: value - start[name] for name, value in (await counters(tb)).items()}
    held = await tb.read(msg.REG_ERRLOG_STATUS) & 0x1F
    tb.log.info("after the next scrubber visit the counters have risen by %s and the log holds %d more", again,
                held)
    plan.allow("CNT_ECC_DOUBLE", 8)
    plan.allow("CNT_FAULTS", 8)
    plan.allow("ERRLOG_STATUS", 8)
    await read_log(tb)

    # Check orders on the poisoned entry, on the account and on another account
    since = tb.cycle
    sent = [client.send(client.new(account, instrument, msg.BUY, 100, 1)),
            client.send(client.new(account, 2, msg.SELL, 100, 1)),
            client.send(client.new(other, instrument, msg.BUY, 100, 1))]
    results = await wait_outcomes(tb, sent, since)
    await tb.drain()
    names = [msg.reason_name(result) if isinstance(result, int) else result for result in results]
    tb.log.info("orders on the poisoned entry, another entry of the account and another account gave %s", names)
    wanted = [msg.TABLE_ERROR, msg.TABLE_ERROR if table == msg.TBL_EXPOSURE else msg.REJECT_NEW, "forward"]
    checks.expect(results == wanted, f"orders gave {results}, expected {wanted}")

    # Rewrite the entry with its value, which clears the poison
    if table == msg.TBL_EXPOSURE:
        await tb.table_write(msg.TBL_EXPOSURE, account, split_fields([100 * 30, 100 * 20, 0, 0]))
        plan.poisoned[account][0][1] = tb.cycle
    else:
        await tb.table_write(msg.TBL_POSITION, instrument, [0, 0, 30, 0, 0, 0, 0, 0], key=account)
        plan.position_errors[(account, instrument)][1] = tb.cycle
    await read_log(tb)
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def exposure_double_scrub(dut):
    await scrub_double(dut, msg.TBL_EXPOSURE, 132)


@cocotb.test()
async def position_double_scrub(dut):
    await scrub_double(dut, msg.TBL_POSITION, 133, check_index=False)


@cocotb.test()
async def position_scrub_log_entry(dut):
    await scrub_double(dut, msg.TBL_POSITION, 135)


# Position words beside host commands


async def host_command(tb, backdoor, table_op, instrument, account, words, label, path, address, column, delay):
    """Run a position write or invalidate with an error planted a number of cycles after TBL_CMD is written.

    A negative delay plants the error that many cycles before the command instead.
    """
    await tb.set_window(instrument, account)
    for word, value in enumerate(words):
        await tb.write(msg.REG_TBL_DATA + 4 * word, value)
    tb.tbl_data = list(words)
    bit = tb.rng.randrange(39)
    if delay < 0:
        planted = await plant(tb, backdoor, label, path, address, column, [bit])
        await tb.cycles(-delay)
    count = len(tb.epoch.apb)
    command = cocotb.start_soon(tb.command(msg.table_command(table_op, msg.TBL_POSITION)))
    while not any(r.write and r.addr == msg.REG_TBL_CMD for r in tb.epoch.apb[count:]):
        await tb.cycle_event.wait()
    written = next(r.cycle for r in tb.epoch.apb[count:] if r.write and r.addr == msg.REG_TBL_CMD)
    if delay >= 0:
        await tb.wait_cycle(written + delay)
        planted = await plant(tb, backdoor, label, path, address, column, [bit])
    status = await command
    return planted, written, status


@cocotb.test()
async def position_single_host_write(dut):
    config = position_config()
    tb = await bring_up(dut, config, seed=134, watchdog_cycles=400_000)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    _, places, target, neighbour = await shared_set(tb, checks, backdoor, client, exchange)
    account, instrument = target
    written_words = [0, 0, 50, 0, 0, 0, 0, 0]

    # (command, errored position, word, cycles from the TBL_CMD write, open buy written)
    rounds = [
        ("write", neighbour, 0, -20, 61),
        ("write", neighbour, OPEN_BUY_LOW, 0, 62),
        ("write", neighbour, NET_LOW, 4, 63),
        ("write", target, OPEN_BUY_LOW, -20, 64),
        ("write", target, 0, 0, 65),
        ("write", target, NET_LOW, 2, 66),
        ("invalidate", target, OPEN_BUY_LOW, 0, None),
        ("write", neighbour, 0, 2, 0),
        ("write", neighbour, OPEN_BUY_LOW, 0, 67),
    ]
    for number, (kind, errored, word, delay, open_buy) in enumerate(rounds):
        path, index, column = column_of(places, errored, word)
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        before = position_image(tb, backdoor)
        op = msg.OP_WRITE if kind == "write" else msg.OP_INVALIDATE
        words = [0] * 8 if open_buy is None else [0, 0, open_buy, 0, 0, 0, 0, 0]
        planted, command_cycle, status = await host_command(
            tb, backdoor, op, instrument, account, words, f"position {errored} word {word}", path, index, column,
            delay)

        # Wait until the word holds a good code word, whoever rewrote it
        start = tb.cycle
        while not valid_code(backdoor.peek(path, index, column)):
            if tb.cycle - start > 1 << 17:
                raise AssertionError(f"round {number}: position {errored} word {word} never corrected")
            await tb.cycles(16)
        fixed = tb.cycle
        await tb.cycles(40)
        rise = await tb.read(counter_address("CNT_ECC_SINGLE")) - counted
        after = position_image(tb, backdoor)
        stored = after[(path, index, column)]
        ways = changed_position_ways(before, after)

        # Read both positions back
        target_status, target_words = await tb.table_read(msg.TBL_POSITION, instrument, key=account, words=6)
        neighbour_status, neighbour_words = await tb.table_read(msg.TBL_POSITION, neighbour[1], key=neighbour[0],
                                                                 words=6)
        replaced = errored == target and kind == "write"
        tb.log.info("round %d: %s of %s with an error in %s word %d planted in cycle %d (TBL_CMD %+d), status %d; "
                    "word good by cycle %d; CNT_ECC_SINGLE rose by %d; ways changed %s; target reads %d %s, "
                    "neighbour reads %d %s", number, kind, target, errored, word, planted.cycle,
                    planted.cycle - command_cycle, status, fixed, rise, ways, target_status, target_words,
                    neighbour_status, neighbour_words)

        # The write counts a word of its own way and rewrites it, and counts the other way's key word without
        # rewriting it, so the scrubber counts that one again. An error planted after the command read the set
        # is not seen by the write.
        low, high = 1, 1
        if replaced:
            low = 0 if delay >= 0 else 1
        elif errored == neighbour and word == 0 and kind == "write":
            low, high = (1, 2) if delay >= 0 else (2, 2)
        checks.expect(low <= rise <= high, f"round {number}: CNT_ECC_SINGLE rose by {rise}, expected {low} to {high}")
        plan.count(fixed, "CNT_ECC_SINGLE", min(max(rise, low), high))
        if not replaced:
            checks.expect(stored == planted.original,
                          f"round {number}: {errored} word {word} stores 0x{stored:010x}, expected the "
                          f"corrected 0x{planted.original:010x}")
        wanted_status = msg.STATUS_OK if kind == "write" else msg.STATUS_BAD_COMMAND
        checks.expect(status == wanted_status, f"round {number}: {kind} completed with status {status}")
        if kind == "write" and open_buy:
            written_words = words
            checks.expect(target_status == msg.STATUS_OK and target_words == words[:6],
                          f"round {number}: target reads {target_status} {target_words}, wrote {words[:6]}")
        elif kind == "write":
            checks.expect(target_status in (msg.STATUS_NOT_FOUND, msg.STATUS_OK) and not any(target_words),
                          f"round {number}: target reads {target_status} {target_words} after a zero write")
        else:
            checks.expect(target_words == written_words[:6], f"round {number}: target reads {target_words} after "
                          f"a refused invalidate, last written {written_words[:6]}")
        checks.expect(neighbour_status == msg.STATUS_OK and neighbour_words == [0, 0, 50, 0, 0, 0],
                      f"round {number}: neighbour reads {neighbour_status} {neighbour_words}")
        checks.expect(places[neighbour] not in ways, f"round {number}: neighbour way changed")

    # Check that no error raised a fault
    end = await counters(tb, ("CNT_ECC_DOUBLE", "CNT_FAULTS"))
    rejecting = await tb.read(reject_new_address(account))
    checks.expect(end == {"CNT_ECC_DOUBLE": 0, "CNT_FAULTS": 0}, f"counters {end} after single-bit errors")
    checks.expect(rejecting == 0, f"REJECT_NEW reads 0x{rejecting:x} after single-bit errors")
    await tb.read_state(config)
    checks.finish(plan)
