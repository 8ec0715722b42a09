"""Reference model of the exposure and position tables, applied one op at a time."""

from dataclasses import dataclass, field

MASK64 = (1 << 64) - 1
INT64_MIN = -(1 << 63)
INT64_MAX = (1 << 63) - 1
TRACKER_MIN = -(1 << 66)
TRACKER_MAX = (1 << 66) - 1
HASH_MULTIPLIER = 0x9E3779B97F4A7C15

# Order-op kinds, host ops, status codes, tables and fault causes
OPK_NEW, OPK_CANCEL, OPK_REPLACE = 1, 2, 3
HOP_READ, HOP_WRITE, HOP_SWAP, HOP_SNAPSHOT, HOP_RESTORE, HOP_INVALIDATE = 1, 2, 3, 4, 5, 6
HST_OK, HST_BAD_COMMAND, HST_BAD_INDEX, HST_NOT_FOUND, HST_ECC, HST_REFUSED = 0, 1, 2, 3, 4, 5
TBL_EXPOSURE, TBL_POSITION = 3, 4
CAUSE_ECC_SINGLE, CAUSE_ECC_DOUBLE, CAUSE_POSITION_FULL = 0x01, 0x02, 0x0A

# Exposure fields, in host data order
OPEN_BUY, OPEN_SELL, EXEC_BUY, EXEC_SELL = 0, 1, 2, 3
# Position fields, in host data order
NET, POS_OPEN_BUY, POS_OPEN_SELL = 0, 1, 2

WAYS = 4
WAY_WORDS = 7


def clamp_unsigned(value):
    return max(0, min(MASK64, value))


def clamp_signed(value):
    return max(INT64_MIN, min(INT64_MAX, value))


def clamp_tracker(value):
    return max(TRACKER_MIN, min(TRACKER_MAX, value))


def to_u64(value):
    return value & MASK64


def to_s64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


def pack_fields(values):
    """Pack 64-bit fields into host data, field 0 in words 0 and 1."""
    data = 0
    for index, value in enumerate(values):
        data |= to_u64(value) << (64 * index)
    return data


def unpack_fields(data, count):
    return [(data >> (64 * index)) & MASK64 for index in range(count)]


@dataclass
class Fault:
    cause: int
    table: int
    account: int
    entry: int
    is_global: bool = False

    def key(self):
        return (self.cause, self.table, self.account, self.entry, self.is_global)


@dataclass
class Way:
    account: int
    instrument: int
    fields: list = field(default_factory=lambda: [0, 0, 0])
    poison: bool = False
    unknown: bool = False


def unknown_way():
    """A way whose key can't be read: occupied, never found, named by no owner."""
    return Way(None, None, [0, 0, 0], True, True)


@dataclass
class Tracker:
    table: int
    account: int
    instrument: int
    acc: list


class ExpModel:
    """Serial model: every op sees every earlier op exactly once."""

    def __init__(self, sessions, instruments):
        self.sessions = sessions
        self.instruments = instruments
        self.session_bits = sessions.bit_length() - 1
        self.instrument_bits = instruments.bit_length() - 1
        self.set_bits = self.instrument_bits - 3
        self.sets = instruments // 8
        self.exposure = [[0, 0, 0, 0] for _ in range(sessions)]
        self.exposure_poison = [False] * sessions
        self.banks = [[[None] * WAYS for _ in range(self.sets)] for _ in range(2)]
        self.tracker = None

    # Position placement

    def hash_mask(self, bank, bit):
        product = ((bank * 64 + bit + 1) * HASH_MULTIPLIER) & MASK64
        return product >> (64 - self.set_bits)

    def set_index(self, bank, account, instrument):
        low = instrument & (self.sets - 1)
        if bank == 1:
            low = int(format(low, f"0{self.set_bits}b")[::-1], 2)
        mix = (instrument >> self.set_bits) | (account << (self.instrument_bits - self.set_bits))
        value = low
        for bit in range(self.instrument_bits - self.set_bits + self.session_bits):
            if (mix >> bit) & 1:
                value ^= self.hash_mask(bank, bit)
        return value

    def candidates(self, account, instrument):
        return [(bank, self.set_index(bank, account, instrument)) for bank in (0, 1)]

    def find(self, account, instrument):
        """Return (bank, set, way) of the key, or None."""
        for bank, index in self.candidates(account, instrument):
            for way, entry in enumerate(self.banks[bank][index]):
                if (entry is not None and not entry.unknown and entry.account == account
                        and entry.instrument == instrument):
                    return bank, index, way
        return None

    def unknown_slot(self, account, instrument):
        """Return the first way among the key's candidates whose key can't be read, or None."""
        for bank, index in self.candidates(account, instrument):
            for way, entry in enumerate(self.banks[bank][index]):
                if entry is not None and entry.unknown:
                    return bank, index, way
        return None

    def blocked(self, account, instrument):
        """A key not found beside an unreadable key fails closed."""
        return self.find(account, instrument) is None and self.unknown_slot(account, instrument) is not None

    def mark_unknown(self, bank, index, way):
        self.banks[bank][index][way] = unknown_way()

    def free_slot(self, account, instrument):
        """Return the (bank, set, way) a new key would take, or None when both sets are full."""
        (bank0, set0), (bank1, set1) = self.candidates(account, instrument)
        load0 = sum(entry is not None for entry in self.banks[bank0][set0])
        load1 = sum(entry is not None for entry in self.banks[bank1][set1])
        if load0 == WAYS and load1 == WAYS:
            return None
        bank, index = (bank1, set1) if load1 < load0 else (bank0, set0)
        way = self.banks[bank][index].index(None)
        return bank, index, way

    def way_at(self, place):
        bank, index, way = place
        return self.banks[bank][index][way]

    def tracked(self, table, account, instrument=0):
        tracker = self.tracker
        return (
            tracker is not None
            and tracker.table == table
            and tracker.account == account
            and (table == TBL_EXPOSURE or tracker.instrument == instrument)
        )

    def release_if_empty(self, place):
        entry = self.way_at(place)
        if entry is None:
            return
        if any(entry.fields) or entry.poison or self.tracked(TBL_POSITION, entry.account, entry.instrument):
            return
        bank, index, way = place
        self.banks[bank][index][way] = None

    def track(self, table, account, instrument, index, delta):
        if self.tracked(table, account, instrument):
            self.tracker.acc[index] = clamp_tracker(self.tracker.acc[index] + delta)

    def position_change(self, account, instrument, index, delta, allocate):
        """Apply one signed delta to a position field; return False if there was no room."""
        place = self.find(account, instrument)
        if place is None:
            if not allocate:
                return True
            if self.blocked(account, instrument):
                return False
            place = self.free_slot(account, instrument)
            if place is None:
                return False
            bank, set_number, way = place
            self.banks[bank][set_number][way] = Way(account, instrument)
        entry = self.way_at(place)
        clamp = clamp_signed if index == NET else clamp_unsigned
        entry.fields[index] = clamp(entry.fields[index] + delta)
        self.track(TBL_POSITION, account, instrument, index, delta)
        self.release_if_empty(place)
        return True

    def exposure_change(self, account, index, delta):
        self.exposure[account][index] = clamp_unsigned(self.exposure[account][index] + delta)
        self.track(TBL_EXPOSURE, account, 0, index, delta)

    # Order op

    def order_checks(self, kind, account, instrument, side, credit_thr, position_thr):
        """Return (credit_ok, position_ok, full, error) as seen at X1."""
        if kind == OPK_CANCEL:
            return True, True, False, False
        exposure = self.exposure[account]
        credit_ok = exposure[side] + exposure[EXEC_BUY + side] <= credit_thr
        place = self.find(account, instrument)
        if place is None:
            net, open_buy, open_sell, poison = 0, 0, 0, False
            full = self.free_slot(account, instrument) is None
        else:
            entry = self.way_at(place)
            net, open_buy, open_sell = entry.fields
            poison = entry.poison
            full = False
        if side == 0:
            position_ok = net + open_buy <= to_s64(position_thr)
        else:
            position_ok = open_sell - net <= to_s64(position_thr)
        error = self.exposure_poison[account] or poison or self.blocked(account, instrument)
        return credit_ok, position_ok, full, error

    def order_commit(self, kind, account, instrument, side, quantity, notional):
        if kind == OPK_CANCEL:
            return
        self.exposure_change(account, OPEN_BUY + side, notional)
        self.position_change(account, instrument, POS_OPEN_BUY + side, quantity, allocate=True)

    # Feedback ops

    def increase(self, account, instrument, side, notional, quantity):
        """Apply a fill increase; return the expected fault or None."""
        self.exposure_change(account, EXEC_BUY + side, notional)
        delta = -quantity if side else quantity
        if not self.position_change(account, instrument, NET, delta, allocate=True):
            return Fault(CAUSE_POSITION_FULL, TBL_POSITION, account, instrument)
        return None

    def release(self, account, instrument, side, notional, quantity):
        self.exposure_change(account, OPEN_BUY + side, -notional)
        self.position_change(account, instrument, POS_OPEN_BUY + side, -quantity, allocate=False)

    # Host ops

    def host(self, table, op, index, key, data):
        """Apply one host op; return (status, data)."""
        if op not in (HOP_READ, HOP_WRITE, HOP_SNAPSHOT, HOP_RESTORE):
            return HST_BAD_COMMAND, 0
        if table == TBL_EXPOSURE:
            if index >= self.sessions:
                return HST_BAD_INDEX, 0
            return self.host_exposure(op, index, data)
        if index >= self.instruments or key >= self.sessions:
            return HST_BAD_INDEX, 0
        return self.host_position(op, key, index, data)

    def host_exposure(self, op, account, data):
        fields = self.exposure[account]
        if op in (HOP_READ, HOP_SNAPSHOT):
            status = HST_ECC if self.exposure_poison[account] else HST_OK
            if op == HOP_SNAPSHOT:
                self.tracker = Tracker(TBL_EXPOSURE, account, 0, [0, 0, 0, 0])
            return status, pack_fields(fields)
        if op == HOP_WRITE:
            self.exposure[account] = unpack_fields(data, 4)
        else:
            if not self.tracked(TBL_EXPOSURE, account):
                return HST_REFUSED, pack_fields(fields)
            host = unpack_fields(data, 4)
            self.exposure[account] = [clamp_unsigned(host[i] + self.tracker.acc[i]) for i in range(4)]
            self.tracker = None
        self.exposure_poison[account] = False
        return HST_OK, pack_fields(self.exposure[account])

    def host_position(self, op, account, instrument, data):
        place = self.find(account, instrument)
        entry = None if place is None else self.way_at(place)
        current = [0, 0, 0] if entry is None else list(entry.fields)
        if op == HOP_RESTORE and not self.tracked(TBL_POSITION, account, instrument):
            return HST_REFUSED, pack_fields(current)
        if op in (HOP_READ, HOP_SNAPSHOT, HOP_RESTORE) and entry is None:
            return (HST_ECC if self.blocked(account, instrument) else HST_NOT_FOUND), 0
        if op in (HOP_READ, HOP_SNAPSHOT):
            if op == HOP_SNAPSHOT:
                self.tracker = Tracker(TBL_POSITION, account, instrument, [0, 0, 0])
            return (HST_ECC if entry.poison else HST_OK), pack_fields(current)
        host = unpack_fields(data, 3)
        host[NET] = to_s64(host[NET])
        if op == HOP_WRITE:
            if place is None:
                place = self.unknown_slot(account, instrument) or self.free_slot(account, instrument)
                if place is None:
                    return HST_REFUSED, 0
                bank, set_number, way = place
                self.banks[bank][set_number][way] = Way(account, instrument)
                entry = self.way_at(place)
            entry.fields = host
        else:
            acc = self.tracker.acc
            entry.fields = [
                clamp_signed(host[NET] + acc[NET]),
                clamp_unsigned(host[POS_OPEN_BUY] + acc[POS_OPEN_BUY]),
                clamp_unsigned(host[POS_OPEN_SELL] + acc[POS_OPEN_SELL]),
            ]
            self.tracker = None
        entry.poison = False
        fields = list(entry.fields)
        self.release_if_empty(place)
        return HST_OK, pack_fields(fields)

    # Views for checks

    def position_keys(self):
        keys = {}
        for bank in (0, 1):
            for index in range(self.sets):
                for way, entry in enumerate(self.banks[bank][index]):
                    if entry is not None and not entry.unknown:
                        keys[(entry.account, entry.instrument)] = (bank, index, way)
        return keys


# Hsiao (39,32) code of the table words, from its definition: data bit j
# has the j-th weight-three column in ascending order, leaving out 0x23,
# 0x4C and 0x70.
CHECK_BITS = 7
LEFT_OUT = (0x23, 0x4C, 0x70)
COLUMNS = [p for p in range(1 << CHECK_BITS) if bin(p).count("1") == 3 and p not in LEFT_OUT]
POISON_SYNDROME = 0x7F


def encode(data):
    check = 0
    for bit in range(32):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return (check << 32) | data


def syndrome(code):
    return (encode(code & 0xFFFFFFFF) >> 32) ^ (code >> 32)
