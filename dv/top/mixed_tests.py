"""Mixed-feature stress at the top level."""

import cocotb

from fault_tests import (
    EXPOSURE_RAM,
    THROTTLE_RAM,
    Backdoor,
    FaultPlan,
    FaultScoreboard,
    active_bank,
    even,
    plant,
    quiesce,
    read_log,
    recover_command,
    reference_ram,
    reject_new_address,
    subset,
)
from harness import Account, Instrument, Session, TestbenchError, account_words, bring_up, burst_pause, \
    instrument_words, session_words, standard_config
from model import messages as msg
from model.scoreboard import Scoreboard
from traffic import Client, Exchange, ExchangeOrder, RandomRequests

SEEDS = (401, 402)
MEETING_OFFSETS = range(-12, 14, 2)
HOST_READ_OFFSETS = range(-12, 13)
# Session entry reads of an order (c1) and of an ack (f2)
ORDER_SESSION_READ = 1
ACK_SESSION_READ = 2
THROTTLE_GAPS = (8, 10, 12, 14, 16, 24)
ECC_SINGLE = msg.REG_COUNTERS + 4 * msg.COUNTER_NAMES.index("CNT_ECC_SINGLE")
WATCHDOG_CYCLES = 240_000
MASS_CANCEL_LIMIT = 120_000

# Roles of sessions, accounts and instruments
THROTTLED_SESSION = 4
DISABLED_SESSION = 15
KILLED_SESSION = 9
KILLED_ACCOUNT = 5
CANCELLED_SESSION = 3
CANCELLED_ACCOUNT = 1
POISONED_ACCOUNT = 6
SNAPSHOT_ACCOUNT = 2
RESTRICTED_INSTRUMENT = 7
NEWLY_RESTRICTED_INSTRUMENT = 6
DISABLED_INSTRUMENT = 11
POISONED_INSTRUMENT = 5
SWAPPED_INSTRUMENTS = (0, 1, 2, 3)
SWAPPED_ACCOUNTS = (2, 3)
RESTING_ACCOUNTS = (CANCELLED_ACCOUNT, 4)

# Open buy high word of an exposure entry, zero while notionals stay below 2^32
OPEN_BUY_HIGH = 1
POISON_BITS = (4, 21)


def stress_config():
    config = standard_config(
        sessions=16,
        instruments=16,
        instrument=lambda: Instrument(low=1000, high=2000, max_quantity=400),
        account=lambda: Account(buy_limit=90_000_000, sell_limit=90_000_000, max_notional=700_000,
                                max_long=20_000, max_short=20_000),
    )
    config.sessions[THROTTLED_SESSION] = Session(account=THROTTLED_SESSION // 2, burst=2, interval=64)
    config.sessions[DISABLED_SESSION].enabled = False
    config.instruments[RESTRICTED_INSTRUMENT].restricted = True
    config.instruments[DISABLED_INSTRUMENT].enabled = False
    return config


class StressExchange(Exchange):
    """Exchange that also cancels orders on its own and can hold back the answers of some sessions.

    Orders of the resting sessions are seldom filled, so that they stay open for the mass cancel.
    """

    def __init__(self, tb, rng, own_cancel=0.04, resting=(), **options):
        self.own_cancel = own_cancel
        self.resting = set(resting)
        self.paused = set()
        super().__init__(tb, rng, **options)

    def on_output(self, stream, frame):
        if stream != "m_exch":
            return
        message = msg.decode(frame.data)
        fill = self.fill
        if message.session in self.resting:
            self.fill = 0.05
        super().on_output(stream, frame)
        self.fill = fill
        if message.type == msg.NEW and self.rng.random() < self.own_cancel:
            self.schedule(self.tb.cycle + self.rng.randint(40, 400), ("own cancel", (message.session, message.clord),
                                                                      None))

    def act(self, action):
        kind, key, _ = action
        if key[0] in self.paused:
            self.schedule(self.tb.cycle + 16, action)
            return
        if kind == "own cancel":
            order = self.book.get(key)
            if order is not None and order.live and order.acked:
                order.live = False
                self.send(self.feedback(msg.CANCEL_ACK, order))
            return
        super().act(action)


class StressRequests(RandomRequests):
    """Random requests that also reuse a recent client order ID now and then.

    Sessions in held send new orders only, so that their open orders are left to the mass cancel.
    """

    def __init__(self, *args, duplicate=0.03, **options):
        super().__init__(*args, **options)
        self.duplicate = duplicate
        self.held = set()

    def next(self):
        message, advances = super().next()
        while message.session in self.held and message.type != msg.NEW:
            message, advances = super().next()
        sent = self.sent.get(message.session)
        if message.type == msg.NEW and sent and len(sent) > 1 and self.rng.random() < self.duplicate:
            message.clord = self.rng.choice(sent[-6:-1])[0]
        return message, advances


class Traffic:
    """Keeps s_ord queued so that every admission slot is taken, from the sessions allowed."""

    def __init__(self, tb, client, requests, config):
        self.tb = tb
        self.client = client
        self.requests = requests
        self.config = config
        self.running = True
        self.sent = 0
        self.task = cocotb.start_soon(self.run())

    def exclude(self, sessions):
        view = subset(self.config, [s for s in self.config.sessions if s not in sessions], self.config.instruments)
        self.requests.config = view

    def include_all(self):
        self.requests.config = self.config

    async def run(self):
        while self.running:
            if self.tb.ord_source.count() < 2:
                message, advances = self.requests.next()
                self.client.send(message, advance=advances)
                self.sent += 1
            await self.tb.cycles(4)

    async def stop(self):
        self.running = False
        await self.task
        self.tb.log.info("%d random requests sent by cycle %d", self.sent, self.tb.cycle)


async def backpressure(tb, state):
    """Alternate random stalls on both outputs with stretches of tready held high."""
    while state["running"]:
        tb.set_backpressure(burst_pause(tb.rng, 0.3), burst_pause(tb.rng, 0.3))
        await tb.cycles(tb.rng.randint(800, 2000))
        tb.set_backpressure()
        await tb.cycles(tb.rng.randint(300, 900))
    tb.set_backpressure()


class StressScoreboard(FaultScoreboard):
    """Takes a restore word by word: a word written back as read stands for the model's word at the snapshot.

    Position snapshots and restores are taken with traffic in flight as well.
    """

    def table_command(self, value, cycle):
        op = value & 0xF
        table = value >> 8 & 0xF
        if op == msg.OP_RESTORE and self.snapshot_read is not None:
            for word, read in enumerate(self.snapshot_read):
                if read is not None and self.tbl_data[word] == read:
                    self.tbl_data[word] = self.snapshot_model[word]
            self.snapshot_read = None
        if table != msg.TBL_POSITION or op not in (msg.OP_SNAPSHOT, msg.OP_RESTORE):
            super().table_command(value, cycle)
            return

        # Run the position command as if quiet, and hide the snapshot words, which depend on the op order
        self.forced_quiet = True
        try:
            Scoreboard.table_command(self, value, cycle)
        finally:
            self.forced_quiet = False
        self.snapshot_read = None
        if op == msg.OP_SNAPSHOT and self.tbl_status == msg.STATUS_OK:
            self.snapshot_model = list(self.tbl_data)
            self.snapshot_read = [None] * 8
            self.tbl_known = [False] * 8


def finish(tb, plan):
    errors = list(tb.errors)
    board = None
    for epoch in tb.epochs:
        board = StressScoreboard(epoch, tb.num_sessions, tb.num_instruments, tb.num_orders, tb.log, plan)
        errors += board.run()
        tb.log.info("epoch %d: %s", epoch.number, board.summary())
        tb.log.info("epoch %d outcomes: %s", epoch.number, board.coverage())
    if tb.watchdog_task is not None:
        tb.watchdog_task.cancel()
    if errors:
        raise AssertionError(f"{len(errors)} mismatches, first: {errors[0]}")
    return board


class Host:
    """Host actions under traffic, one at a time on the APB port."""

    def __init__(self, tb, config, plan, backdoor, client, traffic, exchange):
        self.tb = tb
        self.config = config
        self.plan = plan
        self.backdoor = backdoor
        self.client = client
        self.traffic = traffic
        self.exchange = exchange
        self.session_kill = 0
        self.account_kill = 0
        self.mass_cancel_cycles = []
        self.instrument_plant = None
        self.probe = None
        self.exposure_plant = None
        self.done = []

    async def plant_held(self, label, path, address, column, bits):
        """Plant an error, and plant it again if a write-back in flight puts the old word back."""
        tb = self.tb
        while True:
            planted = await plant(tb, self.backdoor, label, path, address, column, bits)
            await tb.cycles(16)
            if self.backdoor.peek(path, address, column) != planted.original:
                return planted
            tb.log.info("%s: a write-back of an earlier read restored the word, planting again", label)

    async def single_bit_errors(self):
        tb = self.tb
        bank = await active_bank(tb)
        targets = [
            ("session", 0, 0),
            ("instrument", 1, 1),
            ("account", 1, 6),
            ("session", 8, 0),
            ("instrument", 12, 3),
        ]
        for table, index, column in targets:
            label = f"{table} entry"
            path, address = reference_ram(table, bank, index)
            before = await tb.read(ECC_SINGLE)
            bit = tb.rng.randrange(39)
            planted = await plant(tb, self.backdoor, label, path, address, column, [bit])
            self.plan.count(planted.cycle + 1, "CNT_ECC_SINGLE")

            # Wait for the traffic or the scrubber to write the word back corrected
            start = tb.cycle
            while self.backdoor.peek(path, address, column) != planted.original:
                if tb.cycle - start > 20_000:
                    raise TestbenchError(f"{label} at {path}[{address}] not corrected within 20,000 cycles")
                await tb.cycles(8)
            corrected = tb.cycle - start
            await tb.cycles(40)
            tb.log.info("%s (bit %d) corrected %d cycles after the flip, CNT_ECC_SINGLE up by %d", label, bit,
                        corrected, await tb.read(ECC_SINGLE) - before)
        self.done.append("single-bit errors")

    async def kills(self):
        tb = self.tb
        await tb.write(msg.REG_ACCOUNT_KILL, self.account_kill | 1 << KILLED_ACCOUNT)
        self.session_kill |= 1 << KILLED_SESSION
        await tb.write(msg.REG_SESSION_KILL, self.session_kill)
        await tb.cycles(tb.rng.randint(200, 600))
        await tb.write(msg.REG_CONTROL, 1)
        await tb.cycles(tb.rng.randint(40, 160))
        await tb.write(msg.REG_CONTROL, 0)
        await tb.cycles(tb.rng.randint(100, 400))
        await tb.write(msg.REG_ACCOUNT_KILL, self.account_kill)
        self.session_kill &= ~(1 << KILLED_SESSION)
        await tb.write(msg.REG_SESSION_KILL, self.session_kill)
        tb.log.info("kill pulses done by cycle %d", tb.cycle)
        self.done.append("kills")

    async def swap(self):
        tb = self.tb

        # Narrow the band of some instruments and the notional of some accounts in the shadow bank
        for index in SWAPPED_INSTRUMENTS:
            entry = Instrument(low=1100, high=1900, max_quantity=300)
            self.config.instruments[index] = entry
            await tb.table_write(msg.TBL_INSTRUMENT, index, instrument_words(entry))
        for index in SWAPPED_ACCOUNTS:
            entry = Account(buy_limit=90_000_000, sell_limit=90_000_000, max_notional=400_000,
                            max_long=20_000, max_short=20_000)
            self.config.accounts[index] = entry
            await tb.table_write(msg.TBL_ACCOUNT, index, account_words(entry))
        for index, restricted in ((RESTRICTED_INSTRUMENT, False), (NEWLY_RESTRICTED_INSTRUMENT, True)):
            entry = Instrument(low=1000, high=2000, max_quantity=400, restricted=restricted)
            self.config.instruments[index] = entry
            await tb.table_write(msg.TBL_INSTRUMENT, index, instrument_words(entry))
        entry = Session(account=THROTTLED_SESSION // 2, burst=3, interval=24)
        self.config.sessions[THROTTLED_SESSION] = entry
        await tb.table_write(msg.TBL_SESSION, THROTTLED_SESSION, session_words(entry))

        # Start the account mass cancel while the swap copy keeps the command busy
        await tb.write(msg.REG_TBL_CMD, msg.table_command(msg.OP_SWAP, msg.TBL_SESSION))
        await tb.cycles(20)
        await self.start_mass_cancel(msg.MC_ACCOUNT, CANCELLED_ACCOUNT, self.account_sessions(CANCELLED_ACCOUNT))
        busy = await tb.read(msg.REG_TBL_STATUS) & 1
        status = await tb.wait_idle()
        assert status == msg.STATUS_OK, f"swap returned status {status}"
        assert busy, "the swap was done before the mass cancel was written"
        tb.log.info("bank swap done by cycle %d, account mass cancel written while it was busy", tb.cycle)

        # Plant an uncorrectable instrument error in the new active bank
        bank = await active_bank(tb)
        path, address = reference_ram("instrument", bank, POISONED_INSTRUMENT)
        planted = await self.plant_held("instrument entry", path, address, 1, [3, 17])
        self.instrument_plant = planted.cycle
        self.plan.count(planted.cycle + 1, "CNT_ECC_DOUBLE")
        self.plan.logged(planted.cycle)
        self.done.append("swap")

    async def start_mass_cancel(self, scope, index, sessions):
        tb = self.tb
        self.traffic.requests.held.update(sessions)
        await tb.write(msg.REG_MC_CMD, scope | index << 16)
        if scope == msg.MC_SESSION:
            self.session_kill |= 1 << index
        elif scope == msg.MC_ACCOUNT:
            self.account_kill |= 1 << index
        self.mass_cancel_cycles.append(tb.cycle)
        live = [key for key, order in self.exchange.book.items() if key[0] in sessions and order.live]
        kind = {msg.MC_SESSION: "session", msg.MC_ACCOUNT: "account", msg.MC_GLOBAL: "global scope"}[scope]
        tb.log.info("mass cancel of %s %d started in cycle %d with %d orders live at the exchange", kind, index,
                    tb.cycle, len(live))

    def account_sessions(self, account):
        return [session for session, entry in self.config.sessions.items() if entry.account == account]

    async def session_mass_cancel(self):
        tb = self.tb
        await self.start_mass_cancel(msg.MC_SESSION, CANCELLED_SESSION, [CANCELLED_SESSION])

        # Restart the scope while it is pending
        await tb.cycles(tb.rng.randint(300, 1500))
        await self.start_mass_cancel(msg.MC_SESSION, CANCELLED_SESSION, [CANCELLED_SESSION])
        self.done.append("session mass cancel")

    async def poisoned_exposure(self):
        tb = self.tb
        sessions = [s for s, entry in self.config.sessions.items() if entry.account == POISONED_ACCOUNT]

        # Quiet the account, so that the flip meets no update in flight
        self.traffic.exclude(sessions)
        self.exchange.paused.update(sessions)
        await tb.cycles(160)
        planted = await self.plant_held("exposure entry", EXPOSURE_RAM, POISONED_ACCOUNT, OPEN_BUY_HIGH,
                                        list(POISON_BITS))
        self.exposure_plant = planted.cycle
        self.plan.poisoned[POISONED_ACCOUNT] = [[planted.cycle, None]]
        self.plan.count(planted.cycle + 1, "CNT_ECC_DOUBLE")
        await tb.cycles(8)
        self.probe = self.client.send(self.client.new(sessions[0], 8, msg.BUY, 1500, 10))

        # Wait for reject-new, then arm
        start = tb.cycle
        while not await tb.read(reject_new_address(POISONED_ACCOUNT)) >> POISONED_ACCOUNT & 1:
            if tb.cycle - start > 2000:
                raise AssertionError(f"account {POISONED_ACCOUNT} not in reject-new 2,000 cycles after the flip")
            await tb.cycles(16)
        tb.log.info("account %d in reject-new by cycle %d", POISONED_ACCOUNT, tb.cycle)
        await recover_command(tb, msg.RECOVER_ARM | POISONED_ACCOUNT << 16)

        # Snapshot, let the held-back answers arrive, then restore with the flipped word put right
        await tb.set_window(POISONED_ACCOUNT, 0)
        status = await tb.command(msg.table_command(msg.OP_SNAPSHOT, msg.TBL_EXPOSURE))
        words = [await tb.read(msg.REG_TBL_DATA + 4 * word) for word in range(8)]
        tb.log.info("snapshot of account %d: status %d, words %s", POISONED_ACCOUNT, status,
                    [hex(word) for word in words])
        assert status == msg.STATUS_UNCORRECTABLE, f"snapshot of the poisoned entry returned status {status}"
        self.exchange.paused.difference_update(sessions)
        await tb.cycles(tb.rng.randint(100, 300))
        words[OPEN_BUY_HIGH] = 0
        for word, value in enumerate(words):
            await tb.write(msg.REG_TBL_DATA + 4 * word, value)
        tb.tbl_data = list(words)
        status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
        self.plan.poisoned[POISONED_ACCOUNT][0][1] = tb.cycle
        assert status == msg.STATUS_OK, f"restore of the poisoned entry returned status {status}"
        refused = await recover_command(tb, msg.RECOVER_CLEAR | POISONED_ACCOUNT << 16)
        tb.log.info("account %d restored and cleared by cycle %d, clear refused %d", POISONED_ACCOUNT, tb.cycle,
                    refused)
        await tb.cycles(60)
        self.traffic.include_all()
        self.done.append("poisoned exposure")

    async def global_recovery(self):
        tb = self.tb

        # Send a feedback frame with a bad length, which is dropped without taking a number
        session = tb.rng.choice(sorted(self.traffic.requests.config.sessions))
        book = ExchangeOrder(self.client.new(session, 1, msg.BUY, 1000, 1))
        malformed = self.exchange.feedback(msg.ACK, book, kind=msg.KIND_NEW)
        malformed.length = 60
        self.exchange.seq[session] -= 1
        self.exchange.send(malformed)

        # Wait for global reject-new, then arm and clear
        start = tb.cycle
        while not await tb.read(msg.REG_STATUS) & msg.STATUS_GLOBAL_REJECT_NEW:
            if tb.cycle - start > 4000:
                raise AssertionError("no global reject-new 4,000 cycles after the malformed feedback frame")
            await tb.cycles(16)
        tb.log.info("global reject-new by cycle %d", tb.cycle)
        await tb.cycles(tb.rng.randint(50, 300))
        await recover_command(tb, msg.RECOVER_ARM | 1 << 2)
        refused = await recover_command(tb, msg.RECOVER_CLEAR | 1 << 2)
        assert not refused, "global clear after an arm was refused"
        tb.log.info("global reject-new cleared by cycle %d", tb.cycle)
        self.done.append("global recovery")

    async def tracked_restore(self):
        tb = self.tb
        await tb.set_window(SNAPSHOT_ACCOUNT, 0)
        status = await tb.command(msg.table_command(msg.OP_SNAPSHOT, msg.TBL_EXPOSURE))
        words = [await tb.read(msg.REG_TBL_DATA + 4 * word) for word in range(8)]
        assert status == msg.STATUS_OK, f"snapshot of account {SNAPSHOT_ACCOUNT} returned status {status}"
        await tb.cycles(tb.rng.randint(200, 600))
        for word, value in enumerate(words):
            await tb.write(msg.REG_TBL_DATA + 4 * word, value)
        tb.tbl_data = list(words)
        status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_EXPOSURE))
        assert status == msg.STATUS_OK, f"restore of account {SNAPSHOT_ACCOUNT} returned status {status}"
        tb.log.info("account %d restored as read by cycle %d", SNAPSHOT_ACCOUNT, tb.cycle)

        # Restore the busiest position of the account the same way
        instrument = self.largest_position(SNAPSHOT_ACCOUNT)
        if instrument is None:
            tb.log.info("no fill on account %d yet, so no position restore", SNAPSHOT_ACCOUNT)
            self.done.append("snapshot and restore")
            return
        await tb.set_window(instrument, SNAPSHOT_ACCOUNT)
        status = await tb.command(msg.table_command(msg.OP_SNAPSHOT, msg.TBL_POSITION))
        words = [await tb.read(msg.REG_TBL_DATA + 4 * word) for word in range(8)]
        assert status == msg.STATUS_OK, f"snapshot of position {SNAPSHOT_ACCOUNT}/{instrument} returned {status}"
        await tb.cycles(tb.rng.randint(200, 600))
        for word, value in enumerate(words):
            await tb.write(msg.REG_TBL_DATA + 4 * word, value)
        tb.tbl_data = list(words)
        status = await tb.command(msg.table_command(msg.OP_RESTORE, msg.TBL_POSITION))
        assert status == msg.STATUS_OK, f"restore of position {SNAPSHOT_ACCOUNT}/{instrument} returned {status}"
        tb.log.info("position %d/%d restored as read by cycle %d", SNAPSHOT_ACCOUNT, instrument, tb.cycle)
        self.done.append("snapshot and restore")

    def largest_position(self, account):
        """Instrument of the account with the largest net quantity filled so far."""
        net = {}
        for frame in self.tb.epoch.feedback:
            message = msg.decode(frame.data)
            entry = self.config.sessions.get(message.session)
            if message.type == msg.FILL and entry is not None and entry.account == account:
                signed = message.quantity if message.side == msg.BUY else -message.quantity
                net[message.instrument] = net.get(message.instrument, 0) + signed
        busiest = max(net, key=lambda instrument: abs(net[instrument]), default=None)
        return busiest if busiest is not None and net[busiest] else None

    async def wait_mass_cancel(self):
        tb = self.tb
        start = tb.cycle
        last = max(self.mass_cancel_cycles)
        while await tb.read(msg.REG_MC_STATUS) & 1:
            await tb.read(msg.REG_MC_SESSION_PENDING)
            await tb.read(msg.REG_MC_ACCOUNT_PENDING)
            if tb.cycle - last > MASS_CANCEL_LIMIT:
                raise AssertionError(f"mass cancel still busy {MASS_CANCEL_LIMIT} cycles after its last command")
            await tb.cycles(512)
        tb.log.info("mass cancel done by cycle %d, %d cycles after the last command (waited %d)", tb.cycle,
                    tb.cycle - last, tb.cycle - start)

        # Let the cancelled scopes trade again
        self.session_kill &= ~(1 << CANCELLED_SESSION)
        self.account_kill &= ~(1 << CANCELLED_ACCOUNT)
        await tb.write(msg.REG_SESSION_KILL, self.session_kill)
        await tb.write(msg.REG_ACCOUNT_KILL, self.account_kill)
        self.traffic.requests.held.clear()
        self.mass_cancel_cycles = []


def first_use(tb, since, used):
    for frame in tb.epoch.orders:
        if frame.first >= since and used(msg.decode(frame.data)):
            return frame.first
    return None


async def mixed_stress(dut, seed):
    config = stress_config()
    tb = await bring_up(dut, config, seed=seed, watchdog_cycles=WATCHDOG_CYCLES)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    plan.live_snapshots = True
    client = Client(tb, tb.rng)
    resting = [session for session, entry in config.sessions.items() if entry.account in RESTING_ACCOUNTS]
    exchange = StressExchange(tb, tb.rng, delay=(1, 24), fill=0.7, reject_new=0.06, reject_replace=0.1,
                              resting=resting)
    requests = StressRequests(client, config, tb.rng, tb.num_sessions, tb.num_instruments, book=exchange.book,
                              cancel=0.15, replace=0.15, malformed=0.02)
    traffic = Traffic(tb, client, requests, config)
    pressure = {"running": True}
    pressure_task = cocotb.start_soon(backpressure(tb, pressure))
    host = Host(tb, config, plan, backdoor, client, traffic, exchange)

    # Warm up, then run the host actions in a random order
    await tb.cycles(4000)
    await host.single_bit_errors()
    actions = [host.kills, host.swap, host.session_mass_cancel, host.poisoned_exposure, host.tracked_restore,
               host.global_recovery]
    tb.rng.shuffle(actions)
    for action in actions:
        await tb.cycles(tb.rng.randint(300, 1500))
        tb.log.info("starting %s in cycle %d", action.__name__, tb.cycle)
        await action()
        tb.log.info("%s done by cycle %d; CNT_ECC_SINGLE %d", action.__name__, tb.cycle, await tb.read(ECC_SINGLE))

    # Cancel everything, with the other scopes still pending, then stop the requests
    await host.start_mass_cancel(msg.MC_GLOBAL, 0, list(config.sessions))
    await tb.cycles(6000)
    await traffic.stop()
    await host.wait_mass_cancel()
    await tb.write(msg.REG_CONTROL, 0)
    host.done.append("global mass cancel")

    # Settle every answer
    pressure["running"] = False
    await pressure_task
    await quiesce(tb, traffic, exchange)
    for name, frames in (("s_ord", tb.epoch.orders), ("s_fb", tb.epoch.feedback)):
        gaps = [b.first - a.first for a, b in zip(frames, frames[1:])]
        tb.log.info("%s: %d frames, %d of them eight cycles after the previous one", name, len(frames),
                    gaps.count(8))

    # Place the fault windows that depend on when the traffic reached the planted words
    probe_c0 = first_use(tb, host.exposure_plant,
                         lambda m: (m.session, m.seq) == (host.probe.session, host.probe.seq))
    plan.fault("uncorrectable exposure entry", POISONED_ACCOUNT, host.exposure_plant, probe_c0 + 12 + 16)
    first = first_use(tb, host.instrument_plant,
                      lambda m: m.type in (msg.NEW, msg.REPLACE) and m.instrument == POISONED_INSTRUMENT)
    plan.instrument_errors[POISONED_INSTRUMENT] = (host.instrument_plant, (first or tb.cycle) + 40)

    # Read the log, the pending scopes and the end state, then replay the run
    await read_log(tb)
    await tb.read(msg.REG_MC_STATUS)
    await tb.read(msg.REG_SESSION_KILL)
    await tb.read(msg.REG_ACCOUNT_KILL)
    await tb.read(msg.REG_STATUS)
    await tb.read_state(config)
    board = finish(tb, plan)

    tb.log.info("host actions in order: %s", ", ".join(host.done))
    tb.log.info("%d generated cancels, %d outcomes checked at c24 with tready high", tb.generated_cancels,
                len(board.ready_latencies))
    assert board.ready_latencies, "no outcome left with its stream ready since c0"
    assert tb.generated_cancels, "the mass cancel sent no generated cancel"


@cocotb.test()
async def mixed_stress_401(dut):
    await mixed_stress(dut, SEEDS[0])


@cocotb.test()
async def mixed_stress_402(dut):
    await mixed_stress(dut, SEEDS[1])


@cocotb.test()
async def lookups_meet_single_error(dut):
    pairs = len(MEETING_OFFSETS)
    config = standard_config(sessions=2 * pairs, sessions_per_account=2, instruments=4,
                             instrument=lambda: Instrument(low=10, high=1000))
    tb = await bring_up(dut, config, seed=403)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    exchange = Exchange(tb, tb.rng, auto=False)
    bank = await active_bank(tb)

    # Send one order on every even session, to be acknowledged later
    waiting = {}
    for pair in range(pairs):
        for table in ("session", "account"):
            session = 2 * pair
            waiting[(table, pair)] = ExchangeOrder(client.send(client.new(session, 1, msg.BUY, 100, 5)))
    await tb.drain()

    # Plant a single-bit error, then meet an ack and a new order that both read the entry
    results = []
    for table in ("session", "account"):
        for pair, offset in enumerate(MEETING_OFFSETS):
            ack_session = 2 * pair
            order_session = ack_session if table == "session" else ack_session + 1
            index = ack_session if table == "session" else pair
            column = 0 if table == "session" else 6
            before = await tb.read(ECC_SINGLE)
            start = even(tb.cycle + 40)
            ack = exchange.feedback(msg.ACK, waiting[(table, pair)], kind=msg.KIND_NEW)
            ack_task = cocotb.start_soon(tb.send_feedback_at(ack.encode(), start))
            order_task = cocotb.start_soon(client.send_at(client.new(order_session, 1, msg.BUY, 100, 5),
                                                          start + offset))

            # Plant the flip two cycles ahead of the first read, so that the lookups rather than the scrubber
            # find it
            first_read = start + min(offset + ORDER_SESSION_READ, ACK_SESSION_READ)
            await tb.wait_cycle(first_read - 3)
            planted = await plant(tb, backdoor, f"{table} entry {index}", *reference_ram(table, bank, index), column,
                                  [tb.rng.randrange(32)])
            await ack_task
            await order_task
            await tb.cycles(150)
            plan.count(planted.cycle + 1, "CNT_ECC_SINGLE")
            reached = tb.epoch.orders[-1].first - tb.epoch.feedback[-1].first
            added = await tb.read(ECC_SINGLE) - before
            tb.log.info("%s entry %d: order c0 minus ack f0 %d, CNT_ECC_SINGLE up by %d", table, index, reached,
                        added)
            results.append((table, reached, added))
    await tb.drain()
    await tb.read_state(config)

    # Check every offset, then the whole run against the model
    counted = [result for result in results if result[2] != 1]
    try:
        finish(tb, plan)
    finally:
        assert not counted, f"single-bit errors not counted once (table, c0 - f0, count): {counted}"


@cocotb.test()
async def host_read_meets_lookup(dut):
    config = standard_config(sessions=len(HOST_READ_OFFSETS), instruments=4,
                             instrument=lambda: Instrument(low=10, high=1000))
    tb = await bring_up(dut, config, seed=405)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)
    bank = await active_bank(tb)

    # Plant a single-bit error in a session entry, then meet an order and a host read of the entry
    results = []
    for session, offset in enumerate(HOST_READ_OFFSETS):
        await tb.set_window(session, 0)
        before = await tb.read(ECC_SINGLE)
        start = even(tb.cycle + 40)
        command = start + offset
        order_task = cocotb.start_soon(client.send_at(client.new(session, 1, msg.BUY, 100, 5), start))
        await tb.wait_cycle(min(start, command) - 3)
        planted = await plant(tb, backdoor, f"session entry {session}", *reference_ram("session", bank, session), 0,
                              [tb.rng.randrange(32)])
        await tb.wait_cycle(command - 1)
        await tb.write(msg.REG_TBL_CMD, msg.table_command(msg.OP_READ, msg.TBL_SESSION, 1))
        written = tb.cycle
        await order_task
        status = await tb.wait_idle()
        if status != msg.STATUS_OK:
            raise TestbenchError(f"host read of session entry {session} ended with status {status}")
        await tb.cycles(150)
        plan.count(planted.cycle + 1, "CNT_ECC_SINGLE")

        # Report where the order fell against the TBL_CMD write
        reached = tb.epoch.orders[-1].first - written
        added = await tb.read(ECC_SINGLE) - before
        tb.log.info("session entry %d: order c0 minus TBL_CMD write %d, CNT_ECC_SINGLE up by %d", session, reached,
                    added)
        results.append((session, reached, added))
    await tb.drain()
    await tb.read_state(config)

    # Check every offset, then the whole run against the model
    counted = [result for result in results if result[2] != 1]
    try:
        finish(tb, plan)
    finally:
        assert not counted, f"single-bit errors not counted once (session, c0 - TBL_CMD write, count): {counted}"


@cocotb.test()
async def throttle_pair_single_error(dut):
    config = standard_config(sessions=8, sessions_per_account=2, instruments=4,
                             instrument=lambda: Instrument(low=10, high=1000))
    tb = await bring_up(dut, config, seed=404)
    backdoor = Backdoor(dut)
    plan = FaultPlan()
    client = Client(tb, tb.rng)

    # Plant an error in a throttle entry, then send two orders of its session
    results = []
    for session, gap in enumerate(THROTTLE_GAPS):
        before = await tb.read(ECC_SINGLE)
        start = even(tb.cycle + 40)
        await tb.wait_cycle(start - 6)
        planted = await plant(tb, backdoor, f"throttle entry {session}", THROTTLE_RAM, session, 0,
                              [tb.rng.randrange(32)])
        plan.count(planted.cycle + 1, "CNT_ECC_SINGLE")
        first = cocotb.start_soon(client.send_at(client.new(session, 1, msg.BUY, 100, 5), start))
        second = cocotb.start_soon(client.send_at(client.new(session, 1, msg.BUY, 100, 5), start + gap))
        await first
        await second
        await tb.cycles(150)
        added = await tb.read(ECC_SINGLE) - before
        tb.log.info("throttle entry %d: orders %d cycles apart, CNT_ECC_SINGLE up by %d", session, gap, added)
        results.append((session, gap, added))
    await tb.drain()
    await tb.read_state(config)

    # Expect one count, as the first order writes the entry back before the second reads it or hands it its value
    counted = [result for result in results if result[2] != 1]
    try:
        finish(tb, plan)
    finally:
        assert not counted, f"throttle errors not counted once (session, gap, count): {counted}"
