"""ptr_exp unit tests: every op source against the serial reference model."""

import random

import cocotb

from exp_bench import ExpBench, FeedbackOp, HostOp, OrderOp
from exp_model import (
    CAUSE_ECC_DOUBLE,
    CAUSE_ECC_SINGLE,
    EXEC_BUY,
    HOP_INVALIDATE,
    HOP_READ,
    HOP_RESTORE,
    HOP_SNAPSHOT,
    HOP_SWAP,
    HOP_WRITE,
    INT64_MAX,
    INT64_MIN,
    MASK64,
    OPK_CANCEL,
    OPK_NEW,
    OPK_REPLACE,
    POISON_SYNDROME,
    TBL_EXPOSURE,
    TBL_POSITION,
    Fault,
    Way,
    encode,
    pack_fields,
    syndrome,
)

SCRUB_INTERVAL = 16
KEY_VALID = 1 << 31
MARKER_KEY = 0xC0000000


def plusarg(name, default):
    return int(cocotb.plusargs.get(name, default))


async def make_bench(dut, seed_offset=0):
    sessions = plusarg("sessions", 1024)
    instruments = plusarg("instruments", 16384)
    seed = plusarg("seed", 1) * 1000 + seed_offset
    bench = ExpBench(dut, sessions, instruments, random.Random(seed), dut._log)
    dut._log.info("ptr_exp with %d sessions, %d instruments, seed %d", sessions, instruments, seed)
    await bench.start()
    return bench


def boundary(value, rng, low, high):
    """Return a value at, just below or just above a boundary, or far from it."""
    choice = rng.random()
    if choice < 0.7:
        value += rng.choice([-1, 0, 1])
    elif choice < 0.85:
        value += rng.randrange(1 << 20)
    else:
        value = rng.randrange(low, high + 1)
    return max(low, min(high, value))


def near_thresholds(rng):
    def pick(model, op):
        exposure = model.exposure[op.account]
        credit = exposure[op.side] + exposure[EXEC_BUY + op.side]
        place = model.find(op.account, op.instrument)
        net, open_buy, open_sell = [0, 0, 0] if place is None else model.way_at(place).fields
        position = net + open_buy if op.side == 0 else open_sell - net
        return (boundary(credit, rng, 0, MASK64), boundary(position, rng, INT64_MIN, INT64_MAX))

    return pick


def amount(rng, bits):
    """Mostly small amounts, sometimes near the top of the field."""
    choice = rng.random()
    if choice < 0.8:
        return rng.randrange(1, 1 << 16)
    if choice < 0.9:
        return rng.randrange(1 << (bits - 2), 1 << bits)
    return rng.randrange(0, 1 << bits)


def position_key_word(account, instrument, valid=True):
    return (KEY_VALID if valid else 0) | (instrument << 16) | account


class RandomTraffic:
    """Per-cycle generator of order, feedback and host ops on a small hot set."""

    def __init__(self, bench, rng, order_rate=0.8, feedback_rate=0.25, host_rate=0.02, paced=False):
        model = bench.model
        self.rng = rng
        self.accounts = [0, 1, 2, 3] + rng.sample(range(4, model.sessions), 4)
        self.instruments = rng.sample(range(model.instruments), 6)
        self.order_rate = order_rate
        self.feedback_rate = feedback_rate
        self.host_rate = host_rate
        self.paced = paced
        self.thresholds = near_thresholds(rng)

    def key(self):
        return self.rng.choice(self.accounts), self.rng.choice(self.instruments)

    def __call__(self, bench):
        rng = self.rng
        if bench.cycle % 8 == 0 and not bench.orders and rng.random() < self.order_rate:
            account, instrument = self.key()
            kind = rng.choice([OPK_NEW, OPK_NEW, OPK_REPLACE, OPK_CANCEL])
            bench.order(OrderOp(kind, account, instrument, rng.randrange(2), amount(rng, 32),
                                amount(rng, 64), thresholds=self.thresholds))
        # Paced feedback gives one increase and one release per eight cycles,
        # the most the feedback stream can send.
        increase_due = bench.cycle % 8 == 1 if self.paced else len(bench.increases) < 2
        release_due = bench.cycle % 8 == 5 if self.paced else len(bench.releases) < 2
        if increase_due and rng.random() < self.feedback_rate:
            account, instrument = self.key()
            bench.increase(FeedbackOp(account, instrument, rng.randrange(2), amount(rng, 64),
                                      amount(rng, 32)))
        if release_due and rng.random() < self.feedback_rate:
            account, instrument = self.key()
            bench.release(FeedbackOp(account, instrument, rng.randrange(2), amount(rng, 64),
                                      amount(rng, 64)))
        if not bench.hosts and bench.host_outstanding is None and rng.random() < self.host_rate:
            bench.host(self.host_op(bench))

    def host_op(self, bench):
        rng = self.rng
        account, instrument = self.key()
        tracker = bench.model.tracker
        op = rng.choice([HOP_READ, HOP_READ, HOP_WRITE, HOP_SNAPSHOT, HOP_RESTORE])
        if op == HOP_RESTORE and tracker is not None and rng.random() < 0.8:
            table = tracker.table
            account, instrument = tracker.account, tracker.instrument
        else:
            table = rng.choice([TBL_EXPOSURE, TBL_POSITION])
        if table == TBL_EXPOSURE:
            data = pack_fields([amount(rng, 64) for _ in range(4)])
            return HostOp(TBL_EXPOSURE, op, account, 0, data)
        fields = [rng.randrange(-(1 << 20), 1 << 20), amount(rng, 32), amount(rng, 32)]
        if rng.random() < 0.2:
            fields = [0, 0, 0]
        return HostOp(TBL_POSITION, op, instrument, account, pack_fields(fields))


async def read_back(bench, accounts=None, absent=8):
    """Read every exposure entry and every model position, and some absent keys."""
    model = bench.model
    for account in accounts if accounts is not None else range(model.sessions):
        bench.host(HostOp(TBL_EXPOSURE, HOP_READ, account))
    keys = model.position_keys()
    for account, instrument in keys:
        bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    rng = bench.random
    for _ in range(absent):
        account, instrument = rng.randrange(model.sessions), rng.randrange(model.instruments)
        if (account, instrument) not in keys:
            bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    await bench.drain(limit=200 * (model.sessions + len(keys) + absent))
    bench.log.info("read back %d exposure entries and %d positions", model.sessions, len(keys))


def check_placement(bench):
    """Compare the key word of every model position with the SRAM by backdoor."""
    for (account, instrument), (bank, index, way) in bench.model.position_keys().items():
        code = bench.peek_position(bank, index, way, 0)
        expected = position_key_word(account, instrument)
        if code & 0xFFFFFFFF != expected:
            bench.error(
                f"key ({account}, {instrument}) expected in bank {bank} set {index} way {way}, "
                f"found key word {code & 0xFFFFFFFF:#x}"
            )


@cocotb.test()
async def exp_random_stream(dut):
    """Random ops from every source, checked op by op and then entry by entry."""
    bench = await make_bench(dut)
    cycles = plusarg("cycles", 6000)
    bench.hook = RandomTraffic(bench, bench.random)
    for block in range(cycles // 1000):
        await bench.run(1000)
        bench.log.info("cycle %d: %s, merges %s", bench.cycle, bench.counts, bench.merge_paths)
    bench.hook = None
    await bench.drain()
    await read_back(bench)
    check_placement(bench)
    bench.check_faults()
    assert bench.counts["x1"] > cycles // 16, "too few order ops reached X1"
    for path, count in bench.merge_paths.items():
        assert count > 0, f"no op merged from {path}"
    bench.finish()


@cocotb.test()
async def exp_forwarding_distances(dut):
    """Two ops on one entry at every distance, and ops on one entry in every slot."""
    bench = await make_bench(dut, 1)
    rng = bench.random
    account, instrument = 1, rng.randrange(bench.model.instruments)
    thresholds = near_thresholds(rng)
    makers = {
        "increase": lambda: bench.increase(FeedbackOp(account, instrument, rng.randrange(2), amount(rng, 40),
                                                      amount(rng, 20))),
        "release": lambda: bench.release(FeedbackOp(account, instrument, rng.randrange(2), amount(rng, 24),
                                                    amount(rng, 16))),
    }
    await bench.drain()
    start_paths = dict(bench.merge_paths)

    # Place an order op, then a feedback op 1 to 4 slots before or after it
    for first in ("increase", "release"):
        for distance in range(-4, 5):
            await bench.drain(settle=4)
            base = bench.cycle + 16 - (bench.cycle % 2)
            bench.order(OrderOp(rng.choice([OPK_NEW, OPK_REPLACE]), account, instrument, rng.randrange(2),
                                amount(rng, 20), amount(rng, 40), thresholds=thresholds), earliest=base)
            bench.order_spacing = 8
            bench.last_order = base - 8
            queue = bench.increases if first == "increase" else bench.releases
            makers[first]()
            queue[-1].earliest = base + 2 * distance
            if distance == 0:
                queue[-1].earliest = base + 2
            # A follow-up order reads the result of both
            bench.order(OrderOp(OPK_NEW, account, instrument, rng.randrange(2), amount(rng, 20),
                                amount(rng, 40), thresholds=thresholds), earliest=base + 8)
            await bench.drain(settle=4)
    bench.log.info("pairs done: %s, merges %s", bench.counts, bench.merge_paths)

    # Fill every read slot with ops on the one entry
    for _ in range(3):
        for step in range(48):
            if step % 4 == 0:
                bench.order(OrderOp(rng.choice([OPK_NEW, OPK_REPLACE]), account, instrument, rng.randrange(2),
                                    amount(rng, 20), amount(rng, 40), thresholds=thresholds))
            makers["increase"]()
            makers["release"]()
            if step % 6 == 0:
                bench.host(HostOp(TBL_EXPOSURE, HOP_READ, account))
                bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
        await bench.drain()
    bench.log.info("back to back done: %s, merges %s", bench.counts, bench.merge_paths)
    for path in ("x2", "write", "sram"):
        assert bench.merge_paths[path] > start_paths[path], f"no merge from {path}"
    await read_back(bench, accounts=[account])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_saturation(dut):
    """Saturation at both ends of every field and exact wide checks."""
    bench = await make_bench(dut, 2)
    account, instrument = 5, 77
    top = MASK64

    # Exposure fields at the top
    bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, account, 0, pack_fields([top - 10, 3, top - 1, 0])))
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 7, 100, credit_thr=top, accept=True))
    bench.increase(FeedbackOp(account, instrument, 0, top, 1))
    bench.increase(FeedbackOp(account, instrument, 1, top, 1))
    await bench.drain()

    # Credit sums past 64 bits fail exactly
    for thr in (top, top - 1, 0):
        bench.order(OrderOp(OPK_NEW, account, instrument, 0, 1, 1, credit_thr=thr, accept=False))
    bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, account, 0, pack_fields([1 << 63, 0, (1 << 63) - 1, 0])))
    for thr in (top, top - 1):
        bench.order(OrderOp(OPK_NEW, account, instrument, 0, 1, 1, credit_thr=thr, accept=False))

    # Exposure fields at zero
    bench.release(FeedbackOp(account, instrument, 0, top, 0))
    bench.release(FeedbackOp(account, instrument, 1, 5, 0))
    bench.release(FeedbackOp(account, instrument, 1, 5, 0))
    await bench.drain()

    # Net position at both ends
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([INT64_MAX - 5, 0, 0])))
    bench.increase(FeedbackOp(account, instrument, 0, 0, 100))
    bench.increase(FeedbackOp(account, instrument, 0, 0, (1 << 32) - 1))
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 1, 0, position_thr=INT64_MAX, accept=False))
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([INT64_MIN + 5, 0, 0])))
    bench.increase(FeedbackOp(account, instrument, 1, 0, 100))
    bench.increase(FeedbackOp(account, instrument, 1, 0, 7))
    for thr in (INT64_MAX, INT64_MIN, -1):
        bench.order(OrderOp(OPK_NEW, account, instrument, 1, 1, 0, position_thr=thr, accept=False))
    await bench.drain()

    # Open quantities at both ends
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([INT64_MIN + 1, top - 3, 0])))
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 10, 0, accept=True))
    for side in (0, 1):
        for thr in (INT64_MAX, INT64_MIN, 0, -1):
            bench.order(OrderOp(OPK_NEW, account, instrument, side, 1, 0, position_thr=thr, accept=False))
    bench.release(FeedbackOp(account, instrument, 0, 0, top))
    bench.release(FeedbackOp(account, instrument, 1, 0, top))
    bench.increase(FeedbackOp(account, instrument, 1, 0, (1 << 32) - 1))
    await bench.drain()
    await read_back(bench, accounts=[account])
    bench.check_faults()
    bench.finish()


def flip_bits(code, *bits):
    for bit in bits:
        code ^= 1 << bit
    return code


@cocotb.test()
async def exp_poison_exposure(dut):
    """A double-bit error poisons an exposure entry through forwarding until a restore."""
    bench = await make_bench(dut, 3)
    account, instrument = 2, 10
    bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, account, 0, pack_fields([1000, 2000, 3000, 4000])))
    await bench.drain()

    # Flip two data bits of word 5
    def corrupt(bench):
        bench.poke_exposure(account, 5, flip_bits(bench.peek_exposure(account, 5), 3, 17))
        bench.model.exposure_poison[account] = True
        bench.log.info("cycle %d: two bits flipped in exposure entry %d", bench.cycle, account)

    await bench.backdoor(corrupt)

    # An increase reads it, the order in the next slot takes it by forwarding
    base = bench.cycle + 8 - (bench.cycle % 2)
    bench.increase(FeedbackOp(account, instrument, 0, 50, 5), earliest=base)
    bench.last_order = base - 8
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 1, 10), earliest=base + 2)
    bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_EXPOSURE, account, account))
    await bench.drain()
    if bench.counts["x1"] == 0:
        bench.error("order op never reached X1")

    # The write-back keeps the poison mark
    mark = syndrome(bench.peek_exposure(account, 0))
    if mark != POISON_SYNDROME:
        bench.error(f"word 0 syndrome {mark:#x} after write-back, expected the poison mark")

    # Poison stays through more ops, and reads report it
    for _ in range(4):
        bench.increase(FeedbackOp(account, instrument, 1, 7, 1))
        bench.release(FeedbackOp(account, instrument, 0, 3, 1))
        bench.order(OrderOp(OPK_NEW, account, instrument, 1, 1, 1))
    bench.host(HostOp(TBL_EXPOSURE, HOP_READ, account, check_data=False))
    await bench.drain()

    # Snapshot, traffic at full rate, restore
    bench.host(HostOp(TBL_EXPOSURE, HOP_SNAPSHOT, account, check_data=False))
    await bench.drain()
    for _ in range(12):
        bench.increase(FeedbackOp(account, instrument, 0, 11, 1))
        bench.release(FeedbackOp(account, instrument, 1, 2, 1))
        bench.order(OrderOp(OPK_NEW, account, instrument, 1, 1, 1))
    bench.host(HostOp(TBL_EXPOSURE, HOP_RESTORE, account, 0, pack_fields([1000, 2000, 3000, 4000])),
               earliest=bench.cycle + 30)
    await bench.drain()
    mark = syndrome(bench.peek_exposure(account, 0))
    if mark != 0:
        bench.error(f"word 0 syndrome {mark:#x} after restore, expected a clean word")
    if bench.model.exposure_poison[account]:
        bench.error("model still poisoned after restore")

    # Orders see clean values again
    thresholds = near_thresholds(bench.random)
    for _ in range(6):
        bench.order(OrderOp(OPK_NEW, account, instrument, bench.random.randrange(2), 3, 100,
                            thresholds=thresholds))
    await bench.drain()
    await read_back(bench, accounts=[account])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_poison_position(dut):
    """A double-bit error in a position way follows the way until a restore."""
    bench = await make_bench(dut, 4)
    account, instrument = 3, 40
    bench.increase(FeedbackOp(account, instrument, 0, 100, 25))
    bench.order(OrderOp(OPK_NEW, account, instrument, 1, 9, 100, accept=True))
    await bench.drain()
    bank, index, way = bench.model.find(account, instrument)

    def corrupt(bench):
        bench.poke_position(bank, index, way, 1, flip_bits(bench.peek_position(bank, index, way, 1), 0, 30))
        bench.model.way_at((bank, index, way)).poison = True
        bench.log.info("cycle %d: two bits flipped in bank %d set %d way %d", bench.cycle, bank, index, way)

    await bench.backdoor(corrupt)
    base = bench.cycle + 8 - (bench.cycle % 2)
    bench.release(FeedbackOp(account, instrument, 1, 10, 1), earliest=base)
    bench.last_order = base - 8
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 1, 1), earliest=base + 2)
    bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_POSITION, account, instrument))
    await bench.drain()
    mark = syndrome(bench.peek_position(bank, index, way, 0))
    if mark != POISON_SYNDROME:
        bench.error(f"key word syndrome {mark:#x} after write-back, expected the poison mark")

    # A host write replaces the way and clears its poison
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([0, 0, 0])))
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    await bench.drain()

    # Poison a new way, then snapshot, traffic and restore
    bench.increase(FeedbackOp(account, instrument, 0, 1, 3))
    bench.order(OrderOp(OPK_NEW, account, instrument, 1, 4, 100, accept=True))
    await bench.drain()
    bank, index, way = bench.model.find(account, instrument)

    def corrupt_again(bench):
        bench.poke_position(bank, index, way, 3, flip_bits(bench.peek_position(bank, index, way, 3), 4, 9))
        bench.model.way_at((bank, index, way)).poison = True

    await bench.backdoor(corrupt_again)
    bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_POSITION, account, instrument))
    bench.host(HostOp(TBL_POSITION, HOP_SNAPSHOT, instrument, account, check_data=False))
    await bench.drain()
    for _ in range(10):
        bench.increase(FeedbackOp(account, instrument, bench.random.randrange(2), 1, 2))
        bench.order(OrderOp(OPK_NEW, account, instrument, 0, 1, 1))
    bench.host(HostOp(TBL_POSITION, HOP_RESTORE, instrument, account, pack_fields([-4, 6, 8])),
               earliest=bench.cycle + 20)
    await bench.drain()
    mark = syndrome(bench.peek_position(bank, index, way, 0))
    if mark != 0:
        bench.error(f"key word syndrome {mark:#x} after restore, expected a clean word")
    thresholds = near_thresholds(bench.random)
    for _ in range(6):
        bench.order(OrderOp(OPK_NEW, account, instrument, bench.random.randrange(2), 2, 5,
                            thresholds=thresholds))
    await bench.drain()
    await read_back(bench, accounts=[account])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_poison_unowned(dut):
    """Double-bit errors in a free way and in key words are reported with the global bit."""
    bench = await make_bench(dut, 5)
    model = bench.model
    account, instrument = 6, 300
    bench.increase(FeedbackOp(account, instrument, 1, 100, 25))
    await bench.drain()
    bank, index, way = model.find(account, instrument)
    set_base = (bank << (model.set_bits + 2)) | (index << 2)

    # Only the scrubber reads a free way's data, and writes it back clean
    free = model.banks[bank][index].index(None)
    await bench.backdoor(
        lambda b: b.poke_position(bank, index, free, 3, flip_bits(b.peek_position(bank, index, free, 3), 1, 2))
    )
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    await bench.drain()
    bench.check_faults()
    bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_POSITION, 0, set_base | free, True))
    await bench.run(SCRUB_INTERVAL * 8 * model.sets + 100)
    for word in (0, 3):
        mark = syndrome(bench.peek_position(bank, index, free, word))
        if mark != 0:
            bench.error(f"free way word {word} syndrome {mark:#x}, expected a clean word")
    bench.check_faults()

    # An unreadable key word becomes a marker, and the key is not found
    await bench.backdoor(
        lambda b: b.poke_position(bank, index, way, 0, flip_bits(b.peek_position(bank, index, way, 0), 20, 35))
    )
    model.mark_unknown(bank, index, way)
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_POSITION, 0, set_base | way, True))
    await bench.drain()
    code = bench.peek_position(bank, index, way, 0)
    if syndrome(code) != POISON_SYNDROME or code & 0xFFFFFFFF != MARKER_KEY:
        bench.error(f"key word {code:#x}, expected the unknown-key marker")
    bench.check_faults()

    # An absent key of the same set fails closed, and the marker is not reported again
    (other_account, other_instrument), = keys_for_set(model, bank, index, (account, instrument), 1)
    bench.order(OrderOp(OPK_NEW, other_account, other_instrument, 0, 5, 5))
    bench.increase(FeedbackOp(other_account, other_instrument, 0, 5, 5))
    bench.host(HostOp(TBL_POSITION, HOP_READ, other_instrument, other_account))
    await bench.drain()
    if model.find(other_account, other_instrument) is not None:
        bench.error("a key was allocated beside an unknown key")
    bench.check_faults()

    # A host write of the lost key takes the marker way back
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([-25, 7, 0])))
    await bench.drain()
    if model.find(account, instrument) != (bank, index, way):
        bench.error(f"host write placed the key at {model.find(account, instrument)}, expected way {way}")
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 5, 5))
    bench.increase(FeedbackOp(other_account, other_instrument, 0, 5, 5))
    await bench.drain()
    check_placement(bench)

    # A marker is never found by account 0, instrument 0
    bank, index = model.candidates(0, 0)[0]
    free = model.banks[bank][index].index(None)
    await bench.backdoor(
        lambda b: b.poke_position(bank, index, free, 0, flip_bits(b.peek_position(bank, index, free, 0), 3, 9))
    )
    model.mark_unknown(bank, index, free)
    set_base = (bank << (model.set_bits + 2)) | (index << 2)
    bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_POSITION, 0, set_base | free, True))
    bench.host(HostOp(TBL_POSITION, HOP_READ, 0, 0))
    await bench.drain()
    bench.increase(FeedbackOp(0, 0, 0, 5, 5))
    bench.host(HostOp(TBL_POSITION, HOP_READ, 0, 0))
    await bench.drain()
    if model.find(0, 0) is not None:
        bench.error("account 0, instrument 0 was allocated beside a marker")
    await read_back(bench, accounts=[0, account, other_account])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_single_errors(dut):
    """Single-bit errors are corrected, reported once and written back."""
    bench = await make_bench(dut, 6)
    rng = bench.random
    model = bench.model
    accounts = rng.sample(range(4, model.sessions), 6)
    candidates = [(rng.randrange(model.sessions), rng.randrange(model.instruments)) for _ in range(24)]
    for account in accounts:
        bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, account, 0,
                          pack_fields([rng.getrandbits(64) for _ in range(4)])))
    for account, instrument in candidates:
        bench.increase(FeedbackOp(account, instrument, 0, 1, rng.randrange(1, 1000)))
    await bench.drain()

    # Keep keys whose sets no other chosen key can read, so each error is
    # reported by exactly one op
    keys = []
    used = set()
    for key in dict.fromkeys(candidates):
        place = model.find(*key)
        indexes = {place[1]} | {index for _, index in model.candidates(*key)}
        if place is not None and not indexes & used and len(keys) < 6:
            keys.append(key)
            used |= indexes

    flips = []

    def corrupt(bench):
        for account in accounts:
            word, bit = rng.randrange(8), rng.randrange(39)
            bench.poke_exposure(account, word, flip_bits(bench.peek_exposure(account, word), bit))
            flips.append(("exposure", account, word))
            bench.faults_expected.append(Fault(CAUSE_ECC_SINGLE, TBL_EXPOSURE, account, account))
        for account, instrument in keys:
            bank, index, way = model.find(account, instrument)
            word, bit = rng.randrange(7), rng.randrange(39)
            bench.poke_position(bank, index, way, word,
                                flip_bits(bench.peek_position(bank, index, way, word), bit))
            flips.append(("position", bank, index, way, word))
            bench.faults_expected.append(Fault(CAUSE_ECC_SINGLE, TBL_POSITION, account, instrument))

    await bench.backdoor(corrupt)

    # Ops correct some, the scrub walk the rest
    for account in accounts[:3]:
        bench.host(HostOp(TBL_EXPOSURE, HOP_READ, account))
    for account, instrument in keys[:3]:
        bench.order(OrderOp(OPK_NEW, account, instrument, 1, 1, 1))
    await bench.drain()
    await bench.run(SCRUB_INTERVAL * (8 * model.sets + model.sessions) + 100)
    for flip in flips:
        if flip[0] == "exposure":
            code = bench.peek_exposure(flip[1], flip[2])
        else:
            code = bench.peek_position(*flip[1:])
        if syndrome(code) != 0:
            bench.error(f"{flip}: word not written back corrected")
    await read_back(bench, accounts=accounts)
    bench.check_faults()
    bench.finish()


def keys_for_set(model, bank, index, exclude, count):
    keys = []
    for account in range(model.sessions):
        for instrument in range(model.instruments):
            if (account, instrument) != exclude and model.find(account, instrument) is None and \
                    model.set_index(bank, account, instrument) == index:
                keys.append((account, instrument))
                if len(keys) == count:
                    return keys
    return keys


@cocotb.test()
async def exp_position_full(dut):
    """Allocation in the less loaded set, freeing at zero and the table-full case."""
    bench = await make_bench(dut, 7)
    model = bench.model
    rng = bench.random

    # Allocate and free random keys
    keys = [(rng.randrange(model.sessions), rng.randrange(model.instruments)) for _ in range(40)]
    for account, instrument in keys:
        bench.increase(FeedbackOp(account, instrument, rng.randrange(2), 1, rng.randrange(1, 50)))
        bench.order(OrderOp(OPK_NEW, account, instrument, rng.randrange(2), rng.randrange(1, 50), 1,
                            accept=True))
    await bench.drain()
    check_placement(bench)
    for account, instrument in keys[:20]:
        place = model.find(account, instrument)
        if place is None:
            continue
        net, open_buy, open_sell = model.way_at(place).fields
        if net:
            bench.increase(FeedbackOp(account, instrument, 1 if net > 0 else 0, 0, abs(net)))
        bench.release(FeedbackOp(account, instrument, 0, 0, open_buy))
        bench.release(FeedbackOp(account, instrument, 1, 0, open_sell))
    await bench.drain()
    for account, instrument in keys[:20]:
        bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    await bench.drain()
    check_placement(bench)
    bench.log.info("%d keys held after freeing", len(model.position_keys()))

    # Fill both candidate sets of a fresh key by backdoor
    while True:
        target = (rng.randrange(model.sessions), rng.randrange(model.instruments))
        (bank0, set0), (bank1, set1) = model.candidates(*target)
        if set0 >= 4 and set1 >= 4 and model.find(*target) is None and \
                all(w is None for w in model.banks[0][set0]) and all(w is None for w in model.banks[1][set1]):
            break
    fillers = [(0, set0, key) for key in keys_for_set(model, 0, set0, target, 4)]
    fillers += [(1, set1, key) for key in keys_for_set(model, 1, set1, target, 4)]
    assert len(fillers) == 8, "not enough keys for the target sets"

    def preload(bench):
        for way, (bank, index, (account, instrument)) in enumerate(fillers):
            way %= 4
            words = [position_key_word(account, instrument), 0, 0, 5, 0, 0, 0]
            for word, value in enumerate(words):
                bench.poke_position(bank, index, way, word, encode(value))
            model.banks[bank][index][way] = Way(account, instrument, [0, 5, 0])
        bench.log.info("cycle %d: sets %d and %d filled for key %s", bench.cycle, set0, set1, target)

    await bench.backdoor(preload)
    account, instrument = target
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 5, 5))
    bench.increase(FeedbackOp(account, instrument, 0, 5, 5))
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([1, 2, 3])))
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    await bench.drain()
    if not any(f.cause == 0x0A for f in bench.faults_expected):
        bench.error("the model expected no position-full fault")

    # Free one filler, and the key finds room
    filler_account, filler_instrument = fillers[1][2]
    bench.release(FeedbackOp(filler_account, filler_instrument, 0, 0, 5))
    await bench.drain()
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 5, 5, accept=True))
    await bench.drain()
    if model.find(account, instrument) is None:
        bench.error("the key found no room after a way was freed")
    check_placement(bench)
    await read_back(bench, accounts=[account])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_held_fault_sent(dut):
    """A corrected-word event held behind a full and an exposure event is still sent."""
    bench = await make_bench(dut, 15)
    model = bench.model
    rng = bench.random

    # Find a fresh key whose two candidate sets are empty
    while True:
        target = (rng.randrange(model.sessions), rng.randrange(model.instruments))
        (bank0, set0), (bank1, set1) = model.candidates(*target)
        if set0 >= 4 and set1 >= 4 and model.find(*target) is None and \
                all(w is None for w in model.banks[0][set0]) and all(w is None for w in model.banks[1][set1]):
            break
    fillers = [(0, set0, key) for key in keys_for_set(model, 0, set0, target, 4)]
    fillers += [(1, set1, key) for key in keys_for_set(model, 1, set1, target, 4)]
    assert len(fillers) == 8, "not enough keys for the target sets"
    ordered = next(key for _, _, key in fillers[:3] if key[0] != target[0])
    released = next(key for _, _, key in fillers[:3] if key != ordered)

    # Give the ordered account an exposure entry of its own
    bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, ordered[0], 0, pack_fields([10, 20, 30, 40])))
    await bench.drain()

    # Fill both sets, then flip one bit of the key word of way 3 in bank 0
    # and one bit of the ordered account's exposure entry
    def preload(bench):
        for way, (bank, index, (account, instrument)) in enumerate(fillers):
            way %= 4
            words = [position_key_word(account, instrument), 0, 0, 5, 0, 0, 0]
            for word, value in enumerate(words):
                bench.poke_position(bank, index, way, word, encode(value))
            model.banks[bank][index][way] = Way(account, instrument, [0, 5, 0])
        bench.poke_position(0, set0, 3, 0, flip_bits(bench.peek_position(0, set0, 3, 0), 5))
        bench.poke_exposure(ordered[0], 2, flip_bits(bench.peek_exposure(ordered[0], 2), 9))
        bench.log.info("cycle %d: sets %d and %d filled for key %s, errors planted", bench.cycle, set0, set1, target)

    await bench.backdoor(preload)

    # Log every corrected-word event of the unit
    counted = []

    def watch(bench):
        fault = bench.dut.fault.value.to_unsigned()
        if (fault >> 55) & 1 and (fault >> 40) & 0xFF == CAUSE_ECC_SINGLE:
            words = (fault >> 48) & 0x3F
            counted.append((bench.cycle, words))
            bench.log.info("cycle %d: corrected-word event of table %d, %d words", bench.cycle,
                           (fault >> 36) & 0xF, words)

    bench.hook = watch

    # Send an increase that finds no room, an order two cycles later and a release two after that
    start = bench.cycle + 8 - bench.cycle % 2
    bench.increase(FeedbackOp(target[0], target[1], 0, 5, 5), earliest=start)
    bench.order(OrderOp(OPK_NEW, ordered[0], ordered[1], 0, 1, 1, accept=False), earliest=start + 2)
    bench.release(FeedbackOp(released[0], released[1], 0, 0, 0), earliest=start + 4)
    bench.log.info("increase from cycle %d, order from %d, release from %d", start, start + 2, start + 4)
    await bench.drain()
    bench.hook = None

    # Each of the three ops reads the flipped key word, and the order also the exposure word
    words = sum(count for _, count in counted)
    bench.log.info("%d corrected words sent in %d events, 4 expected", words, len(counted))
    if words != 4:
        bench.error(f"{words} corrected words sent, expected 4")
    bench.finish()


@cocotb.test()
async def exp_host_ops(dut):
    """Host reads, writes, snapshots and restores, and every refusal."""
    bench = await make_bench(dut, 8)
    model = bench.model
    account, instrument = 9, 123

    # Bad commands and indexes
    for op in (0, HOP_SWAP, HOP_INVALIDATE, 15):
        bench.host(HostOp(TBL_EXPOSURE, op, 0))
        bench.host(HostOp(TBL_POSITION, op, 0, 0))
    bench.host(HostOp(TBL_EXPOSURE, HOP_READ, model.sessions))
    bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, (1 << 20) - 1))
    bench.host(HostOp(TBL_POSITION, HOP_READ, model.instruments, 0))
    bench.host(HostOp(TBL_POSITION, HOP_READ, 0, model.sessions))

    # Other tables are not answered here
    for table in (0, 1, 2, 5, 6, 15):
        bench.host(HostOp(table, HOP_READ, 0, ignored=True))
    await bench.drain()

    # Absent keys and restores without a snapshot
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    bench.host(HostOp(TBL_POSITION, HOP_SNAPSHOT, instrument, account))
    bench.host(HostOp(TBL_EXPOSURE, HOP_RESTORE, account, 0, pack_fields([1, 2, 3, 4])))
    bench.host(HostOp(TBL_POSITION, HOP_RESTORE, instrument, account, pack_fields([1, 2, 3])))

    # Snapshot and restore under feedback
    bench.host(HostOp(TBL_EXPOSURE, HOP_WRITE, account, 0, pack_fields([10, 20, 30, 40])))
    bench.host(HostOp(TBL_EXPOSURE, HOP_SNAPSHOT, account))
    await bench.drain()
    for _ in range(8):
        bench.increase(FeedbackOp(account, instrument, 0, 5, 1))
        bench.release(FeedbackOp(account, instrument, 1, 3, 1))
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 4, 7, accept=True))
    bench.host(HostOp(TBL_EXPOSURE, HOP_RESTORE, account + 1, 0, pack_fields([0, 0, 0, 0])),
               earliest=bench.cycle + 6)
    bench.host(HostOp(TBL_EXPOSURE, HOP_RESTORE, account, 0, pack_fields([100, 2, 300, 400])),
               earliest=bench.cycle + 12)
    await bench.drain()
    bench.host(HostOp(TBL_EXPOSURE, HOP_RESTORE, account, 0, pack_fields([1, 1, 1, 1])))

    # A position snapshot moves the tracker off the exposure table
    bench.host(HostOp(TBL_POSITION, HOP_SNAPSHOT, instrument, account))
    bench.host(HostOp(TBL_EXPOSURE, HOP_SNAPSHOT, account))
    bench.host(HostOp(TBL_POSITION, HOP_SNAPSHOT, instrument, account))
    await bench.drain()
    for _ in range(6):
        bench.increase(FeedbackOp(account, instrument, 1, 5, 2))
        bench.release(FeedbackOp(account, instrument, 0, 3, 1))
    bench.host(HostOp(TBL_EXPOSURE, HOP_RESTORE, account, 0, pack_fields([1, 1, 1, 1])),
               earliest=bench.cycle + 10)
    bench.host(HostOp(TBL_POSITION, HOP_RESTORE, instrument, account + 1, pack_fields([1, 1, 1])),
               earliest=bench.cycle + 10)
    bench.host(HostOp(TBL_POSITION, HOP_RESTORE, instrument, account, pack_fields([-50, 60, 70])),
               earliest=bench.cycle + 10)
    await bench.drain()

    # A tracked way stays while its quantities are zero
    bench.host(HostOp(TBL_POSITION, HOP_SNAPSHOT, instrument, account))
    bench.host(HostOp(TBL_POSITION, HOP_WRITE, instrument, account, pack_fields([0, 0, 0])))
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    bench.host(HostOp(TBL_POSITION, HOP_RESTORE, instrument, account, pack_fields([0, 0, 0])))
    bench.host(HostOp(TBL_POSITION, HOP_READ, instrument, account))
    await bench.drain()
    await read_back(bench, accounts=[account, account + 1])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_scrub_pass(dut):
    """Measure one full scrub pass of both tables under full load."""
    bench = await make_bench(dut, 9)
    model = bench.model
    rng = bench.random
    traffic = RandomTraffic(bench, rng, order_rate=1.0, feedback_rate=1.0, host_rate=0.05, paced=True)
    bench.hook = traffic
    wraps = {"exposure": [], "position": []}
    # A position scrub op reads one way, so a pass takes eight ops per set
    units = {
        "exposure": (bench.dut.u_exposure, model.sessions, model.sessions),
        "position": (bench.dut.u_position, model.sets, 8 * model.sets),
    }
    last = {name: int(unit.scrub_index_reg.value) for name, (unit, _, _) in units.items()}

    # Time the first pass from its start, since both walks begin at entry 0 after reset
    for name, (unit, _, _) in units.items():
        if last[name] == 0 and bench.counts["scrub"] == 0:
            wraps[name].append(bench.cycle)
    limit = 3 * SCRUB_INTERVAL * max(8 * model.sets, model.sessions) + 2000
    while min(len(w) for w in wraps.values()) < 2 and bench.cycle < limit:
        await bench.step()
        for name, (unit, indexes, _) in units.items():
            index = int(unit.scrub_index_reg.value)
            if index == 0 and last[name] == indexes - 1:
                wraps[name].append(bench.cycle)
            last[name] = index
        if bench.cycle % 4096 == 0:
            bench.log.info("cycle %d: %s", bench.cycle, bench.counts)
    bench.hook = None
    await bench.drain()
    for name, (unit, _, size) in units.items():
        cycles = [b - a for a, b in zip(wraps[name], wraps[name][1:])]
        bench.log.info("%s scrub pass: %s cycles for %d entries under full load", name, cycles, size)
        if not cycles:
            bench.error(f"{name}: no full scrub pass within {limit} cycles")
        elif max(cycles) > SCRUB_INTERVAL * size + 64:
            bench.error(f"{name}: scrub pass of {max(cycles)} cycles, expected {SCRUB_INTERVAL * size}")
    for name in ("order", "increase", "release"):
        bench.log.info("%s ops served: %d", name, bench.counts[name])
    await read_back(bench, accounts=traffic.accounts)
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_reset_in_traffic(dut):
    """Reset in mid-traffic, a fresh init sweep, and an op in the first read slot after it."""
    bench = await make_bench(dut, 10)
    rng = bench.random
    bench.hook = RandomTraffic(bench, rng, feedback_rate=0.5, host_rate=0.05)
    await bench.run(700)
    bench.hook = None
    for queue in (bench.orders, bench.increases, bench.releases, bench.hosts):
        queue.clear()
    bench.faults_seen.clear()
    bench.faults_expected.clear()

    # An increase waits through the sweep and goes in the first read cycle
    bench.increase(FeedbackOp(7, 9, 0, 123, 4), earliest=0)
    taken = bench.counts["increase"]
    await bench.reset(3)
    bench.log.info("reset released in mid-traffic, init done in cycle %d", bench.init_cycle)
    if bench.init_cycle % 2:
        await bench.step()
    if bench.counts["increase"] != taken + 1:
        bench.error("increase not taken in the first read cycle after init")
    bench.hook = RandomTraffic(bench, rng)
    await bench.run(1500)
    bench.hook = None
    await bench.drain()
    await read_back(bench)
    check_placement(bench)
    bench.check_faults()
    bench.finish()


async def run_logged(bench, cycles):
    """Step the bench and return the cycle and kind of every order and feedback issue."""
    issued = []
    for _ in range(cycles):
        await bench.step()
        for kind in ("order", "increase", "release"):
            if int(getattr(bench.dut, f"{kind}_issue").value):
                issued.append((bench.cycle - 1, kind))
    return issued


def next_slot(bench, ahead=16):
    """Return a read cycle far enough ahead for an order op, and free the order spacing for it."""
    base = bench.cycle + ahead - (bench.cycle % 2)
    bench.order_spacing = 8
    bench.last_order = base - 8
    return base


def check_spacing(bench, issued, first, second, distance):
    """Expect the second op to issue exactly distance cycles after the first."""
    cycles = {kind: [cycle for cycle, name in issued if name == kind] for kind in (first, second)}
    pairs = [(a, b) for a in cycles[first] for b in cycles[second] if b - a == distance]
    if not pairs:
        bench.error(f"no {second} issued {distance} cycles after an {first}: {issued}")


def fill_other_sets(bench, keys, load):
    """Preload the bank 1 candidate set of every key to the given load, so bank 0 takes them."""
    model = bench.model
    fillers = []
    for account, instrument in keys:
        index = model.set_index(1, account, instrument)
        taken = sum(entry is not None for entry in model.banks[1][index])
        spare = [key for key in keys_for_set(model, 1, index, None, load + len(keys)) if key not in keys]
        for way, key in zip(range(taken, load), spare):
            model.banks[1][index][way] = Way(key[0], key[1], [0, 5, 0])
            fillers.append((index, way, key))

    def preload(bench):
        for index, way, (account, instrument) in fillers:
            words = [position_key_word(account, instrument), 0, 0, 5, 0, 0, 0]
            for word, value in enumerate(words):
                bench.poke_position(1, index, way, word, encode(value))

    return preload


@cocotb.test()
async def exp_position_adjacent_allocs(dut):
    """Two ops on one set allocate in adjacent op slots, with the first op accepted or rejected."""
    bench = await make_bench(dut, 10)
    model = bench.model
    rng = bench.random
    index = rng.randrange(4)
    keys = keys_for_set(model, 0, index, None, 6)
    await bench.backdoor(fill_other_sets(bench, keys, 3))

    # An accepted new order and an increase two cycles behind it
    for accept, (first, second) in ((True, keys[0:2]), (False, keys[2:4])):
        base = next_slot(bench)
        bench.order(OrderOp(OPK_NEW, first[0], first[1], 0, rng.randrange(1, 100), 10, accept=accept),
                    earliest=base)
        bench.increase(FeedbackOp(second[0], second[1], 1, 10, rng.randrange(1, 100)), earliest=base + 1)
        issued = await run_logged(bench, 40)
        check_spacing(bench, issued, "order", "increase", 2)
        await bench.drain()
        bench.log.info("order %s accepted %s, increase %s: placed at %s and %s", first, accept, second,
                       model.find(*first), model.find(*second))

    # Two increases in consecutive read slots
    for account, instrument in keys[4:6]:
        bench.increase(FeedbackOp(account, instrument, 0, 10, rng.randrange(1, 100)), earliest=bench.cycle + 4)
    issued = await run_logged(bench, 40)
    check_spacing(bench, issued, "increase", "increase", 2)
    await bench.drain()

    # Every key is in its own way of the one set, as the serial model placed it
    placed = [model.find(*key) for key in keys]
    bench.log.info("placements %s", placed)
    if [place for place in placed if place is not None and place[:2] == (0, index)] != \
            [(0, index, way) for way in range(4)]:
        bench.error(f"bank 0 set {index} holds {placed}, expected its four ways in order")
    check_placement(bench)
    await read_back(bench, accounts=[key[0] for key in keys])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_position_hit_allocated(dut):
    """An op hits the way that the op two or four cycles ahead of it has just allocated."""
    bench = await make_bench(dut, 11)
    model = bench.model
    rng = bench.random
    index = rng.randrange(4)
    keys = keys_for_set(model, 0, index, None, 6)

    # A position threshold exactly at the sum that the increase leaves, or one below it
    def boundary_check(margin):
        def thresholds(model, op):
            place = model.find(op.account, op.instrument)
            net, open_buy, _ = model.way_at(place).fields if place else (0, 0, 0)
            return (1 << 64) - 1, net + open_buy + margin
        return thresholds

    # An increase two or four cycles ahead of an order on the same new key
    for (account, instrument), distance, margin in zip(keys[:4], (2, 4, 2, 4), (0, 0, -1, -1)):
        base = next_slot(bench)
        bench.increase(FeedbackOp(account, instrument, 0, 10, rng.randrange(1, 1000)), earliest=base - distance)
        bench.order(OrderOp(OPK_NEW, account, instrument, 0, 3, 10, accept=True,
                            thresholds=boundary_check(margin)), earliest=base)
        issued = await run_logged(bench, 40)
        check_spacing(bench, issued, "increase", "order", distance)
        await bench.drain()

    # Two increases on one new key in consecutive read slots
    account, instrument = keys[4]
    for side in (0, 1):
        bench.increase(FeedbackOp(account, instrument, side, 10, rng.randrange(1, 1000)), earliest=bench.cycle + 4)
    issued = await run_logged(bench, 40)
    check_spacing(bench, issued, "increase", "increase", 2)
    await bench.drain()

    # Each key holds one way, with the sum of both ops
    for key in keys[:5]:
        (bank0, set0), (bank1, set1) = model.candidates(*key)
        copies = [(bank, number, way) for bank, number in ((bank0, set0), (bank1, set1)) for way in range(4)
                  if bench.peek_position(bank, number, way, 0) & 0xFFFFFFFF == position_key_word(*key)]
        if len(copies) != 1:
            bench.error(f"key {key} is held in {copies}, expected one way")
    check_placement(bench)
    await read_back(bench, accounts=[key[0] for key in keys])
    bench.check_faults()
    bench.finish()


@cocotb.test()
async def exp_position_single_beside_double(dut):
    """The hit way holds a single-bit error while other ways of its set hold unreadable key words."""
    bench = await make_bench(dut, 12)
    model = bench.model
    rng = bench.random
    index = rng.randrange(4)
    (account, instrument), (other_account, other_instrument) = keys_for_set(model, 0, index, None, 2)
    bench.increase(FeedbackOp(account, instrument, 0, 10, 500))
    await bench.drain()
    bank, number, way = model.find(account, instrument)
    assert (bank, number) == (0, index), "the key was not placed in bank 0"
    bad = [candidate for candidate in range(4) if candidate != way][-2:]
    set_base = number << 2

    # Flip one bit of a data word of the hit way, and two of each other key word
    def corrupt(bench):
        bench.poke_position(0, number, way, 2, flip_bits(bench.peek_position(0, number, way, 2), 5))
        for candidate in bad:
            bench.poke_position(0, number, candidate, 0,
                                flip_bits(bench.peek_position(0, number, candidate, 0), 1, 33))

    await bench.backdoor(corrupt)
    for candidate in bad:
        model.mark_unknown(0, number, candidate)

    # The order finds its key, and the increase behind it fails closed
    base = next_slot(bench)
    bench.order(OrderOp(OPK_NEW, account, instrument, 0, 7, 10, accept=True), earliest=base)
    bench.increase(FeedbackOp(other_account, other_instrument, 0, 10, 20), earliest=base + 1)
    for candidate in bad:
        bench.faults_expected.append(Fault(CAUSE_ECC_DOUBLE, TBL_POSITION, 0, set_base | candidate, True))
    issued = await run_logged(bench, 40)
    check_spacing(bench, issued, "order", "increase", 2)
    await bench.drain()
    if model.find(other_account, other_instrument) is not None:
        bench.error("the increase allocated a way beside unreadable keys")

    # The hit way went back corrected and each bad key word is a marker
    if syndrome(bench.peek_position(0, number, way, 2)) != 0:
        bench.error("the hit way's data word was not written back corrected")
    for candidate in bad:
        code = bench.peek_position(0, number, candidate, 0)
        if syndrome(code) != POISON_SYNDROME or code & 0xFFFFFFFF != MARKER_KEY:
            bench.error(f"way {candidate} key word {code:#x}, expected the unknown-key marker")

    # Later ops see the markers without reporting them
    bench.order(OrderOp(OPK_NEW, other_account, other_instrument, 0, 7, 10))
    bench.host(HostOp(TBL_POSITION, HOP_READ, other_instrument, other_account))
    await bench.drain()
    await read_back(bench, accounts=[account, other_account])
    bench.check_faults()
    bench.finish()
