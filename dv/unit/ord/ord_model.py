"""Reference model of the order table, written from the interface specification."""

from dataclasses import dataclass, replace

# Order-op kinds, table check results, match kinds and pending requests
OPK_NEW, OPK_CANCEL, OPK_REPLACE = 1, 2, 3
OST_OK, OST_DUPLICATE, OST_UNKNOWN, OST_PENDING, OST_MISMATCH, OST_TOO_SMALL, OST_FULL = range(7)
MK_ACK_NEW, MK_ACK_REPLACE, MK_FILL, MK_CANCEL_ACK, MK_REJ_NEW, MK_REJ_CANCEL, MK_REJ_REPLACE, MK_CANCEL_UNSOL = range(8)
PEND_NONE, PEND_NEW, PEND_CANCEL, PEND_REPLACE = range(4)

MATCH_NAMES = {
    MK_ACK_NEW: "ack new",
    MK_ACK_REPLACE: "ack replace",
    MK_FILL: "fill",
    MK_CANCEL_ACK: "cancel-ack",
    MK_REJ_NEW: "reject new",
    MK_REJ_CANCEL: "reject cancel",
    MK_REJ_REPLACE: "reject replace",
    MK_CANCEL_UNSOL: "unsolicited cancel",
}

QTY_MAX = (1 << 32) - 1
BANKS = 4
WAYS = 4
KEY_BITS = 48
MASKS_PER_BANK = 16


def hash_masks(count):
    """The xorshift64 mask sequence of ptr_ord_hash, one mask per bucket bit."""
    masks = []
    state = 0x9E3779B97F4A7C15
    full = (1 << 64) - 1
    for _ in range(count):
        state ^= (state << 13) & full
        state ^= state >> 7
        state ^= (state << 17) & full
        masks.append(state & ((1 << KEY_BITS) - 1))
    return masks


MASKS = hash_masks(BANKS * MASKS_PER_BANK)


def key_vector(session, clord):
    return (session << 32) | clord


def buckets(session, clord, bucket_w):
    """Candidate bucket of each bank for one key."""
    key = key_vector(session, clord)
    result = []
    for bank in range(BANKS):
        value = 0
        for bit in range(bucket_w):
            if (key & MASKS[bank * MASKS_PER_BANK + bit]).bit_count() & 1:
                value |= 1 << bit
        result.append(value)
    return result


def solve_keys(constraints, session_w, bucket_w, limit):
    """Keys whose bucket in each constrained bank is the given one.

    The hash is linear over GF(2), so these keys form an affine space: one
    particular solution plus the null space of the constrained rows.
    """
    key_bits = 32 + session_w
    pivots = {}
    for bank, value in constraints.items():
        for bit in range(bucket_w):
            row = MASKS[bank * MASKS_PER_BANK + bit] & ((1 << key_bits) - 1)
            rhs = (value >> bit) & 1
            for column in reversed(range(key_bits)):
                if not (row >> column) & 1:
                    continue
                if column in pivots:
                    row ^= pivots[column][0]
                    rhs ^= pivots[column][1]
                else:
                    pivots[column] = (row, rhs)
                    break
            else:
                if rhs:
                    return []
    # Clear every pivot column from the other rows
    for column in sorted(pivots):
        for other in list(pivots):
            if other != column and (pivots[other][0] >> column) & 1:
                pivots[other] = (pivots[other][0] ^ pivots[column][0], pivots[other][1] ^ pivots[column][1])
    particular = 0
    for column, (_, rhs) in pivots.items():
        if rhs:
            particular |= 1 << column
    basis = []
    for free in range(key_bits):
        if free in pivots:
            continue
        vector = 1 << free
        for column, (row, _) in pivots.items():
            if (row >> free) & 1:
                vector |= 1 << column
        basis.append(vector)
    keys = []
    for index in range(min(limit, 1 << len(basis))):
        key = particular
        for position, vector in enumerate(basis):
            if (index >> position) & 1:
                key ^= vector
        keys.append((key >> 32, key & 0xFFFFFFFF))
    return keys


def filling_keys(base, session_w, bucket_w, limit=400):
    """Keys that, inserted in order, fill the four candidate buckets of base.

    The keys that collide with base in every bank go first. Then come groups
    that collide in three banks and share one bucket of the fourth, most
    loaded first, so the least-loaded rule sends them into the target.
    """
    target = buckets(base[0], base[1], bucket_w)
    table = KeyTable(bucket_w)
    used = {base}
    order = []

    def place(key):
        if key in used or table.full(key):
            return
        table.insert(key)
        used.add(key)
        order.append(key)

    for key in solve_keys(dict(enumerate(target)), session_w, bucket_w, 64):
        if table.full(base):
            break
        place(key)
    while not table.full(base) and len(order) < limit:
        for free_bank in (3, 2, 1, 0):
            if table.full(base):
                break
            constraints = {bank: target[bank] for bank in range(BANKS) if bank != free_bank}
            groups = {}
            for key in solve_keys(constraints, session_w, bucket_w, 4096):
                if key not in used:
                    groups.setdefault(buckets(key[0], key[1], bucket_w)[free_bank], []).append(key)
            if not groups:
                continue
            value = max(groups, key=lambda v: (sum(w is not None for w in table.bucket(free_bank, v)), len(groups[v])))
            for key in groups[value]:
                if table.full(base):
                    break
                place(key)
    return order if table.full(base) else None


def in_scope(entry, scope, index):
    """Whether an order falls in a mass-cancel scope (1 session, 2 account, 3 global)."""
    return (scope == 1 and entry.session == index) or (scope == 2 and entry.account == index) or scope == 3


@dataclass
class Entry:
    session: int
    clord: int
    account: int
    instrument: int
    side: int
    price: int
    total: int
    executed: int = 0
    pending: int = PEND_NEW
    new_price: int = 0
    new_total: int = 0
    closed: bool = False


class KeyTable:
    """Placement of keys in the four banks of 4-way buckets."""

    def __init__(self, bucket_w):
        self.bucket_w = bucket_w
        self.ways = {}
        self.where = {}

    def bucket(self, bank, index):
        return self.ways.setdefault((bank, index), [None] * WAYS)

    def loads(self, key):
        candidates = buckets(key[0], key[1], self.bucket_w)
        return candidates, [sum(way is not None for way in self.bucket(bank, index)) for bank, index in enumerate(candidates)]

    def full(self, key):
        _, loads = self.loads(key)
        return min(loads) == WAYS

    def insert(self, key):
        candidates, loads = self.loads(key)
        bank = loads.index(min(loads))
        ways = self.bucket(bank, candidates[bank])
        way = ways.index(None)
        ways[way] = key
        self.where[key] = (bank, candidates[bank], way)

    def delete(self, key):
        bank, index, way = self.where.pop(key)
        self.ways[(bank, index)][way] = None


class OrderModel:
    """Order table state, changed in the order the pipeline serializes ops."""

    def __init__(self, num_orders, bucket_w):
        self.num_orders = num_orders
        self.entries = {}
        self.keys = KeyTable(bucket_w)

    def check(self, kind, key, instrument=0, side=0, quantity=0):
        entry = self.entries.get(key)
        if kind == OPK_NEW:
            if entry is not None:
                return OST_DUPLICATE
            if self.keys.full(key) or len(self.entries) >= self.num_orders:
                return OST_FULL
            return OST_OK
        if entry is None:
            return OST_UNKNOWN
        if entry.pending != PEND_NONE or entry.closed:
            return OST_PENDING
        if kind == OPK_REPLACE:
            if entry.instrument != instrument or entry.side != side:
                return OST_MISMATCH
            if quantity <= entry.executed:
                return OST_TOO_SMALL
        return OST_OK

    def commit(self, kind, key, account=0, instrument=0, side=0, price=0, quantity=0):
        if kind == OPK_NEW:
            self.entries[key] = Entry(key[0], key[1], account, instrument, side, price, quantity)
            self.keys.insert(key)
        elif kind == OPK_CANCEL:
            self.entries[key].pending = PEND_CANCEL
        else:
            entry = self.entries[key]
            entry.pending = PEND_REPLACE
            entry.new_price = price
            entry.new_total = quantity

    def delete(self, key):
        del self.entries[key]
        self.keys.delete(key)

    def clear_way(self, bank, index, way, slot_readable=True):
        """Empty one key way as a clear way does; return the key it held.

        With an unreadable slot number the order entry stays where it is,
        and only its key goes.
        """
        key = self.keys.bucket(bank, index)[way]
        if key is not None:
            if slot_readable:
                self.delete(key)
            else:
                self.keys.delete(key)
        return key

    def mark_cancel(self, key):
        self.entries[key].pending = PEND_CANCEL

    def scope_keys(self, scope, index):
        """Orders that keep a mass cancel of the scope busy.

        Every order of the scope counts. An idle one is still to be cancelled,
        and one with a request pending or closed waits for the answer.
        """
        return [key for key, entry in self.entries.items() if in_scope(entry, scope, index)]

    def match(self, kind, key, quantity=0):
        """Apply one feedback match; return found, applied and the entry as it was."""
        entry = self.entries.get(key)
        if entry is None:
            return False, False, None
        before = replace(entry)
        needs = {
            MK_ACK_NEW: entry.pending == PEND_NEW,
            MK_REJ_NEW: entry.pending == PEND_NEW,
            MK_ACK_REPLACE: entry.pending == PEND_REPLACE,
            MK_REJ_REPLACE: entry.pending == PEND_REPLACE,
            MK_REJ_CANCEL: entry.pending == PEND_CANCEL,
            MK_FILL: True,
            MK_CANCEL_ACK: entry.pending == PEND_CANCEL,
            MK_CANCEL_UNSOL: True,
        }[kind]
        if not needs:
            return True, False, before
        delete = False
        if kind in (MK_ACK_NEW, MK_REJ_CANCEL):
            entry.pending = PEND_NONE
            delete = entry.closed
        elif kind == MK_ACK_REPLACE:
            entry.price, entry.total = entry.new_price, entry.new_total
            entry.new_price = entry.new_total = 0
            entry.pending = PEND_NONE
            entry.closed = False
            delete = entry.executed >= entry.total
        elif kind == MK_REJ_REPLACE:
            entry.new_price = entry.new_total = 0
            entry.pending = PEND_NONE
            delete = entry.closed
        elif kind == MK_FILL:
            entry.executed = min(entry.executed + quantity, QTY_MAX)
            if entry.executed >= entry.total:
                if entry.pending == PEND_NONE:
                    delete = True
                else:
                    entry.closed = True
        elif kind == MK_CANCEL_UNSOL:
            # Keep the key for the answer to a pending request
            if entry.pending == PEND_NONE:
                delete = True
            else:
                entry.closed = True
                entry.total = entry.executed
        else:
            delete = True
        if delete:
            self.delete(key)
        return True, True, before
