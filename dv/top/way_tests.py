"""Table errors beside updates of the same bucket or position set."""

import cocotb

from corner_tests import match_cycle
from fault_tests import (
    CAUSE_UNCORRECTABLE,
    CODE_BITS,
    CODE_MASK,
    DATA_MASK,
    Backdoor,
    Checks,
    FaultPlan,
    changed_ways,
    clear_way,
    counter_address,
    even,
    first_beat,
    increase_cycle,
    key_image,
    key_ram,
    plant,
    position_ram,
    read_log,
    recover_command,
    reject_new_address,
    scrub_fix,
    wait_outcomes,
)
from harness import Instrument, TestbenchError, bring_up, build_sizes, standard_config
from model import messages as msg
from model.ptr_model import key_buckets, key_log_entry, order_key_count, position_key_count
from order_tests import check_ways, full_bucket_plan, way_names
from traffic import Client, Exchange, ExchangeOrder

# Code words of one position way: key, executed net, open buy, open sell
POSITION_WAY_WORDS = 7
POSITION_KEY_VALID = 1 << 31
NET_LOW, OPEN_BUY_LOW, OPEN_SELL_LOW = 1, 3, 5

# First beat of a feedback frame, counted from an order's c0, whose table op
# falls the given number of cycles after the order's c12
MATCH_START = {-4: -2, -2: 0, 2: 2, 4: 6}
INCREASE_START = {-4: 0, -2: 2, 2: 6, 4: 8}


async def counters(tb, names=("CNT_ECC_SINGLE", "CNT_ECC_DOUBLE", "CNT_FAULTS")):
    return {name: await tb.read(counter_address(name)) for name in names}


def status_reads(tb, start):
    return [(r.cycle, r.data >> 3 & 1) for r in tb.epoch.apb
            if not r.write and r.addr == msg.REG_STATUS and r.cycle >= start]


async def poll_until(tb, addresses, until):
    while tb.cycle < until:
        for address in addresses:
            await tb.read(address)


# Order-key buckets


def key_cell(bank, bucket, column):
    """RAM, address and code word that hold word column of a key bucket, as key_image numbers them."""
    return key_ram(bank), bucket, column


def way_words(image, bank, bucket, way):
    return [image[(bank, bucket, 2 * way + word)] for word in range(2)]


class FullBucket:
    """Every way of the target's four candidate buckets taken and acknowledged."""

    async def fill(self, tb, checks, backdoor, client, exchange):
        num_sessions, num_instruments, num_orders = build_sizes()
        self.target, fillers, places, _, _, _ = full_bucket_plan(num_sessions, num_instruments, num_orders, tb.log)
        names = way_names(places, num_orders)
        self.names = names

        # Enter the fillers and check each key against the placement rule
        empty = key_image(tb, backdoor)
        sent = {key: client.send(client.new(key[0], 1, msg.BUY, 100, 10, clord=key[1])) for key in fillers}
        await tb.drain()
        self.image = key_image(tb, backdoor)
        check_ways(tb, checks, "filling orders", empty, self.image, places)

        # Acknowledge every filler
        self.books = {key: ExchangeOrder(message) for key, message in sent.items()}
        for book in self.books.values():
            exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        await tb.drain()

        # Name the ways of the bank 0 bucket
        self.bank = 0
        self.bucket = next(bucket for bank, bucket, _ in names if bank == self.bank
                           and all((bank, bucket, way) in names for way in range(msg.KEY_WAYS)))
        self.index = self.bank * num_orders // 8 + self.bucket
        self.keys = [names[(self.bank, self.bucket, way)] for way in range(msg.KEY_WAYS)]
        self.empty_words = way_words(empty, self.bank, self.bucket, 0)
        tb.log.info("bucket %d/%d holds %s; target %d/%d", self.bank, self.bucket,
                    ", ".join(f"way {way} {key[0]}/{key[1]}" for way, key in enumerate(self.keys)), *self.target)

    def clord_word(self, way, bank=None, bucket=None):
        """Which of a way's two words holds its client order ID."""
        if bank is None:
            bank, bucket = self.bank, self.bucket
        words = way_words(self.image, bank, bucket, way)
        return next(word for word in range(2) if words[word] & DATA_MASK == self.names[(bank, bucket, way)][1])


async def start_pair(tb, client, exchange, message, feedback, feedback_start):
    """Send an order and a feedback frame that start a fixed number of cycles apart on a quiet gate."""
    c0 = even(tb.cycle + 40)
    order_task = cocotb.start_soon(client.send_at(message, c0))
    feedback_task = cocotb.start_soon(tb.send_feedback_at(feedback.encode(), c0 + feedback_start))
    exchange.sent += 1
    return c0, order_task, feedback_task


@cocotb.test()
async def key_single_neighbours(dut):
    num_sessions, _, _ = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=121)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    full = FullBucket()
    await full.fill(tb, checks, backdoor, client, exchange)
    bank, bucket, middle = full.bank, full.bucket, 1
    target = full.target
    start = await counters(tb)

    # Free the middle way with a cancel and its cancel-ack
    freed = full.keys[middle]
    client.send(client.cancel(*freed))
    await tb.drain()
    exchange.send(exchange.feedback(msg.CANCEL_ACK, full.books[freed], kind=msg.KIND_CANCEL))
    await tb.drain()
    image = key_image(tb, backdoor)
    checks.expect(way_words(image, bank, bucket, middle) == full.empty_words,
                  f"way {middle} of bucket {bucket} not empty after the cancel-ack")

    # Alternate placing the target into the freed way and deleting it again,
    # with an error in another way of the bucket read next to each update
    rounds = [
        ("place", 2, "clord", 2),
        ("delete", 0, "slot", 2),
        ("place", 2, "slot", -2),
        ("delete", 3, "clord", -2),
        ("place", 0, "clord", 4),
        ("delete", 2, "clord", 4),
    ]
    target_book = None
    fills = {}
    rises = []
    for number, (kind, way, word_name, offset) in enumerate(rounds):
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        clord_word = full.clord_word(way)
        column = 2 * way + (clord_word if word_name == "clord" else 1 - clord_word)
        before = key_image(tb, backdoor)
        since = tb.cycle

        # Place the target, with a partial fill of another order of the bucket read beside it
        if kind == "place":
            reader = client.new(target[0], 1, msg.BUY, 100, 10, clord=target[1])
            other = next(key for index, key in enumerate(full.keys) if index not in (middle, way))
            fills[other] = fills.get(other, 0) + 1
            feedback = exchange.feedback(msg.FILL, full.books[other], price=100, quantity=1)
            wanted = "forward"

        # Delete the target with its cancel-ack beside a duplicate of the order in the error's way
        else:
            client.send(client.cancel(*target))
            await tb.drain()
            since = tb.cycle
            reader = client.new(full.keys[way][0], 1, msg.BUY, 100, 10, clord=full.keys[way][1])
            feedback = exchange.feedback(msg.CANCEL_ACK, target_book, kind=msg.KIND_CANCEL)
            wanted = msg.DUPLICATE_ID
        c0, order_task, feedback_task = await start_pair(tb, client, exchange, reader, feedback,
                                                         MATCH_START[offset])
        await first_beat(tb, "s_ord", reader.session)
        planted = await plant(tb, backdoor, f"way {way} {word_name} word", *key_cell(bank, bucket, column),
                              [tb.rng.randrange(CODE_BITS)])
        await order_task
        await feedback_task
        result = (await wait_outcomes(tb, [reader], since))[0]
        await tb.drain()

        # Wait for the walker's rewrite, which counts the word too. A delete round's duplicate also counts it,
        # because it holds the key of the error's way
        fixed = await scrub_fix(tb, backdoor, planted, 1 << 17)
        await tb.cycles(40)
        holder_reads = int(kind == "delete")
        expected = order_key_count(holder_reads)
        plan.count(planted.cycle, "CNT_ECC_SINGLE", holder_reads)
        plan.count(fixed, "CNT_ECC_SINGLE")

        # Check the outcome, the write-back and that only the middle way changed
        frame = next(f for f in tb.epoch.feedback if f.first >= c0 - 4)
        after = key_image(tb, backdoor)
        stored = after[(bank, bucket, column)]
        ways = changed_ways(before, after)
        middle_words = way_words(after, bank, bucket, middle)
        rises.append(await tb.read(counter_address("CNT_ECC_SINGLE")) - counted)
        tb.log.info("round %d, %s: order c0 %d gave %s; feedback f0 %d, match cycle %d (c12 %+d); "
                    "error in way %d column %d planted in cycle %d, rewritten by the walker in cycle %d; key ways "
                    "changed %s; CNT_ECC_SINGLE rose by %d, expected %d", number, kind, c0,
                    msg.reason_name(result) if isinstance(result, int) else result, frame.first,
                    match_cycle(tb, frame), match_cycle(tb, frame) - c0 - 12, way, column, planted.cycle, fixed, ways,
                    rises[-1], expected)
        checks.expect(rises[-1] == expected,
                      f"round {number}: CNT_ECC_SINGLE rose by {rises[-1]} for one error, expected {expected}")
        checks.expect(result == wanted, f"round {number}: order gave {result}, expected {wanted}")
        checks.expect(stored == planted.original, f"round {number}: way {way} column {column} stores "
                      f"0x{stored:010x}, expected the corrected 0x{planted.original:010x}")
        checks.expect(ways == [(bank, bucket, middle)],
                      f"round {number}: key ways {ways} changed, expected only {bank}/{bucket}/{middle}")
        if kind == "place":
            checks.expect(target[1] in [word & DATA_MASK for word in middle_words],
                          f"round {number}: way {middle} holds {[hex(w) for w in middle_words]}, not the target")
            target_book = ExchangeOrder(reader)
            exchange.send(exchange.feedback(msg.ACK, target_book, kind=msg.KIND_NEW))
            await tb.drain()
        else:
            checks.expect(middle_words == full.empty_words,
                          f"round {number}: way {middle} holds {[hex(w) for w in middle_words]} after the delete")

    # Check that the errors raised no fault
    end = await counters(tb)
    totals = {name: end[name] - start[name] for name in end}
    status = await tb.read(msg.REG_STATUS)
    tb.log.info("%d rounds; counters rose by %s; partial fills %s", len(rounds), totals, fills)
    checks.expect(totals == {"CNT_ECC_SINGLE": sum(rises), "CNT_ECC_DOUBLE": 0, "CNT_FAULTS": 0},
                  f"counters rose by {totals} for {len(rounds)} single-bit errors")
    checks.expect(not status & msg.STATUS_GLOBAL_REJECT_NEW, "global reject-new set by single-bit errors")

    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def key_single_count_once(dut):
    num_sessions, _, _ = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=126)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    full = FullBucket()
    await full.fill(tb, checks, backdoor, client, exchange)
    bank, bucket = full.bank, full.bucket

    # Read the bucket with a duplicate of way 0's order and a partial fill of way 3's order two cycles apart,
    # with the error in a way that neither holds, then in the duplicate's way and in the fill's way
    rounds = [(2, 2), (-2, 2), (2, 0), (-2, 3)]
    for offset, way in rounds:
        column = 2 * way + full.clord_word(way)
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        since = tb.cycle
        reader = client.new(full.keys[0][0], 1, msg.BUY, 100, 10, clord=full.keys[0][1])
        fill = exchange.feedback(msg.FILL, full.books[full.keys[3]], price=100, quantity=1)
        c0, order_task, fill_task = await start_pair(tb, client, exchange, reader, fill, MATCH_START[offset])
        await first_beat(tb, "s_ord", reader.session)
        planted = await plant(tb, backdoor, f"way {way} client order ID word", *key_cell(bank, bucket, column),
                              [tb.rng.randrange(CODE_BITS)])
        await order_task
        await fill_task
        result = (await wait_outcomes(tb, [reader], since))[0]
        await tb.drain()
        left = backdoor.peek(*key_cell(bank, bucket, column)) != planted.original

        # Wait for the walker's rewrite, which counts the word once more
        fixed = await scrub_fix(tb, backdoor, planted, 1 << 17)
        await tb.cycles(40)
        holder_reads = int(way in (0, 3))
        expected = order_key_count(holder_reads)
        plan.count(planted.cycle, "CNT_ECC_SINGLE", holder_reads)
        plan.count(fixed, "CNT_ECC_SINGLE")
        frame = next(f for f in tb.epoch.feedback if f.first >= c0 - 4)
        rise = await tb.read(counter_address("CNT_ECC_SINGLE")) - counted
        tb.log.info("error in way %d: order c0 %d gave %s; fill match cycle %d (c12 %+d); word left in the RAM "
                    "after both reads %s; walker rewrite in cycle %d; CNT_ECC_SINGLE rose by %d, expected %d",
                    way, c0, msg.reason_name(result) if isinstance(result, int) else result, match_cycle(tb, frame),
                    match_cycle(tb, frame) - c0 - 12, left, fixed, rise, expected)
        checks.expect(result == msg.DUPLICATE_ID, f"fill at c12 {offset:+d}: duplicate order gave {result}")
        checks.expect(rise == expected,
                      f"error in way {way}, fill at c12 {offset:+d}: CNT_ECC_SINGLE rose by {rise}, expected {expected}")
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def key_double_neighbours(dut):
    num_sessions, _, _ = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=122)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    full = FullBucket()
    await full.fill(tb, checks, backdoor, client, exchange)
    bank, bucket, middle = full.bank, full.bucket, 1
    deleted = full.keys[middle]

    # Poison the slot word of a way whose client order ID no other way of the bucket shares
    way = next(way for way in (2, 0, 3)
               if all(full.keys[way][1] != key[1] for index, key in enumerate(full.keys) if index != way))
    poisoned = full.keys[way]
    column = 2 * way + 1 - full.clord_word(way)
    client.send(client.cancel(*deleted))
    await tb.drain()
    start = await counters(tb)
    before = key_image(tb, backdoor)

    # Cancel the poisoned way's order while the cancel-ack of the middle way's order lands two cycles later
    since = tb.cycle
    reader = client.cancel(*poisoned)
    feedback = exchange.feedback(msg.CANCEL_ACK, full.books[deleted], kind=msg.KIND_CANCEL)
    c0, order_task, feedback_task = await start_pair(tb, client, exchange, reader, feedback, MATCH_START[2])
    await first_beat(tb, "s_ord", reader.session)
    planted = await plant(tb, backdoor, f"way {way} slot word", *key_cell(bank, bucket, column), [3, 17])
    plan.at(planted.cycle, lambda board: board.model.plant_key_error(full.index, way, slot_readable=False))

    # Poll STATUS from c12 on, because the scoreboard takes the order's checks in that cycle
    await tb.wait_cycle(c0 + 12)
    polling = cocotb.start_soon(poll_until(tb, [msg.REG_STATUS], c0 + 80))
    await order_task
    await feedback_task
    await polling
    result = (await wait_outcomes(tb, [reader], since))[0]
    await tb.drain()

    # Check the reject, the global scope and the log
    frame = next(f for f in tb.epoch.feedback if f.first >= c0 - 4)
    set_at = next((cycle for cycle, bit in status_reads(tb, planted.cycle) if bit), None)
    tb.log.info("cancel c0 %d gave %s; cancel-ack match cycle %d (c12 %+d); global reject-new first read set "
                "in cycle %s", c0, msg.reason_name(result) if isinstance(result, int) else result,
                match_cycle(tb, frame), match_cycle(tb, frame) - c0 - 12, set_at)
    checks.expect(result == msg.TABLE_ERROR, f"cancel of the poisoned way's order gave {result}")
    checks.expect(set_at is not None and set_at <= c0 + 12 + 16,
                  f"global reject-new first read set in cycle {set_at}, c12 was {c0 + 12}")
    entries = await read_log(tb)
    found = [entry[:5] for entry in entries]
    logged = key_log_entry([(full.index, way)])
    checks.expect((CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY, 1, 0, logged) in found,
                  f"log entries {found}, expected cause 0x02 table 11 global 1 entry 0x{logged:x}")
    checks.expect(all(entry[:3] == (CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY, 1) and entry[4] == logged
                      for entry in entries), f"log entries {found} name another table or entry")

    # Check that the middle way was emptied and no other way changed
    after = key_image(tb, backdoor)
    ways = [place for place in changed_ways(before, after) if place != (bank, bucket, way)]
    poisoned_words = way_words(after, bank, bucket, way)
    tb.log.info("key ways changed besides the poisoned one: %s; poisoned way now %s (planted %s)", ways,
                [hex(word) for word in poisoned_words],
                [hex(word) for word in way_words(before, bank, bucket, way)])
    checks.expect(ways == [(bank, bucket, middle)], f"key ways {ways} changed, expected only the middle way")
    checks.expect(way_words(after, bank, bucket, middle) == full.empty_words,
                  "middle way not empty after its order's cancel-ack")
    end = await counters(tb)
    rises = {name: end[name] - start[name] for name in end}
    tb.log.info("counters rose by %s", rises)
    checks.expect(rises["CNT_ECC_SINGLE"] == 0, f"CNT_ECC_SINGLE rose by {rises['CNT_ECC_SINGLE']}")
    checks.expect(rises["CNT_ECC_DOUBLE"] >= 1, "CNT_ECC_DOUBLE did not rise")

    # Send the target, which is rejected in global reject-new and takes no way
    since = tb.cycle
    again = client.send(client.new(full.target[0], 1, msg.BUY, 100, 10, clord=full.target[1]))
    result = (await wait_outcomes(tb, [again], since))[0]
    await tb.drain()
    tb.log.info("target order after the error gave %s", msg.reason_name(result)
                if isinstance(result, int) else result)
    checks.expect(result in (msg.TABLE_ERROR, msg.REJECT_NEW), f"target order in global reject-new gave {result}")
    checks.expect(changed_ways(after, key_image(tb, backdoor)) == [], "rejected target order changed a key way")
    plan.allow("CNT_ECC_DOUBLE", 8)
    plan.allow("CNT_FAULTS", 8)
    plan.allow("ERRLOG_STATUS", 8)
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def key_log_way_clear(dut):
    num_sessions, _, _ = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=128)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    full = FullBucket()
    await full.fill(tb, checks, backdoor, client, exchange)
    bank, bucket = full.bank, full.bucket
    way = tb.rng.randrange(msg.KEY_WAYS)
    poisoned = full.keys[way]
    column = 2 * way + full.clord_word(way)
    start = await counters(tb)
    before = key_image(tb, backdoor)

    # Poison the client order ID word of one way as a cancel of its order arrives
    since = tb.cycle
    cancel = client.send(client.cancel(*poisoned))
    await first_beat(tb, "s_ord", poisoned[0])
    planted = await plant(tb, backdoor, f"way {way} client order ID word", *key_cell(bank, bucket, column), [3, 17])
    plan.at(planted.cycle, lambda board: board.model.plant_key_error(full.index, way))
    result = (await wait_outcomes(tb, [cancel], since))[0]
    await tb.drain()
    c0 = next(f.first for f in tb.epoch.orders if f.first >= since)
    tb.log.info("cancel of %d/%d in way %d, c0 %d, gave %s", *poisoned, way, c0,
                msg.reason_name(result) if isinstance(result, int) else result)
    checks.expect(result == msg.TABLE_ERROR, f"cancel of the poisoned way's order gave {result}")

    # Take the way to clear from the log
    entries = await read_log(tb)
    keyed = [entry for entry in entries if entry[:3] == (CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY, 1)]
    if not keyed:
        raise TestbenchError(f"log entries {[entry[:5] for entry in entries]} hold no order-key error")
    entry = keyed[0][4]
    index = entry & 0xFFFF
    mask = entry >> 16 & 0xF
    logged = mask.bit_length() - 1
    expected = key_log_entry([(full.index, way)])
    tb.log.info("log entry 0x%05x: bucket index %d, way mask 0x%x, so way %d; planted in way %d of index %d",
                entry, index, mask, logged, way, full.index)
    checks.expect(entry == expected, f"log entry field 0x{entry:x}, expected 0x{expected:x}")
    checks.expect(mask and not mask & (mask - 1), f"way mask 0x{mask:x} names more than one way")
    checks.expect(index == full.index and logged == way,
                  f"log names index {index} way {logged}, the error is in index {full.index} way {way}")
    others = [entry for entry in entries if entry[:2] != (CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY)]
    checks.expect(not others, f"log entries {[entry[:5] for entry in others]} from other tables")

    # Clear the way that the log gave
    status = await clear_way(tb, index, logged)
    after = key_image(tb, backdoor)
    ways = changed_ways(before, after)
    tb.log.info("clear way %d/%d: status %d; key ways changed since the fill %s", index, logged, status, ways)
    checks.expect(status == msg.STATUS_UNCORRECTABLE, f"clear of the poisoned way returned status {status}")
    checks.expect(ways == [(bank, bucket, way)], f"key ways {ways} changed, expected only {bank}/{bucket}/{way}")
    checks.expect(way_words(after, bank, bucket, way) == full.empty_words, f"way {way} not empty after the clear")

    # Account for every later read of the way before the clear
    entries += await read_log(tb)
    keyed = [entry for entry in entries if entry[:3] == (CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY, 1)]
    by_cancel = next((entry for entry in keyed if c0 - 4 <= entry[5] <= c0 + 44), None)
    checks.expect(by_cancel is not None, f"no order-key log entry within the cancel's cycles: {keyed}")
    for extra in keyed:
        if extra is not by_cancel:
            checks.expect(extra[4] == expected, f"later log entry field 0x{extra[4]:x}, expected 0x{expected:x}")
            plan.fault("order key found by the scrubber", None, extra[5] - 4, extra[5] + 16)
            plan.count(extra[5], "CNT_ECC_DOUBLE")

    # Fill and cancel the other three orders of the bucket
    for other in (key for number, key in enumerate(full.keys) if number != way):
        book = full.books[other]
        exchange.send(exchange.feedback(msg.FILL, book, price=100, quantity=3))
        await tb.drain()
        since = tb.cycle
        cancel = client.send(client.cancel(*other))
        result = (await wait_outcomes(tb, [cancel], since))[0]
        exchange.send(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL))
        await tb.drain()
        tb.log.info("order %d/%d filled 3 and cancelled: cancel gave %s", *other, result)
        checks.expect(result == "forward", f"cancel of order {other[0]}/{other[1]} gave {result}")
    image = key_image(tb, backdoor)
    left = [number for number in range(msg.KEY_WAYS) if way_words(image, bank, bucket, number) != full.empty_words]
    checks.expect(not left, f"ways {left} of the bucket still hold keys")

    # Check the counters against the log
    end = await counters(tb)
    rises = {name: end[name] - start[name] for name in end}
    tb.log.info("counters rose by %s with %d order-key log entries", rises, len(keyed))
    checks.expect(rises == {"CNT_ECC_SINGLE": 0, "CNT_ECC_DOUBLE": len(keyed), "CNT_FAULTS": len(keyed)},
                  f"counters rose by {rises} for {len(keyed)} logged reads of one poisoned way")

    # Poison one way in the target's bank 1 and bank 2 buckets, which its own new order reads together
    target = full.target
    homes = key_buckets(*target, tb.num_orders)
    planted = {}
    for bank in (2, 1):
        way = tb.rng.randrange(msg.KEY_WAYS)
        bucket = homes[bank]
        column = 2 * way + full.clord_word(way, bank, bucket)
        index = bank * tb.num_orders // 8 + bucket
        planted[index] = way
        cell = await plant(tb, backdoor, f"bank {bank} way {way} client order ID word",
                           *key_cell(bank, bucket, column), [5, 21])
        plan.at(cell.cycle, lambda board, index=index, way=way: board.model.plant_key_error(index, way))
    start = await counters(tb)

    # Send the target and clear what each log entry names, until a read finds nothing
    cleared = []
    logged = []
    while len(cleared) < len(planted):
        since = tb.cycle
        reader = client.send(client.new(target[0], 1, msg.BUY, 100, 10, clord=target[1]))
        result = (await wait_outcomes(tb, [reader], since))[0]
        await tb.drain()
        c0 = next(f.first for f in tb.epoch.orders if f.first >= since)
        entries = await read_log(tb)
        keyed = [entry for entry in entries if entry[:3] == (CAUSE_UNCORRECTABLE, msg.TBL_ORDER_KEY, 1)]
        own = next((entry for entry in keyed if c0 - 4 <= entry[5] <= c0 + 44), None)
        left = [(index, way) for index, way in planted.items() if index not in cleared]
        expected = key_log_entry(left)
        tb.log.info("target order c0 %d gave %s; log entries %s, expected entry 0x%05x",
                    c0, msg.reason_name(result) if isinstance(result, int) else result,
                    [(entry[4], entry[5]) for entry in keyed], expected)
        # The global scope is still in reject-new, and a poisoned way whose readable session word rules out the
        # key may leave the order to that reason
        checks.expect(result in (msg.TABLE_ERROR, msg.REJECT_NEW),
                      f"target order with poisoned ways in its buckets gave {result}")
        if own is None:
            checks.expect(False, f"no order-key log entry from the target order with c0 {c0}")
            break
        checks.expect(own[4] == expected, f"log entry field 0x{own[4]:x}, expected 0x{expected:x}")
        for entry in keyed:
            logged.append(entry)
            plan.fault("order key read", None, entry[5] - 4, entry[5] + 16)
            plan.count(entry[5], "CNT_ECC_DOUBLE")
        index = own[4] & 0xFFFF
        mask = own[4] >> 16 & 0xF
        for way in range(msg.KEY_WAYS):
            if mask >> way & 1:
                status = await clear_way(tb, index, way)
                tb.log.info("clear way %d/%d: status %d", index, way, status)
                checks.expect(status == msg.STATUS_UNCORRECTABLE, f"clear of way {index}/{way} returned {status}")
        cleared.append(index)
    checks.expect(sorted(cleared) == sorted(planted), f"ways cleared in buckets {cleared}, planted in {planted}")
    entries = await read_log(tb)
    for entry in entries:
        logged.append(entry)
        plan.fault("order key read", None, entry[5] - 4, entry[5] + 16)
        plan.count(entry[5], "CNT_ECC_DOUBLE")

    # Recover the global scope and place the target
    await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
    await tb.cycles(40)
    since = tb.cycle
    reader = client.send(client.new(target[0], 1, msg.BUY, 100, 10, clord=target[1]))
    result = (await wait_outcomes(tb, [reader], since))[0]
    await tb.drain()
    end = await counters(tb)
    rises = {name: end[name] - start[name] for name in end}
    tb.log.info("global clear refused %d; target order then gave %s; counters rose by %s with %d log entries",
                refused, result, rises, len(logged))
    checks.expect(not refused, "global clear refused")
    checks.expect(result == "forward", f"target order after the clears gave {result}")
    checks.expect(rises == {"CNT_ECC_SINGLE": 0, "CNT_ECC_DOUBLE": len(logged), "CNT_FAULTS": len(logged)},
                  f"counters rose by {rises} for {len(logged)} logged reads")
    await tb.read_state(config)
    checks.finish(plan)


# Position sets


def position_rams(tb, backdoor):
    """(RAM, sets, ways) of each position bank."""
    rams = []
    for bank in range(2):
        path = position_ram(bank)
        ways = backdoor.columns(path) // POSITION_WAY_WORDS
        rams.append((path, tb.num_instruments // (2 * ways), ways))
    return rams


def position_image(tb, backdoor):
    """Every stored code word of the position table, by (RAM, set, column)."""
    image = {}
    for path, sets, ways in position_rams(tb, backdoor):
        words = backdoor.words(path)
        for index in range(sets):
            stored = words.read(index)
            for column in range(ways * POSITION_WAY_WORDS):
                image[(path, index, column)] = stored >> (CODE_BITS * column) & CODE_MASK
    return image


def position_places(image):
    """(RAM, set, way) of every valid position key in an image, by (account, instrument)."""
    places = {}
    for (path, index, column), word in image.items():
        if column % POSITION_WAY_WORDS == 0 and word & POSITION_KEY_VALID:
            places[(word & 0xFFFF, word >> 16 & 0x7FFF)] = (path, index, column // POSITION_WAY_WORDS)
    return places


def changed_position_ways(before, after):
    return sorted({(path, index, column // POSITION_WAY_WORDS) for (path, index, column), word in after.items()
                   if before[(path, index, column)] != word})


def position_config():
    return standard_config(sessions=4, sessions_per_account=1, instruments=50,
                           instrument=lambda: Instrument(low=10, high=1000, max_quantity=1000))


async def shared_set(tb, checks, backdoor, client, exchange):
    """Rest a buy on 200 positions and return two of different accounts that share a set, acknowledged."""
    resting = {}
    for instrument in range(50):
        for session in range(4):
            resting[(session, instrument)] = client.send(client.new(session, instrument, msg.BUY, 100, 50))
    await tb.drain()

    # Group the positions by set
    image = position_image(tb, backdoor)
    places = position_places(image)
    checks.expect(sorted(places) == sorted(resting), f"position keys found for {len(places)} of "
                  f"{len(resting)} positions")
    sets = {}
    for key, (path, index, way) in sorted(places.items()):
        sets.setdefault((path, index), []).append(key)
    shared = [keys for keys in sets.values() if len(keys) >= 2 and keys[0][0] != keys[-1][0]]
    if not shared:
        raise TestbenchError(f"no two accounts share a set among {len(places)} positions in {len(sets)} sets")
    target, neighbour = shared[0][0], shared[0][-1]
    tb.log.info("%d positions in %d sets, %d sets shared by two accounts; position %s and %s share set %s "
                "(ways %d and %d)", len(places), len(sets), len(shared), target, neighbour, places[target][:2],
                places[target][2], places[neighbour][2])

    # Acknowledge the two orders that take fills
    books = {key: ExchangeOrder(resting[key]) for key in (target, neighbour)}
    for book in books.values():
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    return books, places, target, neighbour


def release_window(frame):
    """Issue cycles of a fill's release: after an order op at fL + 10, before one at fL + 26."""
    return frame.last + 11, frame.last + 25


def column_of(places, key, word):
    path, index, way = places[key]
    return path, index, POSITION_WAY_WORDS * way + word


@cocotb.test()
async def position_single_neighbours(dut):
    config = position_config()
    tb = await bring_up(dut, config, seed=123)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    books, places, target, neighbour = await shared_set(tb, checks, backdoor, client, exchange)
    start = await counters(tb)

    # (errored position, word, order side on the target, filled position, fill op cycle from the order's c12)
    rounds = [
        (target, OPEN_BUY_LOW, msg.BUY, neighbour, 2),
        (target, NET_LOW, msg.BUY, target, 2),
        (target, 0, msg.SELL, neighbour, -2),
        (target, OPEN_SELL_LOW, msg.SELL, target, -2),
        (neighbour, OPEN_BUY_LOW, msg.BUY, neighbour, 2),
        (target, NET_LOW, msg.BUY, target, 4),
    ]
    rises = []
    bounds = []
    for number, (errored, word, side, filled, offset) in enumerate(rounds):
        path, index, column = column_of(places, errored, word)
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        before = position_image(tb, backdoor)
        since = tb.cycle

        # Send an order on the target and a fill on the filled position beside it
        reader = client.new(target[0], target[1], side, 100, 1)
        fill = exchange.feedback(msg.FILL, books[filled], price=100 + number, quantity=1)
        c0, order_task, fill_task = await start_pair(tb, client, exchange, reader, fill, INCREASE_START[offset])
        await first_beat(tb, "s_ord", reader.session)
        planted = await plant(tb, backdoor, f"position {errored} word {word}", path, index, column,
                              [tb.rng.randrange(CODE_BITS)])
        await order_task
        await fill_task
        result = (await wait_outcomes(tb, [reader], since))[0]
        await tb.drain()

        # Check the outcome and that only the two positions with traffic changed
        frame = next(f for f in tb.epoch.feedback if f.first >= c0 - 4)
        increase = increase_cycle(tb, frame)
        after = position_image(tb, backdoor)
        ways = changed_position_ways(before, after)
        allowed = sorted({places[target], places[filled]})
        rises.append(await tb.read(counter_address("CNT_ECC_SINGLE")) - counted)

        # A key word counts at every op on the set up to the first that writes its way
        ops = [(target, (c0 + 12, c0 + 12)), (filled, (increase, increase)), (filled, release_window(frame))]
        if word == 0:
            writer = min(window for key, window in ops if key == errored)
            low, high = position_key_count([window for key, window in ops if window != writer], writer)
        else:
            low, high = 1, 1
        bounds.append((low, high))
        plan.count(planted.cycle, "CNT_ECC_SINGLE", low)
        tb.log.info("round %d: order c0 %d gave %s; fill f0 %d, increase cycle %d (c12 %+d); error in %s word %d "
                    "planted in cycle %d; ways changed %s; CNT_ECC_SINGLE rose by %d, expected %d to %d", number, c0,
                    result, frame.first, increase, increase - c0 - 12, errored, word, planted.cycle, ways, rises[-1],
                    low, high)
        checks.expect(low <= rises[-1] <= high,
                      f"round {number}: CNT_ECC_SINGLE rose by {rises[-1]}, expected {low} to {high}")
        checks.expect(result == "forward", f"round {number}: order gave {result}")
        checks.expect(set(ways) <= set(allowed), f"round {number}: position ways {ways} changed, "
                      f"expected only {allowed}")
        if word == 0:
            stored = after[(path, index, column)]
            checks.expect(stored == planted.original, f"round {number}: key word stores 0x{stored:010x}, "
                          f"expected the corrected 0x{planted.original:010x}")

    # Check that the errors raised no fault
    end = await counters(tb)
    totals = {name: end[name] - start[name] for name in end}
    rejecting = await tb.read(msg.REG_REJECT_NEW)
    tb.log.info("%d rounds; counters rose by %s; CNT_ECC_SINGLE by round %s, expected %s", len(rounds), totals,
                rises, bounds)
    checks.expect(totals == {"CNT_ECC_SINGLE": sum(rises), "CNT_ECC_DOUBLE": 0, "CNT_FAULTS": 0},
                  f"counters rose by {totals} for {len(rounds)} single-bit errors")
    plan.allow("CNT_ECC_SINGLE", sum(high - low for low, high in bounds))
    checks.expect(rejecting == 0, f"REJECT_NEW reads 0x{rejecting:x} after single-bit errors")
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def position_double_neighbours(dut):
    config = position_config()
    tb = await bring_up(dut, config, seed=124)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    books, places, target, neighbour = await shared_set(tb, checks, backdoor, client, exchange)
    account, instrument = target
    path, index, column = column_of(places, target, OPEN_BUY_LOW)
    start = await counters(tb)
    before = position_image(tb, backdoor)

    # Send an order on the target and a fill on the neighbour two cycles after it
    since = tb.cycle
    reader = client.new(account, instrument, msg.BUY, 100, 1)
    fill = exchange.feedback(msg.FILL, books[neighbour], price=101, quantity=1)
    c0, order_task, fill_task = await start_pair(tb, client, exchange, reader, fill, INCREASE_START[2])
    await first_beat(tb, "s_ord", reader.session)
    planted = await plant(tb, backdoor, "target open buy", path, index, column, [5, 20])
    plan.position_errors[target] = [planted.cycle, None]
    plan.count(c0 + 12, "CNT_ECC_DOUBLE")
    plan.fault("uncorrectable position entry", account, c0 + 12, c0 + 12 + 16)
    polling = cocotb.start_soon(poll_until(tb, [reject_new_address(account)], c0 + 80))
    await order_task
    await fill_task
    await polling
    result = (await wait_outcomes(tb, [reader], since))[0]
    await tb.drain()

    # Check the reject, the account's reject-new and the log
    frame = next(f for f in tb.epoch.feedback if f.first >= c0 - 4)
    increase = increase_cycle(tb, frame)
    reads = [(r.cycle, r.data) for r in tb.epoch.apb
             if not r.write and r.addr == reject_new_address(account) and r.cycle >= planted.cycle]
    set_at = next((cycle for cycle, bits in reads if bits >> account & 1), None)
    other = [cycle for cycle, bits in reads if bits >> neighbour[0] & 1]
    tb.log.info("order c0 %d gave %s; fill increase cycle %d (c12 %+d); account %d first read in reject-new "
                "in cycle %s", c0, result, increase, increase - c0 - 12, account, set_at)
    checks.expect(result == msg.TABLE_ERROR, f"order on the poisoned position gave {result}")
    checks.expect(set_at is not None and set_at <= c0 + 12 + 16,
                  f"account {account} first read in reject-new in cycle {set_at}, c12 was {c0 + 12}")
    checks.expect(not other, f"neighbour account {neighbour[0]} in reject-new in cycles {other[:4]}")
    entries = await read_log(tb)
    found = [entry[:5] for entry in entries]
    checks.expect(found[:1] == [(CAUSE_UNCORRECTABLE, msg.TBL_POSITION, 0, account, instrument)],
                  f"log entries {found}, expected cause 0x02 table 4 global 0 account {account} entry "
                  f"{instrument} first")
    checks.expect(all(entry == found[0] for entry in found), f"log entries {found} name another entry")

    # Check that only the target's and the neighbour's ways changed
    after = position_image(tb, backdoor)
    ways = changed_position_ways(before, after)
    tb.log.info("position ways changed: %s (target %s, neighbour %s)", ways, places[target], places[neighbour])
    checks.expect(set(ways) <= {places[target], places[neighbour]}, f"position ways {ways} changed")
    checks.expect(places[neighbour] in ways, "the neighbour's fill did not change its way")
    end = await counters(tb)
    rises = {name: end[name] - start[name] for name in end}
    tb.log.info("counters rose by %s", rises)
    checks.expect(rises["CNT_ECC_SINGLE"] == 0 and rises["CNT_ECC_DOUBLE"] >= 1,
                  f"counters rose by {rises} for one double-bit error")

    # Rewrite the poisoned entry with its value, which clears the poison
    await tb.table_write(msg.TBL_POSITION, instrument, [0, 0, 50, 0, 0, 0, 0, 0], key=account)
    plan.position_errors[target][1] = tb.cycle
    status, words = await tb.table_read(msg.TBL_POSITION, instrument, key=account, words=6)
    tb.log.info("rewritten position reads status %d words %s", status, words)
    checks.expect(status == msg.STATUS_OK, f"read of the rewritten position returned status {status}")
    plan.allow("CNT_ECC_DOUBLE", 8)
    plan.allow("CNT_FAULTS", 8)
    plan.allow("ERRLOG_STATUS", 8)
    await tb.read_state(config)
    checks.finish(plan)


async def scrub_visits(tb, backdoor, plan, label, path, address, column):
    """Cycle of the scrubber's next write-back of one word, and its period, from two errors on a quiet gate."""
    fixes = []
    for _ in range(2):
        planted = await plant(tb, backdoor, label, path, address, column, [tb.rng.randrange(CODE_BITS)])
        fixes.append(await scrub_fix(tb, backdoor, planted, 1 << 16))
        plan.count(fixes[-1], "CNT_ECC_SINGLE")
    period = fixes[1] - fixes[0]
    tb.log.info("scrubber rewrote %s in cycles %s, period %d", label, fixes, period)
    return fixes[1], period


def scrub_label(fixed, visit):
    return "in the scrubber's cycle" if fixed == visit else f"{fixed - visit:+d} from the scrubber's cycle"


def next_visit(tb, last, period, lead=120):
    while last < tb.cycle + lead:
        last += period
    return last


@cocotb.test()
async def position_scrub_neighbours(dut):
    config = position_config()
    tb = await bring_up(dut, config, seed=125, watchdog_cycles=300_000)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    books, places, target, neighbour = await shared_set(tb, checks, backdoor, client, exchange)
    path, index, column = column_of(places, target, 0)
    visit, period = await scrub_visits(tb, backdoor, plan, "target key word", path, index, column)

    # Fill the neighbour so that its increase falls around the scrubber's rewrite of the target's key word
    rises = []
    bounds = []
    for offset in range(-14, 4, 2):
        visit = next_visit(tb, visit, period)
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        before = position_image(tb, backdoor)
        fill = exchange.feedback(msg.FILL, books[neighbour], price=100, quantity=1)
        filling = cocotb.start_soon(tb.send_feedback_at(fill.encode(), visit + offset - 8))
        exchange.sent += 1
        await tb.wait_cycle(visit - 30)
        planted = await plant(tb, backdoor, "target key word", path, index, column, [tb.rng.randrange(CODE_BITS)])
        fixed = await scrub_fix(tb, backdoor, planted, 200)
        await filling
        await tb.drain()

        # Check that only the neighbour's way changed and the error was counted
        frame = tb.epoch.feedback[-1]
        increase = increase_cycle(tb, frame)
        after = position_image(tb, backdoor)
        ways = changed_position_ways(before, after)
        rises.append(await tb.read(counter_address("CNT_ECC_SINGLE")) - counted)

        # The neighbour's ops read the key word until the scrub op, which issues some cycles before its write
        # shows at the backdoor
        writer = (fixed - 12, fixed - 4)
        low, high = position_key_count([(increase, increase), release_window(frame)], writer)
        bounds.append((low, high))
        plan.count(fixed, "CNT_ECC_SINGLE", low)
        tb.log.info("expected rewrite in cycle %d; error corrected in cycle %d (%s); neighbour increase cycle %d "
                    "(rewrite %+d); ways changed %s; CNT_ECC_SINGLE rose by %d, expected %d to %d", visit, fixed,
                    scrub_label(fixed, visit), increase, increase - visit, ways, rises[-1], low, high)
        checks.expect(ways == [places[neighbour]], f"fill at rewrite {offset:+d}: position ways {ways} changed, "
                      "expected only the neighbour's")
        checks.expect(low <= rises[-1] <= high,
                      f"fill at rewrite {offset:+d}: CNT_ECC_SINGLE rose by {rises[-1]}, expected {low} to {high}")

    end = await counters(tb, ("CNT_ECC_DOUBLE", "CNT_FAULTS"))
    checks.expect(end == {"CNT_ECC_DOUBLE": 0, "CNT_FAULTS": 0}, f"counters {end} after single-bit errors")
    plan.allow("CNT_ECC_SINGLE", sum(high - low for low, high in bounds))
    await tb.read_state(config)
    checks.finish(plan)


@cocotb.test()
async def key_scrub_neighbours(dut):
    num_sessions, _, _ = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=127)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    full = FullBucket()
    await full.fill(tb, checks, backdoor, client, exchange)
    bank, bucket, middle = full.bank, full.bucket, 1
    target = full.target

    # Free the middle way and find when the scrubber rewrites the bucket
    freed = full.keys[middle]
    client.send(client.cancel(*freed))
    await tb.drain()
    exchange.send(exchange.feedback(msg.CANCEL_ACK, full.books[freed], kind=msg.KIND_CANCEL))
    await tb.drain()
    column = 2 * 2 + full.clord_word(2)
    cell = key_cell(bank, bucket, column)
    visit, period = await scrub_visits(tb, backdoor, plan, "way 2 client order ID word", *cell)

    # Settle before the first round reads the counter. The count of a rewrite reaches CNT_ECC_SINGLE some
    # cycles after the backdoor shows the rewrite.
    await tb.drain()

    # Place the target into the middle way, or delete it, around the scrubber's rewrite of way 2
    target_book = None
    rises = []
    last_fix = visit
    for number, offset in enumerate(range(-14, 4, 2)):
        kind = "place" if number % 2 == 0 else "delete"
        if kind == "delete":
            client.send(client.cancel(*target))
            await tb.drain()
        # Predict from the last rewrite seen, because every table op delays the walker by a read cycle
        visit = next_visit(tb, last_fix, period)
        counted = await tb.read(counter_address("CNT_ECC_SINGLE"))
        before = key_image(tb, backdoor)
        since = tb.cycle
        if kind == "place":
            reader = client.new(target[0], 1, msg.BUY, 100, 10, clord=target[1])
            sending = cocotb.start_soon(client.send_at(reader, visit + offset - 12))
        else:
            feedback = exchange.feedback(msg.CANCEL_ACK, target_book, kind=msg.KIND_CANCEL)
            sending = cocotb.start_soon(tb.send_feedback_at(feedback.encode(), visit + offset - 10))
            exchange.sent += 1
        await tb.wait_cycle(visit - 40)
        planted = await plant(tb, backdoor, "way 2 client order ID word", *cell, [tb.rng.randrange(CODE_BITS)])
        fixed = await scrub_fix(tb, backdoor, planted, 200)
        plan.count(fixed, "CNT_ECC_SINGLE")
        last_fix = fixed
        await sending
        if kind == "place":
            result = (await wait_outcomes(tb, [reader], since))[0]
            op = next(f for f in tb.epoch.orders if f.first > since).first + 12
        else:
            await tb.drain()
            result = None
            op = match_cycle(tb, tb.epoch.feedback[-1])
        await tb.drain()

        # Check the middle way, the write-back and the count
        after = key_image(tb, backdoor)
        ways = changed_ways(before, after)
        middle_words = way_words(after, bank, bucket, middle)
        rises.append(await tb.read(counter_address("CNT_ECC_SINGLE")) - counted)
        tb.log.info("round %d, %s: expected rewrite in cycle %d; error corrected in cycle %d (%s); table op in "
                    "cycle %d (rewrite %+d); key ways changed %s; CNT_ECC_SINGLE rose by %d", number, kind, visit,
                    fixed, scrub_label(fixed, visit), op, op - visit, ways,
                    rises[-1])
        checks.expect(ways == [(bank, bucket, middle)],
                      f"round {number}: key ways {ways} changed, expected only {bank}/{bucket}/{middle}")
        checks.expect(rises[-1] == order_key_count(0),
                      f"round {number}: CNT_ECC_SINGLE rose by {rises[-1]} for one error")
        if kind == "place":
            checks.expect(result == "forward", f"round {number}: target order gave {result}")
            checks.expect(target[1] in [word & DATA_MASK for word in middle_words],
                          f"round {number}: way {middle} holds {[hex(w) for w in middle_words]}, not the target")
            target_book = ExchangeOrder(reader)
            exchange.send(exchange.feedback(msg.ACK, target_book, kind=msg.KIND_NEW))
            await tb.drain()
        else:
            checks.expect(middle_words == full.empty_words,
                          f"round {number}: way {middle} holds {[hex(w) for w in middle_words]} after the delete")

    end = await counters(tb, ("CNT_ECC_DOUBLE", "CNT_FAULTS"))
    checks.expect(end == {"CNT_ECC_DOUBLE": 0, "CNT_FAULTS": 0}, f"counters {end} after single-bit errors")
    await tb.read_state(config)
    checks.finish(plan)
