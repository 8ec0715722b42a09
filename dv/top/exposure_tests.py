"""Feedback under load, exposure and position bookkeeping."""

import cocotb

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
