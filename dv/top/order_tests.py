"""Order table races, replaces, exchange rejects and recovery."""

from collections import deque

import cocotb

from fault_tests import DATA_MASK, Backdoor, Checks, FaultPlan, changed_ways, key_image, outcome
from harness import Instrument, build_sizes, bring_up, standard_config
from model import messages as msg
from model.ptr_model import KEY_BUCKET_BITS, PtrModel, key_buckets
from traffic import Client, Exchange, ExchangeOrder

RACE_OFFSETS = range(-8, 18, 2)

# Session 7, client order ID 1000, at 4,096 and 32,768 orders
HASH_EXAMPLE = {4096: [382, 60, 275, 186], 32768: [3966, 1596, 3859, 3770]}
FULL_TARGET = (5, 0x2468)


def forwarded(tb, session, clord, type_):
    for frame in tb.epoch.outputs["m_exch"]:
        message = msg.decode(frame.data)
        if (message.session, message.clord, message.type) == (session, clord, type_) and not frame.generated:
            return True
    return False


async def recover_command(tb, value):
    await tb.write(msg.REG_RECOVER_CMD, value)
    await tb.wait_idle()
    return await tb.read(msg.REG_RECOVER_STATUS)


@cocotb.test()
async def order_lifecycle(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=60)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    async def step(message):
        if message.type in msg.FEEDBACK_TYPES:
            exchange.send(message)
        else:
            client.send(message)
        await tb.drain()

    # New, ack, partial fill, cancel, cancel-ack
    new = client.new(1, 1, msg.BUY, 40, 100)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(exchange.feedback(msg.FILL, book, price=40, quantity=30))
    await step(client.cancel(1, new.clord))
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL))

    # New, ack, replace, replace ack, fills to completion
    new = client.new(2, 1, msg.SELL, 40, 100)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(client.replace(2, new.clord, 1, msg.SELL, 41, 120))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))
    await step(exchange.feedback(msg.FILL, book, price=41, quantity=70))
    await step(exchange.feedback(msg.FILL, book, price=42, quantity=50))

    # The exchange cancels on its own while a replace is pending: the order
    # closes, a client cancel finds the request pending, and the exchange's
    # reject of the replace releases the new reservation and deletes it
    new = client.new(3, 1, msg.BUY, 40, 100)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(client.replace(3, new.clord, 1, msg.BUY, 39, 80))
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=0))
    await step(client.cancel(3, new.clord))
    await step(exchange.feedback(msg.EXCH_REJECT, book, kind=msg.KIND_REPLACE))

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def duplicate_in_pipeline(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=4)
    config.instruments[2] = Instrument(max_quantity=100)
    tb = await bring_up(dut, config, seed=61)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Same ID twice, back to back, and on another session
    client.send(client.new(1, 1, msg.BUY, 100, 10, clord=77))
    client.send(client.new(1, 1, msg.BUY, 100, 10, clord=77))
    client.send(client.new(2, 1, msg.BUY, 100, 10, clord=77))

    # A rejected order leaves no entry behind
    client.send(client.new(1, 2, msg.BUY, 100, 500, clord=78))
    client.send(client.new(1, 2, msg.BUY, 100, 50, clord=78))

    # Three in a row
    for _ in range(3):
        client.send(client.new(3, 1, msg.SELL, 100, 10, clord=79))
    await tb.drain()

    # Reuse an ID just as the exchange rejects its first use
    for offset in range(-6, 20, 2):
        clord = 1000 + offset
        first = client.send(client.new(1, 0, msg.BUY, 100, 5, clord=clord))
        await tb.drain()
        start = tb.cycle + 40
        start += start & 1
        reject = exchange.feedback(msg.EXCH_REJECT, ExchangeOrder(first), kind=msg.KIND_NEW)
        reject_task = cocotb.start_soon(tb.send_feedback_at(reject.encode(), start - offset))
        await client.send_at(client.new(1, 0, msg.BUY, 100, 5, clord=clord), start)
        await reject_task
        await tb.drain()
        measured = tb.epoch.feedback[-1].first - tb.epoch.orders[-1].first
        outcome = "forwarded" if tb.epoch.outputs["m_exch"][-1].first > tb.epoch.orders[-1].first else "rejected"
        tb.log.info("ID %d reused with the exchange reject's first beat %d cycles after its c0: %s",
                    clord, measured, outcome)
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def replace_vs_executed(dut):
    config = standard_config(sessions=5, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=62)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    async def step(*messages):
        for message in messages:
            if message.type in msg.FEEDBACK_TYPES:
                exchange.send(message)
            else:
                client.send(message)
        await tb.drain()

    def open_order(session):
        return client.new(session, 1, msg.BUY, 10, 200)

    # Replace below, equal to and above the executed quantity, then a fill that completes it
    new = open_order(1)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=60))
    await step(client.replace(1, new.clord, 1, msg.BUY, 10, 50))
    await step(client.replace(1, new.clord, 1, msg.BUY, 10, 60))
    await step(client.replace(1, new.clord, 1, msg.BUY, 10, 100))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=50))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))
    await step(client.cancel(1, new.clord))

    # Fill during the pending replace leaves some of the new total open
    new = open_order(2)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=60))
    await step(client.replace(2, new.clord, 1, msg.BUY, 12, 150))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=30))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))
    book.price = 12
    await step(exchange.feedback(msg.FILL, book, price=12, quantity=60))

    # Fill during the pending replace reaches the new total exactly
    new = open_order(3)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=60))
    await step(client.replace(3, new.clord, 1, msg.BUY, 11, 100))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=40))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))

    # Full fill during the pending replace, then the exchange rejects the replace
    new = open_order(4)
    book = ExchangeOrder(new)
    await step(new)
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await step(client.replace(4, new.clord, 1, msg.BUY, 10, 300))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=200))
    await step(exchange.feedback(msg.EXCH_REJECT, book, kind=msg.KIND_REPLACE))
    await step(client.cancel(4, new.clord))

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def replace_mismatch(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=4)
    tb = await bring_up(dut, config, seed=67)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    async def step(*messages):
        for message in messages:
            if message.type in msg.FEEDBACK_TYPES:
                exchange.send(message)
            else:
                client.send(message)
        await tb.drain()

    # Open and acknowledge a buy on instrument 1 and a sell on instrument 2
    buy = client.new(1, 1, msg.BUY, 40, 100)
    sell = client.new(2, 2, msg.SELL, 50, 80)
    books = [ExchangeOrder(buy), ExchangeOrder(sell)]
    await step(buy, sell)
    await step(*(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW) for book in books))
    tb.log.info("two orders open and acknowledged by cycle %d", tb.cycle)

    # Replace each with another instrument, the other side, or both, one at a time
    refused = [
        client.replace(1, buy.clord, 2, msg.BUY, 40, 120),
        client.replace(1, buy.clord, 1, msg.SELL, 40, 120),
        client.replace(2, sell.clord, 3, msg.BUY, 50, 90),
    ]
    for message in refused:
        await step(message)

    # Send two refused replaces back to back, then matching ones that are forwarded
    await step(client.replace(1, buy.clord, 3, msg.BUY, 40, 120), client.replace(2, sell.clord, 2, msg.BUY, 50, 90))
    await step(client.replace(1, buy.clord, 1, msg.BUY, 41, 120), client.replace(2, sell.clord, 2, msg.SELL, 49, 90))

    results = [outcome(tb, message) for message in refused]
    tb.log.info("replaces with other terms: %s", results)
    assert results == [msg.REPLACE_MISMATCH] * len(refused), f"replaces with other terms gave {results}"
    assert forwarded(tb, 1, buy.clord, msg.REPLACE) and forwarded(tb, 2, sell.clord, msg.REPLACE), \
        "a replace with matching terms was not forwarded"

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def cancel_replace_race(dut):
    config = standard_config(sessions=2 * len(RACE_OFFSETS) + 1, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=63)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    outcomes = []

    # Race a cancel or replace against a full fill at each offset, each on its own account
    trials = [(kind, offset) for kind in ("cancel", "replace") for offset in RACE_OFFSETS]
    for session, (kind, offset) in enumerate(trials, start=1):
        new = client.send(client.new(session, 1, msg.SELL, 10, 100))
        book = ExchangeOrder(new)
        await tb.drain()
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        await tb.drain()
        start = tb.cycle + 40
        start += start & 1
        if kind == "cancel":
            request = client.cancel(session, new.clord)
        else:
            request = client.replace(session, new.clord, 1, msg.SELL, 11, 150)
        fill = exchange.feedback(msg.FILL, book, price=10, quantity=100)
        fill_task = cocotb.start_soon(tb.send_feedback_at(fill.encode(), start + offset))
        await client.send_at(request, start)
        await fill_task
        await tb.drain()
        measured = tb.epoch.feedback[-1].first - tb.epoch.orders[-1].first

        # The exchange has filled the order, so it rejects whatever request reached it
        if forwarded(tb, session, new.clord, request.type):
            answer = msg.KIND_CANCEL if kind == "cancel" else msg.KIND_REPLACE
            exchange.send(exchange.feedback(msg.EXCH_REJECT, book, kind=answer))
            await tb.drain()
            outcomes.append((kind, measured, "forwarded"))
        else:
            outcomes.append((kind, measured, "rejected"))
    for kind, measured, outcome in outcomes:
        tb.log.info("%s with the fill's first beat %d cycles after its c0: %s", kind, measured, outcome)
    faults = await tb.read(msg.REG_COUNTERS + 4 * msg.COUNTER_NAMES.index("CNT_FAULTS"))
    tb.log.info("CNT_FAULTS reads %d after the races", faults)
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def exchange_reject_new(dut):
    config = standard_config(sessions=4, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=64)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # The exchange rejects a new order, and its ID can be used again
    first = client.send(client.new(1, 1, msg.BUY, 20, 50, clord=500))
    await tb.drain()
    exchange.send(exchange.feedback(msg.EXCH_REJECT, ExchangeOrder(first), kind=msg.KIND_NEW))
    await tb.drain()
    second = client.send(client.new(1, 1, msg.BUY, 20, 50, clord=500))
    await tb.drain()
    exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(second), kind=msg.KIND_NEW))
    await tb.drain()

    # A reject of an order that is no longer pending new is a fault
    exchange.send(exchange.feedback(msg.EXCH_REJECT, ExchangeOrder(second), kind=msg.KIND_NEW))
    await tb.drain()
    await tb.cycles(40)
    client.send(client.new(1, 1, msg.BUY, 20, 5))
    client.send(client.cancel(1, 500))
    client.send(client.new(2, 1, msg.BUY, 20, 5))
    await tb.drain()

    # Recovery is refused without a restore, then succeeds after one
    account = config.sessions[1].account
    refused = await recover_command(tb, msg.RECOVER_ARM | account << 16)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    tb.log.info("clear without restore: RECOVER_STATUS %d", refused)
    await recover_command(tb, msg.RECOVER_ARM | account << 16)
    status, words = await tb.table_read(msg.TBL_EXPOSURE, account, op=msg.OP_SNAPSHOT)
    assert status == msg.STATUS_OK, f"snapshot returned status {status}"
    for word, value in enumerate(words):
        await tb.write(msg.REG_TBL_DATA + 4 * word, value)
    status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
    tb.log.info("restore returned status %d", status)
    refused = await recover_command(tb, msg.RECOVER_CLEAR | account << 16)
    tb.log.info("clear after restore: RECOVER_STATUS %d", refused)
    await tb.cycles(40)
    client.send(client.new(1, 1, msg.BUY, 20, 5))
    await tb.drain()

    # A malformed feedback frame puts the global scope into reject-new
    bad = exchange.feedback(msg.ACK, ExchangeOrder(second), kind=msg.KIND_NEW)
    bad.version = 7
    exchange.send(bad)
    exchange.seq[1] -= 1
    await tb.drain()
    await tb.cycles(40)
    client.send(client.new(2, 1, msg.BUY, 20, 5))
    await tb.drain()
    await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
    await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
    await tb.cycles(40)
    client.send(client.new(2, 1, msg.BUY, 20, 5))
    client.send(client.new(3, 1, msg.BUY, 20, 5))
    await tb.drain()

    # An overfill is applied and faults its account
    third = client.send(client.new(3, 1, msg.SELL, 20, 50))
    await tb.drain()
    book = ExchangeOrder(third)
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    exchange.send(exchange.feedback(msg.FILL, book, price=21, quantity=80))
    await tb.drain()
    await tb.cycles(40)
    client.send(client.new(3, 1, msg.SELL, 20, 5))

    # A feedback sequence gap faults the account and the frame still applies
    fourth = client.send(client.new(2, 1, msg.SELL, 20, 50))
    await tb.drain()
    book = ExchangeOrder(fourth)
    exchange.seq[2] = exchange.seq.get(2, 1) + 1
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    await tb.cycles(40)
    client.send(client.cancel(2, fourth.clord))
    client.send(client.new(2, 1, msg.SELL, 20, 5))
    await tb.drain()

    await tb.read_state(config)
    tb.finish()


# Full candidate buckets

def key_syndrome(key, banks, num_orders):
    """Buckets of a 48-bit key in some banks, packed into one integer."""
    buckets = key_buckets(key >> 32, key & msg.MASK32, num_orders)
    value = 0
    for bank in banks:
        value = value << KEY_BUCKET_BITS | buckets[bank]
    return value


def null_space(columns):
    """Basis of the combinations of columns that XOR to zero, as bit masks over the columns."""
    pivots = {}
    basis = []
    for bit, column in enumerate(columns):
        combination = 1 << bit
        while column:
            top = column.bit_length() - 1
            if top not in pivots:
                pivots[top] = (column, combination)
                break
            column ^= pivots[top][0]
            combination ^= pivots[top][1]
        else:
            basis.append(combination)
    return basis


def sharing_keys(target, banks, num_sessions, num_orders):
    """Every key with a session below num_sessions that has the target's buckets in the given banks."""
    # Each bucket bit is a parity, so these keys are the target XOR the null space of the hash
    bits = 32 + (num_sessions - 1).bit_length()
    basis = null_space([key_syndrome(1 << bit, banks, num_orders) for bit in range(bits)])
    base = target[0] << 32 | target[1]
    keys = []
    for choice in range(1 << len(basis)):
        offset = 0
        for position, vector in enumerate(basis):
            if choice >> position & 1:
                offset ^= vector
        key = base ^ offset
        keys.append((key >> 32, key & msg.MASK32))
    return keys


def shortest_fill(groups):
    """Shortest order of group picks that takes every way of buckets 0 to 3.

    groups holds (bucket names by bank, number of keys). Buckets 0 to 3 are the
    target's, and each key goes where the placement rule puts it.
    """
    names = sorted({name for buckets, _ in groups for name in buckets})
    start = (tuple(0 for _ in names), tuple(count for _, count in groups))
    previous = {start: None}
    queue = deque([start])
    while queue:
        state = queue.popleft()
        taken = dict(zip(names, state[0]))
        if all(taken[name] == msg.KEY_WAYS for name in range(4)):
            picks = []
            while previous[state] is not None:
                state, pick = previous[state]
                picks.append(pick)
            return picks[::-1]
        for number, (buckets, _) in enumerate(groups):
            if not state[1][number]:
                continue
            room = [bank for bank, name in enumerate(buckets) if taken[name] < msg.KEY_WAYS]
            if not room:
                continue
            bank = min(room, key=lambda bank: (taken[buckets[bank]], bank))
            after = dict(taken)
            after[buckets[bank]] += 1
            left = list(state[1])
            left[number] -= 1
            following = (tuple(after[name] for name in names), tuple(left))
            if following not in previous:
                previous[following] = (state, number)
                queue.append(following)
    return None


def full_bucket_plan(num_sessions, num_instruments, num_orders, log):
    """Keys that fill every way of the target's four buckets, and where each one goes."""
    target = FULL_TARGET
    home = key_buckets(*target, num_orders)

    # Group the keys that share banks 0 to 2 with the target by their bank 3 bucket
    groups = {}
    for key in sharing_keys(target, (0, 1, 2), num_sessions, num_orders):
        groups.setdefault(key_buckets(*key, num_orders)[3], []).append(key)
    siblings = [key for key in groups.pop(home[3]) if key != target]
    helpers = [groups[bucket] for bucket in sorted(groups)[:2]]
    log.info("target %d/%d has buckets %s; %d keys share all four, %d share banks 0 to 2 only",
             *target, home, len(siblings), sum(len(keys) for keys in groups.values()))

    # Find the order of picks, with two helper buckets in bank 3 that only the helpers reach
    picks = shortest_fill([((0, 1, 2, 3), len(siblings))]
                          + [((0, 1, 2, 4 + number), len(keys)) for number, keys in enumerate(helpers)])
    if picks is None:
        raise AssertionError("no order of the sibling and helper keys fills the target's buckets")
    pools = [list(siblings)] + [list(keys) for keys in helpers]
    fillers = [pools[pick].pop(0) for pick in picks]

    # Place every key with the model's rule
    model = PtrModel(num_sessions, num_instruments, num_orders, log)
    for key in fillers:
        model.take_key_way(key, 0)
    places = dict(model.key_ways)
    assert model.key_way_for(*target) is None, "the model still finds a free way for the target"
    used = {place for key in fillers for place in enumerate(key_buckets(*key, num_orders))}
    unrelated = next((3, clord) for clord in range(1, 1 << 16)
                     if not used & set(enumerate(key_buckets(3, clord, num_orders))))
    neighbour = pools[1][0]
    extra = {}
    for key in (unrelated, neighbour):
        model.take_key_way(key, 0)
        extra[model.key_places[key]] = key
    return target, fillers, places, unrelated, neighbour, extra


def way_names(places, num_orders):
    """(bank, bucket, way) of each key-way index and way."""
    buckets = num_orders // 8
    return {(index // buckets, index % buckets, way): key for (index, way), key in places.items()}


def check_ways(tb, checks, label, before, after, places):
    """Compare the key ways that changed with the ones the rule gives, and find each key's ID in its way."""
    expected = way_names(places, tb.num_orders)
    changed = changed_ways(before, after)
    checks.expect(changed == sorted(expected), f"{label}: key ways {changed} changed, expected {sorted(expected)}")
    for (bank, bucket, way), (session, clord) in sorted(expected.items()):
        words = [after[(bank, bucket, 2 * way + word)] & DATA_MASK for word in range(2)]
        checks.expect(clord in words, f"{label}: way {bank}/{bucket}/{way} holds {[hex(w) for w in words]}, "
                      f"not the ID of order {session}/{clord}")
    tb.log.info("%s: key ways %s changed", label, changed)


def reply_to(tb, stream, message):
    """The outcome frame of a request on one output stream."""
    for frame in tb.epoch.outputs[stream]:
        data = frame.data
        if frame.generated or msg.decode(data).session != message.session:
            continue
        if stream == "m_client" and msg.field_u32(data, 24) == message.seq:
            return frame
        if stream == "m_exch" and msg.field_u32(data, 12) == message.clord and data[2] == message.type:
            return frame
    return None


def stream_number(tb, stream, frame):
    """Sequence number that a frame should carry: one more than the session's earlier frames on the stream."""
    session = msg.decode(frame.data).session
    frames = tb.epoch.outputs[stream]
    return 1 + sum(1 for earlier in frames[: frame.position] if msg.decode(earlier.data).session == session)


@cocotb.test()
async def full_bucket_reject(dut):
    num_sessions, num_instruments, num_orders = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=69)
    checks = Checks(tb)
    backdoor = Backdoor(dut)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Check the model's hash against the worked example
    for size, buckets in HASH_EXAMPLE.items():
        found = key_buckets(7, 1000, size)
        assert found == buckets, f"hash of 7/1000 at {size} orders gives buckets {found}, expected {buckets}"
    target, fillers, places, unrelated, neighbour, extra = full_bucket_plan(num_sessions, num_instruments,
                                                                            num_orders, tb.log)
    names = way_names(places, num_orders)
    tb.log.info("%d orders fill the target's buckets: %s", len(fillers),
                ", ".join(f"{session}/{clord} to {bank}/{bucket}/{way}"
                          for (bank, bucket, way), (session, clord) in names.items()))

    # Enter the filling orders and find each key in its way
    empty = key_image(tb, backdoor)
    sent = {key: client.send(client.new(key[0], 1, msg.BUY, 100, 10, clord=key[1])) for key in fillers}
    await tb.drain()
    results = [outcome(tb, message) for message in sent.values()]
    checks.expect(results == ["forward"] * len(fillers), f"filling orders gave {results}")
    full = key_image(tb, backdoor)
    check_ways(tb, checks, "filling orders", empty, full, places)

    # Send the target, which finds no free way
    first = client.send(client.new(target[0], 1, msg.BUY, 100, 10, clord=target[1]))
    await tb.drain()
    reject = reply_to(tb, "m_client", first)
    checks.expect(reject is not None and reply_to(tb, "m_exch", first) is None,
                  "target with its buckets full was forwarded or has no reject")
    if reject is not None:
        expected = msg.reject_bytes(first.encode(), msg.TABLE_FULL, stream_number(tb, "m_client", reject))
        tb.log.info("target %d/%d with its buckets full: reason %s", *target, msg.reason_name(reject.data[21]))
        checks.expect(reject.data == expected, f"reject of the target is {reject.data.hex()}, "
                      f"expected {expected.hex()}")
    checks.expect(changed_ways(full, key_image(tb, backdoor)) == [], "the rejected target took a key way")

    # Send an order that shares no bucket and one whose fourth bucket has room
    others = [client.send(client.new(key[0], 1, msg.SELL, 100, 10, clord=key[1])) for key in (unrelated, neighbour)]
    await tb.drain()
    results = [outcome(tb, message) for message in others]
    tb.log.info("unrelated order %d/%d and order %d/%d with three full buckets: %s",
                *unrelated, *neighbour, results)
    checks.expect(results == ["forward", "forward"], f"orders beside the full buckets gave {results}")
    beside = key_image(tb, backdoor)
    check_ways(tb, checks, "orders beside the full buckets", full, beside, extra)

    # Free way 1 of the target's bank 1 bucket with a cancel and its cancel-ack
    bucket = key_buckets(*target, num_orders)[1]
    freed = names[(1, bucket, 1)]
    book = ExchangeOrder(sent[freed])
    exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    cancel = client.send(client.cancel(*freed))
    await tb.drain()
    checks.expect(outcome(tb, cancel) == "forward",
                  f"cancel of order {freed[0]}/{freed[1]} gave {outcome(tb, cancel)}")
    exchange.send(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL))
    await tb.drain()
    tb.log.info("order %d/%d in way 1/%d/1 cancelled and its cancel-ack sent", *freed, bucket)

    # Send the target again, which takes the freed way
    before = key_image(tb, backdoor)
    second = client.send(client.new(target[0], 1, msg.BUY, 100, 10, clord=target[1]))
    await tb.drain()
    forward = reply_to(tb, "m_exch", second)
    checks.expect(forward is not None, f"target after the free gave {outcome(tb, second)}")
    if forward is not None:
        expected = msg.forward_bytes(second.encode(), stream_number(tb, "m_exch", forward))
        checks.expect(forward.data == expected, f"forwarded target is {forward.data.hex()}, expected {expected.hex()}")
    ways = changed_ways(before, key_image(tb, backdoor))
    tb.log.info("target sent again: %s, key ways changed %s", outcome(tb, second), ways)
    checks.expect(ways == [(1, bucket, 1)], f"target took key ways {ways}, expected the freed way 1/{bucket}/1")

    await tb.read_state(config)
    checks.finish(FaultPlan())
