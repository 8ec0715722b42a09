"""ptr_ord unit tests against the reference model of the order table."""

import os
import random
from collections import deque

import cocotb

from ord_bench import (
    C_OP,
    CAUSE_AGE_EXPIRED,
    CAUSE_ECC_DOUBLE,
    CAUSE_ECC_SINGLE,
    CAUSE_AGE_LOST,
    CAUSE_SLOT_LOST,
    HOP_CLEAR_WAY,
    HOP_INVALIDATE,
    HOP_READ,
    HOP_WRITE,
    HST_BAD_COMMAND,
    HST_BAD_INDEX,
    HST_ECC,
    HST_NOT_FOUND,
    HST_OK,
    TBL_AGE,
    TBL_FREE_LIST,
    TBL_ORDER,
    TBL_ORDER_KEY,
    OrdBench,
    encode,
    random_key,
)
from ord_model import (
    MATCH_NAMES,
    MK_ACK_NEW,
    MK_ACK_REPLACE,
    MK_CANCEL_ACK,
    MK_CANCEL_UNSOL,
    MK_FILL,
    MK_REJ_CANCEL,
    MK_REJ_NEW,
    MK_REJ_REPLACE,
    OPK_CANCEL,
    OPK_NEW,
    OPK_REPLACE,
    OST_DUPLICATE,
    OST_FULL,
    OST_OK,
    OST_PENDING,
    OST_TOO_SMALL,
    OST_UNKNOWN,
    PEND_CANCEL,
    PEND_NEW,
    PEND_REPLACE,
    buckets,
    filling_keys,
    solve_keys,
)

ALL_MATCHES = list(MATCH_NAMES)

# Answers to each pending request, plus the exchange's own cancel
PENDING_ANSWERS = {
    PEND_NEW: [MK_ACK_NEW, MK_CANCEL_UNSOL],
    PEND_CANCEL: [MK_CANCEL_ACK, MK_REJ_CANCEL, MK_CANCEL_UNSOL],
    PEND_REPLACE: [MK_ACK_REPLACE, MK_REJ_REPLACE, MK_CANCEL_UNSOL],
}


def parameters(dut):
    return (
        int(os.environ.get("ORD_NUM_SESSIONS", "64")),
        int(os.environ.get("ORD_NUM_ORDERS", "4096")),
        int(os.environ.get("ORD_NUM_INSTRUMENTS", "1024")),
    )


async def new_bench(dut):
    sessions, orders, instruments = parameters(dut)
    bench = OrdBench(dut, sessions, orders, instruments)
    await bench.start()
    return bench


@cocotb.test()
async def test_lifecycle(dut):
    """New, ack, fill, replace, cancel and their answers on a few keys."""
    bench = await new_bench(dut)
    key = (3, 1001)
    other = (3, 1002)
    bench.send_order(OPK_NEW, key, price=50, quantity=100, instrument=7, side=1)
    bench.send_order(OPK_NEW, other, price=60, quantity=10)
    await bench.run_until_idle()
    bench.send_match(MK_ACK_NEW, key)
    bench.send_match(MK_ACK_NEW, other)
    bench.send_match(MK_FILL, key, 30)
    await bench.run_until_idle()
    bench.send_order(OPK_REPLACE, key, price=55, quantity=120, instrument=7, side=1)
    cancel = bench.send_order(OPK_CANCEL, other)
    refused = bench.send_order(OPK_CANCEL, key)
    await bench.run_until_idle()
    bench.check(cancel.status == OST_OK and refused.status == OST_PENDING,
                f"cancel of idle order {cancel.status}, of order pending replace {refused.status}")
    bench.send_match(MK_ACK_REPLACE, key)
    answer = bench.send_match(MK_CANCEL_ACK, other)
    bench.send_match(MK_FILL, key, 90)
    bench.send_match(MK_ACK_NEW, other)
    await bench.run_until_idle()
    bench.check(answer.result.get("applied") == 1 and not bench.model.entries,
                f"cancel-ack {answer.result}, orders left {list(bench.model.entries)}")
    bench.log.info("orders left %d, model %s", len(bench.model.entries), bench.model.entries)
    bench.scan_tables()
    bench.finish()


async def random_stream(bench, rng, cycles, pool_size, match_rate=0.6):
    """Order ops at every admission slot and matches of every kind at random times.

    Returns the matches sent, each with the model's result.
    """
    sent = []
    pool = [random_key(rng, bench.num_sessions) for _ in range(pool_size)]
    instruments = {key: rng.randrange(bench.num_instruments) for key in pool}
    end = bench.cycle + cycles
    while bench.cycle < end:
        if bench.next_c0 <= bench.cycle + 4:
            key = rng.choice(pool)
            kind = rng.choice([OPK_NEW, OPK_NEW, OPK_CANCEL, OPK_REPLACE])
            instrument = instruments[key] if rng.random() < 0.9 else rng.randrange(bench.num_instruments)
            bench.send_order(
                kind, key,
                accept=rng.random() < 0.8,
                instrument=instrument,
                side=key[1] & 1 if rng.random() < 0.95 else 1 - (key[1] & 1),
                price=rng.randrange(1, 1000),
                quantity=rng.choice([1, 5, 10, 20, 50, rng.randrange(1, 200)]),
                void=rng.random() < 0.05,
                generated=rng.random() < 0.05,
                c0=bench.next_c0 + 2 * rng.choice([0, 0, 0, 1, 2]),
            )
        if not bench.matches and rng.random() < match_rate / 4:
            key = rng.choice(pool)
            kind = rng.choice(ALL_MATCHES)
            quantity = rng.choice([1, 5, 10, 25, 100, 0xFFFFFFFF]) if kind == MK_FILL else 0
            sent.append(bench.send_match(kind, key, quantity))
        await bench.step()
    await bench.run_until_idle()
    return sent


def match_outcomes(matches):
    """Count the matches of each kind by outcome, splitting unsolicited cancels by the pending request."""
    counts = {}
    for match in matches:
        if match.expected is None:
            continue
        found, applied, entry = match.expected
        outcome = "applied" if applied else "refused" if found else "not found"
        if match.kind == MK_CANCEL_UNSOL and applied:
            outcome = "closed" if entry.pending else "deleted"
        name = MATCH_NAMES[match.kind]
        counts.setdefault(name, {}).setdefault(outcome, 0)
        counts[name][outcome] += 1
    return counts


@cocotb.test()
async def test_random_stream(dut):
    """Random streams of order ops and matches on a small key pool, then a table scan."""
    bench = await new_bench(dut)
    rng = random.Random(int(os.environ.get("ORD_SEED", "7")))
    cycles = int(os.environ.get("ORD_RANDOM_CYCLES", "20000"))
    matches = []
    for pool_size in (6, 40):
        matches += await random_stream(bench, rng, cycles // 2, pool_size)
        bench.log.info("random stream on %d keys: %d order slots, %d matches, %d open orders",
                       pool_size, bench.stats["orders"], bench.stats["matches"], len(bench.model.entries))
    counts = match_outcomes(matches)
    for name, outcomes in counts.items():
        bench.log.info("%s: %s", name, outcomes)
    seen = counts.get(MATCH_NAMES[MK_CANCEL_UNSOL], {})
    bench.check(seen.get("closed", 0) + seen.get("deleted", 0) > 0, f"no unsolicited cancel applied: {seen}")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_duplicate_in_pipeline(dut):
    """A second new order on a key whose first new is still in the pipeline."""
    bench = await new_bench(dut)
    for index, accept in enumerate((True, False, True)):
        key = (5, 7000 + index)
        first = bench.send_order(OPK_NEW, key, accept=accept)
        second = bench.send_order(OPK_NEW, key)
        bench.send_order(OPK_CANCEL, key)
        await bench.run_until_idle()
        bench.check(second.status == (OST_DUPLICATE if accept else OST_OK),
                    f"second new on {key} after accept={accept}: status {second.status}")
        bench.log.info("new after new (first accepted %s): %d", accept, second.status)
        assert first.accepted == accept
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_forwarding_distances(dut):
    """Matches issued at every even distance before and after order ops on one key."""
    bench = await new_bench(dut)
    serial = 0
    for distance in range(-14, 16, 2):
        for kind in (MK_ACK_NEW, MK_FILL, MK_CANCEL_UNSOL, MK_REJ_NEW):
            serial += 1
            key = (9, 20000 + serial)
            await bench.step(30)
            bench.send_order(OPK_NEW, key, quantity=10)
            order = bench.send_order(OPK_CANCEL, key)
            issue = order.c0 + 12 + distance
            if issue == order.c0 + 12 or issue == order.c0 + 4:
                continue
            bench.send_match(kind, key, 4 if kind == MK_FILL else 0, at=issue - 2)
            await bench.run_until_idle()
        bench.log.info("distance %+d from a cancel behind a pending new done", distance)
    # Answers racing an accepted cancel, which a cancel-ack needs
    for distance in range(-14, 16, 2):
        for kind in (MK_CANCEL_ACK, MK_CANCEL_UNSOL, MK_REJ_CANCEL):
            serial += 1
            key = (10, 25000 + serial)
            await bench.step(30)
            bench.send_order(OPK_NEW, key, quantity=10)
            await bench.run_until_idle()
            bench.send_match(MK_ACK_NEW, key)
            await bench.run_until_idle()
            order = bench.send_order(OPK_CANCEL, key)
            issue = order.c0 + 12 + distance
            if issue == order.c0 + 12:
                continue
            bench.send_match(kind, key, at=issue - 2)
            await bench.run_until_idle()
        bench.log.info("distance %+d from an accepted cancel done", distance)
    # New orders racing unsolicited cancels that delete the same key
    for distance in range(-12, 14, 2):
        serial += 1
        key = (11, 30000 + serial)
        await bench.step(30)
        bench.send_order(OPK_NEW, key, quantity=10)
        await bench.run_until_idle()
        bench.send_match(MK_ACK_NEW, key)
        await bench.run_until_idle()
        order = bench.send_order(OPK_NEW, key, quantity=10)
        issue = order.c0 + 12 + distance
        if issue == order.c0 + 12:
            continue
        bench.send_match(MK_CANCEL_UNSOL, key, at=issue - 2)
        bench.send_match(MK_ACK_NEW, key, at=issue + 2)
        await bench.run_until_idle()
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_closed_orders(dut):
    """Fills that complete an order with a request pending close it until the answer."""
    bench = await new_bench(dut)
    cases = [
        (OPK_CANCEL, [MK_REJ_CANCEL]),
        (OPK_CANCEL, [MK_CANCEL_ACK]),
        (OPK_CANCEL, [MK_CANCEL_UNSOL, MK_REJ_CANCEL]),
        (OPK_REPLACE, [MK_REJ_REPLACE]),
        (OPK_REPLACE, [MK_ACK_REPLACE]),
        (OPK_REPLACE, [MK_CANCEL_UNSOL, MK_REJ_REPLACE]),
        (None, [MK_ACK_NEW]),
        (None, [MK_REJ_NEW]),
        (None, [MK_CANCEL_UNSOL, MK_ACK_NEW]),
    ]
    for index, (request, answers) in enumerate(cases):
        key = (12, 40000 + index)
        bench.send_order(OPK_NEW, key, quantity=10)
        await bench.run_until_idle()
        if request is not None:
            bench.send_match(MK_ACK_NEW, key)
            await bench.run_until_idle()
            bench.send_order(request, key, quantity=30)
            await bench.run_until_idle()
        bench.send_match(MK_FILL, key, 10)
        await bench.run_until_idle()
        entry = bench.model.entries.get(key)
        bench.check(entry is not None and entry.closed, f"{key} should be closed")
        # A cancel on a closed order is pending, a new one is a duplicate
        cancel = bench.send_order(OPK_CANCEL, key)
        duplicate = bench.send_order(OPK_NEW, key)
        bench.send_match(MK_FILL, key, 5)
        await bench.run_until_idle()
        bench.check(cancel.status == OST_PENDING and duplicate.status == OST_DUPLICATE,
                    f"closed {key}: cancel {cancel.status}, new {duplicate.status}")
        for answer in answers:
            bench.send_match(answer, key)
        await bench.run_until_idle()
        bench.log.info("closed order answered by %s: left %s", [MATCH_NAMES[a] for a in answers],
                       bench.model.entries.get(key))
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_cancel_kinds(dut):
    """Cancel-ack kind 2 needs a pending cancel, and kind 0 deletes an idle order or closes one with a request pending."""
    bench = await new_bench(dut)
    timeout = 3000
    bench.age_timeout = timeout
    keys = iter([(13, 45000 + index) for index in range(32)])

    async def order(request=None, acked=True, account=30):
        """A new order of 10 filled by 4, optionally acked, with one request accepted."""
        key = next(keys)
        bench.send_order(OPK_NEW, key, price=20, quantity=10, account=30)
        await bench.run_until_idle()
        if acked:
            bench.send_match(MK_ACK_NEW, key)
        bench.send_match(MK_FILL, key, 4)
        await bench.run_until_idle()
        message = None
        if request is not None:
            message = bench.send_order(request, key, price=22, quantity=20, account=account)
            await bench.run_until_idle()
            bench.check(message.status == OST_OK, f"request {request} on {key}: status {message.status}")
        return key, message

    async def answer(kind, key):
        match = bench.send_match(kind, key)
        await bench.run_until_idle()
        return match.result.get("applied")

    # Refuse kind 2 on orders with no cancel pending, then answer a real cancel
    for label, request, acked, reply in (
        ("pending new", None, False, MK_ACK_NEW),
        ("with no request", None, True, None),
        ("pending replace", OPK_REPLACE, True, MK_REJ_REPLACE),
    ):
        key, _ = await order(request, acked)
        applied = await answer(MK_CANCEL_ACK, key)
        bench.check(applied == 0 and key in bench.model.entries, f"kind 2 on order {key} {label}: applied {applied}")
        if reply is not None:
            await answer(reply, key)
        cancel = bench.send_order(OPK_CANCEL, key, account=30)
        await bench.run_until_idle()
        applied = await answer(MK_CANCEL_ACK, key)
        bench.check(cancel.status == OST_OK and applied == 1 and key not in bench.model.entries,
                    f"kind 2 after a cancel of {key}: cancel {cancel.status}, applied {applied}")
        bench.log.info("cancel-ack kind 2 on an order %s: refused, then applied after a cancel", label)

    # Delete on kind 0 with no request pending, which frees the key
    key, _ = await order()
    applied = await answer(MK_CANCEL_UNSOL, key)
    bench.check(applied == 1 and key not in bench.model.entries, f"kind 0 on idle order {key}: applied {applied}")
    again = bench.send_order(OPK_NEW, key, account=30)
    await bench.run_until_idle()
    bench.check(again.status == OST_OK, f"new on {key} after kind 0: status {again.status}")
    await answer(MK_ACK_NEW, key)
    bench.log.info("cancel-ack kind 0 on an idle order: deleted, key free again")

    # Close on kind 0 with a request pending, then delete on its answer
    for label, request, acked, reply in (
        ("cancel", OPK_CANCEL, True, MK_REJ_CANCEL),
        ("replace", OPK_REPLACE, True, MK_REJ_REPLACE),
        ("new", None, False, MK_ACK_NEW),
    ):
        key, _ = await order(request, acked)
        applied = await answer(MK_CANCEL_UNSOL, key)
        entry = bench.model.entries.get(key)
        bench.check(applied == 1 and entry is not None and entry.closed and entry.total == entry.executed == 4,
                    f"kind 0 on {key} pending {label}: applied {applied}, entry {entry}")
        cancel = bench.send_order(OPK_CANCEL, key)
        duplicate = bench.send_order(OPK_NEW, key)
        await bench.run_until_idle()
        bench.check(cancel.status == OST_PENDING and duplicate.status == OST_DUPLICATE,
                    f"closed {key}: cancel {cancel.status}, new {duplicate.status}")
        applied = await answer(reply, key)
        bench.check(applied == 1 and key not in bench.model.entries,
                    f"{MATCH_NAMES[reply]} of closed {key}: applied {applied}, left {bench.model.entries.get(key)}")
        bench.log.info("cancel-ack kind 0 with %s pending: closed, then deleted by %s", label, MATCH_NAMES[reply])

    # Reopen on the new terms when the replace is acked after kind 0
    key, _ = await order(OPK_REPLACE)
    await answer(MK_CANCEL_UNSOL, key)
    applied = await answer(MK_ACK_REPLACE, key)
    entry = bench.model.entries.get(key)
    bench.check(applied == 1 and entry is not None and not entry.closed and (entry.price, entry.total) == (22, 20),
                f"replace-ack after kind 0 on {key}: applied {applied}, entry {entry}")
    await answer(MK_CANCEL_UNSOL, key)

    # Leave one cancel unanswered after kind 0, so its age entry must expire
    key, silent = await order(OPK_CANCEL, account=31)
    await answer(MK_CANCEL_UNSOL, key)
    bench.scan_tables()
    await bench.step(timeout + 60)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED)
    deadline = silent.c0 + 16 + timeout + 1
    bench.check([fault.account for fault in expired] == [31], f"expiry events {expired}")
    bench.check(all(deadline <= fault.cycle <= deadline + 16 for fault in expired),
                f"cancel from {silent.c0} expired at {deadline}, events {expired}")
    bench.log.info("cancel left pending after kind 0: expiry events %s", expired)
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_replace_sizes(dut):
    """Replaces whose new total is below, at and above the executed quantity."""
    bench = await new_bench(dut)
    for index, new_total in enumerate((30, 59, 60, 61, 200)):
        key = (14, 50000 + index)
        bench.send_order(OPK_NEW, key, quantity=100, price=10)
        await bench.run_until_idle()
        bench.send_match(MK_ACK_NEW, key)
        bench.send_match(MK_FILL, key, 60)
        await bench.run_until_idle()
        replace = bench.send_order(OPK_REPLACE, key, quantity=new_total, price=12)
        await bench.run_until_idle()
        expected = OST_TOO_SMALL if new_total <= 60 else OST_OK
        bench.check(replace.status == expected, f"replace to {new_total} after 60 filled: {replace.status}")
        if replace.status == OST_OK:
            bench.send_match(MK_FILL, key, 1)
            bench.send_match(MK_ACK_REPLACE, key)
            await bench.run_until_idle()
        bench.log.info("replace to %d after fill of 60: status %d, left %s", new_total, replace.status,
                       bench.model.entries.get(key))
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_table_full(dut):
    """Keys chosen through the hash fill four candidate buckets: the next new key is full, nothing evicted."""
    bench = await new_bench(dut)
    base = (17, 0x1234_5678)
    keys = filling_keys(base, bench.session_w, bench.bucket_w)
    assert keys is not None, "no key sequence fills the candidate buckets at this size"
    target = buckets(base[0], base[1], bench.bucket_w)
    for key in keys:
        bench.send_order(OPK_NEW, key)
    waiting = bench.send_order(OPK_NEW, base)
    await bench.run_until_idle()
    held = [key for key, (bank, index, _) in bench.model.keys.where.items() if target[bank] == index]
    bench.log.info("%d keys sent, %d of them in the four candidate buckets of %s; the next new key got status %d",
                   len(keys), len(held), base, waiting.status)
    bench.check(len(held) == 16 and waiting.status == OST_FULL,
                f"{len(held)} ways held, new key status {waiting.status}")
    # Every accepted key is still found
    for key in keys:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    # Freeing one way of the target lets the waiting key in, and only one
    bench.send_match(MK_CANCEL_UNSOL, held[5])
    await bench.run_until_idle()
    retry = bench.send_order(OPK_NEW, base)
    other = [key for key in solve_keys(dict(enumerate(target)), bench.session_w, bench.bucket_w, 64)
             if key not in bench.model.entries and key != base]
    again = bench.send_order(OPK_NEW, other[0]) if other else None
    await bench.run_until_idle()
    bench.check(retry.status == OST_OK and (again is None or again.status == OST_FULL),
                f"after one delete: {retry.status}, then {again.status if again else None}")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_occupancy(dut):
    """Fill to NUM_ORDERS open orders and churn, counting table-full rejects."""
    bench = await new_bench(dut)
    rng = random.Random(11)
    churn = int(os.environ.get("ORD_CHURN", str(bench.num_orders)))
    for label, make_key in (
        ("random keys", lambda n: (rng.randrange(bench.num_sessions), rng.getrandbits(32))),
        ("sequential IDs per session", lambda n: (n % bench.num_sessions, n // bench.num_sessions)),
    ):
        serial = 0
        bench.stats["full"] = 0
        bench.stats["slot_full"] = 0
        open_keys = []
        # Fill
        while len(bench.model.entries) < bench.num_orders and serial < 2 * bench.num_orders:
            key = make_key(serial)
            serial += 1
            if key in bench.model.entries:
                continue
            message = bench.send_order(OPK_NEW, key)
            open_keys.append(key)
            await bench.step(8)
            if serial % 1024 == 0:
                bench.log.info("%s: %d sent, %d open, %d bucket-full rejects", label, serial,
                               len(bench.model.entries), bench.stats["full"])
        await bench.run_until_idle()
        fill_full = bench.stats["full"]
        # Churn at full occupancy: each delete is followed by a new key. No
        # order here is ever acked, so a reject of the new is what deletes it.
        open_keys = list(bench.model.entries)
        rng.shuffle(open_keys)
        for step in range(churn):
            victim = open_keys.pop()
            bench.send_match(MK_REJ_NEW, victim)
            key = make_key(serial)
            serial += 1
            while key in bench.model.entries:
                key = make_key(serial)
                serial += 1
            bench.send_order(OPK_NEW, key, c0=bench.cycle + 8)
            open_keys.insert(0, key)
            await bench.step(8)
        await bench.run_until_idle()
        bench.log.info(
            "OCCUPANCY %s, NUM_ORDERS %d: %d bucket-full rejects while filling to %d open orders, "
            "%d in %d churn steps at full occupancy (%d slot-full rejects)",
            label, bench.num_orders, fill_full, len(bench.model.entries),
            bench.stats["full"] - fill_full, churn, bench.stats["slot_full"])
        bench.scan_tables()
        # Empty the table for the next key pattern
        for key in list(bench.model.entries):
            bench.send_match(MK_REJ_NEW, key)
            await bench.step(4)
        await bench.run_until_idle()
    bench.finish()


def clean_word(code):
    return encode(code & 0xFFFFFFFF) == code


@cocotb.test()
async def test_ecc_data(dut):
    """Single-bit errors in order entries are corrected and written back; double-bit errors fail closed."""
    bench = await new_bench(dut)
    keys = [(20, 60000 + index) for index in range(4)]
    for key in keys:
        bench.send_order(OPK_NEW, key, quantity=40, price=25, account=33)
    await bench.run_until_idle()
    for key in keys:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    slots = {key: bench.slot_of(key)[0] for key in keys}
    ram = bench.data_ram()

    # Single-bit error in the price word, read by a fill
    start = bench.cycle
    await bench.flip(ram, slots[keys[0]], 3, [7])
    bench.send_match(MK_FILL, keys[0], 5)
    await bench.run_until_idle()
    word = bench.macro_word(ram, slots[keys[0]], 3).value.to_unsigned()
    single = bench.faults_of(CAUSE_ECC_SINGLE, TBL_ORDER, start)
    bench.check(clean_word(word) and word & 0xFFFFFFFF == 25, f"price word after write-back {word:#x}")
    bench.check(any(f.entry == slots[keys[0]] for f in single), f"no single-bit event for slot {slots[keys[0]]}: {single}")
    bench.log.info("single-bit error in slot %d: corrected, written back, %d event(s)", slots[keys[0]], len(single))

    # Single-bit error in a check bit, read by a cancel
    start = bench.cycle
    await bench.flip(ram, slots[keys[1]], 5, [35])
    bench.send_order(OPK_CANCEL, keys[1])
    await bench.run_until_idle()
    word = bench.macro_word(ram, slots[keys[1]], 5).value.to_unsigned()
    bench.check(clean_word(word), f"executed word after write-back {word:#x}")
    bench.check(bool(bench.faults_of(CAUSE_ECC_SINGLE, TBL_ORDER, start)), "no single-bit event for a check-bit error")

    # Double-bit error in the total: the order gets a table error, the match an error
    start = bench.cycle
    await bench.flip(ram, slots[keys[2]], 4, [1, 9])
    bench.send_order(OPK_CANCEL, keys[2], expect_error=True, account=33)
    bench.send_match(MK_FILL, keys[2], 5, expect={"found": 1, "applied": 0, "error": 1})
    await bench.run_until_idle()
    double = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER, start)
    bench.check(any(f.entry == slots[keys[2]] and f.account == 33 and not f.global_scope for f in double),
                f"double-bit events {double}")
    bench.log.info("double-bit error in slot %d: %d event(s), first %s", slots[keys[2]], len(double), double[:1])

    # Double-bit error in the session word: the key cannot be verified
    start = bench.cycle
    await bench.flip(ram, slots[keys[3]], 0, [2, 30])
    bench.send_order(OPK_NEW, keys[3], expect_error=True)
    bench.send_match(MK_CANCEL_UNSOL, keys[3], expect={"found": 0, "applied": 0, "error": 1})
    await bench.run_until_idle()
    double = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER, start)
    bench.check(any(f.entry == slots[keys[3]] for f in double), f"double-bit events {double}")

    # Both poisoned entries stay poisoned
    for key, column in ((keys[2], 4), (keys[3], 0)):
        word = bench.macro_word(ram, slots[key], column).value.to_unsigned()
        bench.check(not clean_word(word), f"slot {slots[key]} word {column} lost its poison")
    bench.finish()


@cocotb.test()
async def test_ecc_keys(dut):
    """Key way errors: single-bit ones are corrected by the lookup, double-bit ones fail closed."""
    bench = await new_bench(dut)
    keys = [(21, 61000 + index) for index in range(3)]
    for key in keys:
        bench.send_order(OPK_NEW, key)
    await bench.run_until_idle()
    where = {key: bench.slot_of(key) for key in keys}

    # Single-bit error in a clord word, read by a cancel lookup, which counts
    # it but leaves it to the walker
    start = bench.cycle
    _, bank, index, way = where[keys[0]]
    await bench.flip(bench.key_ram(bank), index, 2 * way, [12])
    bench.send_order(OPK_CANCEL, keys[0])
    await bench.run_until_idle()
    word = bench.macro_word(bench.key_ram(bank), index, 2 * way).value.to_unsigned()
    entry = bank << bench.bucket_w | index
    events = [f for f in bench.faults_of(CAUSE_ECC_SINGLE, TBL_ORDER_KEY, start) if f.entry == entry]
    bench.check(bool(events) and all(f.words == 1 for f in events), f"key single-bit events {events}")
    if len(events) == 1:
        bench.check(word != encode(keys[0][1]), "the cancel wrote back the word it corrected")
    await walker_pass(bench)
    word = bench.macro_word(bench.key_ram(bank), index, 2 * way).value.to_unsigned()
    bench.check(word == encode(keys[0][1]), f"clord word after the walker {word:#x}")
    bench.log.info("single-bit key error in bank %d bucket %d: counted by the cancel, rewritten by the walker",
                   bank, index)

    # Double-bit error in the valid and slot word: the key is lost to lookups
    start = bench.cycle
    _, bank, index, way = where[keys[1]]
    await bench.flip(bench.key_ram(bank), index, 2 * way + 1, [0, 31])
    bench.send_order(OPK_NEW, keys[1], expect_error=True)
    bench.send_match(MK_ACK_NEW, keys[1], expect={"found": 0, "applied": 0, "error": 1})
    await bench.run_until_idle()
    events = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, start)
    bench.check(any(f.global_scope for f in events), f"key double-bit events {events}")
    bench.log.info("double-bit key error in bank %d bucket %d: %d global event(s)", bank, index, len(events))
    bench.finish()


async def walker_pass(bench):
    """Step through one whole walker pass of the key buckets, with no other traffic."""
    await bench.step(3 * bench.num_orders)


def key_entry(bench, bank, index, ways=()):
    """Fault entry of an order-key error: bucket, bank and the mask of uncorrectable ways."""
    mask = sum(1 << way for way in ways)
    return mask << 16 | bank << bench.bucket_w | index


def fresh_keys(bench, constraints, count, used=()):
    """Keys whose bucket in each constrained bank is the given one."""
    keys = [key for key in solve_keys(constraints, bench.session_w, bench.bucket_w, 4 * count + len(used))
            if key not in used]
    assert len(keys) >= count, f"only {len(keys)} keys for {constraints}"
    return keys[:count]


@cocotb.test()
async def test_key_adjacent_inserts(dut):
    """New orders in adjacent order slots that share candidate buckets see each other's insert."""
    bench = await new_bench(dut)
    first = (3, 70001)
    first_buckets = buckets(*first, bench.bucket_w)
    second = fresh_keys(bench, {0: first_buckets[0]}, 1, used=[first])[0]
    second_buckets = buckets(*second, bench.bucket_w)
    third = fresh_keys(bench, {0: first_buckets[0], 1: second_buckets[1]}, 1, used=[first, second])[0]
    orders = [bench.send_order(OPK_NEW, key) for key in (first, second, third)]
    bench.log.info("orders at c0 %s, bank 0 bucket %d shared by all, bank 1 bucket %d by the last two",
                   [order.c0 for order in orders], first_buckets[0], second_buckets[1])
    await bench.run_until_idle()
    placed = [bench.model.keys.where[key] for key in (first, second, third)]
    bench.check([bank for bank, _, _ in placed] == [0, 1, 2], f"placements {placed}")
    for key, place in zip((first, second, third), placed):
        found = bench.slot_of(key)
        bench.check(found is not None and found[1:] == place, f"key {key} sits at {found}, model {place}")

    # A fourth key on the first key's bank 0 bucket and the others' empty buckets,
    # in the slot after a cancel of the first key
    fourth = fresh_keys(bench, {0: first_buckets[0]}, 1, used=[first, second, third])[0]
    bench.send_match(MK_ACK_NEW, first)
    await bench.run_until_idle()
    bench.send_order(OPK_CANCEL, first)
    late = bench.send_order(OPK_NEW, fourth)
    await bench.run_until_idle()
    bench.check(late.status == OST_OK, f"fourth order status {late.status}")
    bench.log.info("placements %s, fourth at %s", placed, bench.model.keys.where.get(fourth))
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_key_hit_after_insert(dut):
    """Matches and a cancel that look up a key before the new order's key write lands."""
    bench = await new_bench(dut)
    serial = 0
    for distance in (2, 4, 6, 8):
        for kind in (MK_ACK_NEW, MK_REJ_NEW, MK_FILL):
            serial += 1
            key = (12, 32000 + serial)
            await bench.step(20)
            new = bench.send_order(OPK_NEW, key, quantity=10)
            bench.send_match(kind, key, 10 if kind == MK_FILL else 0, at=new.c0 + 12 + distance - 2)
            cancel = bench.send_order(OPK_CANCEL, key)
            await bench.run_until_idle()
            bench.log.info("match %s issued %+d after the new order's c12: cancel status %d",
                           MATCH_NAMES[kind], distance, cancel.status)
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_key_errors_in_bucket(dut):
    """A single-bit error in the hit way next to an uncorrectable word in another way of the bucket."""
    bench = await new_bench(dut)
    key = (14, 34000)
    bench.send_order(OPK_NEW, key, account=14)
    await bench.run_until_idle()
    bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    slot, bank, index, way = bench.slot_of(key)
    bad_way = next(w for w in range(4) if w != way and bench.model.keys.bucket(bank, index)[w] is None)
    ram = bench.key_ram(bank)
    start = bench.cycle
    await bench.flip(ram, index, 2 * way + 1, [5])
    await bench.flip(ram, index, 2 * bad_way + 1, [2, 20])

    # The cancel finds its key and is applied; its read logs the bad way and counts nothing
    cancel = bench.send_order(OPK_CANCEL, key, account=14)
    await bench.run_until_idle()
    bench.check(cancel.status == OST_OK and cancel.error == 0, f"cancel status {cancel.status} error {cancel.error}")
    entry = key_entry(bench, bank, index, [bad_way])
    doubles = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, start)
    singles = bench.faults_of(CAUSE_ECC_SINGLE, TBL_ORDER_KEY, start)
    bench.check(bool(doubles) and all(f.entry == entry and f.global_scope for f in doubles),
                f"double-bit events {doubles}, expected entry {entry:#x}")
    bench.check(not singles, f"a read next to an uncorrectable word counted {singles}")
    clean = encode(slot | key[0] << 16 | 1 << 31)
    word = bench.macro_word(ram, index, 2 * way + 1).value.to_unsigned()
    if len(doubles) == 1:
        bench.check(word != clean, "the cancel wrote back its hit way")
    bench.log.info("cancel of %s in bank %d bucket %d way %d: %d double-bit event(s) naming way %d",
                   key, bank, index, way, len(doubles), bad_way)

    # The walker rewrites the corrected word, logs the bad way again and counts nothing
    await walker_pass(bench)
    word = bench.macro_word(ram, index, 2 * way + 1).value.to_unsigned()
    bench.check(word == clean, f"slot word after the walker {word:#x}")
    doubles = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, start)
    bench.check(len(doubles) >= 2 and all(f.entry == entry for f in doubles), f"double-bit events {doubles}")
    bench.check(not bench.faults_of(CAUSE_ECC_SINGLE, TBL_ORDER_KEY, start), "the walker counted next to a bad word")

    # Clearing the bad way ends the events
    response = await clear_way(bench, bank, index, bad_way, lambda _: bench.model.clear_way(bank, index, bad_way))
    bench.check(response is not None and response[1] == HST_ECC, f"clear of the bad way: {response}")
    after = bench.cycle
    await walker_pass(bench)
    bench.check(not bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, after), "events after the clear")
    bench.send_match(MK_CANCEL_ACK, key)
    await bench.run_until_idle()
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_key_error_banks(dut):
    """Uncorrectable words in two banks of one read: the lowest bank is logged first, the other after its clear."""
    bench = await new_bench(dut)
    index = 77
    start = bench.cycle
    await bench.flip(bench.key_ram(1), index, 2 * 1 + 1, [3, 9])
    await bench.flip(bench.key_ram(3), index, 2 * 0, [1, 30])
    await bench.flip(bench.key_ram(3), index, 2 * 2 + 1, [0, 7])
    low = key_entry(bench, 1, index, [1])
    high = key_entry(bench, 3, index, [0, 2])
    await walker_pass(bench)
    events = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, start)
    bench.check(bool(events) and all(f.entry == low for f in events), f"events {events}, expected entry {low:#x}")
    bench.log.info("walker reads of bucket %d logged %d time(s) as entry %#x", index, len(events), low)

    # The clear's own read leaves its way out and logs bank 3; later reads do the same
    cleared = bench.cycle
    response = await clear_way(bench, 1, index, 1, lambda _: bench.model.clear_way(1, index, 1))
    bench.check(response is not None and response[1] == HST_ECC, f"clear of bank 1 way 1: {response}")
    await walker_pass(bench)
    events = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, cleared)
    bench.check(bool(events) and all(f.entry == high for f in events), f"events {events}, expected entry {high:#x}")
    bench.log.info("after the clear, reads logged %d time(s) as entry %#x", len(events), high)

    for way in (0, 2):
        response = await clear_way(bench, 3, index, way, lambda _, way=way: bench.model.clear_way(3, index, way))
        bench.check(response is not None and response[1] == HST_ECC, f"clear of bank 3 way {way}: {response}")
    quiet = bench.cycle
    await walker_pass(bench)
    bench.check(not bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, quiet), "events after every clear")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_key_clear_pending(dut):
    """A match reads a bucket while a clear of its uncorrectable way is pending, and logs the way."""
    bench = await new_bench(dut)
    bank, index, way = 2, 130, 1
    reader = fresh_keys(bench, {bank: index}, 1)[0]
    await bench.flip(bench.key_ram(bank), index, 2 * way + 1, [4, 11])
    await bench.step(1)
    request = bench.host(HOP_CLEAR_WAY, (bank << bench.bucket_w) | index, TBL_ORDER_KEY, key=way,
                         on_response=lambda _: bench.model.clear_way(bank, index, way))
    await bench.step(1)
    sent = request["sent"]

    # The match takes the key port first, two cycles before the clear's own lookup
    lookup = sent + 2 + ((sent + 2) & 1)
    match = bench.send_match(MK_ACK_NEW, reader, at=sent + 2, expect={"found": 0, "applied": 0, "error": 1})
    for _ in range(60):
        await bench.step()
        if request["response"] is not None:
            break
    await bench.step(10)
    response = request["response"]
    bench.check(response is not None and response[1] == HST_ECC, f"clear response {response}")
    bench.check(match.issue == lookup + 2, f"match issued in {match.issue}, lookup expected in {lookup}")
    events = [f for f in bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, lookup + 2)
              if response is None or f.cycle <= response[0]]
    bench.check(len(events) == 1 and events[0].entry == key_entry(bench, bank, index, [way]),
                f"events while the clear was pending {events}")
    bench.log.info("match lookup in %d, clear response in %s, events %s", lookup, response and response[0], events)
    bench.finish()


@cocotb.test()
async def test_host(dut):
    """Host read and invalidate of order entries by slot."""
    bench = await new_bench(dut)
    key = (22, 62000)
    bench.send_order(OPK_NEW, key, price=77, quantity=66, instrument=123, side=1, account=44)
    await bench.run_until_idle()
    slot = bench.slot_of(key)[0]

    async def command(op, index, table=TBL_ORDER, wait=200):
        request = bench.host(op, index, table)
        for _ in range(wait):
            await bench.step()
            if request["response"] is not None:
                return request["response"]
        bench.host_request = None
        return None

    response = await command(HOP_READ, slot)
    words = [(response[2] >> (32 * index)) & 0xFFFFFFFF for index in range(8)] if response else []
    expected_words = [22 | 1 << 16 | 1 << 18 | 1 << 20, 62000, 123, 77, 66, 0, 0, 0]
    bench.check(response is not None and response[1] == HST_OK and words == expected_words,
                f"read of slot {slot}: {response and response[1]} {words}")
    for op, index, status in ((HOP_READ, bench.num_orders, HST_BAD_INDEX), (HOP_WRITE, slot, HST_BAD_COMMAND),
                              (HOP_INVALIDATE, (slot + 1) % bench.num_orders, HST_NOT_FOUND)):
        response = await command(op, index)
        bench.check(response is not None and response[1] == status, f"op {op} index {index}: {response}")
    response = await command(HOP_READ, slot, table=3, wait=60)
    bench.check(response is None, "a request for another table was answered")
    response = await command(HOP_INVALIDATE, slot)
    bench.check(response is not None and response[1] == HST_OK, f"invalidate: {response}")
    bench.model.delete(key)
    bench.send_match(MK_ACK_NEW, key)
    again = bench.send_order(OPK_NEW, key)
    await bench.run_until_idle()
    bench.check(again.status == OST_OK, f"new after invalidate: {again.status}")
    bench.log.info("host read, bad index, bad command, not found, foreign table and invalidate checked")
    bench.scan_tables()
    bench.finish()


async def clear_way(bench, bank, index, way, on_response=None, wait=200, settle=8):
    """Send a clear way for one key way, step until its response, then let its writes and events land."""
    request = bench.host(HOP_CLEAR_WAY, (bank << bench.bucket_w) | index, TBL_ORDER_KEY, key=way,
                         on_response=on_response)
    for _ in range(wait):
        await bench.step()
        if request["response"] is not None:
            await bench.step(settle)
            return request["response"]
    bench.host_request = None
    return None


def way_words(bench, bank, index, way):
    ram = bench.key_ram(bank)
    return [bench.macro_word(ram, index, 2 * way + word).value.to_unsigned() for word in range(2)]


@cocotb.test()
async def test_clear_way(dut):
    """Clear way on a clean way with a request pending, an empty way, bad indices and uncorrectable ways."""
    bench = await new_bench(dut)
    timeout = 400
    bench.age_timeout = timeout
    keys = [(26, 66000 + index) for index in range(4)]
    for key in keys:
        bench.send_order(OPK_NEW, key, account=7)
    await bench.run_until_idle()
    for key in keys[1:]:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    where = {key: bench.slot_of(key) for key in keys}
    start = bench.cycle

    # Clean way whose order still waits for its ack
    slot, bank, index, way = where[keys[0]]
    response = await clear_way(bench, bank, index, way, lambda _: bench.model.clear_way(bank, index, way))
    bench.check(response is not None and response[1] == HST_OK, f"clear of a clean way: {response}")
    bench.check(way_words(bench, bank, index, way) == [0, 0], f"cleared way holds {way_words(bench, bank, index, way)}")
    bench.check(all(word == 0 for word in bench.peek_entry(slot)), f"slot {slot} still holds {bench.peek_entry(slot)}")
    bench.send_match(MK_ACK_NEW, keys[0])
    again = bench.send_order(OPK_NEW, keys[0], account=7)
    await bench.run_until_idle()
    bench.check(again.status == OST_OK, f"new order after the clear: status {again.status}")
    bench.check(bench.slot_of(keys[0])[0] == slot, f"slot {slot} was not handed out again: {bench.slot_of(keys[0])}")
    bench.send_match(MK_ACK_NEW, keys[0])
    await bench.run_until_idle()
    bench.log.info("clean way bank %d bucket %d way %d cleared, slot %d freed and reused", bank, index, way, slot)

    # An empty way, then indices and ways outside the table
    response = await clear_way(bench, bank, index, 3, lambda _: bench.model.clear_way(bank, index, 3))
    bench.check(response is not None and response[1] == HST_OK, f"clear of an empty way: {response}")
    for label, request in (("bucket", (HOP_CLEAR_WAY, bench.num_orders // 2, 0)),
                           ("way", (HOP_CLEAR_WAY, index, 4)),
                           ("op", (HOP_READ, index, 0))):
        request = bench.host(request[0], request[1], TBL_ORDER_KEY, key=request[2])
        for _ in range(60):
            await bench.step()
            if request["response"] is not None:
                break
        want = HST_BAD_COMMAND if label == "op" else HST_BAD_INDEX
        bench.check(request["response"] is not None and request["response"][1] == want,
                    f"clear way with a bad {label}: {request['response']}")

    # Uncorrectable key word: the order goes, and single-bit errors in another bank are counted per word
    slot, bank, index, way = where[keys[1]]
    other = (bank + 1) % 4
    start_key = bench.cycle
    await bench.flip(bench.key_ram(bank), index, 2 * way, [3, 17])
    await bench.flip(bench.key_ram(other), index, 6, [5])
    await bench.flip(bench.key_ram(other), index, 7, [9])
    response = await clear_way(bench, bank, index, way, lambda _: bench.model.clear_way(bank, index, way))
    bench.check(response is not None and response[1] == HST_ECC, f"clear of a way with a bad key word: {response}")
    bench.check(way_words(bench, bank, index, way) == [0, 0], "way with a bad key word not cleared")
    bench.check(way_words(bench, other, index, 3) == [0, 0], f"bank {other} not corrected")
    doubles = bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, start_key)
    singles = bench.faults_of(CAUSE_ECC_SINGLE, TBL_ORDER_KEY, start_key)
    bench.check(not doubles, f"the clear reported the way it rewrote: {doubles}")
    bench.check([(f.entry, f.words) for f in singles] == [((other << bench.bucket_w) | index, 2)],
                f"corrected words of the clear's read: {singles}")
    bench.log.info("way with an uncorrectable key word cleared, order in slot %d deleted; %s", slot, singles)

    # Uncorrectable slot word: the slot is lost and logged
    slot, bank, index, way = where[keys[2]]
    start_key = bench.cycle
    await bench.flip(bench.key_ram(bank), index, 2 * way + 1, [0, 31])
    response = await clear_way(bench, bank, index, way,
                               lambda _: bench.model.clear_way(bank, index, way, slot_readable=False))
    bench.check(response is not None and response[1] == HST_ECC, f"clear of a way with a bad slot word: {response}")
    bench.check(way_words(bench, bank, index, way) == [0, 0], "way with a bad slot word not cleared")
    lost = bench.faults_of(CAUSE_SLOT_LOST, since=start_key)
    bench.check([(f.table, f.entry, f.global_scope) for f in lost] == [(TBL_ORDER_KEY, (bank << bench.bucket_w) | index, 0)],
                f"slot lost events {lost}")
    bench.check(not bench.faults_of(CAUSE_ECC_DOUBLE, TBL_ORDER_KEY, start_key), "the clear reported its own way")
    bench.log.info("way with an uncorrectable slot word cleared, slot %d lost: %s", slot, lost)

    # No request of a cleared order expires
    await bench.step(timeout + 40)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED, since=start)
    bench.check(not expired, f"expired requests after the clears: {expired}")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_clear_way_race(dut):
    """Clear way racing a cancel, a fill and a new order on the same bucket, at every offset."""
    bench = await new_bench(dut)
    timeout = 3000
    bench.age_timeout = timeout
    start = bench.cycle
    seen = {}
    for trial, delta in enumerate(range(-6, 8)):
        # A resting order, then its cancel and a fill around the clear of its way
        key = (27, 67000 + trial)
        bench.send_order(OPK_NEW, key, account=9, quantity=10)
        await bench.run_until_idle()
        bench.send_match(MK_ACK_NEW, key)
        await bench.run_until_idle()
        _, bank, index, way = bench.slot_of(key)
        cancel = bench.send_order(OPK_CANCEL, key, account=9)
        fill = bench.send_match(MK_FILL, key, 1, at=cancel.c0 + 13 + delta)
        await bench.step(cancel.c0 + 7 + delta - bench.cycle)
        cleared = []
        response = await clear_way(bench, bank, index, way,
                                   lambda _: cleared.append(bench.model.clear_way(bank, index, way)))
        await bench.run_until_idle()
        bench.check(response is not None and response[1] == HST_OK, f"trial {trial}: clear {response}")
        order_side = "cancel before" if cancel.status == OST_OK else "cancel after"
        bench.check(cancel.status in (OST_OK, OST_UNKNOWN), f"trial {trial}: cancel status {cancel.status}")
        fill_side = "fill before" if fill.expected and fill.expected[0] else "fill after"
        for name in (order_side, fill_side):
            seen[name] = seen.get(name, 0) + 1

        # A new order aimed at the very way being cleared
        fresh = (28, 68000 + trial)
        candidates, loads = bench.model.keys.loads(fresh)
        bank = loads.index(min(loads))
        index = candidates[bank]
        way = bench.model.keys.bucket(bank, index).index(None)
        new = bench.send_order(OPK_NEW, fresh, account=9)
        await bench.step(new.c0 + 7 + delta - bench.cycle)
        cleared = []
        response = await clear_way(bench, bank, index, way,
                                   lambda _: cleared.append(bench.model.clear_way(bank, index, way)))
        await bench.run_until_idle()
        bench.check(response is not None and response[1] == HST_OK, f"trial {trial}: clear {response}")
        name = "new inserted then cleared" if cleared == [fresh] else "new after"
        seen[name] = seen.get(name, 0) + 1
        bench.log.info("offset %+d: %s, %s, %s", delta, order_side, fill_side, name)

        # Answer what the clears left, so that only a request they failed to mark could expire
        for key, entry in list(bench.model.entries.items()):
            if entry.pending == PEND_NEW:
                bench.send_match(MK_ACK_NEW, key)
            elif entry.pending == PEND_CANCEL:
                bench.send_match(MK_CANCEL_ACK, key)
        await bench.run_until_idle()

    await bench.step(timeout + 40)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED, since=start)
    bench.check(not expired, f"expired requests: {expired}")
    bench.log.info("outcomes %s", seen)
    for name in ("cancel before", "cancel after", "fill before", "fill after", "new inserted then cleared", "new after"):
        bench.check(seen.get(name, 0) > 0, f"no trial saw {name}: {seen}")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_age(dut):
    """Unanswered requests raise AGE_EXPIRED for their account within 16 cycles of expiry."""
    bench = await new_bench(dut)
    timeout = 300
    bench.age_timeout = timeout
    answered = [(23, 63000 + index) for index in range(4)]
    silent = [(24, 64000 + index) for index in range(4)]
    messages = {}
    for index in range(4):
        messages[answered[index]] = bench.send_order(OPK_NEW, answered[index], account=5)
        messages[silent[index]] = bench.send_order(OPK_NEW, silent[index], account=6 + index)
    await bench.run_until_idle(extra=0)
    for key in answered:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    await bench.step(timeout + 40)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED)
    bench.check(sorted(f.account for f in expired) == [6, 7, 8, 9], f"expiry events {expired}")
    for fault in expired:
        key = silent[fault.account - 6]
        deadline = messages[key].c0 + 16 + timeout + 1
        bench.check(deadline <= fault.cycle <= deadline + 16, f"{key} expired at {deadline}, event in {fault.cycle}")
        bench.log.info("request of account %d expired in cycle %d, event %d cycles later", fault.account,
                       deadline, fault.cycle - deadline)
    # A cancel answered in time raises nothing, one left unanswered expires
    for key in answered[:2]:
        bench.send_order(OPK_CANCEL, key, account=5)
    await bench.run_until_idle()
    bench.send_match(MK_CANCEL_ACK, answered[0])
    await bench.step(timeout + 40)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED)
    bench.check(len(expired) == 5 and expired[-1].account == 5, f"expiry events after cancels {expired}")
    # With the timeout off, nothing is timed
    bench.age_timeout = 0
    bench.send_order(OPK_NEW, (25, 65000), account=12)
    await bench.run_until_idle()
    bench.age_timeout = 20
    await bench.step(100)
    bench.check(len(bench.faults_of(CAUSE_AGE_EXPIRED)) == 5, "a request sent with the age check off expired")
    bench.finish()


async def run_mass_cancel(bench, cycles, answer=None):
    """Step until the next mc_done or for cycles, answering each new generated cancel with answer.

    Returns the cycle of mc_done, or None, and the answers sent.
    """
    seen = len(bench.gc_pushes)
    done_count = len(bench.mc_done_cycles)
    answers = []
    for _ in range(cycles):
        await bench.step()
        if answer is not None:
            answers += [bench.send_match(answer, key) for _, key, _ in bench.gc_pushes[seen:]]
            seen = len(bench.gc_pushes)
        if len(bench.mc_done_cycles) > done_count:
            return bench.mc_done_cycles[-1], answers
    return None, answers


def check_done_after(bench, label, done, answers, sweep):
    """mc_done must follow the issue of every answer, by at most two walker passes."""
    issued = [match.issue for match in answers if match.issue is not None]
    bench.check(done is not None, f"{label}: no mc_done")
    bench.check(len(issued) == len(answers), f"{label}: {len(answers) - len(issued)} answers never issued")
    bench.check(all(match.result.get("applied") == 1 for match in answers),
                f"{label}: answers not applied {[(m.key, m.result.get('applied')) for m in answers]}")
    if done is not None and issued:
        last = max(issued)
        bench.check(last < done <= last + 2 * sweep + 40, f"{label}: last answer issued in {last}, mc_done in {done}")


@cocotb.test()
async def test_mass_cancel(dut):
    """Mass cancel marks every idle order of its scope once and completes only after the last answer."""
    bench = await new_bench(dut)
    rng = random.Random(5)
    sweep = 2 * bench.num_orders
    keys = [(session, 70000 + index) for session in (1, 2, 3) for index in range(12)]
    accounts = {key: 40 + key[0] % 2 for key in keys}
    for key in keys:
        bench.send_order(OPK_NEW, key, account=accounts[key], instrument=key[1] % 512, side=key[1] & 1)
    await bench.run_until_idle()
    # Leave a few of session 2 pending new
    waiting = [key for key in keys if key[0] == 2][:3]
    for key in keys:
        if key not in waiting:
            bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()

    # Complete after the next whole pass on a scope with no order
    start = bench.cycle
    bench.mass_cancel(1, 9)
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    bench.check(done is not None and done - start <= 2 * sweep + 40 and not bench.gc_pushes,
                f"empty scope from {start}: mc_done in {done}, pushed {bench.gc_pushes}")
    bench.log.info("empty session scope: done %s cycles after the command", done and done - start)

    # Cancel a session of idle orders, then answer the cancels late
    scope = (1, 3)
    members = bench.model.scope_keys(*scope)
    bench.mc_done_cycles.clear()
    bench.mass_cancel(*scope)
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    pushed = [key for _, key, _ in bench.gc_pushes]
    bench.check(sorted(pushed) == sorted(members), f"idle session pushed {pushed}, expected {members}")
    bench.check(done is None, f"idle session done in {done} with every generated cancel unanswered")
    answers = [bench.send_match(MK_CANCEL_ACK, key) for key in members[:-1]]
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    bench.check(done is None, f"idle session done in {done} with one generated cancel unanswered")
    answers.append(bench.send_match(MK_CANCEL_ACK, members[-1]))
    done, _ = await run_mass_cancel(bench, 3 * sweep)
    check_done_after(bench, "idle session", done, answers, sweep)
    bench.check(len(bench.mc_done_cycles) == 1 and not bench.model.scope_keys(*scope),
                f"mc_done in cycles {bench.mc_done_cycles}, left {bench.model.scope_keys(*scope)}")
    bench.log.info("idle session: %d cancels, last answer issued in %d, done in %s", len(pushed),
                   answers[-1].issue or 0, done)

    # Start a session scope with no room in the egress queue
    scope = (1, 2)
    members = bench.model.scope_keys(*scope)
    bench.gc_pushes.clear()
    bench.mc_done_cycles.clear()
    bench.gc_room = 0
    bench.mass_cancel(*scope)
    done, _ = await run_mass_cancel(bench, 3 * bench.num_orders)
    bench.check(not bench.gc_pushes and done is None, "marked or done without room")
    # A visit that finds no room leaves the order to the next pass, so allow two
    bench.gc_room = 2
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    pushed = [key for _, key, _ in bench.gc_pushes]
    bench.check(sorted(pushed) == sorted(set(members) - set(waiting)), f"pushed {pushed}")
    bench.check(done is None, "done with cancels unanswered and orders still pending new")

    # Ack the orders pending new, so the walker cancels them too
    for key in waiting:
        bench.send_match(MK_ACK_NEW, key)
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    pushed = [key for _, key, _ in bench.gc_pushes]
    bench.check(sorted(pushed) == sorted(members) and len(set(pushed)) == len(pushed), f"pushed {pushed}")
    bench.check(done is None, "done with every generated cancel unanswered")

    # Answer all but two, and close one of those with the exchange's own cancel
    late, closing = members[-2], members[-1]
    answers = [bench.send_match(MK_CANCEL_ACK, key) for key in members[:-2]]
    answers.append(bench.send_match(MK_CANCEL_UNSOL, closing))
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    entry = bench.model.entries.get(closing)
    bench.check(done is None and entry is not None and entry.closed and entry.pending == PEND_CANCEL,
                f"two cancels unanswered: mc_done in {done}, closed order {entry}")

    # Answer the last two, the closed order last
    answers.append(bench.send_match(MK_CANCEL_ACK, late))
    answers.append(bench.send_match(MK_REJ_CANCEL, closing))
    done, _ = await run_mass_cancel(bench, 3 * sweep)
    check_done_after(bench, "session scope", done, answers, sweep)
    bench.check(len(bench.mc_done_cycles) == 1 and not bench.model.scope_keys(*scope),
                f"mc_done in cycles {bench.mc_done_cycles}, left {bench.model.scope_keys(*scope)}")
    bench.log.info("session scope: %d cancels, last answer issued in %d, done in %s", len(pushed),
                   max(match.issue or 0 for match in answers), done)

    # Cancel an account while fills arrive, answering each cancel as it leaves
    scope = (2, 41)
    members = bench.model.scope_keys(*scope)
    bench.gc_pushes.clear()
    bench.mc_done_cycles.clear()
    bench.gc_room = 15
    bench.mass_cancel(*scope)
    for key in members:
        if rng.random() < 0.5:
            bench.send_match(MK_FILL, key, 1)
    done, answers = await run_mass_cancel(bench, 4 * sweep, answer=MK_CANCEL_ACK)
    await bench.run_until_idle()
    pushed = [key for _, key, _ in bench.gc_pushes]
    bench.check(sorted(pushed) == sorted(members), f"account scope pushed {pushed}, expected {members}")
    check_done_after(bench, "account scope", done, answers, sweep)
    bench.check(len(bench.mc_done_cycles) == 1 and not bench.model.scope_keys(*scope),
                f"mc_done in cycles {bench.mc_done_cycles}, left {bench.model.scope_keys(*scope)}")
    bench.log.info("account scope: %d cancels, done in cycle %s", len(pushed), done)

    # Cancel globally, leaving client cancels alone until they are answered
    idle = [(4, 71000 + index) for index in range(4)]
    cancelled = [(5, 71000 + index) for index in range(2)]
    for key in idle + cancelled:
        bench.send_order(OPK_NEW, key, account=42, quantity=10)
    await bench.run_until_idle()
    for key in idle + cancelled:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    for key in cancelled:
        bench.send_order(OPK_CANCEL, key, account=42)
    await bench.run_until_idle()
    bench.send_match(MK_FILL, cancelled[1], 10)
    await bench.run_until_idle()
    bench.check(bench.model.entries[cancelled[1]].closed, f"{cancelled[1]} should be closed")
    bench.gc_pushes.clear()
    bench.mc_done_cycles.clear()
    bench.mass_cancel(3, 0)
    done, answers = await run_mass_cancel(bench, 2 * sweep, answer=MK_CANCEL_ACK)
    pushed = [key for _, key, _ in bench.gc_pushes]
    bench.check(sorted(pushed) == sorted(idle), f"global scope pushed {pushed}, expected {idle}")
    bench.check(done is None, f"done in {done} with client cancels unanswered")
    answers += [bench.send_match(MK_CANCEL_ACK, key) for key in cancelled]
    done, _ = await run_mass_cancel(bench, 3 * sweep)
    check_done_after(bench, "global scope", done, answers, sweep)
    bench.check(len(bench.mc_done_cycles) == 1 and not bench.model.entries,
                f"mc_done in cycles {bench.mc_done_cycles}, left {list(bench.model.entries)}")
    bench.log.info("global scope: %d cancels, %d client cancels answered last, done in cycle %s", len(pushed),
                   len(cancelled), done)
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_mass_cancel_scopes(dut):
    """Scopes added while others run are served in the same passes, and an expired cancel holds none of them."""
    bench = await new_bench(dut)
    sweep = 2 * bench.num_orders
    timeout = 3000
    bench.age_timeout = timeout
    accounts = {1: 50, 2: 50, 3: 51, 4: 52, 5: 53}
    keys = [(session, 72000 + index) for session in accounts for index in range(5)]
    for key in keys:
        bench.send_order(OPK_NEW, key, account=accounts[key[0]], instrument=key[1] % 512)
    await bench.run_until_idle()
    for key in keys:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    silent = (3, 72002)

    # Request a session, then its account, then everything, a third of a pass apart
    requests = [(1, 1), (2, 50), (3, 0)]
    requested = {}
    answers = []
    seen = 0
    bench.gc_pushes.clear()
    bench.mc_done_cycles.clear()
    end = None
    while end is None or bench.cycle < end:
        if requests and (not requested or bench.cycle >= max(requested.values()) + sweep // 3):
            scope = requests.pop(0)
            bench.mass_cancel(*scope)
            bench.mc_scope = None
            requested[scope] = bench.cycle + 1
            bench.log.info("scope %d index %d requested in cycle %d", scope[0], scope[1], requested[scope])
        await bench.step()
        if (3, 0) in requested and bench.cycle == requested[(3, 0)] + 1:
            bench.check(int(dut.mc_session_pending.value) >> 1 & 1 and int(dut.mc_account_pending.value) >> 50 & 1
                        and int(dut.mc_kinds.value) == 7, "pending bits after the three requests")
        for _, key, _ in bench.gc_pushes[seen:]:
            if key != silent:
                answers.append(bench.send_match(MK_CANCEL_ACK, key))
        seen = len(bench.gc_pushes)
        if bench.mc_done_cycles and end is None:
            end = bench.cycle + 40
        if bench.cycle > max(requested.values()) + timeout + 6 * sweep:
            bench.check(False, "mass cancel did not finish")
            break

    # Check one cancel per order, with the narrowest requested scope
    pushed = [key for _, key, _ in bench.gc_pushes]
    bench.check(sorted(pushed) == sorted(keys), f"pushed {pushed}")
    for cycle, key, code in bench.gc_pushes:
        want = 1 if key[0] == 1 else 2 if accounts[key[0]] == 50 else 3
        bench.check(code == want, f"{key} cancelled with scope {code}, expected {want}")
        first = min(requested[scope] for scope in requested if
                    (scope[0] == 1 and scope[1] == key[0]) or (scope[0] == 2 and scope[1] == accounts[key[0]]) or
                    scope[0] == 3)
        bench.check(cycle > first, f"{key} cancelled in {cycle}, before its scope was requested in {first}")

    # Check completion once, a whole pass after the last request and after the expiry
    expired = bench.faults_of(CAUSE_AGE_EXPIRED)
    bench.check(len(expired) == 1 and expired[0].account == 51, f"expiry events {expired}")
    done = bench.mc_done_cycles[0] if bench.mc_done_cycles else None
    last_request = max(requested.values())
    bench.check(len(bench.mc_done_cycles) == 1, f"busy fell in cycles {bench.mc_done_cycles}")
    bench.check(done is not None and done >= last_request + sweep, f"done in {done}, last request {last_request}")
    if expired and done is not None:
        bench.check(expired[0].cycle < done <= expired[0].cycle + 2 * sweep + 40,
                    f"cancel expired in {expired[0].cycle}, done in {done}")
    entry = bench.model.entries.get(silent)
    bench.check(entry is not None and entry.pending == PEND_CANCEL and list(bench.model.entries) == [silent],
                f"left {list(bench.model.entries)}, silent order {entry}")
    bench.log.info("%d cancels, expiry in %s, done in %s", len(pushed), expired[0].cycle if expired else None, done)

    # Request the silent order's session again: it completes without a second cancel
    start = bench.cycle
    bench.mass_cancel(1, 3)
    bench.mc_scope = None
    bench.mc_done_cycles.clear()
    done, _ = await run_mass_cancel(bench, 2 * sweep + 40)
    bench.check(done is not None and len(bench.gc_pushes) == len(keys), f"second request from {start}: done {done}")
    bench.check(not int(dut.mc_busy.value) and int(dut.mc_kinds.value) == 0, "busy after the second request")

    # Answer the expired cancel late
    late = bench.send_match(MK_CANCEL_ACK, silent)
    await bench.run_until_idle()
    bench.check(late.result.get("applied") == 1 and not bench.model.entries, f"late answer {late.result}")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_mass_cancel_boundary(dut):
    """A request that reaches the walker in the boundary cycle still waits for an order committed just before it."""
    bench = await new_bench(dut)
    sweep = 2 * bench.num_orders
    last = bench.num_orders - 1
    lead = 16
    key = (6, 76000)

    # Find the walker issuing a slot a few read cycles short of the pass end
    while not (int(dut.walk_issue.value) and int(dut.walk_slot.value) == last - lead):
        await bench.step()
    bench.log.info("walker issued slot %d in cycle %d", last - lead, bench.cycle)

    # Take the read cycle of the last slot with a new order of the scope
    # The walker then issues the last slot one read cycle later, so the order
    # commits two cycles before the boundary, the latest an order can commit
    # before a kill written in the cycle before the boundary.
    order_issue = bench.cycle + 2 * lead
    message = bench.send_order(OPK_NEW, key, account=33, c0=order_issue - C_OP)
    bench.check(message.c0 + C_OP == order_issue, f"order op placed in {message.c0 + C_OP}, wanted {order_issue}")
    last_issue = order_issue + 2
    boundary = last_issue + 4
    await bench.step(last_issue - bench.cycle)
    bench.check(int(dut.walk_issue.value) and int(dut.walk_slot.value) == last,
                f"walker not issuing slot {last} in cycle {bench.cycle}")

    # Raise mc_valid in the boundary cycle
    await bench.step(boundary - 1 - bench.cycle)
    bench.mass_cancel(1, key[0])
    await bench.step()
    bench.check(int(dut.walk_done.value) == 1 and int(dut.mc_valid.value) == 1,
                f"mc_valid not in the boundary cycle {boundary}")
    bench.check(key in bench.model.entries, f"order {key} not in the table at the boundary")
    await bench.step()
    bench.check(int(dut.mc_session_pending.value) >> key[0] & 1, "session not pending after the boundary")
    slot = bench.slot_of(key)
    bench.log.info("order in data slot %s, committed in cycle %d, boundary in cycle %d",
                   slot and slot[0], order_issue + 4, boundary)

    # Hold the scope for a whole pass while the order waits for its answer
    done, _ = await run_mass_cancel(bench, sweep + 40)
    bench.check(done is None, f"scope done in {done} with order {key} pending new")
    bench.check(not bench.gc_pushes, f"generated cancel for an order pending new {bench.gc_pushes}")

    # Acknowledge the order, then answer its generated cancel
    answers = [bench.send_match(MK_ACK_NEW, key)]
    done, cancels = await run_mass_cancel(bench, 3 * sweep, answer=MK_CANCEL_ACK)
    answers += cancels
    pushed = [(pushed_key, code) for _, pushed_key, code in bench.gc_pushes]
    bench.check(pushed == [(key, 1)], f"generated cancels {pushed}, expected one for {key} with scope 1")
    check_done_after(bench, "boundary request", done, answers, sweep)
    bench.check(not bench.model.entries, f"left {list(bench.model.entries)}")
    bench.log.info("order cancelled in cycle %s, scope done in cycle %s",
                   bench.gc_pushes[0][0] if bench.gc_pushes else None, done)
    bench.finish()


@cocotb.test()
async def test_mass_cancel_boundary_restart(dut):
    """A pending scope restarted in the boundary cycle finishes one pass later than it would have."""
    bench = await new_bench(dut)
    sweep = 2 * bench.num_orders
    last = bench.num_orders - 1
    lead = 16
    session = 9

    # Request an empty session in the middle of a pass
    while not (int(dut.walk_issue.value) and int(dut.walk_slot.value) == last - lead):
        await bench.step()
    first_boundary = bench.cycle + 2 * lead + 4
    bench.mass_cancel(1, session)
    await bench.step(first_boundary - bench.cycle)
    bench.check(int(dut.walk_done.value) == 1, f"no walker op at X2 in the boundary cycle {first_boundary}")
    bench.check(not bench.mc_done_cycles, f"scope done in {bench.mc_done_cycles} in the pass of its request")

    # Restart it in the boundary at which it would be done
    boundary = first_boundary + sweep
    await bench.step(boundary - 1 - bench.cycle)
    bench.mass_cancel(1, session)
    await bench.step()
    bench.check(int(dut.walk_done.value) == 1 and int(dut.mc_valid.value) == 1,
                f"mc_valid not in the boundary cycle {boundary}")
    bench.log.info("session %d requested before cycle %d, restarted in boundary cycle %d",
                   session, first_boundary, boundary)

    # Expect it done at the end of the pass that starts at the restart
    done, _ = await run_mass_cancel(bench, 2 * sweep)
    bench.check(done == boundary + sweep + 1, f"restarted scope done in {done}, expected {boundary + sweep + 1}")
    bench.check(not bench.gc_pushes, f"generated cancels {bench.gc_pushes} for an empty scope")
    bench.log.info("restarted scope done in cycle %s", done)
    bench.finish()


@cocotb.test()
async def test_mass_cancel_boundary_poison(dut):
    """A request in the boundary cycle of a poisoned last slot waits until the slot reads cleanly."""
    bench = await new_bench(dut)
    sweep = 2 * bench.num_orders
    last = bench.num_orders - 1
    lead = 16
    session = 9
    await bench.flip(bench.data_ram(), last, 0, [2, 11])
    bench.log.info("double-bit error planted in the state word of slot %d", last)

    # Request a session in the boundary cycle that visits the poisoned slot
    while not (int(dut.walk_issue.value) and int(dut.walk_slot.value) == last - lead):
        await bench.step()
    boundary = bench.cycle + 2 * lead + 4
    await bench.step(boundary - 1 - bench.cycle)
    bench.mass_cancel(1, session)
    await bench.step()
    bench.check(int(dut.walk_done.value) == 1 and int(dut.walk_poison.value) == 1 and int(dut.mc_valid.value) == 1,
                f"mc_valid not in the boundary cycle {boundary} of the poisoned slot")

    # Hold the scope while the slot stays unreadable
    done, _ = await run_mass_cancel(bench, 2 * sweep + 40)
    bench.check(done is None and int(dut.mc_busy.value) == 1, f"done in {done} with slot {last} poisoned")
    bench.check(len(bench.faults_of(CAUSE_ECC_DOUBLE)) >= 2, "uncorrectable error of the walked slot not raised")

    # Restore the word, after which the scope finishes within two passes
    await bench.flip(bench.data_ram(), last, 0, [2, 11])
    start = bench.cycle
    done, _ = await run_mass_cancel(bench, 2 * sweep + 40)
    bench.check(done is not None and not bench.gc_pushes and int(dut.mc_session_pending.value) == 0,
                f"slot restored in {start}, done in {done}")
    bench.log.info("slot restored in cycle %d, scope done in cycle %s", start, done)
    bench.finish()


@cocotb.test()
async def test_mass_cancel_poison(dut):
    """A poisoned order entry holds every pending scope until a clear way removes it."""
    bench = await new_bench(dut)
    sweep = 2 * bench.num_orders
    keys = [(8, 74000 + index) for index in range(3)]
    for key in keys:
        bench.send_order(OPK_NEW, key, account=30)
    await bench.run_until_idle()
    for key in keys:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    slot, bank, index, way = bench.slot_of(keys[0])
    await bench.flip(bench.data_ram(), slot, 3, [2, 11])
    bench.log.info("double-bit error planted in the price word of slot %d", slot)

    # Request the poisoned order's session and an empty one
    bench.gc_pushes.clear()
    bench.mc_done_cycles.clear()
    bench.mass_cancel(1, 8)
    bench.mc_scope = None
    await bench.step(4)
    bench.mass_cancel(1, 9)
    bench.mc_scope = None
    done, _ = await run_mass_cancel(bench, 3 * sweep, answer=MK_CANCEL_ACK)
    pushed = sorted(key for _, key, _ in bench.gc_pushes)
    bench.check(pushed == sorted(keys[1:]), f"pushed {pushed}")
    bench.check(done is None and int(dut.mc_busy.value) == 1, f"done in {done} with a poisoned order in the table")

    # Remove the entry, after which both scopes finish within two passes
    response = await clear_way(bench, bank, index, way, lambda _: bench.model.clear_way(bank, index, way))
    bench.check(response is not None, "no response to the clear way")
    start = bench.cycle
    done, _ = await run_mass_cancel(bench, 2 * sweep + 40)
    bench.check(done is not None and int(dut.mc_busy.value) == 0 and int(dut.mc_session_pending.value) == 0,
                f"clear in {start}, done in {done}")
    bench.log.info("poisoned entry cleared in cycle %d, both scopes done in %s", start, done)
    bench.finish()


@cocotb.test()
async def test_age_off(dut):
    """A write of 0 to the timeout empties the age queue at once, and its requests never expire."""
    bench = await new_bench(dut)
    sweep = 2 * bench.num_orders
    timeout = 200
    bench.age_timeout = timeout
    keys = [(6, 73000 + index) for index in range(6)]
    for key in keys:
        bench.send_order(OPK_NEW, key, account=20)
    await bench.run_until_idle(extra=0)

    # Turn the check off for four cycles
    bench.age_timeout = 0
    await bench.step(4)
    bench.age_timeout = timeout
    await bench.step(4 * timeout)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED)
    bench.check(not expired, f"dropped requests expired: {expired}")

    # A mass cancel over those orders waits for their answers
    bench.gc_pushes.clear()
    bench.mc_done_cycles.clear()
    bench.mass_cancel(1, 6)
    done, _ = await run_mass_cancel(bench, 3 * sweep)
    bench.check(done is None and not bench.gc_pushes, f"done in {done} with new orders unanswered")
    for key in keys:
        bench.send_match(MK_ACK_NEW, key)
    done, _ = await run_mass_cancel(bench, 4 * sweep, answer=MK_CANCEL_ACK)
    bench.check(done is not None and not bench.model.entries, f"done in {done}, left {list(bench.model.entries)}")
    bench.check(not bench.faults_of(CAUSE_AGE_EXPIRED), "a request expired")
    bench.log.info("%d orders dropped from the queue, mass cancel done in %s", len(keys), done)
    bench.finish()


def age_index_of(bench, key):
    """Queue index and its valid bit in the order entry of a key, read by backdoor."""
    slot = bench.slot_of(key)[0]
    word = bench.peek_entry(slot)[2] & 0xFFFFFFFF
    return (word >> 16) & (bench.num_orders - 1), word >> 31


@cocotb.test()
async def test_age_off_late_answer(dut):
    """A late answer to a request dropped by a write of 0 leaves the newer request at its index timed."""
    bench = await new_bench(dut)
    timeout = 2000
    batch = 128
    bench.age_timeout = timeout
    dropped = [(30, 74000 + index) for index in range(3)]
    for key in dropped:
        bench.send_order(OPK_NEW, key, account=30)
    await bench.run_until_idle()

    # Drop the three requests, then push until the queue index wraps
    bench.age_timeout = 0
    await bench.step(4)
    bench.age_timeout = timeout
    await bench.step(4)
    pushes = bench.num_orders - len(dropped)
    serial = 0
    while pushes:
        keys = [(31 + (serial + index) % 8, 75000 + serial + index) for index in range(min(batch, (pushes + 1) // 2))]
        serial += len(keys)
        for key in keys:
            bench.send_order(OPK_NEW, key)
        await bench.run_until_idle(extra=0)
        for key in keys:
            bench.send_match(MK_ACK_NEW, key)
        await bench.run_until_idle(extra=0)
        pushes -= len(keys)
        cancelled = keys[:min(len(keys), pushes)]
        for key in cancelled:
            bench.send_order(OPK_CANCEL, key)
        await bench.run_until_idle(extra=0)
        for key in cancelled:
            bench.send_match(MK_CANCEL_ACK, key)
        await bench.run_until_idle(extra=0)
        pushes -= len(cancelled)
        bench.log.info("%d fillers pushed, %d pushes to go", serial, pushes)

    # Push three requests onto the indices of the dropped ones
    victims = [(39, 76000 + index) for index in range(3)]
    messages = [bench.send_order(OPK_NEW, key, account=40 + index) for index, key in enumerate(victims)]
    await bench.run_until_idle()
    for old, new in zip(dropped, victims):
        old_index, new_index = age_index_of(bench, old), age_index_of(bench, new)
        bench.check(old_index == new_index and new_index[1] == 1,
                    f"{new} holds queue index {new_index}, dropped {old} holds {old_index}")
    start = bench.cycle
    for key in dropped:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()

    # Each newer request must still expire
    await bench.step(timeout + 60)
    expired = bench.faults_of(CAUSE_AGE_EXPIRED)
    bench.check(sorted(f.account for f in expired) == [40, 41, 42], f"expiry events {expired}")
    for fault in expired:
        message = messages[fault.account - 40]
        deadline = message.c0 + 16 + timeout + 1
        bench.check(deadline <= fault.cycle <= deadline + 16,
                    f"{message.key} expired at {deadline}, event in {fault.cycle}")
    bench.log.info("late answers from cycle %d, expiry events %s", start, [(f.account, f.cycle) for f in expired])
    bench.finish()


@cocotb.test()
async def test_scrub(dut):
    """The walker corrects single-bit errors in idle entries and reports double-bit ones."""
    bench = await new_bench(dut)
    keys = [(26, 66000 + index) for index in range(3)]
    for key in keys:
        bench.send_order(OPK_NEW, key, account=50)
    await bench.run_until_idle()
    where = {key: bench.slot_of(key) for key in keys}
    start = bench.cycle
    await bench.flip(bench.data_ram(), where[keys[0]][0], 6, [3])
    _, bank, index, way = where[keys[1]]
    await bench.flip(bench.key_ram(bank), index, 2 * way, [17])
    await bench.flip(bench.data_ram(), where[keys[2]][0], 7, [4, 5])
    free_slot = (where[keys[0]][0] + 7) % bench.num_orders
    await bench.flip(bench.data_ram(), free_slot, 2, [0])
    await bench.step(3 * bench.num_orders)
    single = bench.faults_of(CAUSE_ECC_SINGLE, since=start)
    double = bench.faults_of(CAUSE_ECC_DOUBLE, since=start)
    bench.check(any(f.table == TBL_ORDER and f.entry == where[keys[0]][0] for f in single), f"data scrub {single}")
    bench.check(any(f.table == TBL_ORDER and f.entry == free_slot for f in single), f"free slot scrub {single}")
    bench.check(any(f.table == TBL_ORDER_KEY and f.entry == (bank << bench.bucket_w | index) for f in single),
                f"key scrub {single}")
    bench.check(any(f.table == TBL_ORDER and f.entry == where[keys[2]][0] and f.account == 50 for f in double),
                f"double-bit scrub {double}")
    for slot, column in ((where[keys[0]][0], 6), (free_slot, 2)):
        word = bench.macro_word(bench.data_ram(), slot, column).value.to_unsigned()
        bench.check(clean_word(word), f"slot {slot} word {column} not written back: {word:#x}")
    word = bench.macro_word(bench.key_ram(bank), index, 2 * way).value.to_unsigned()
    bench.check(clean_word(word), f"key word not written back: {word:#x}")
    bench.log.info("walker pass: %d single-bit and %d double-bit events", len(single), len(double))
    bench.finish()


@cocotb.test()
async def test_free_list_ecc(dut):
    """A double-bit error in the free-slot list loses that slot and nothing else."""
    bench = await new_bench(dut)
    # Right after the sweep the list hands out slots in order and holds two
    # of them ready, so word 6 is still in the RAM.
    lost_address = 6
    await bench.flip(bench.free_ram(), lost_address, 0, [1, 2])
    start = bench.cycle
    keys = [(27, 67000 + index) for index in range(12)]
    for key in keys:
        bench.send_order(OPK_NEW, key)
    await bench.run_until_idle()
    lost = bench.faults_of(CAUSE_SLOT_LOST, TBL_FREE_LIST, start)
    bench.check(len(lost) == 1 and lost[0].entry == lost_address, f"slot-lost events {lost}")
    slots = sorted(bench.slot_of(key)[0] for key in keys)
    bench.check(slots == [slot for slot in range(13) if slot != lost_address], f"slots handed out {slots}")
    bench.log.info("free-list word %d lost; slots handed out %s", lost_address, slots)
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_random_mass_cancel(dut):
    """Random order and match traffic while mass cancels of random scope run and the egress room varies."""
    bench = await new_bench(dut)
    rng = random.Random(int(os.environ.get("ORD_SEED", "7")) + 1)
    pool = [(rng.randrange(4), rng.getrandbits(32)) for _ in range(48)]
    accounts = {key: 10 + key[0] % 2 for key in pool}
    instruments = {key: rng.randrange(bench.num_instruments) for key in pool}
    # Leave room for a few mass cancels, each of two walker passes or more
    cycles = int(os.environ.get("ORD_RANDOM_CYCLES", "20000")) + 12 * bench.num_orders
    end = bench.cycle + cycles
    scope = None
    in_flight = set()
    done = 0
    while bench.cycle < end or scope is not None:
        quiet = bench.cycle >= end
        if scope is None and not quiet and bench.cycle > end - cycles + 600 and rng.random() < 0.01:
            scope = rng.choice([(1, rng.randrange(4)), (1, rng.randrange(4)), (2, rng.choice([10, 11])), (3, 0)])
            bench.mass_cancel(*scope)
            in_flight = {message.key for message in bench.messages.values()}
            states = [(entry.pending, entry.closed) for entry in bench.model.entries.values()
                      if bench.in_scope(entry, *scope)]
            bench.log.info("mass cancel scope %d index %d at cycle %d over %d orders, %d idle", scope[0], scope[1],
                           bench.cycle, len(states), states.count((0, False)))
        if scope is not None and not bench.mc_scope:
            # Skip orders sent before the command, which may still land behind the walker
            left = set(bench.model.scope_keys(*scope)) - in_flight
            bench.check(not left, f"mass cancel scope {scope} done in {bench.mc_done_cycles[-1]} with {left} open")
            bench.log.info("mass cancel scope %d index %d done in cycle %d", scope[0], scope[1],
                           bench.mc_done_cycles[-1])
            done += 1
            scope = None
        if rng.random() < 0.01:
            bench.gc_room = rng.choice([0, 1, 2, 4, 15, 15])
        if not quiet and bench.next_c0 <= bench.cycle + 4:
            key = rng.choice(pool)
            kind = rng.choice([OPK_NEW, OPK_NEW, OPK_NEW, OPK_CANCEL, OPK_REPLACE])
            entry = bench.model.entries.get(key)
            # The kill of the scope stops new orders and replaces behind the walker,
            # and client cancels of the scope are left out so the walker finds idle orders
            killed = scope is not None and bench.in_scope(
                entry or type("Key", (), {"session": key[0], "account": accounts[key]})(), *scope)
            if not killed:
                bench.send_order(kind, key, accept=rng.random() < 0.85, account=accounts[key],
                                 instrument=instruments[key], side=key[1] & 1, price=rng.randrange(1, 500),
                                 quantity=rng.choice([5, 10, 40]))
        if not bench.matches and rng.random() < 0.12:
            key = rng.choice(pool)
            entry = bench.model.entries.get(key)
            if quiet or scope is not None:
                # Only answer what is pending, so idle orders wait for the walker
                kind = rng.choice(PENDING_ANSWERS[entry.pending]) if entry is not None and entry.pending else None
            else:
                kind = rng.choice(ALL_MATCHES + [MK_ACK_NEW] * 4)
            if kind is not None:
                bench.send_match(kind, key, rng.choice([1, 5, 40]) if kind == MK_FILL else 0)
        if quiet and scope is not None:
            bench.gc_room = 15
        await bench.step()
        if bench.cycle > end + 20 * bench.num_orders:
            bench.check(False, f"mass cancel scope {scope} did not finish")
            break
    await bench.run_until_idle()
    bench.log.info("%d mass cancels finished, %d generated cancels, %d order slots, %d matches",
                   done, len(bench.gc_pushes), bench.stats["orders"], bench.stats["matches"])

    # Empty the table with a last global mass cancel, accepting every request
    bench.gc_room = 15
    bench.mass_cancel(3, 0)
    done_count = len(bench.mc_done_cycles)
    for _ in range(8 * bench.num_orders):
        if not bench.matches and bench.match_active is None and not bench.pending_results:
            pending = [(key, entry.pending) for key, entry in bench.model.entries.items() if entry.pending]
            if pending:
                bench.send_match(PENDING_ANSWERS[pending[0][1]][0], pending[0][0])
        await bench.step()
        if len(bench.mc_done_cycles) > done_count:
            break
    await bench.run_until_idle()
    last = bench.mc_done_cycles[done_count:]
    bench.check(last and not bench.model.entries,
                f"last global mass cancel: mc_done {last}, left {list(bench.model.entries)}")
    bench.log.info("last global mass cancel done in cycle %s", last)
    bench.check(done > 0, "no mass cancel ran")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in the middle of traffic empties every table, and the unit works after the new sweep."""
    bench = await new_bench(dut)
    rng = random.Random(3)
    pool = [random_key(rng, bench.num_sessions) for _ in range(20)]
    end = bench.cycle + 1500
    while bench.cycle < end:
        if bench.next_c0 <= bench.cycle + 4:
            bench.send_order(rng.choice([OPK_NEW, OPK_NEW, OPK_CANCEL]), rng.choice(pool))
        if not bench.matches and rng.random() < 0.1:
            bench.send_match(rng.choice(ALL_MATCHES), rng.choice(pool), 3)
        await bench.step()
    held = len(bench.model.entries)
    bench.mass_cancel(3, 0)
    await bench.step(3)
    bench.log.info("reset with %d orders held, ops and a mass cancel in flight", held)
    await bench.reset()
    bench.check(not bench.gc_pushes or bench.gc_pushes[-1][0] < 10, "generated cancel after reset")
    bench.check(int(dut.init_done.value) == 1, "init not done")
    # An order right at the first admission slot after the sweep
    key = pool[0]
    first = bench.send_order(OPK_NEW, key)
    bench.send_match(MK_ACK_NEW, pool[1])
    await bench.run_until_idle()
    bench.check(first.status == OST_OK, f"first new after reset: {first.status}")
    bench.scan_tables()
    bench.finish()


@cocotb.test()
async def test_age_lost(dut):
    """A queued request lost to a double-bit error, or to a full queue, raises a global AGE_LOST."""
    bench = await new_bench(dut)
    bench.age_timeout = 100000
    keys = [(28, 68000 + index) for index in range(6)]
    for key in keys:
        bench.send_order(OPK_NEW, key, account=3)
    await bench.run_until_idle()
    # Entries 0 and 1 wait in the head registers, the rest stay in the RAM
    start = bench.cycle
    await bench.flip(bench.age_ram(), 3, 0, [4, 20])
    for key in keys[:3]:
        bench.send_match(MK_ACK_NEW, key)
    await bench.run_until_idle()
    lost = bench.faults_of(CAUSE_AGE_LOST, TBL_AGE, start)
    bench.check(len(lost) == 1 and lost[0].global_scope and lost[0].entry == 3, f"age-lost events {lost}")
    bench.log.info("double-bit error in age entry 3: %s", lost)
    # Entries 4 and 5 are still queued; fill the rest, then one push is lost
    depth = bench.num_orders // 2
    queued = 2
    start = bench.cycle
    for serial in range(depth - queued):
        bench.send_order(OPK_NEW, (29, serial), account=4)
        await bench.step(8)
    await bench.run_until_idle()
    bench.check(not bench.faults_of(CAUSE_AGE_LOST, TBL_AGE, start), "age-lost event before the queue was full")
    bench.send_order(OPK_CANCEL, (29, 0), account=4)
    bench.send_match(MK_ACK_NEW, (29, 1))
    bench.send_order(OPK_CANCEL, (29, 1), account=4)
    await bench.run_until_idle()
    lost = bench.faults_of(CAUSE_AGE_LOST, TBL_AGE, start)
    bench.check(len(lost) == 1 and lost[0].global_scope, f"full-queue events {lost}")
    bench.log.info("queue of %d entries full after %d more pushes: %s", depth, depth - queued, lost)
    bench.finish()


@cocotb.test()
async def test_list_scrub(dut):
    """The free-slot list and age queue scrubbers correct single-bit errors and drop only live double-bit words."""
    bench = await new_bench(dut)
    scrub_interval = 16
    free_depth = bench.num_orders
    age_depth = bench.num_orders // 2
    bench.age_timeout = 1 << 20

    # Hold a backlog of unanswered new orders, so the age queue head waits
    # on its first entry and every later entry stays in the RAM.
    backlog = [(31, 90000 + index) for index in range(256)]
    for key in backlog:
        bench.send_order(OPK_NEW, key, account=5)
        await bench.step(8)
    await bench.run_until_idle()
    start = bench.cycle
    scrubbed = (start - bench.init_done_cycle) // scrub_interval
    bench.log.info("backlog of %d orders open at cycle %d, scrub pointers near word %d", len(backlog), start,
                   scrubbed)

    # Plant errors ahead of and behind the scrub pointers, in live and dead words
    free_live = len(backlog) + 2
    plants = [
        ("free", 1000, [5], True),
        ("free", 3000, [30], True),
        ("free", 240, [0], False),
        ("free", 1100, [3, 9], True),
        ("free", 250, [1, 33], False),
        ("age", 200, [7], True),
        ("age", 10, [36], True),
        ("age", 1, [12], False),
        ("age", 1500, [2], False),
        ("age", 230, [4, 20], True),
        ("age", 1800, [6, 21], False),
    ]
    original = {}
    for table, address, bits, live in plants:
        ram = bench.free_ram() if table == "free" else bench.age_ram()
        original[(table, address)] = bench.macro_word(ram, address, 0).value.to_unsigned()
        await bench.flip(ram, address, 0, bits)
        expected_live = free_live <= address if table == "free" else 2 <= address < len(backlog)
        assert expected_live == live, f"{table} word {address} planted as live={live}"
    bench.log.info("planted %d errors at cycle %d", len(plants), bench.cycle)

    # Read a corrected word back soon after its event, before traffic reuses it
    corrected = {}

    def read_back(cycle):
        for table, address, bits, _ in plants:
            if len(bits) != 1 or (table, address) in corrected:
                continue
            code = TBL_FREE_LIST if table == "free" else TBL_AGE
            events = [f for f in bench.faults_of(CAUSE_ECC_SINGLE, code, start) if f.entry == address]
            if events and cycle >= events[0].cycle + 16:
                ram = bench.free_ram() if table == "free" else bench.age_ram()
                corrected[(table, address)] = bench.macro_word(ram, address, 0).value.to_unsigned()

    # Run orders and matches at the rated load, one in four orders accepted
    # so the held age queue does not fill within the run.
    serial = 0
    open_orders = deque()
    answered = False
    end = start + free_depth * scrub_interval + 2000
    while bench.cycle < end:
        if bench.next_c0 <= bench.cycle + 4:
            serial += 1
            key = (32 + serial % 8, 100000 + serial)
            accept = serial % 4 == 0
            bench.send_order(OPK_NEW, key, account=6, quantity=10, accept=accept)
            if accept:
                open_orders.append([key, MK_ACK_NEW])
        if not answered and bench.cycle >= start + age_depth * scrub_interval + 1000:
            # Answer the backlog except the order whose age word was lost
            answered = True
            for index, key in enumerate(backlog):
                if index != 230:
                    bench.send_match(MK_ACK_NEW, key)
            bench.log.info("backlog answered from cycle %d", bench.cycle)
        if not bench.matches and bench.match_active is None and bench.cycle % 8 == 0:
            if open_orders and bench.model.entries.get(open_orders[0][0]) is not None:
                key, kind = open_orders.popleft()
                if kind == MK_ACK_NEW:
                    bench.send_match(MK_ACK_NEW, key)
                    open_orders.append([key, MK_FILL])
                else:
                    bench.send_match(MK_FILL, key, 10)
            else:
                bench.send_match(MK_FILL, (40, bench.cycle), 1)
        await bench.step()
        read_back(bench.cycle)
        if (bench.cycle - start) % 8192 == 0:
            bench.log.info("cycle %d: %d order slots, %d matches, %d open orders, %d fault events",
                           bench.cycle, bench.stats["orders"], bench.stats["matches"], len(bench.model.entries),
                           len(bench.faults))
    await bench.run_until_idle()

    # Check each planted error against its fault event and the stored word
    for table, address, bits, live in plants:
        code = TBL_FREE_LIST if table == "free" else TBL_AGE
        depth = free_depth if table == "free" else age_depth
        events = [f for f in bench.faults if f.table == code and f.entry == address and f.cycle >= start]
        if len(bits) == 1:
            single = [f for f in events if f.cause == CAUSE_ECC_SINGLE]
            bench.check(single and single[0].cycle <= start + depth * scrub_interval + 64,
                        f"{table} word {address}: single-bit events {single}")
            word = corrected.get((table, address))
            bench.check(word == original[(table, address)],
                        f"{table} word {address} read back as {word}, was {original[(table, address)]:#x}")
            bench.log.info("%s word %d corrected, event in cycle %s", table, address,
                           single[0].cycle if single else None)
        else:
            cause = CAUSE_SLOT_LOST if table == "free" else CAUSE_AGE_LOST
            lost = [f for f in events if f.cause == cause]
            if live:
                bench.check(len(lost) == 1 and lost[0].cycle <= start + depth * scrub_interval + 64,
                            f"{table} word {address} live double-bit events {events}")
            else:
                bench.check(not events, f"{table} word {address} dead double-bit events {events}")
            bench.log.info("%s word %d double-bit (live %s): events %s", table, address, live, events)

    # Nothing else is lost or reported
    planted = {(TBL_FREE_LIST if table == "free" else TBL_AGE, address) for table, address, _, _ in plants}
    stray = [f for f in bench.faults if f.cycle >= start and f.cause != CAUSE_AGE_EXPIRED and
             (f.table, f.entry) not in planted]
    bench.check(not stray, f"unexpected fault events {stray}")
    bench.check(len(bench.faults_of(CAUSE_SLOT_LOST, since=start)) == 1, "slot-lost events other than word 1100")
    bench.check(len(bench.faults_of(CAUSE_AGE_LOST, since=start)) == 1, "age-lost events other than word 230")
    bench.check(not bench.faults_of(CAUSE_AGE_EXPIRED, since=start), "age expiry during the run")
    bench.log.info("%d order slots, %d matches, %d open orders at the end", bench.stats["orders"],
                   bench.stats["matches"], len(bench.model.entries))
    bench.scan_tables()
    bench.finish()
