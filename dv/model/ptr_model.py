"""Transaction model of the risk gate."""

import copy
from dataclasses import dataclass

from .messages import (
    ACCOUNT_KILL,
    ACK,
    BAD_FIELD,
    BAD_FRAMING,
    BAD_INSTRUMENT,
    BAD_LENGTH,
    BAD_SEQUENCE,
    BAD_SESSION,
    BAD_TYPE,
    BAD_VERSION,
    BEATS,
    BUY,
    SELL,
    CANCEL,
    CANCEL_ACK,
    CREDIT,
    DUPLICATE_ID,
    EXCH_REJECT,
    FEEDBACK_TYPES,
    FILL,
    FULL_KEEP,
    GLOBAL_KILL,
    KIND_CANCEL,
    KIND_NEW,
    KIND_REPLACE,
    KEY_BANKS,
    KEY_WAYS,
    MASK32,
    MASK64,
    COUNTER_NAMES,
    MAX_NOTIONAL,
    MAX_QUANTITY,
    MC_ACCOUNT,
    MC_GLOBAL,
    MC_SESSION,
    MESSAGE_BYTES,
    NEW,
    ORDER_TYPES,
    POSITION,
    PRICE_COLLAR,
    REFERENCE_TABLES,
    REJECT_NEW,
    REPLACE,
    REPLACE_MISMATCH,
    REPLACE_TOO_SMALL,
    REQUEST_PENDING,
    RESTRICTED,
    SESSION_KILL,
    STATUS_BAD_COMMAND,
    STATUS_BAD_INDEX,
    STATUS_NOT_FOUND,
    STATUS_OK,
    STATUS_REFUSED,
    STATUS_UNCORRECTABLE,
    TABLE_ERROR,
    TABLE_FULL,
    TBL_ACCOUNT,
    TBL_CLIENT_SEQ,
    TBL_EXCHANGE_SEQ,
    TBL_EXPOSURE,
    TBL_FEEDBACK_SEQ,
    TBL_INBOUND_SEQ,
    TBL_INSTRUMENT,
    TBL_ORDER,
    TBL_ORDER_KEY,
    TBL_POSITION,
    TBL_SESSION,
    TBL_THROTTLE,
    THROTTLE,
    UNKNOWN_ORDER,
    OP_CLEAR_WAY,
    OP_INVALIDATE,
    OP_READ,
    OP_RESTORE,
    OP_SNAPSHOT,
    OP_SWAP,
    OP_WRITE,
    decode,
    join_words,
    split_words,
)

NET_MAX = (1 << 63) - 1
NET_MIN = -(1 << 63)

PENDING_NONE = 0
PENDING_NEW = 1
PENDING_CANCEL = 2
PENDING_REPLACE = 3

SEQUENCE_NAMES = {
    TBL_INBOUND_SEQ: "inbound sequence",
    TBL_FEEDBACK_SEQ: "feedback sequence",
    TBL_EXCHANGE_SEQ: "exchange sequence",
    TBL_CLIENT_SEQ: "client sequence",
}

# Fields of a reference entry that the tables keep
REFERENCE_MASKS = {
    TBL_SESSION: (0xFF01FFFF, MASK32, 0, 0, 0, 0, 0, 0),
    TBL_INSTRUMENT: (0x3, MASK32, MASK32, MASK32, 0, 0, 0, 0),
    TBL_ACCOUNT: (MASK32,) * 8,
}


# Order-key hash
KEY_HASH_SEED = 0x9E3779B97F4A7C15
KEY_MASK = (1 << 48) - 1
KEY_BUCKET_BITS = 16


def key_hash_masks():
    masks = []
    state = KEY_HASH_SEED
    for _ in range(KEY_BANKS * KEY_BUCKET_BITS):
        state ^= state << 13 & MASK64
        state ^= state >> 7
        state ^= state << 17 & MASK64
        masks.append(state & KEY_MASK)
    return masks


KEY_HASH_MASKS = key_hash_masks()


def key_buckets(session, clord, num_orders):
    """Candidate bucket of an order key in each key bank."""
    key = (session << 32 | clord) & KEY_MASK
    bits = (num_orders // 8).bit_length() - 1
    buckets = []
    for bank in range(KEY_BANKS):
        masks = KEY_HASH_MASKS[KEY_BUCKET_BITS * bank : KEY_BUCKET_BITS * bank + bits]
        buckets.append(sum(((key & mask).bit_count() & 1) << bit for bit, mask in enumerate(masks)))
    return buckets


def key_log_entry(places):
    """ERRLOG_ENTRY of an order-key error from the uncorrectable (index, way) places one read found.

    The entry names the lowest bank among them, with its bucket as TBL_INDEX
    takes it and a mask of that bucket's bad ways in bits 19:16.
    """
    index = min(index for index, _ in places)
    mask = 0
    for place, way in places:
        if place == index:
            mask |= 1 << way
    return index | mask << 16


def order_key_count(holder_reads, rewritten=True):
    """CNT_ECC_SINGLE of one corrected order-key word.

    Only an op or match whose key the word's way holds counts it, and the word
    stays in the RAM until the walker rewrites and counts it.
    """
    return holder_reads + int(rewritten)


def position_key_count(reads, writer):
    """Lowest and highest CNT_ECC_SINGLE of one corrected position key word.

    Every op on the word's set counts it until the first op that writes its
    way, which counts it too. reads holds the (earliest, latest) issue cycles
    of the other ops on the set and writer those of the op that writes the way.
    """
    low = 1 + sum(1 for earliest, latest in reads if latest < writer[0])
    high = 1 + sum(1 for earliest, latest in reads if earliest < writer[1])
    return low, high


def add_sat(value, amount):
    return min(value + amount, MASK64)


def sub_sat(value, amount):
    return max(value - amount, 0)


def net_sat(value):
    return max(NET_MIN, min(NET_MAX, value))


def to_signed64(value):
    value &= MASK64
    return value - (1 << 64) if value >> 63 else value


class Timeline:
    """A value whose changes become visible at exact or bounded cycles.

    A change made at cycle x is seen by a sampler at cycle t when x <= t.
    A change with a bounded time is certain once t reaches its latest cycle
    and possible from its earliest one.
    """

    def __init__(self, initial):
        self.initial = initial
        self.changes = []

    def set(self, value, earliest, latest=None):
        self.changes.append((earliest, earliest if latest is None else latest, value))

    def possible(self, t):
        base = self.initial
        base_index = -1
        for index, (_, latest, value) in enumerate(self.changes):
            if latest <= t:
                base = value
                base_index = index
        values = [base]
        for index, (earliest, latest, value) in enumerate(self.changes):
            if index > base_index and earliest <= t < latest and value not in values:
                values.append(value)
        return values


@dataclass
class SessionEntry:
    account: int
    enabled: bool
    burst: int
    interval: int


@dataclass
class InstrumentEntry:
    enabled: bool
    restricted: bool
    low: int
    high: int
    max_quantity: int


@dataclass
class AccountEntry:
    buy_limit: int
    sell_limit: int
    max_notional: int
    max_long: int
    max_short: int


class ReferenceBank:
    def __init__(self):
        self.entries = {table: {} for table in REFERENCE_TABLES}

    def words(self, table, index):
        return self.entries[table].get(index, [0] * 8)

    def session(self, index):
        words = self.entries[TBL_SESSION].get(index)
        if words is None:
            return SessionEntry(0, False, 0, 0)
        return SessionEntry(words[0] & 0xFFFF, bool(words[0] >> 16 & 1), words[0] >> 24 & 0xFF, words[1])

    def instrument(self, index):
        words = self.entries[TBL_INSTRUMENT].get(index)
        if words is None:
            return InstrumentEntry(False, False, 0, 0, 0)
        return InstrumentEntry(bool(words[0] & 1), bool(words[0] >> 1 & 1), words[1], words[2], words[3])

    def account(self, index):
        words = self.entries[TBL_ACCOUNT].get(index, [0] * 8)
        return AccountEntry(
            join_words(words[0:2]), join_words(words[2:4]), join_words(words[4:6]), words[6], words[7]
        )


class ReferenceHistory:
    """Active-bank versions by the first c0 that uses them, plus the shadow bank."""

    def __init__(self):
        self.versions = [(-(1 << 62), ReferenceBank())]
        self.shadow = ReferenceBank()
        self.swaps = 0

    def write_shadow(self, table, index, words):
        self.shadow.entries[table][index] = [w & m for w, m in zip(words, REFERENCE_MASKS[table])]

    def swap(self, cycle):
        active = copy.deepcopy(self.shadow)
        self.versions.append((cycle + 1, active))
        self.swaps += 1

    def bank_at(self, c0):
        bank = self.versions[0][1]
        for start, version in self.versions:
            if start <= c0:
                bank = version
        return bank

    def active(self):
        return self.versions[-1][1]


@dataclass
class Order:
    session: int
    clord: int
    account: int
    instrument: int
    side: int
    price: int
    total: int
    executed: int = 0
    pending: int = PENDING_NEW
    closed: bool = False
    new_price: int = 0
    new_total: int = 0
    accepted_c0: int = 0
    expired: bool = False

    def remaining(self):
        return max(self.total - self.executed, 0)


@dataclass
class Release:
    last_beat: int
    account: int
    instrument: int
    side: int
    notional: int
    quantity: int


class PtrModel:
    def __init__(self, num_sessions, num_instruments, num_orders, log):
        self.num_sessions = num_sessions
        self.num_instruments = num_instruments
        self.num_orders = num_orders
        self.log = log
        self.errors = []
        self.notes = []

        self.reference = ReferenceHistory()
        self.inbound_seq = {}
        self.feedback_seq = {}
        self.exchange_seq = {}
        self.client_seq = {}
        self.tat = {}

        self.exposure = {}
        self.positions = {}
        self.orders = {}
        self.releases = []
        self.lost_slots = 0

        # Key ways by (bank * buckets + bucket, way), and the way of each live key
        self.key_ways = {}
        self.key_places = {}
        self.found_places = {}

        # Entries with uncorrectable errors, and what the testbench knows of the order table layout
        self.sequence_errors = {}
        self.key_errors = {}
        self.order_slots = {}
        self.lost_orders = {}

        self.global_kill = Timeline(0)
        self.session_kill = {}
        self.account_kill = {}
        self.kill_words = {"session": [0] * 32, "account": [0] * 32}
        self.control = 0
        self.reject_new_account = {}
        self.reject_new_global = Timeline(False)
        self.faults = []

        self.recover_armed = {}
        self.recover_refused = [(0, 0)]
        self.tracker = None

        self.mass_cancel = None
        self.age_timeout = 0

        self.counters = {name: 0 for name in COUNTER_NAMES}
        self.frame_faults = 0
        self.merged_faults = 0
        self.errlog_held = 0

    # Error reporting

    def error(self, text, cycle=None):
        """Record a mismatch; report_errors logs them in cycle order."""
        self.errors.append((cycle if cycle is not None else 1 << 62, len(self.errors), text))

    def report_errors(self, limit=40):
        ordered = sorted(self.errors)
        for _, _, text in ordered[:limit]:
            self.log.error("model: %s", text)
        if len(ordered) > limit:
            self.log.error("model: %d more mismatches not shown", len(ordered) - limit)
        return [text for _, _, text in ordered]

    def note(self, text):
        self.notes.append(text)
        self.log.info("model: %s", text)

    # Sequence numbers

    def next_number(self, table, session):
        return table.get(session, 1)

    def take_number(self, table, session):
        number = table.get(session, 1)
        table[session] = (number + 1) & MASK32
        return number

    def sequence_table(self, table):
        return {
            TBL_INBOUND_SEQ: self.inbound_seq,
            TBL_FEEDBACK_SEQ: self.feedback_seq,
            TBL_EXCHANGE_SEQ: self.exchange_seq,
            TBL_CLIENT_SEQ: self.client_seq,
        }[table]

    def plant_sequence_error(self, table, session, as_read):
        """Mark a sequence entry uncorrectable, with the number that a reader will take from it."""
        self.sequence_errors[(table, session)] = as_read & MASK32

    def read_sequence(self, table, session, account, earliest, latest):
        """Number of a sequence entry as a message reads it, and whether it was uncorrectable.

        An uncorrectable entry puts the account of the message's session into
        reject-new and is rewritten with its data as read.
        """
        numbers = self.sequence_table(table)
        as_read = self.sequence_errors.pop((table, session), None)
        if as_read is None:
            return numbers.get(session, 1), False
        self.counters["CNT_ECC_DOUBLE"] = (self.counters["CNT_ECC_DOUBLE"] + 1) & MASK32
        if table != TBL_FEEDBACK_SEQ:
            # Only the faults of one feedback frame may share a log entry
            self.frame_faults = 0
        owner = account if account is not None and account < self.num_sessions else None
        self.raise_fault(f"uncorrectable {SEQUENCE_NAMES[table]} entry of session {session}", owner,
                         earliest, latest)
        numbers[session] = as_read
        return as_read, True

    def stamp(self, table, session, account, earliest, latest):
        """Take the next outbound number of a session, as read from its entry."""
        number, _ = self.read_sequence(table, session, account, earliest, latest)
        self.sequence_table(table)[session] = (number + 1) & MASK32
        return number

    def scrub_sequence_error(self, table, session, earliest, latest):
        """An uncorrectable sequence entry found by the scrubber has no known owner."""
        if (table, session) in self.sequence_errors:
            self.read_sequence(table, session, None, earliest, latest)

    def reset_session(self, session):
        for table in (self.inbound_seq, self.feedback_seq, self.exchange_seq, self.client_seq):
            table[session] = 1
        for table in SEQUENCE_NAMES:
            self.sequence_errors.pop((table, session), None)
        self.tat[session] = 0

    # Kill and reject-new state

    def kill_line(self, kind, index):
        table = self.session_kill if kind == "session" else self.account_kill
        if index not in table:
            table[index] = Timeline(0)
        return table[index]

    def kill_history(self, writes):
        """Load every kill change of the epoch up front, since a write can land between c12 and c14.

        writes holds (cycle, kind, word, value) for kill-word writes, kind "control" for
        CONTROL, and kind "mass cancel" for MC_CMD.
        """
        words = {"session": [0] * 32, "account": [0] * 32}
        for cycle, kind, word, value in writes:
            if kind == "control":
                self.global_kill.set(value & 1, cycle)
            elif kind == "mass cancel":
                scope = value & 0x3
                index = value >> 16 & 0xFFFF
                if self.mass_cancel_malformed(value):
                    continue
                if scope == MC_GLOBAL:
                    self.global_kill.set(1, cycle)
                else:
                    self.kill_line("account" if scope == MC_ACCOUNT else "session", index).set(1, cycle)
                    words["account" if scope == MC_ACCOUNT else "session"][index // 32] |= 1 << (index % 32)
            else:
                for bit in range(32):
                    index = 32 * word + bit
                    if index >= self.num_sessions:
                        continue
                    new = value >> bit & 1
                    if words[kind][word] >> bit & 1 != new:
                        self.kill_line(kind, index).set(new, cycle)
                words[kind][word] = value

    def write_kill_word(self, kind, word, value):
        if 32 * word < self.num_sessions:
            valid = (1 << min(32, self.num_sessions - 32 * word)) - 1
            self.kill_words[kind][word] = value & valid

    def reject_line(self, account):
        if account not in self.reject_new_account:
            self.reject_new_account[account] = Timeline(False)
        return self.reject_new_account[account]

    def raise_fault(self, cause, account, earliest, latest):
        """Record a fault that puts an account (or the global scope, account None) into reject-new."""
        self.faults.append((earliest, cause, account))
        self.counters["CNT_FAULTS"] = (self.counters["CNT_FAULTS"] + 1) & MASK32
        self.frame_faults += 1
        if self.frame_faults == 2:
            self.merged_faults += 1
        if self.errlog_held < 16:
            self.errlog_held += 1
        else:
            self.counters["CNT_LOG_OVERFLOW"] += 1
        for armed in self.recover_armed.values():
            if armed["global"] == (account is None) and (account is None or armed["account"] == account):
                armed["fault"] = True
        if account is None:
            self.reject_new_global.set(True, earliest, latest)
        else:
            self.reject_line(account).set(True, earliest, latest)
        self.note(f"fault '{cause}' puts {'global scope' if account is None else f'account {account}'} "
                  f"into reject-new from cycle {earliest} to {latest}")

    # Inbound format checks

    def frame_reason(self, frame):
        """Reason codes 1 to 5, which depend on the received frame alone."""
        data = frame.data
        message = decode(data)
        framing_bad = frame.beat_count != BEATS or any(keep != FULL_KEEP for keep in frame.keeps)
        if message.length != MESSAGE_BYTES:
            return BAD_LENGTH
        if message.type not in ORDER_TYPES:
            return BAD_TYPE
        if message.version != 1:
            return BAD_VERSION
        if framing_bad:
            return BAD_FRAMING
        if message.type in (NEW, REPLACE):
            if message.side > 1 or message.price == 0 or message.quantity == 0:
                return BAD_FIELD
        return None

    def arrive(self, frame, c0):
        """Format, session and sequence checks, done as the frame is admitted."""
        message = decode(frame.data)
        self.counters["CNT_ORD_RX"] = (self.counters["CNT_ORD_RX"] + 1) & MASK32
        reason = self.frame_reason(frame)
        if reason is None:
            entry = self.reference.bank_at(c0).session(message.session)
            poisoned = False
            if message.session < self.num_sessions:
                expected, poisoned = self.read_sequence(TBL_INBOUND_SEQ, message.session, entry.account,
                                                        c0 - 1, c0 + 25)
            if message.session >= self.num_sessions or not entry.enabled:
                reason = BAD_SESSION
            elif poisoned:
                reason = TABLE_ERROR
            elif message.seq != expected:
                reason = BAD_SEQUENCE
        if reason is None:
            self.take_number(self.inbound_seq, message.session)
        return reason

    # Order checks

    def account_state(self, account):
        return self.exposure.setdefault(account, [0, 0, 0, 0])

    def position(self, account, instrument, create=False):
        key = (account, instrument)
        if key not in self.positions and create:
            self.positions[key] = [0, 0, 0]
        return self.positions.get(key, [0, 0, 0])

    def unseen_releases(self, account, instrument, side, c0):
        """Certainly unseen and possibly unseen releases for an order at c0."""
        certain_notional = 0
        certain_quantity = 0
        maybe = []
        for release in self.releases:
            if release.account != account or release.side != side:
                continue
            quantity = release.quantity if release.instrument == instrument else 0
            if c0 <= release.last_beat - 2:
                certain_notional += release.notional
                certain_quantity += quantity
            elif c0 < release.last_beat + 14:
                maybe.append((release.notional, quantity))
        return certain_notional, certain_quantity, maybe

    def check_order(self, message, c0, bank):
        """Possible reasons for a message that passed the format, session and sequence checks."""
        applies = {}
        session = bank.session(message.session)
        account = session.account
        kind = message.type
        sample = c0 + 14

        if kind in (NEW, REPLACE):
            applies[GLOBAL_KILL] = set(self.global_kill.possible(sample))
            account_kill = self.kill_line("account", account).possible(sample) if account < self.num_sessions else [0]
            applies[ACCOUNT_KILL] = set(account_kill)
            applies[SESSION_KILL] = set(self.kill_line("session", message.session).possible(sample))
            states = set(self.reject_line(account).possible(sample))
            global_states = set(self.reject_new_global.possible(sample))
            rejects = set()
            for a in states:
                for g in global_states:
                    rejects.add(bool(a or g))
            applies[REJECT_NEW] = rejects

            burst = max(session.burst, 1)
            interval = session.interval
            tat = self.tat.get(message.session, 0)
            applies[THROTTLE] = {interval != 0 and tat > c0 + (burst - 1) * interval}

            instrument = bank.instrument(message.instrument)
            in_range = message.instrument < self.num_instruments
            applies[BAD_INSTRUMENT] = {not in_range or not instrument.enabled}
            applies[RESTRICTED] = {instrument.restricted}
            applies[PRICE_COLLAR] = {message.price < instrument.low or message.price > instrument.high}
            applies[MAX_QUANTITY] = {message.quantity > instrument.max_quantity}
            limits = bank.account(account)
            notional = message.price * message.quantity
            applies[MAX_NOTIONAL] = {notional > limits.max_notional}

        order = self.orders.get((message.session, message.clord))
        if kind == NEW:
            applies[DUPLICATE_ID] = {order is not None}
        else:
            applies[UNKNOWN_ORDER] = {order is None}
            pending = order is not None and (order.pending != PENDING_NONE or order.closed)
            applies[REQUEST_PENDING] = {pending}
        if kind == REPLACE:
            mismatch = order is not None and (order.instrument != message.instrument or order.side != message.side)
            applies[REPLACE_MISMATCH] = {mismatch}
            applies[REPLACE_TOO_SMALL] = {order is not None and message.quantity <= order.executed}

        if kind in (NEW, REPLACE):
            side = message.side
            state = self.account_state(account)
            held = self.position(account, message.instrument)
            unseen_notional, unseen_quantity, maybe = self.unseen_releases(account, message.instrument, side, c0)
            credit = set()
            position = set()
            for k in range(len(maybe) + 1):
                extra_notional = unseen_notional + sum(n for n, _ in maybe[k:])
                extra_quantity = unseen_quantity + sum(q for _, q in maybe[k:])
                open_notional = state[side] + extra_notional
                executed = state[2 + side]
                limit = limits.buy_limit if side == BUY else limits.sell_limit
                credit.add(open_notional + executed + notional > limit)
                open_quantity = held[1 + side] + extra_quantity
                if side == BUY:
                    position.add(held[0] + open_quantity + message.quantity > limits.max_long)
                else:
                    position.add(open_quantity - held[0] + message.quantity > limits.max_short)
            applies[CREDIT] = credit
            applies[POSITION] = position

        if kind == NEW:
            full = len(self.orders) + self.lost_slots >= self.num_orders
            if self.key_way_for(message.session, message.clord) is None:
                full = True
            key = (account, message.instrument)
            if key not in self.positions and len(self.positions) >= self.num_instruments:
                full = True
            applies[TABLE_FULL] = {full}

        if self.key_error_of(message.session, message.clord) is not None:
            # A way names no account, so its error takes the global scope
            self.counters["CNT_ECC_DOUBLE"] = (self.counters["CNT_ECC_DOUBLE"] + 1) & MASK32
            self.frame_faults = 0
            self.raise_fault(f"uncorrectable order key of {message.session}/{message.clord}", None,
                             c0 - 1, c0 + 28)
            return [TABLE_ERROR]

        reasons = []
        for code in sorted(applies):
            values = applies[code]
            if True in values or 1 in values:
                reasons.append(code)
            if not (False in values or 0 in values):
                break
        else:
            reasons.append(None)
        if self.key_errors and TABLE_ERROR not in reasons:
            reasons.insert(0, TABLE_ERROR)
        return reasons

    def commit(self, message, c0, bank):
        """Apply an accepted new order or replace, or the pending mark of a cancel."""
        session = bank.session(message.session)
        account = session.account
        key = (message.session, message.clord)
        if message.type in (NEW, REPLACE):
            tat = max(self.tat.get(message.session, 0), c0) + session.interval
            self.tat[message.session] = min(tat, MASK64)
            notional = message.price * message.quantity
            state = self.account_state(account)
            state[message.side] = add_sat(state[message.side], notional)
            held = self.position(account, message.instrument, create=True)
            held[1 + message.side] = add_sat(held[1 + message.side], message.quantity)
        if message.type == NEW:
            self.orders[key] = Order(
                session=message.session,
                clord=message.clord,
                account=account,
                instrument=message.instrument,
                side=message.side,
                price=message.price,
                total=message.quantity,
                accepted_c0=c0,
            )
            self.take_key_way(key, c0)
        elif message.type == CANCEL:
            self.orders[key].pending = PENDING_CANCEL
        elif message.type == REPLACE:
            order = self.orders[key]
            order.pending = PENDING_REPLACE
            order.new_price = message.price
            order.new_total = message.quantity

    # Feedback

    def session_entry_uncorrectable(self, session, cycle):
        """Whether a lookup of the active bank in that cycle finds the session entry uncorrectable.

        The model holds no planted reference errors, so a testbench that plants them overrides this.
        """
        return False

    def feedback(self, frame, first_cycle, last_cycle, op_cycle):
        """Check one feedback frame and apply a fill's increase at its op cycle.

        Returns what the order-table match needs, or None for a dropped frame.
        """
        self.counters["CNT_FB_RX"] = (self.counters["CNT_FB_RX"] + 1) & MASK32
        self.frame_faults = 0
        message = decode(frame.data)
        framing_bad = frame.beat_count != BEATS or any(keep != FULL_KEEP for keep in frame.keeps)
        earliest = first_cycle - 1
        latest = op_cycle + 16
        kind_ok = {
            ACK: (KIND_NEW, KIND_REPLACE),
            CANCEL_ACK: (0, KIND_CANCEL),
            EXCH_REJECT: (KIND_NEW, KIND_CANCEL, KIND_REPLACE),
        }.get(message.type)
        kind_bad = kind_ok is not None and message.kind not in kind_ok
        fill_bad = message.type == FILL and (message.side not in (BUY, SELL) or message.instrument >= self.num_instruments)
        if (message.length != MESSAGE_BYTES or message.type not in FEEDBACK_TYPES or message.version != 1
                or framing_bad or kind_bad or fill_bad):
            self.raise_fault("feedback format", None, earliest, latest)
            return None
        bank = self.reference.bank_at(first_cycle)
        entry = bank.session(message.session)
        in_range = message.session < self.num_sessions

        # Drop a frame whose session entry is uncorrectable, because its account is unknown
        if in_range and self.session_entry_uncorrectable(message.session, first_cycle + 2):
            self.counters["CNT_ECC_DOUBLE"] = (self.counters["CNT_ECC_DOUBLE"] + 1) & MASK32
            self.raise_fault(f"uncorrectable session entry {message.session} read by feedback", None,
                             earliest, latest)
            # The session table logs its own event, which never shares a log entry with the frame's
            self.frame_faults = 0
            self.raise_fault("feedback session", None, earliest, latest)
            return None

        if not in_range or not entry.enabled:
            self.raise_fault("feedback session", None, earliest, latest)
            return None
        account = entry.account
        expected, poisoned = self.read_sequence(TBL_FEEDBACK_SEQ, message.session, account, earliest, latest)
        if message.seq != expected and not poisoned:
            self.raise_fault(f"feedback sequence {message.seq} for {expected}", account, earliest, latest)
        self.feedback_seq[message.session] = (message.seq + 1) & MASK32

        if message.type == FILL:
            state = self.account_state(account)
            side = message.side
            if side in (BUY, SELL):
                state[2 + side] = add_sat(state[2 + side], message.price * message.quantity)
                held = self.position(account, message.instrument, create=True)
                held[0] = net_sat(held[0] + (message.quantity if side == BUY else -message.quantity))
                self.free_position(account, message.instrument)
        return message, account

    def feedback_match(self, checked, last_cycle, op_cycle):
        """Apply a checked feedback message to the order table at its match cycle."""
        message, account = checked
        key = (message.session, message.clord)
        order = self.orders.get(key)
        if order is not None and order.account != account:
            self.raise_fault(f"account mismatch order {message.clord}", account, op_cycle - 1, op_cycle + 16)
        matched = self.match(message, order, last_cycle, op_cycle)
        if order is not None and order.pending == PENDING_NONE:
            order.expired = False
        if not matched:
            cause = f"unmatched type 0x{message.type:02x} order {message.clord}"
            self.raise_fault(cause, account, op_cycle - 1, op_cycle + 16)

    def release(self, order, notional, quantity, last_cycle):
        state = self.account_state(order.account)
        state[order.side] = sub_sat(state[order.side], notional)
        held = self.position(order.account, order.instrument, create=True)
        held[1 + order.side] = sub_sat(held[1 + order.side], quantity)
        self.free_position(order.account, order.instrument)
        if notional or quantity:
            self.releases.append(Release(last_cycle, order.account, order.instrument, order.side, notional, quantity))

    def delete(self, order):
        key = (order.session, order.clord)
        del self.orders[key]
        self.free_key_way(key)

    def match(self, message, order, last_cycle, op_cycle):
        """Order-table effect of one feedback message; False when it does not match."""
        if order is None:
            return False
        kind = message.type
        if kind == ACK:
            if message.kind == KIND_NEW and order.pending == PENDING_NEW:
                order.pending = PENDING_NONE
                if order.closed:
                    self.delete(order)
                return True
            if message.kind == KIND_REPLACE and order.pending == PENDING_REPLACE:
                remaining = order.remaining()
                kept = min(order.executed, order.new_total)
                self.release(order, order.price * remaining + order.new_price * kept, remaining + kept, last_cycle)
                order.price = order.new_price
                order.total = order.new_total
                order.pending = PENDING_NONE
                if order.executed >= order.total:
                    self.delete(order)
                else:
                    order.closed = False
                return True
            return False
        if kind == FILL:
            if message.instrument != order.instrument or message.side != order.side:
                self.raise_fault(f"fill instrument or side differs, order {order.clord}", order.account,
                                 op_cycle - 1, op_cycle + 16)
            remaining = order.remaining()
            used = min(message.quantity, remaining)
            order.executed = min(order.executed + message.quantity, MASK64)
            self.release(order, order.price * used, used, last_cycle)
            if order.executed >= order.total:
                if order.pending != PENDING_NONE:
                    order.closed = True
                else:
                    self.delete(order)
            if message.quantity > remaining:
                self.raise_fault(f"overfill order {order.clord}", order.account, op_cycle - 1, op_cycle + 16)
            return True
        if kind == CANCEL_ACK:
            if message.kind == KIND_CANCEL and order.pending != PENDING_CANCEL:
                return False
            self.release(order, order.price * order.remaining(), order.remaining(), last_cycle)
            if message.kind == KIND_CANCEL or order.pending == PENDING_NONE:
                self.delete(order)
            else:
                # The exchange cancelled on its own while a request is pending
                order.closed = True
                order.total = order.executed
            return True
        if kind == EXCH_REJECT:
            if message.kind == KIND_NEW and order.pending == PENDING_NEW:
                self.release(order, order.price * order.remaining(), order.remaining(), last_cycle)
                self.delete(order)
                return True
            if message.kind == KIND_CANCEL and order.pending == PENDING_CANCEL:
                order.pending = PENDING_NONE
                if order.closed:
                    self.delete(order)
                return True
            if message.kind == KIND_REPLACE and order.pending == PENDING_REPLACE:
                self.release(order, order.new_price * order.new_total, order.new_total, last_cycle)
                order.pending = PENDING_NONE
                if order.closed:
                    self.delete(order)
                return True
            return False
        return False

    def free_position(self, account, instrument):
        key = (account, instrument)
        if key in self.positions and self.positions[key] == [0, 0, 0]:
            if self.tracker is None or self.tracker[1] != (TBL_POSITION, key):
                del self.positions[key]

    # Order key ways

    def key_error_of(self, session, clord):
        for place, error in self.key_errors.items():
            if self.key_ways.get(place) == (session, clord):
                return error
        return None

    def key_way_taken(self, index, way):
        # A way with an uncorrectable error stays taken until a clear way
        return (index, way) in self.key_ways or (index, way) in self.key_errors

    def key_way_for(self, session, clord):
        """Index and way that a new key takes, or None when its four candidate buckets are full."""
        buckets_per_bank = self.num_orders // 8
        best = None
        for bank, bucket in enumerate(key_buckets(session, clord, self.num_orders)):
            index = bank * buckets_per_bank + bucket
            free = [way for way in range(KEY_WAYS) if not self.key_way_taken(index, way)]
            if free and (best is None or len(free) > best[0]):
                best = (len(free), index, free[0])
        return None if best is None else best[1:]

    def take_key_way(self, key, c0):
        place = self.key_way_for(*key)
        if place is None:
            self.note(f"order {key[0]}/{key[1]} with c0 {c0} entered with no free key way")
            return
        found = self.found_places.pop(key, None)
        if found is not None and found != place:
            self.error(f"order {key[0]}/{key[1]}: key found in way {found}, placement rule gives {place}", c0)
            place = found
        self.key_ways[place] = key
        self.key_places[key] = place

    def free_key_way(self, key):
        place = self.key_places.pop(key, None)
        if place is not None and self.key_ways.get(place) == key:
            del self.key_ways[place]

    def place_key(self, index, way, session, clord):
        """Record the way in which the testbench found an order's key, for a check when the order enters."""
        self.found_places[(session, clord)] = (index, way)

    def plant_key_error(self, index, way, slot_readable=True):
        self.key_errors[(index, way)] = {"slot_readable": slot_readable}

    def clear_way(self, index, way):
        """Write a key way empty and delete its order, whose exposure stays reserved."""
        error = self.key_errors.pop((index, way), None)
        key = self.key_ways.pop((index, way), None)
        if key is not None:
            self.key_places.pop(key, None)
        order = self.orders.get(key) if key is not None else None
        if order is not None:
            del self.orders[key]
            if error is not None and not error["slot_readable"]:
                # The data slot keeps the order, out of reach of its key
                self.lost_slots += 1
                self.log_fault()
                for slot, held in list(self.order_slots.items()):
                    if held == key:
                        self.lost_orders[slot] = copy.deepcopy(order)
                        del self.order_slots[slot]
                self.note(f"clear way {index}/{way}: slot of order {key[0]}/{key[1]} lost")
            else:
                self.note(f"clear way {index}/{way} deletes order {key[0]}/{key[1]}")
        return STATUS_OK if error is None else STATUS_UNCORRECTABLE

    def log_fault(self):
        """A fault that is logged and counted but puts nothing into reject-new."""
        self.counters["CNT_FAULTS"] = (self.counters["CNT_FAULTS"] + 1) & MASK32
        if self.errlog_held < 16:
            self.errlog_held += 1
        else:
            self.counters["CNT_LOG_OVERFLOW"] += 1

    def order_words(self, slot):
        """Words and masks of an order data slot whose order the testbench located."""
        key = self.order_slots.get(slot)
        order = self.orders.get(key) if key is not None else self.lost_orders.get(slot)
        if order is None:
            return [0] * 8, [1 << 16] + [0] * 7
        head = order.session | 1 << 16 | int(order.closed) << 17 | order.pending << 18 | order.side << 20
        words = [head, order.clord, order.instrument, order.price, order.total & MASK32,
                 order.executed & MASK32, order.new_price, order.new_total]
        replace_mask = MASK32 if order.pending == PENDING_REPLACE else 0
        return words, [0x1FFFFF] + [MASK32] * 5 + [replace_mask] * 2

    def prune_releases(self, cycle):
        self.releases = [r for r in self.releases if r.last_beat + 14 > cycle - 64]

    # Snapshot tracker

    def entry_value(self, table, key):
        if table == TBL_EXPOSURE:
            return list(self.account_state(key))
        return list(self.position(*key))

    def set_entry_value(self, table, key, value):
        if table == TBL_EXPOSURE:
            self.exposure[key] = [min(max(v, 0), MASK64) for v in value]
        else:
            self.positions[key] = [net_sat(value[0]), min(max(value[1], 0), MASK64), min(max(value[2], 0), MASK64)]
            self.free_position(*key)

    # Host table commands

    def table_index_ok(self, table, index, key):
        if table in (TBL_SESSION, TBL_ACCOUNT, TBL_EXPOSURE, TBL_INBOUND_SEQ, TBL_FEEDBACK_SEQ,
                     TBL_THROTTLE, TBL_EXCHANGE_SEQ, TBL_CLIENT_SEQ):
            return index < self.num_sessions
        if table == TBL_INSTRUMENT:
            return index < self.num_instruments
        if table == TBL_POSITION:
            return index < self.num_instruments and key < self.num_sessions
        if table == TBL_ORDER:
            return index < self.num_orders
        return False

    def entry_words(self, table, index, key, bank):
        """Words of one entry, or None when the entry is not predictable."""
        if table in REFERENCE_TABLES:
            source = self.reference.active() if bank else self.reference.shadow
            return STATUS_OK, list(source.words(table, index))
        if table == TBL_EXPOSURE:
            state = self.account_state(index)
            return STATUS_OK, [word for value in state for word in split_words(value, 2)]
        if table == TBL_POSITION:
            held = self.positions.get((key, index))
            if held is None:
                return STATUS_NOT_FOUND, None
            words = split_words(held[0] & MASK64, 2) + split_words(held[1], 2) + split_words(held[2], 2)
            return STATUS_OK, words + [0, 0]
        if table == TBL_INBOUND_SEQ:
            return STATUS_OK, [self.next_number(self.inbound_seq, index)] + [0] * 7
        if table == TBL_FEEDBACK_SEQ:
            return STATUS_OK, [self.next_number(self.feedback_seq, index)] + [0] * 7
        if table == TBL_EXCHANGE_SEQ:
            return STATUS_OK, [self.next_number(self.exchange_seq, index)] + [0] * 7
        if table == TBL_CLIENT_SEQ:
            return STATUS_OK, [self.next_number(self.client_seq, index)] + [0] * 7
        if table == TBL_THROTTLE:
            return STATUS_OK, split_words(self.tat.get(index, 0), 2) + [0] * 6
        return STATUS_OK, None

    def write_entry(self, table, index, key, words):
        if table in REFERENCE_TABLES:
            self.reference.write_shadow(table, index, words)
        elif table == TBL_EXPOSURE:
            self.exposure[index] = [join_words(words[2 * i : 2 * i + 2]) for i in range(4)]
        elif table == TBL_POSITION:
            value = [to_signed64(join_words(words[0:2])), join_words(words[2:4]), join_words(words[4:6])]
            self.positions[(key, index)] = value
            self.free_position(key, index)
        elif table == TBL_INBOUND_SEQ:
            self.inbound_seq[index] = words[0]
        elif table == TBL_FEEDBACK_SEQ:
            self.feedback_seq[index] = words[0]
        elif table == TBL_EXCHANGE_SEQ:
            self.exchange_seq[index] = words[0]
        elif table == TBL_CLIENT_SEQ:
            self.client_seq[index] = words[0]
        elif table == TBL_THROTTLE:
            self.tat[index] = join_words(words[0:2])

    def table_command(self, op, table, bank, index, key, data, cycle):
        """Run one host table command; returns (status, result words or None, notes)."""
        if op == OP_READ:
            if table > TBL_CLIENT_SEQ:
                return STATUS_BAD_COMMAND, None
            if not self.table_index_ok(table, index, key):
                return STATUS_BAD_INDEX, None
            if (table, index) in self.sequence_errors:
                # A host read has no owner for the error, like the scrubber
                self.scrub_sequence_error(table, index, cycle - 1, cycle + 64)
                return STATUS_UNCORRECTABLE, [self.next_number(self.sequence_table(table), index)] + [0] * 7
            if table == TBL_ORDER:
                if index in self.order_slots or index in self.lost_orders:
                    return STATUS_OK, self.order_words(index)[0]
                self.note(f"order table slot {index} read at cycle {cycle} is not predicted (free-list slots)")
            return self.entry_words(table, index, key, bank)
        if op == OP_WRITE:
            if table > TBL_CLIENT_SEQ or table == TBL_ORDER:
                return STATUS_BAD_COMMAND, None
            if not self.table_index_ok(table, index, key):
                return STATUS_BAD_INDEX, None
            self.write_entry(table, index, key, data)
            return STATUS_OK, None
        if op == OP_SWAP:
            if table not in REFERENCE_TABLES:
                return STATUS_BAD_COMMAND, None
            self.reference.swap(cycle)
            return STATUS_OK, None
        if op == OP_SNAPSHOT:
            if table not in (TBL_EXPOSURE, TBL_POSITION):
                return STATUS_BAD_COMMAND, None
            if not self.table_index_ok(table, index, key):
                return STATUS_BAD_INDEX, None
            entry = index if table == TBL_EXPOSURE else (key, index)
            if table == TBL_POSITION and entry not in self.positions:
                return STATUS_NOT_FOUND, None
            self.tracker = (self.entry_value(table, entry), (table, entry))
            return self.entry_words(table, index, key, 0)
        if op == OP_RESTORE:
            if table not in (TBL_EXPOSURE, TBL_POSITION):
                return STATUS_BAD_COMMAND, None
            entry = index if table == TBL_EXPOSURE else (key, index)
            if self.tracker is None or self.tracker[1] != (table, entry):
                return STATUS_REFUSED, None
            snapshot = self.tracker[0]
            now = self.entry_value(table, entry)
            if table == TBL_EXPOSURE:
                host = [join_words(data[2 * i : 2 * i + 2]) for i in range(4)]
            else:
                host = [to_signed64(join_words(data[0:2])), join_words(data[2:4]), join_words(data[4:6])]
            self.tracker = None
            self.set_entry_value(table, entry, [h + n - s for h, n, s in zip(host, now, snapshot)])
            account = index if table == TBL_EXPOSURE else key
            for armed in self.recover_armed.values():
                if not armed["global"] and armed["account"] == account:
                    armed["restored"] = True
            return STATUS_OK, None
        if op == OP_INVALIDATE:
            if table != TBL_ORDER:
                return STATUS_BAD_COMMAND, None
            self.error(f"order invalidate at cycle {cycle} is not modelled (data slots are not predicted)")
            return STATUS_OK, None
        if op == OP_CLEAR_WAY:
            if table != TBL_ORDER_KEY:
                return STATUS_BAD_COMMAND, None
            if index >= KEY_BANKS * self.num_orders // 8 or key >= KEY_WAYS:
                return STATUS_BAD_INDEX, None
            return self.clear_way(index, key), None
        return STATUS_BAD_COMMAND, None

    # Recovery and mass cancel

    def recover(self, value, cycle, done_cycle):
        op = value & 0x3
        is_global = bool(value >> 2 & 1)
        account = value >> 16 & 0xFFFF
        name = "global" if is_global else account
        if op == 1:
            self.recover_armed[name] = {"global": is_global, "account": account, "restored": False, "fault": False}
            return
        if op != 2:
            return
        armed = self.recover_armed.pop(name, None)
        refused = armed is None or armed["fault"] or (not is_global and not armed["restored"])
        self.recover_refused.append((cycle, int(refused)))
        if refused:
            self.note(f"recovery clear of {name} at cycle {cycle} is refused")
            return
        if is_global:
            self.reject_new_global.set(False, cycle, done_cycle)
        else:
            self.reject_line(account).set(False, cycle, done_cycle)

    def refused_at(self, cycle):
        """RECOVER_STATUS bit 0 as read in a cycle."""
        value = 0
        for written, refused in self.recover_refused:
            if written <= cycle:
                value = refused
        return value

    def mass_cancel_malformed(self, value):
        scope = value & 0x3
        index = value >> 16 & 0xFFFF
        return scope == 0 or (scope != MC_GLOBAL and index >= self.num_sessions)

    def start_mass_cancel(self, value, cycle):
        """Make a scope pending, to be served with every other pending scope by the same walker passes."""
        scope = value & 0x3
        index = value >> 16 & 0xFFFF
        if self.mass_cancel_malformed(value):
            return
        if scope == MC_GLOBAL:
            self.control |= 1
            index = 0
        else:
            kind = "account" if scope == MC_ACCOUNT else "session"
            self.kill_words[kind][index // 32] |= 1 << (index % 32)
        if self.mass_cancel is None:
            self.mass_cancel = {"requests": {}, "since": {}, "cancelled": {}, "notices": set(), "last": cycle}
        # A restart keeps the scope pending, so the cycle it first became pending stays
        self.mass_cancel["since"].setdefault((scope, index), cycle)
        self.mass_cancel["requests"][(scope, index)] = cycle
        self.mass_cancel["last"] = cycle

    def covers(self, order, scope, index):
        if scope == MC_GLOBAL:
            return True
        if scope == MC_ACCOUNT:
            return order.account == index
        return order.session == index

    def notice_scope(self, order):
        """Scope byte of a cancel notice: the session's, else the account's, else the global scope."""
        requests = self.mass_cancel["requests"] if self.mass_cancel is not None else {}
        if (MC_SESSION, order.session) in requests:
            return MC_SESSION
        if (MC_ACCOUNT, order.account) in requests:
            return MC_ACCOUNT
        if (MC_GLOBAL, 0) in requests:
            return MC_GLOBAL
        return None

    def in_mass_cancel(self, order):
        return self.notice_scope(order) is not None

    def expire_request(self, key):
        """The age queue dropped the order's pending request unanswered."""
        order = self.orders.get(key)
        if order is not None and order.pending != PENDING_NONE:
            order.expired = True
            self.note(f"pending request of order {key[0]}/{key[1]} expired")

    def open_in_scope(self, scope, index):
        """Orders that keep a scope pending: every order it covers whose key is in the table, unless expired."""
        return [order for order in self.orders.values() if self.covers(order, scope, index) and not order.expired]
