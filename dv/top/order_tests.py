"""Order table races, replaces, exchange rejects and recovery."""

import cocotb

from fault_tests import outcome
from harness import Instrument, bring_up, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder

RACE_OFFSETS = range(-8, 18, 2)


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
