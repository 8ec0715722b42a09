"""Bank swaps, host writes, mass cancel and exchange-initiated cancels."""

import cocotb

from fault_tests import (
    Backdoor,
    FaultPlan,
    ManualExchange,
    active_bank,
    even,
    finish,
    held,
    outcome,
    plant,
    read_log,
    reference_ram,
    scrub_fix,
)
from harness import Account, Instrument, account_words, bring_up, instrument_words, standard_config
from model import messages as msg
from traffic import Client, ExchangeOrder, RandomRequests

SCRUB_OFFSETS = range(-30, 9, 2)
CANCEL_ANSWER_DELAY = 12_000


async def send_all(tb, client, messages):
    """Send requests, wait for every outcome and return them."""
    for message in messages:
        client.send(message)
    await tb.drain()
    return [outcome(tb, message) for message in messages]


@cocotb.test()
async def double_swap(dut):
    config = standard_config(
        sessions=12,
        sessions_per_account=1,
        instruments=8,
        instrument=lambda: Instrument(low=10, high=1000),
        account=lambda: Account(buy_limit=1_000_000),
    )
    tb = await bring_up(dut, config, seed=81)
    client = Client(tb, tb.rng)
    lowered = Account(buy_limit=10_000)
    raised = Account(buy_limit=20_000)
    restricted = Instrument(low=10, high=1000, restricted=True)

    # Lower account 7 and restrict instrument 5 in the shadow bank, then swap
    await tb.table_write(msg.TBL_ACCOUNT, 7, account_words(lowered))
    await tb.table_write(msg.TBL_INSTRUMENT, 5, instrument_words(restricted))
    await tb.swap()
    first = await send_all(tb, client, [
        client.new(7, 1, msg.BUY, 100, 200),
        client.new(7, 1, msg.BUY, 100, 50),
        client.new(1, 5, msg.BUY, 100, 5),
    ])
    tb.log.info("after the first swap: %s", first)
    assert first == [msg.CREDIT, "forward", msg.RESTRICTED], f"after the first swap: {first}"

    # Change only account 9, then swap again
    await tb.table_write(msg.TBL_ACCOUNT, 9, account_words(raised))
    await tb.swap()
    second = await send_all(tb, client, [
        client.new(7, 1, msg.BUY, 100, 60),
        client.new(7, 1, msg.BUY, 100, 40),
        client.new(9, 1, msg.BUY, 100, 300),
        client.new(9, 1, msg.BUY, 100, 150),
        client.new(2, 5, msg.SELL, 100, 5),
        client.new(3, 4, msg.SELL, 100, 5),
    ])
    tb.log.info("after the second swap: %s", second)
    assert second == [msg.CREDIT, "forward", msg.CREDIT, "forward", msg.RESTRICTED, "forward"], (
        f"after the second swap: {second}"
    )

    # Check that both banks hold the same entries
    for table, index, expected in ((msg.TBL_ACCOUNT, 7, account_words(lowered)),
                                   (msg.TBL_ACCOUNT, 9, account_words(raised)),
                                   (msg.TBL_INSTRUMENT, 5, instrument_words(restricted))):
        for bank in (1, 0):
            status, words = await tb.table_read(table, index, bank=bank)
            mask = 0x3 if table == msg.TBL_INSTRUMENT else msg.MASK32
            assert status == msg.STATUS_OK and words[0] & mask == expected[0] & mask, (
                f"table {table} entry {index} bank {bank}: status {status}, words {words}"
            )
    await tb.read_state(config)
    finish(tb, FaultPlan())


async def watch_word(tb, backdoor, path, address, column, until, changes):
    """Record (cycle, value) each time a stored code word changes, until a cycle."""
    last = backdoor.peek(path, address, column)
    while tb.cycle < until:
        await tb.cycles(1)
        value = backdoor.peek(path, address, column)
        if value != last:
            changes.append((tb.cycle, value))
            last = value


@cocotb.test()
async def host_write_vs_scrub(dut):
    config = standard_config(
        sessions=24,
        sessions_per_account=1,
        instruments=4,
        instrument=lambda: Instrument(low=10, high=1000),
        account=lambda: Account(buy_limit=1_000_000),
    )
    tb = await bring_up(dut, config, seed=82)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    account = 20
    shadow = 1 - await active_bank(tb)
    path, address = reference_ram("account", shadow, account)

    # Find the scrubber's write-back cycle of the shadow entry and its period
    fixes = []
    for _ in range(2):
        planted = await plant(tb, backdoor, "shadow account entry", path, address, 0, [tb.rng.randrange(32)])
        plan.count(planted.cycle, "CNT_ECC_SINGLE")
        fixes.append(await scrub_fix(tb, backdoor, planted, 1 << 20))
    period = fixes[1] - fixes[0]
    tb.log.info("scrubber rewrote the shadow entry in cycles %s, period %d", fixes, period)

    # Plant an error ahead of each visit and land the host write at an offset from it
    reached = []
    limit = 0
    for trial, offset in enumerate(SCRUB_OFFSETS):
        visit = fixes[-1] + period
        while visit < tb.cycle + 300:
            visit += period
        await tb.wait_cycle(visit - 200)
        planted = await plant(tb, backdoor, "shadow account entry", path, address, 0, [tb.rng.randrange(32)])
        limit = 500_000 + 1000 * trial
        words = account_words(Account(buy_limit=limit))
        await tb.set_window(account, 0)
        for word, value in enumerate(words):
            await tb.write(msg.REG_TBL_DATA + 4 * word, value)
        tb.tbl_data = list(words)
        changes = []
        watcher = cocotb.start_soon(watch_word(tb, backdoor, path, address, 0, visit + 40, changes))
        await tb.wait_cycle(visit + offset - 2)
        await tb.write(msg.REG_TBL_CMD, msg.table_command(msg.OP_WRITE, msg.TBL_ACCOUNT))
        status = await tb.wait_idle()
        await watcher
        assert status == msg.STATUS_OK, f"host write returned status {status}"
        written = next(r.cycle for r in reversed(tb.epoch.apb) if r.write and r.addr == msg.REG_TBL_CMD)
        fix = next((cycle for cycle, value in changes if value == planted.original), None)
        if fix is not None:
            assert fix == visit, f"trial {trial}: scrub write-back in cycle {fix}, expected {visit}"
        reached.append(written - visit)
        tb.log.info("trial %d: host write in cycle %d, %d from the scrub visit; stored word changed in cycles %s%s",
                    trial, written, written - visit, [cycle for cycle, _ in changes],
                    "" if fix is None else f", scrub write-back in {fix}")

        # Check that the shadow entry holds what the host wrote
        status, read = await tb.table_read(msg.TBL_ACCOUNT, account, bank=0)
        assert status == msg.STATUS_OK and read == words, (
            f"trial {trial}: shadow entry reads {read}, host wrote {words}"
        )
    tb.log.info("host write minus scrub write-back cycle reached %s", sorted(reached))
    assert min(reached) < 0 < max(reached), "host writes never landed on both sides of a scrub write-back"

    # Swap and check that the active limit is the last one written
    await tb.swap()
    status, read = await tb.table_read(msg.TBL_ACCOUNT, account, bank=1)
    assert read[:2] == msg.split_words(limit, 2), f"active entry reads {read}, expected limit {limit}"
    results = await send_all(tb, client, [
        client.new(account, 1, msg.BUY, 100, limit // 100),
        client.new(account, 1, msg.BUY, 10, 1),
    ])
    assert results == ["forward", msg.CREDIT], f"orders against the new limit gave {results}"
    plan.allow("CNT_ECC_SINGLE", len(SCRUB_OFFSETS))
    await tb.read_state(config)
    finish(tb, plan)


async def mass_cancel(dut, seed, answer_delay, line_rate):
    """Mass cancel of one session with m_exch held low, then checks of every cancel and of MC_STATUS."""
    config = standard_config(
        sessions=8,
        instruments=4,
        instrument=lambda: Instrument(low=10, high=5000, max_quantity=1000),
    )
    for index in (2, 3):
        config.instruments[index].restricted = True
    tb = await bring_up(dut, config, seed=seed, watchdog_cycles=300_000)
    client = Client(tb, tb.rng)
    target = 3
    exchange = ManualExchange(tb, tb.rng, manual=(target,), reject_new=0.0, fill=1.0, full_fill=1.0,
                              delay=(20, 60))
    view = standard_config(sessions=8, instruments=4)
    view.sessions = {session: config.sessions[session] for session in (0, 1, 2, 4, 5)}
    view.instruments = config.instruments
    requests = RandomRequests(client, view, tb.rng, tb.num_sessions, tb.num_instruments,
                              cancel=0.0, replace=0.0, malformed=0.0)

    # Acknowledge the target session's orders and answer its cancels with kind 2
    def answer(stream, frame):
        message = msg.decode(frame.data)
        if stream != "m_exch" or message.session != target:
            return
        key = (message.session, message.clord)
        if message.type == msg.NEW:
            exchange.book[key] = ExchangeOrder(message)
            exchange.schedule(tb.cycle + 30, ("ack", key, None))
        elif message.type == msg.CANCEL:
            exchange.schedule(tb.cycle + tb.rng.randint(*answer_delay), ("cancel", key, None))

    tb.listeners.append(answer)

    # Open acknowledged orders on the target session
    opened = [client.send(client.new(target, index % 2, index % 2, 100 + index, 10)) for index in range(48)]
    await tb.drain()
    while exchange.busy() or not tb.fb_source.idle():
        await tb.cycles(32)
    await tb.drain()
    tb.log.info("%d orders open on session %d by cycle %d", len(opened), target, tb.cycle)

    # Keep s_ord full, with new orders of the target session mixed in
    state = {"running": line_rate, "killed": []}

    async def traffic():
        sent = 0
        while state["running"]:
            if tb.ord_source.count() < 2:
                if sent % 6 == 5:
                    state["killed"].append(client.send(client.new(target, sent % 2, msg.BUY, 200, 5)))
                else:
                    message, advances = requests.next()
                    client.send(message, advance=advances)
                sent += 1
            await tb.cycles(4)
        tb.log.info("%d requests sent during the mass cancel", sent)

    async def poll_status(polls):
        while True:
            busy = await tb.read(msg.REG_MC_STATUS) & 1
            polls.append((tb.cycle, busy))
            if not busy:
                return
            if tb.cycle - command_cycle > 150_000:
                raise AssertionError("mass cancel still busy 150,000 cycles after the command")
            await tb.cycles(16)

    # Start the mass cancel with m_exch_tready held low, and poll MC_STATUS until it clears
    traffic_task = cocotb.start_soon(traffic())
    await tb.cycles(200)
    tb.set_backpressure(exch=held())
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | target << 16)
    command_cycle = tb.cycle
    tb.log.info("mass cancel of session %d written in cycle %d with m_exch_tready low", target, command_cycle)
    polls = []
    polling = cocotb.start_soon(poll_status(polls))
    if not line_rate:
        await tb.cycles(40)
        state["killed"] = [client.send(client.new(target, 0, msg.BUY, 200, 5)) for _ in range(3)]
    await tb.cycles(3000)
    tb.set_backpressure()
    tb.log.info("m_exch_tready released in cycle %d", tb.cycle)
    while not polling.done() and tb.generated_cancels < len(opened):
        await tb.cycles(64)
    state["running"] = False
    await traffic_task
    await polling
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()

    # Check one generated cancel and one notice per open order, including those sent just before the command
    forwarded = [msg.decode(f.data) for f in tb.epoch.outputs["m_exch"] if not f.generated]
    keys = {(m.session, m.clord) for m in forwarded if m.type == msg.NEW and m.session == target}
    generated = [msg.decode(f.data) for f in tb.epoch.outputs["m_exch"] if f.generated]
    notices = [msg.decode(f.data) for f in tb.epoch.outputs["m_client"] if f.generated]
    tb.log.info("%d generated cancels, %d cancel notices for %d open orders", len(generated), len(notices), len(keys))
    leaving = [f.first for f in tb.epoch.outputs["m_exch"] if f.generated]
    forwards = [f.first for f in tb.epoch.outputs["m_exch"] if not f.generated]
    between = sum(1 for cycle in leaving if any(0 < cycle - other <= 16 for other in forwards)
                  and any(0 < other - cycle <= 16 for other in forwards))
    tb.log.info("generated cancels left m_exch from cycle %d to %d, %d of them between line-rate forwards",
                min(leaving), max(leaving), between)
    assert sorted((m.session, m.clord) for m in generated) == sorted(keys), "generated cancels differ from open orders"
    assert sorted((m.session, m.clord) for m in notices) == sorted(keys), "cancel notices differ from open orders"
    assert {m.kind for m in notices} == {msg.MC_SESSION}, "cancel notice scope is not session"
    assert between or not line_rate, "no generated cancel met the line-rate traffic"

    # Check that new orders of the session are rejected with session kill
    late = [message for message in state["killed"]
            if next(f.first for f in tb.epoch.orders if msg.decode(f.data).seq == message.seq
                    and msg.decode(f.data).session == target) > command_cycle]
    results = {outcome(tb, message) for message in late}
    tb.log.info("%d orders of the session after the command: %s", len(late), results)
    assert late and results == {msg.SESSION_KILL}, f"orders of the killed session gave {results}"
    await tb.read(msg.REG_SESSION_KILL)
    await tb.read(msg.REG_STATUS)
    await tb.read_state(config)
    board = finish(tb, FaultPlan())
    assert board.ready_latencies and set(board.ready_latencies) == {24}, "latency with ready streams was not 24"

    # Check that MC_STATUS stays busy until the cancel-acks have closed every order
    acks = [f for f in tb.epoch.feedback if msg.decode(f.data).type == msg.CANCEL_ACK]
    closed = max(f.last for f in acks) + 3
    early = [cycle for cycle, busy in polls if cycle < closed and not busy]
    done = next(cycle for cycle, busy in polls if not busy)
    pending = sum(1 for f in acks if f.last + 3 > done)
    tb.log.info("last cancel-ack's last beat %d; MC_STATUS first read idle in cycle %d (%d after), "
                "with %d cancel-acks still to come", closed - 3, done, done - closed + 3, pending)
    assert len(acks) == len(keys), f"{len(acks)} cancel-acks for {len(keys)} orders"
    assert any(busy for cycle, busy in polls if cycle > command_cycle), "MC_STATUS never read busy"
    assert not early, f"MC_STATUS read idle in cycle {early[0]} with {pending} generated cancels unanswered"


@cocotb.test()
async def mass_cancel_load(dut):
    await mass_cancel(dut, 83, (20, 60), True)


@cocotb.test()
async def mass_cancel_late_answers(dut):
    await mass_cancel(dut, 85, (CANCEL_ANSWER_DELAY, CANCEL_ANSWER_DELAY), False)


@cocotb.test()
async def unsolicited_cancel(dut):
    config = standard_config(sessions=8, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=84)
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)

    async def step(*messages):
        for message in messages:
            if message.type in msg.FEEDBACK_TYPES:
                exchange.send(message)
            else:
                client.send(message)
        await tb.drain()

    async def open_order(session, side):
        new = client.new(session, 1, side, 40, 100)
        await step(new)
        book = ExchangeOrder(new)
        await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
        return new, book

    async def unsolicited_after(request, book, delay):
        """Send the exchange's own cancel a fixed time after the request's first beat."""
        client.send(request)
        await tb.wait_first_beats(len(tb.epoch.orders) + 1)
        c0 = tb.epoch.orders[-1].first
        cancel_ack = exchange.feedback(msg.CANCEL_ACK, book, kind=0)
        await tb.send_feedback_at(cancel_ack.encode(), even(c0 + delay))
        exchange.sent += 1
        await tb.drain()
        assert outcome(tb, request) == "forward", "request was not forwarded"

    # Cancel an order that the exchange then cancels on its own, and reject the cancel later
    reused = []
    for session, delay in ((1, 40), (2, 32)):
        new, book = await open_order(session, msg.BUY)
        reused.append((session, new.clord))
        await unsolicited_after(client.cancel(session, new.clord), book, delay)
        await step(exchange.feedback(msg.EXCH_REJECT, book, kind=msg.KIND_CANCEL))

    # Replace after a partial fill, cancel on the exchange's own and reject the replace later
    new, book = await open_order(3, msg.SELL)
    reused.append((3, new.clord))
    await step(exchange.feedback(msg.FILL, book, price=41, quantity=30))
    await unsolicited_after(client.replace(3, new.clord, 1, msg.SELL, 42, 80), book, 40)
    await step(exchange.feedback(msg.EXCH_REJECT, book, kind=msg.KIND_REPLACE))

    # Cancel on the exchange's own with nothing pending, and before a new order's ack
    new, book = await open_order(4, msg.BUY)
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=0))
    new = client.new(5, 1, msg.SELL, 40, 100)
    await step(new)
    book = ExchangeOrder(new)
    await step(exchange.feedback(msg.CANCEL_ACK, book, kind=0))
    await step(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))

    # Check that nothing is left open, nothing faulted and the IDs are free again
    await tb.cycles(40)
    entries = await read_log(tb)
    rejecting = await tb.read(msg.REG_REJECT_NEW)
    assert not entries and not rejecting, f"faults {entries}, REJECT_NEW 0x{rejecting:x}"
    for session in range(1, 6):
        status, words = await tb.table_read(msg.TBL_EXPOSURE, session)
        assert words[:4] == [0, 0, 0, 0], f"account {session} open notional words {words[:4]}"
    results = await send_all(tb, client, [client.new(session, 1, msg.BUY, 40, 10, clord=clord)
                                          for session, clord in reused])
    assert results == ["forward"] * len(reused), f"reused client order IDs gave {results}"
    await tb.read_state(config)
    finish(tb, FaultPlan())
