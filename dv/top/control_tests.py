"""Kill writes and bank swaps against messages in flight."""

import cocotb

from harness import Account, Instrument, account_words, bring_up, instrument_words, standard_config
from model import messages as msg
from traffic import Client, Exchange, ExchangeOrder

KILL_OFFSETS = range(-6, 22)
SWAP_OFFSETS = range(-4, 11)


async def write_at(tb, cycle, address, value):
    """Start an APB write so that it completes close to the given cycle."""
    await tb.wait_cycle(cycle - 2)
    await tb.write(address, value)


def write_cycles(tb, address):
    return [(r.cycle, r.data) for r in tb.epoch.apb if r.write and r.addr == address]


@cocotb.test()
async def kill_sweep(dut):
    config = standard_config(sessions=4, instruments=4, instrument=lambda: Instrument(low=10, high=10_000))
    tb = await bring_up(dut, config, seed=31)
    client = Client(tb, tb.rng)
    session = 1
    account = config.sessions[session].account
    kinds = {
        "session": (msg.REG_SESSION_KILL, 1 << session),
        "account": (msg.REG_ACCOUNT_KILL, 1 << account),
        "global": (msg.REG_CONTROL, 1),
    }
    trials = []

    # Sweep the completion cycle of the kill write across the message
    for kind, (address, value) in kinds.items():
        for offset in KILL_OFFSETS:
            start = tb.cycle + 40
            start += start & 1
            order = client.new(session, 2, msg.BUY, 500, 10)
            kill = cocotb.start_soon(write_at(tb, start + offset, address, value))
            await client.send_at(order, start)
            await kill
            await tb.cycles(40)
            await tb.write(address, 0)
            await tb.cycles(24)
            trials.append((kind, order.seq))
        tb.log.info("%s kill: %d trials done by cycle %d", kind, len(KILL_OFFSETS), tb.cycle)
    await tb.drain()

    # Report the offsets reached between kill write and c0
    reached = {kind: set() for kind in kinds}
    for kind, (address, value) in kinds.items():
        writes = [cycle for cycle, data in write_cycles(tb, address) if data]
        for frame in tb.epoch.orders:
            nearest = min(writes, key=lambda w: abs(w - frame.first - 7))
            if abs(nearest - frame.first) <= 24:
                reached[kind].add(nearest - frame.first)
    killed = {msg.decode(f.data).price for f in tb.epoch.outputs["m_client"]}
    for kind, (address, value) in kinds.items():
        writes = [cycle for cycle, data in write_cycles(tb, address) if data]
        for frame in tb.epoch.orders:
            nearest = min(writes, key=lambda w: abs(w - frame.first - 7))
            if abs(nearest - frame.first) <= 24:
                outcome = "rejected" if msg.decode(frame.data).seq in killed else "forwarded"
                tb.log.info("%s kill written at %d, c0 %d (write minus c0 %d): %s",
                            kind, nearest, frame.first, nearest - frame.first, outcome)
    for kind in kinds:
        tb.log.info("%s kill: write minus c0 reached %s", kind, sorted(reached[kind]))
        assert {14, 15} <= reached[kind], f"{kind} kill sweep missed the c15 boundary"
        assert reached[kind] & set(range(0, 8)), f"{kind} kill never landed while the frame was arriving"

    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def swap_sweep(dut):
    config = standard_config(sessions=4, instruments=8)
    wide = Instrument(low=100, high=2000)
    narrow = Instrument(low=100, high=200)
    loose = Account(max_notional=10_000_000)
    tight = Account(max_notional=1_000)
    config.instruments[7] = wide
    config.accounts[1] = loose
    tb = await bring_up(dut, config, seed=32)
    client = Client(tb, tb.rng)
    session = 2
    banks = [(wide, loose), (narrow, tight)]
    active = 0

    # Swap once per burst, moving the swap across the burst
    for offset in SWAP_OFFSETS:
        instrument, account = banks[1 - active]
        await tb.table_write(msg.TBL_INSTRUMENT, 7, instrument_words(instrument))
        await tb.table_write(msg.TBL_ACCOUNT, 1, account_words(account))
        start = tb.cycle + 40
        start += start & 1
        swap = cocotb.start_soon(write_at(tb, start + 8 + offset, msg.REG_TBL_CMD,
                                          msg.table_command(msg.OP_SWAP, msg.TBL_INSTRUMENT)))
        for index in range(4):
            await client.send_at(client.new(session, 7, msg.BUY, 500, 10), start + 8 * index)
        await swap
        status = await tb.wait_idle()
        assert status == msg.STATUS_OK, f"swap returned status {status}"
        await tb.read(msg.REG_STATUS)
        active = 1 - active
        await tb.drain()
    tb.log.info("%d swaps done by cycle %d", len(SWAP_OFFSETS), tb.cycle)

    # Report the offsets reached between swap write and c0
    swaps = [r.cycle for r in tb.epoch.apb if r.write and r.addr == msg.REG_TBL_CMD and r.data & 0xF == msg.OP_SWAP]
    reached = set()
    for frame in tb.epoch.orders:
        for cycle in swaps:
            if abs(frame.first - cycle) <= 16:
                reached.add(frame.first - cycle)
    tb.log.info("c0 minus swap write reached %s", sorted(reached))
    assert {0, 1} <= reached, "swap sweep missed the c1 boundary"

    reasons = [msg.decode(f.data).kind for f in tb.epoch.outputs["m_client"]]
    tb.log.info("%d forwarded, rejects by reason %s", len(tb.epoch.outputs["m_exch"]),
                {msg.reason_name(r): reasons.count(r) for r in set(reasons)})
    await tb.read_state(config)
    tb.finish()


@cocotb.test()
async def mass_cancel_load(dut):
    config = standard_config(sessions=8, instruments=4)
    tb = await bring_up(dut, config, seed=33, watchdog_cycles=160_000)
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    target = 1

    # Rest 40 acknowledged orders on the target account
    resting = []
    for index in range(40):
        resting.append(client.send(client.new(2 + index % 2, index % 4, msg.BUY, 100 + index, 10)))
    await tb.drain()
    for order in resting:
        exchange.send(exchange.feedback(msg.ACK, ExchangeOrder(order), kind=msg.KIND_NEW))
    await tb.drain()

    # Start the mass cancel, then keep other accounts at line rate while its cancels leave
    # The answering exchange takes over the resting orders and the s_fb numbering,
    # so that it answers every generated cancel
    answering = Exchange(tb, tb.rng, reject_new=1.0, delay=(20, 60))
    for order in resting:
        book = ExchangeOrder(order)
        book.acked = True
        answering.book[(order.session, order.clord)] = book
    answering.seq = exchange.seq
    state = {"busy": True}

    async def traffic():
        sent = 0
        while state["busy"] and sent < 1500 and tb.generated_cancels < len(resting):
            if tb.ord_source.count() < 2:
                client.send(client.new((0, 4)[sent % 2], sent % 4, msg.SELL, 200, 5))
                sent += 1
            await tb.cycles(4)
        tb.log.info("%d line-rate orders sent during the mass cancel, the last at cycle %d", sent, tb.cycle)

    await tb.write(msg.REG_MC_CMD, msg.MC_ACCOUNT | target << 16)
    tb.log.info("mass cancel of account %d started at cycle %d", target, tb.cycle)
    start = tb.cycle
    while not tb.generated_cancels:
        if tb.cycle - start > 60_000:
            raise AssertionError("no generated cancel within 60,000 cycles")
        await tb.cycles(16)
    tb.log.info("first generated cancel by cycle %d", tb.cycle)
    traffic_task = cocotb.start_soon(traffic())

    # Stall m_exch for a while in the middle of it
    await tb.cycles(120)
    tb.set_backpressure(exch=random_stall())
    await tb.cycles(400)
    tb.set_backpressure()
    start = tb.cycle
    while await tb.read(msg.REG_MC_STATUS) & 1:
        if tb.cycle - start > 60_000:
            raise AssertionError("mass cancel still busy after 60,000 cycles")
        await tb.cycles(64)
    state["busy"] = False
    await traffic_task
    tb.log.info("mass cancel done by cycle %d", tb.cycle)
    while answering.busy():
        await tb.cycles(32)
    await tb.drain()

    generated = [f for f in tb.epoch.outputs["m_exch"] if f.generated]
    notices = [f for f in tb.epoch.outputs["m_client"] if f.generated]
    tb.log.info("%d generated cancels and %d cancel notices", len(generated), len(notices))
    assert len(generated) == len(resting), f"{len(generated)} generated cancels for {len(resting)} open orders"
    forwards = [f.first for f in tb.epoch.outputs["m_exch"] if not f.generated and f.first > generated[0].first - 400]
    between = sum(1 for f in generated if forwards and forwards[0] < f.first < forwards[-1])
    tb.log.info("%d generated cancels left between line-rate forwards", between)
    assert between, "no generated cancel met the line-rate traffic"
    await tb.read(msg.REG_ACCOUNT_KILL)
    await tb.read(msg.REG_STATUS)
    await tb.read_state(config)
    tb.finish()


def random_stall():
    while True:
        yield True
