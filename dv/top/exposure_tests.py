"""Feedback under load, exposure and position bookkeeping."""

import cocotb

from fault_tests import outcome
from harness import Account, Instrument, bring_up, burst_pause, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder, RandomRequests

SWEEP_OFFSETS = range(-24, 25, 2)


@cocotb.test()
async def feedback_full_rate(dut):
    config = standard_config(
        sessions=8,
        instruments=8,
        instrument=lambda: Instrument(low=1000, high=2000, max_quantity=200),
        account=lambda: Account(buy_limit=4_000_000, sell_limit=4_000_000, max_notional=500_000,
                                max_long=800, max_short=800),
    )
    tb = await bring_up(dut, config, seed=51)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, delay=(1, 24))
    requests = RandomRequests(client, config, tb.rng, tb.num_sessions, tb.num_instruments,
                              book=exchange.book, cancel=0.15, replace=0.15, malformed=0.01)
    tb.set_backpressure(burst_pause(tb.rng, 0.15, 6), burst_pause(tb.rng, 0.15, 6))

    # Keep s_ord busy while the exchange answers on s_fb
    total = 500
    sent = 0
    while sent < total:
        if tb.ord_source.count() < 2:
            message, advances = requests.next()
            client.send(message, advance=advances)
            sent += 1
        await tb.cycles(4)
        if sent % 100 == 0 and tb.ord_source.count() < 2:
            tb.log.info("%d requests sent, %d feedback frames by cycle %d", sent, exchange.sent, tb.cycle)
    while exchange.busy() or not tb.fb_source.idle():
        await tb.cycles(32)
    tb.set_backpressure()
    await tb.drain(limit=60_000)

    # Report how much of the run had s_fb at full rate
    gaps = [b.first - a.first for a, b in zip(tb.epoch.feedback, tb.epoch.feedback[1:])]
    tb.log.info("%d feedback frames, %d of them 8 cycles after the previous one",
                len(tb.epoch.feedback), gaps.count(8))
    assert gaps.count(8) >= len(gaps) // 3, "s_fb was not driven at full rate for a third of the run"
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def fill_order_sweep(dut):
    config = standard_config(
        sessions=len(SWEEP_OFFSETS) + 1,
        sessions_per_account=1,
        instruments=4,
        instrument=lambda: Instrument(low=50, high=500, max_quantity=100_000),
        account=lambda: Account(sell_limit=1_000_000, max_notional=2_000_000),
    )
    tb = await bring_up(dut, config, seed=52)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Rest a sell of 1,000 at 100 on every account and acknowledge it
    resting = {}
    for trial in range(len(SWEEP_OFFSETS)):
        session = trial + 1
        order = client.send(client.new(session, 3, msg.SELL, 100, 1000))
        resting[session] = ExchangeOrder(order)
    await tb.drain()
    for session, order in resting.items():
        exchange.send(exchange.feedback(msg.ACK, order, kind=msg.KIND_NEW))
    await tb.drain()

    # Send a sell of 895,000 notional and a fill of 1,000 at 110 at each offset
    for trial, offset in enumerate(SWEEP_OFFSETS):
        session = trial + 1
        start = tb.cycle + 60
        start += start & 1
        fill = exchange.feedback(msg.FILL, resting[session], price=110, quantity=1000)
        fill_task = cocotb.start_soon(tb.send_feedback_at(fill.encode(), start + offset))
        order_task = cocotb.start_soon(client.send_at(client.new(session, 3, msg.SELL, 100, 8950), start))
        await fill_task
        await order_task
        await tb.cycles(40)
    await tb.drain()

    # Report the offsets reached and the outcomes
    reached = []
    for session in range(1, len(SWEEP_OFFSETS) + 1):
        orders = [f for f in tb.epoch.orders if msg.decode(f.data).session == session]
        fills = [f for f in tb.epoch.feedback
                 if msg.decode(f.data).session == session and msg.decode(f.data).type == msg.FILL]
        if len(orders) == 2 and fills:
            reached.append(fills[0].first - orders[1].first)
    forwarded = {msg.decode(f.data).session for f in tb.epoch.outputs["m_exch"] if msg.decode(f.data).quantity == 8950}
    tb.log.info("fill f0 minus order c0 reached %s", reached)
    tb.log.info("orders forwarded for sessions %s", sorted(forwarded))
    assert set(SWEEP_OFFSETS) <= set(reached), f"sweep missed offsets {sorted(set(SWEEP_OFFSETS) - set(reached))}"
    await tb.read_state(config)
    tb.finish()


async def credit_headroom(tb, client, session, side, price, headroom):
    """Send an order of exactly the headroom, then one of notional 1, and return both outcomes."""
    exact = client.send(client.new(session, 1, side, price, headroom // price))
    over = client.send(client.new(session, 1, side, 1, 1))
    await tb.drain()
    return outcome(tb, exact), outcome(tb, over)


@cocotb.test()
async def fill_price_credit(dut):
    limit = 20_000
    config = standard_config(
        sessions=4,
        sessions_per_account=1,
        instruments=2,
        instrument=lambda: Instrument(low=1, high=1000, max_quantity=10_000),
        account=lambda: Account(buy_limit=limit, sell_limit=limit, max_notional=limit),
    )
    tb = await bring_up(dut, config, seed=53)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    # Fill each order in full at a price other than its own
    cases = [
        (1, msg.BUY, 100, 100, 90),
        (2, msg.SELL, 200, 50, 210),
        (3, msg.BUY, 50, 100, 53),
    ]
    books = {}
    for session, side, price, quantity, _ in cases:
        books[session] = ExchangeOrder(client.send(client.new(session, 1, side, price, quantity)))
    await tb.drain()
    for session, book in books.items():
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    for session, side, price, quantity, fill_price in cases:
        exchange.send(exchange.feedback(msg.FILL, books[session], price=fill_price, quantity=quantity))
    await tb.drain()

    # Check the executed notional against the model
    for session, _, _, _, _ in cases:
        await tb.table_read(msg.TBL_EXPOSURE, config.sessions[session].account)

    # Spend the credit left after each fill, which only the fill price decides
    for session, side, price, quantity, fill_price in cases:
        headroom = limit - fill_price * quantity
        results = await credit_headroom(tb, client, session, side, 10, headroom)
        tb.log.info("session %d: fill of %d at %d against an order at %d leaves %d, orders gave %s",
                    session, quantity, fill_price, price, headroom, results)
        assert results == ("forward", msg.CREDIT), (
            f"session {session}: orders for the headroom of {headroom} and one more gave {results}"
        )

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def closed_order_release(dut):
    limit = 20_000
    config = standard_config(
        sessions=6,
        sessions_per_account=1,
        instruments=2,
        instrument=lambda: Instrument(low=1, high=1000, max_quantity=10_000),
        account=lambda: Account(buy_limit=limit, sell_limit=limit, max_notional=limit),
    )
    tb = await bring_up(dut, config, seed=54)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)

    async def step(*messages):
        for message in messages:
            if message.type in msg.FEEDBACK_TYPES:
                exchange.send(message)
            else:
                client.send(message)
        await tb.drain()

    async def open_order(session, side, quantity):
        new = client.new(session, 1, side, 10, quantity)
        book = ExchangeOrder(new)
        await step(new)
        await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        return new, book

    # Close by a fill while a cancel is pending, then answer the cancel
    new, book = await open_order(1, msg.BUY, 100)
    await step(client.cancel(1, new.clord))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=40))
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=0))
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=msg.KIND_CANCEL))

    # Close by the exchange's own cancel during a replace, then reopen on the replace-ack and fill
    new, book = await open_order(2, msg.SELL, 100)
    await step(client.replace(2, new.clord, 1, msg.SELL, 10, 150))
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=0))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))
    await step(exchange.feedback(msg.FILL, book, price=11, quantity=150))

    # Close by a full fill with the replace-ack right behind it
    new, book = await open_order(3, msg.BUY, 100)
    await step(client.replace(3, new.clord, 1, msg.BUY, 10, 80))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=100),
               exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))

    # Close by a full fill, then the exchange rejects the replace
    new, book = await open_order(4, msg.BUY, 100)
    await step(client.replace(4, new.clord, 1, msg.BUY, 10, 120))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=100),
               exchange.feedback(msg.EXCH_REJECT, book, kind=msg.KIND_REPLACE))

    # Overfill a closed order, then acknowledge its replace
    new, book = await open_order(5, msg.BUY, 100)
    await step(client.replace(5, new.clord, 1, msg.BUY, 12, 60))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=100))
    await step(exchange.feedback(msg.FILL, book, price=10, quantity=5))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_REPLACE))

    # Spend the credit left on the accounts that are not in reject-new
    executed = {1: (msg.BUY, 400), 2: (msg.SELL, 1650), 3: (msg.BUY, 1000), 4: (msg.BUY, 1000)}
    for session, (side, notional) in executed.items():
        results = await credit_headroom(tb, client, session, side, 10, limit - notional)
        tb.log.info("session %d: %d executed leaves %d, orders gave %s", session, notional, limit - notional,
                    results)
        assert results == ("forward", msg.CREDIT), (
            f"session {session}: orders for the headroom of {limit - notional} and one more gave {results}"
        )

    await tb.read_state(config)
    tb.finish()
