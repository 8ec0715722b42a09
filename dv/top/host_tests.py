"""Bank swaps, host writes, mass cancel and exchange-initiated cancels."""

import cocotb

from directed_tests import IRQ_ALL, IRQ_MASS_CANCEL
from fault_tests import (
    CAUSE_EXPIRED,
    Backdoor,
    Background,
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
    reject_new_address,
    scrub_fix,
    subset,
)
from harness import Account, Instrument, account_words, bring_up, build_sizes, instrument_words, standard_config
from model import messages as msg
from traffic import Client, ExchangeOrder, RandomRequests

SCRUB_OFFSETS = range(-30, 9, 2)
CANCEL_ANSWER_DELAY = 12_000
MANY_SCOPES = 32
LATE_ACK_DELAY = 6000
UNANSWERED_TIMEOUT = 3000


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


def generated_keys(tb, stream):
    return [(msg.decode(f.data).session, msg.decode(f.data).clord) for f in tb.epoch.outputs[stream] if f.generated]


class Poll:
    def __init__(self, cycle, status, sessions, accounts, irq):
        self.cycle = cycle
        self.status = status
        self.sessions = sessions
        self.accounts = accounts
        self.irq = irq


async def poll_mass_cancel(tb, polls, since, limit):
    """Read MC_STATUS, the first pending words and IRQ_STATUS until busy clears; return the idle read's cycle.

    A set mass cancel interrupt is cleared at once, so that every later pass boundary that ends a scope shows.
    """
    while True:
        count = len(tb.epoch.apb)
        status = await tb.read(msg.REG_MC_STATUS)
        sessions = await tb.read(msg.REG_MC_SESSION_PENDING)
        accounts = await tb.read(msg.REG_MC_ACCOUNT_PENDING)
        irq = await tb.read(msg.REG_IRQ_STATUS)
        await tb.cycles(1)
        polls.append(Poll(tb.epoch.apb[count].cycle, status, sessions, accounts, irq))
        if irq & IRQ_MASS_CANCEL:
            await tb.write(msg.REG_IRQ_STATUS, IRQ_MASS_CANCEL)
        if not status & 1:
            return polls[-1].cycle
        if tb.cycle - since > limit:
            raise AssertionError(f"mass cancel still busy {limit} cycles after the command")
        await tb.cycles(64)


def check_pending(tb, polls, writes, scopes, num_orders):
    """Check that each scope's pending bit clears once, no sooner than a pass after its write, with the interrupt.

    Returns the cycle of the first poll that read each scope done.
    """
    done = {}
    previous = None
    for poll in polls:
        for session, scope in scopes.items():
            bits = poll.sessions if scope == msg.MC_SESSION else poll.accounts
            pending = bits >> session & 1
            if session in done:
                assert not pending, f"pending bit of session {session} set again in cycle {poll.cycle}"
            elif not pending:
                done[session] = poll.cycle
        others = {session for session in range(32) if session not in scopes}
        stray = [session for session in others if (poll.sessions | poll.accounts) >> session & 1]
        assert not stray, f"pending bits of sessions {stray} set in cycle {poll.cycle}"
        previous = poll
    assert previous is not None and not previous.status & 0xF, f"MC_STATUS reads 0x{previous.status:x} at the end"
    early = {session: cycle for session, cycle in done.items() if cycle < writes[session] + 2 * num_orders}
    assert not early, f"scopes read done less than a pass after their MC_CMD: {early}"

    # Every interrupt needs a scope read done in the same poll or the next one, and every such poll an interrupt
    ends = sorted(set(done.values()))
    cycles = [poll.cycle for poll in polls]
    raised = [poll.cycle for poll in polls if poll.irq & IRQ_MASS_CANCEL]
    for cycle in raised:
        position = cycles.index(cycle)
        assert any(end in cycles[position:position + 2] for end in ends), (
            f"mass cancel interrupt read in cycle {cycle} with no scope done around it")
    for end in ends:
        position = cycles.index(end)
        assert any(cycle in cycles[max(position - 1, 0):position + 2] for cycle in raised), (
            f"scopes done by cycle {end} without the mass cancel interrupt")
    tb.log.info("%d scopes read done at %d distinct polls, %d interrupts", len(done), len(ends), len(raised))
    return done


@cocotb.test()
async def mass_cancel_many_scopes(dut):
    num_sessions, _, num_orders = build_sizes()
    config = standard_config(sessions=num_sessions, sessions_per_account=1, instruments=4,
                             instrument=lambda: Instrument(low=10, high=5000, max_quantity=1000))
    tb = await bring_up(dut, config, seed=86, watchdog_cycles=400_000)
    client = Client(tb, tb.rng)
    targets = list(range(MANY_SCOPES))
    traders = [session for session in range(num_sessions) if session not in targets]
    scopes = {session: msg.MC_SESSION if session % 2 == 0 else msg.MC_ACCOUNT for session in targets}
    exchange = ManualExchange(tb, tb.rng, manual=targets, reject_new=0.02, fill=0.5, delay=(4, 80))
    requests = RandomRequests(client, subset(config, traders, range(4)), tb.rng, tb.num_sessions,
                              tb.num_instruments, book=exchange.book, cancel=0.1, replace=0.1, malformed=0.02)
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_MASS_CANCEL)
    await tb.write(msg.REG_IRQ_STATUS, IRQ_ALL)

    # Acknowledge the targets' orders, some of them late, and answer their generated cancels
    late = set()

    def answer(stream, frame):
        message = msg.decode(frame.data)
        if stream != "m_exch" or message.session not in scopes:
            return
        key = (message.session, message.clord)
        if message.type == msg.NEW:
            exchange.book[key] = ExchangeOrder(message)
            exchange.schedule(tb.cycle + (LATE_ACK_DELAY if key in late else 30), ("ack", key, None))
        elif message.type == msg.CANCEL:
            exchange.schedule(tb.cycle + tb.rng.randint(20, 400), ("cancel", key, None))

    tb.listeners.append(answer)

    # Open three orders on every target session
    for session in targets:
        for index in range(3):
            message = client.new(session, session % 4, index % 2, 100 + session, 10)
            if index == 2 and session % 4 == 0:
                late.add((session, message.clord))
            client.send(message)
    await tb.drain()
    await tb.cycles(400)
    await tb.drain()
    tb.log.info("%d orders open on %d target sessions by cycle %d, %d of them still waiting for their ack",
                3 * len(targets), len(targets), tb.cycle, len(late))

    # Keep the other sessions trading, and send orders of the targets around their commands
    background = Background(tb, client, requests)
    await tb.cycles(300)
    state = {"probing": True}

    async def probe():
        sent = 0
        while state["probing"]:
            session = targets[sent % len(targets)]
            client.send(client.new(session, 1, msg.BUY, 150, 5))
            sent += 1
            await tb.cycles(tb.rng.choice((8, 16, 24)))
        tb.log.info("%d target orders sent around the commands", sent)

    probing = cocotb.start_soon(probe())
    await tb.cycles(150)

    # Request every target's scope, back to back in random order
    order = list(targets)
    tb.rng.shuffle(order)
    count = len(tb.epoch.apb)
    for session in order:
        await tb.write(msg.REG_MC_CMD, scopes[session] | session << 16)
    await tb.cycles(1)
    writes = {r.data >> 16: r.cycle for r in tb.epoch.apb[count:] if r.write and r.addr == msg.REG_MC_CMD}
    first, last = min(writes.values()), max(writes.values())
    tb.log.info("%d MC_CMD writes from cycle %d to %d", len(writes), first, last)
    await tb.cycles(200)
    state["probing"] = False
    await probing
    polls = []
    done = await poll_mass_cancel(tb, polls, last, 50 * num_orders)
    await background.stop()
    while exchange.busy() or not tb.fb_source.idle():
        await tb.cycles(32)
    await tb.drain(limit=40_000)
    tb.log.info("mass cancel done by cycle %d, %d cycles after the last command", done, done - last)

    # Check the spread of the commands and the pending bits of every scope
    first_poll = polls[0]
    session_mask = sum(1 << session for session, scope in scopes.items() if scope == msg.MC_SESSION)
    account_mask = sum(1 << session for session, scope in scopes.items() if scope == msg.MC_ACCOUNT)
    tb.log.info("first poll in cycle %d: MC_STATUS 0x%x, session pending 0x%08x, account pending 0x%08x",
                first_poll.cycle, first_poll.status, first_poll.sessions, first_poll.accounts)
    assert len(writes) == len(targets) and last - first < 200, f"MC_CMD writes took cycles {first} to {last}"
    assert first_poll.status & 0xF == 0x7 and first_poll.sessions == session_mask \
        and first_poll.accounts == account_mask, "pending bits after the commands differ from the scopes written"
    finished = check_pending(tb, polls, writes, scopes, num_orders)
    tb.log.info("scopes read done from %d to %d cycles after their commands",
                min(finished[s] - writes[s] for s in finished), max(finished[s] - writes[s] for s in finished))

    # Check one generated cancel and one notice per open order of each target, and none for the others
    forwarded = [msg.decode(f.data) for f in tb.epoch.outputs["m_exch"] if not f.generated]
    opened = sorted((m.session, m.clord) for m in forwarded if m.type == msg.NEW and m.session in scopes)
    cancels = generated_keys(tb, "m_exch")
    notices = [msg.decode(f.data) for f in tb.epoch.outputs["m_client"] if f.generated]
    tb.log.info("%d orders of the targets forwarded, %d generated cancels, %d notices", len(opened), len(cancels),
                len(notices))
    assert sorted(cancels) == opened, "generated cancels differ from the targets' open orders"
    assert sorted((m.session, m.clord) for m in notices) == opened, "cancel notices differ from the open orders"
    wrong = [(m.session, m.kind) for m in notices if m.kind != scopes[m.session]]
    assert not wrong, f"cancel notices with the wrong scope: {wrong[:4]}"

    # Check that each target was killed from c0 = w - 14 on
    killed = {msg.MC_SESSION: msg.SESSION_KILL, msg.MC_ACCOUNT: msg.ACCOUNT_KILL}
    edges = {"before": 0, "after": 0}
    for frame in tb.epoch.orders:
        message = msg.decode(frame.data)
        if message.session not in scopes or message.type != msg.NEW:
            continue
        written = writes[message.session]
        result = outcome(tb, message)
        if frame.first >= written - 14:
            edges["after"] += 1
            assert result == killed[scopes[message.session]], (
                f"order {message.session}/{message.clord} with c0 {frame.first}, kill written in {written}, "
                f"gave {result}")
        elif frame.first >= first - 200:
            edges["before"] += 1
            assert result == "forward", f"order {message.session}/{message.clord} with c0 {frame.first} gave {result}"
    tb.log.info("target orders near the commands: %d before the kill, %d after it", edges["before"], edges["after"])
    assert edges["before"] and edges["after"], f"target orders near the commands: {edges}"

    await tb.read(msg.REG_SESSION_KILL)
    await tb.read(msg.REG_ACCOUNT_KILL)
    await tb.read(msg.REG_STATUS)
    await tb.read_state(config)
    finish(tb, FaultPlan())


@cocotb.test()
async def mass_cancel_unanswered(dut):
    _, _, num_orders = build_sizes()
    config = standard_config(sessions=8, sessions_per_account=1, instruments=2)
    tb = await bring_up(dut, config, seed=87, watchdog_cycles=300_000)
    plan = FaultPlan()
    plan.age_timeout = True
    client = Client(tb, tb.rng)
    exchange = ManualExchange(tb, tb.rng, auto=False)
    await tb.write(msg.REG_AGE_TIMEOUT, UNANSWERED_TIMEOUT)
    await tb.write(msg.REG_IRQ_ENABLE, IRQ_MASS_CANCEL)
    await tb.write(msg.REG_IRQ_STATUS, IRQ_ALL)
    unanswered_session, next_session = 2, 5

    # Open four acknowledged orders on each of two sessions
    for session in (unanswered_session, next_session):
        for index in range(4):
            message = client.send(client.new(session, 1, index % 2, 100 + index, 10))
            exchange.book[(session, message.clord)] = ExchangeOrder(message)
    await tb.drain()
    for book in exchange.book.values():
        exchange.send(exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW))
    await tb.drain()
    held = sorted(key for key in exchange.book if key[0] == unanswered_session)[1]

    # Answer every generated cancel but one
    def answer(stream, frame):
        if stream != "m_exch" or not frame.generated:
            return
        message = msg.decode(frame.data)
        key = (message.session, message.clord)
        if key != held:
            exchange.schedule(tb.cycle + 40, ("cancel", key, None))

    tb.listeners.append(answer)

    # Refuse a command with no scope and one past the last account
    for malformed in (unanswered_session << 16, msg.MC_ACCOUNT | tb.num_sessions << 16):
        await tb.write(msg.REG_MC_CMD, malformed, error_expected=True)
    tb.log.info("malformed MC_CMD writes got pslverr by cycle %d", tb.cycle)

    count = len(tb.epoch.apb)
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | unanswered_session << 16)
    await tb.cycles(1)
    command = tb.epoch.apb[count].cycle
    polls = []
    done = await poll_mass_cancel(tb, polls, command, 20 * num_orders)
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()

    # Check that the command waited for the age timeout of the unanswered cancel and no longer
    left = next(f.first for f in tb.epoch.outputs["m_exch"]
                if f.generated and (msg.decode(f.data).session, msg.decode(f.data).clord) == held)
    entries = await read_log(tb)
    expired = [entry for entry in entries if entry[0] == CAUSE_EXPIRED]
    account = config.sessions[unanswered_session].account
    tb.log.info("unanswered cancel left in cycle %d; mass cancel written in cycle %d, done by %d (%d after the "
                "cancel left); log %s", left, command, done, done - left, [entry[:5] for entry in entries])
    assert len(expired) == 1 and expired[0][2:4] == (0, account) and len(entries) == 1, (
        f"log {entries}, expected one expired request of account {account}")
    logged = expired[0][5]
    plan.fault("expired request", account, logged - 4, logged + 16)
    plan.at(logged, lambda board: board.model.expire_request(held))
    assert left + UNANSWERED_TIMEOUT - 80 <= logged <= left + UNANSWERED_TIMEOUT + 16, (
        f"expired request logged in cycle {logged}, the cancel left in {left}")
    assert logged < done <= logged + 8 * num_orders, f"done in cycle {done}, request expired in {logged}"
    check_pending(tb, polls, {unanswered_session: command}, {unanswered_session: msg.MC_SESSION}, num_orders)
    rejecting = await tb.read(reject_new_address(account))
    assert rejecting >> account & 1, f"REJECT_NEW 0x{rejecting:x} without account {account}"

    # Serve the next command, which must not send the expired order a second cancel
    count = len(tb.epoch.apb)
    await tb.write(msg.REG_MC_CMD, msg.MC_SESSION | next_session << 16)
    command = tb.epoch.apb[count].cycle
    polls = []
    done = await poll_mass_cancel(tb, polls, command, 20 * num_orders)
    while exchange.busy():
        await tb.cycles(32)
    await tb.drain()
    cancels = generated_keys(tb, "m_exch")
    expected = sorted(exchange.book)
    tb.log.info("next mass cancel written in cycle %d, done by %d; %d generated cancels in all", command, done,
                len(cancels))
    assert sorted(cancels) == expected, f"generated cancels {sorted(cancels)}, expected one for each of {expected}"
    check_pending(tb, polls, {next_session: command}, {next_session: msg.MC_SESSION}, num_orders)

    # Answer the held cancel late, which must still match its order
    exchange.send(exchange.feedback(msg.CANCEL_ACK, exchange.book[held], kind=msg.KIND_CANCEL))
    await tb.drain()
    await tb.cycles(40)
    entries = await read_log(tb)
    assert not entries, f"late cancel-ack logged {[entry[:5] for entry in entries]}"
    await tb.read(msg.REG_STATUS)
    await tb.read_state(config)
    finish(tb, plan)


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
