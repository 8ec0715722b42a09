"""Message layout, codes and register map."""

from dataclasses import dataclass, field, replace

MESSAGE_BYTES = 64
BEAT_BYTES = 8
BEATS = MESSAGE_BYTES // BEAT_BYTES
FULL_KEEP = 0xFF

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1

# Message types
NEW = 0x01
CANCEL = 0x02
REPLACE = 0x03
ACK = 0x11
FILL = 0x12
CANCEL_ACK = 0x13
EXCH_REJECT = 0x14
REJECT = 0x21
CANCEL_NOTICE = 0x22

ORDER_TYPES = (NEW, CANCEL, REPLACE)
FEEDBACK_TYPES = (ACK, FILL, CANCEL_ACK, EXCH_REJECT)

KIND_NEW = 1
KIND_CANCEL = 2
KIND_REPLACE = 3

BUY = 0
SELL = 1

FLAG_GENERATED = 0x01

# Reason codes
BAD_LENGTH = 0x01
BAD_TYPE = 0x02
BAD_VERSION = 0x03
BAD_FRAMING = 0x04
BAD_FIELD = 0x05
BAD_SESSION = 0x06
BAD_SEQUENCE = 0x07
TABLE_ERROR = 0x08
GLOBAL_KILL = 0x09
ACCOUNT_KILL = 0x0A
SESSION_KILL = 0x0B
REJECT_NEW = 0x0C
THROTTLE = 0x0D
BAD_INSTRUMENT = 0x0E
RESTRICTED = 0x0F
PRICE_COLLAR = 0x10
MAX_QUANTITY = 0x11
MAX_NOTIONAL = 0x12
DUPLICATE_ID = 0x13
UNKNOWN_ORDER = 0x14
REQUEST_PENDING = 0x15
REPLACE_MISMATCH = 0x16
REPLACE_TOO_SMALL = 0x17
CREDIT = 0x18
POSITION = 0x19
TABLE_FULL = 0x1A

REASON_NAMES = {
    None: "forward",
    BAD_LENGTH: "bad length",
    BAD_TYPE: "bad type",
    BAD_VERSION: "bad version",
    BAD_FRAMING: "bad framing",
    BAD_FIELD: "bad field",
    BAD_SESSION: "bad session",
    BAD_SEQUENCE: "bad sequence",
    TABLE_ERROR: "table error",
    GLOBAL_KILL: "global kill",
    ACCOUNT_KILL: "account kill",
    SESSION_KILL: "session kill",
    REJECT_NEW: "reject-new",
    THROTTLE: "throttle",
    BAD_INSTRUMENT: "bad instrument",
    RESTRICTED: "restricted",
    PRICE_COLLAR: "price collar",
    MAX_QUANTITY: "max quantity",
    MAX_NOTIONAL: "max notional",
    DUPLICATE_ID: "duplicate ID",
    UNKNOWN_ORDER: "unknown order",
    REQUEST_PENDING: "request pending",
    REPLACE_MISMATCH: "replace mismatch",
    REPLACE_TOO_SMALL: "replace too small",
    CREDIT: "credit",
    POSITION: "position",
    TABLE_FULL: "table full",
}


def reason_name(reason):
    if reason in REASON_NAMES:
        return REASON_NAMES[reason]
    return f"0x{reason:02x}"


# Registers
REG_ID = 0x0000
REG_NUM_SESSIONS = 0x0004
REG_NUM_INSTRUMENTS = 0x0008
REG_NUM_ORDERS = 0x000C
REG_STATUS = 0x0010
REG_CONTROL = 0x0014
REG_IRQ_STATUS = 0x0018
REG_IRQ_ENABLE = 0x001C
REG_AGE_TIMEOUT = 0x0020
REG_CYCLE_LO = 0x0024
REG_CYCLE_HI = 0x0028
REG_TBL_CMD = 0x0040
REG_TBL_INDEX = 0x0044
REG_TBL_KEY = 0x0048
REG_TBL_STATUS = 0x004C
REG_TBL_DATA = 0x0060
REG_MC_CMD = 0x0080
REG_MC_STATUS = 0x0084
REG_RECOVER_CMD = 0x0088
REG_RECOVER_STATUS = 0x008C
REG_SESSION_RESET = 0x0090
REG_COUNTERS = 0x00C0
REG_ERRLOG_STATUS = 0x0100
REG_ERRLOG_CAUSE = 0x0104
REG_ERRLOG_ENTRY = 0x0108
REG_ERRLOG_TIME_LO = 0x010C
REG_ERRLOG_TIME_HI = 0x0110
REG_ERRLOG_POP = 0x0114
REG_SESSION_KILL = 0x1000
REG_ACCOUNT_KILL = 0x1800
REG_REJECT_NEW = 0x2000
REG_MC_SESSION_PENDING = 0x2800
REG_MC_ACCOUNT_PENDING = 0x3000
KILL_WORDS = 32

ID_VALUE = 0x50545201

STATUS_INIT_DONE = 1 << 0
STATUS_ACTIVE_BANK = 1 << 1
STATUS_COMMAND_BUSY = 1 << 2
STATUS_GLOBAL_REJECT_NEW = 1 << 3
STATUS_GLOBAL_KILL = 1 << 4
STATUS_MC_BUSY = 1 << 5
STATUS_ERRLOG_NOT_EMPTY = 1 << 6

COUNTER_NAMES = (
    "CNT_ORD_RX",
    "CNT_FORWARDED",
    "CNT_REJECTED",
    "CNT_GEN_CANCEL",
    "CNT_FB_RX",
    "CNT_ECC_SINGLE",
    "CNT_ECC_DOUBLE",
    "CNT_FAULTS",
    "CNT_LOG_OVERFLOW",
)

# Table commands
OP_READ = 1
OP_WRITE = 2
OP_SWAP = 3
OP_SNAPSHOT = 4
OP_RESTORE = 5
OP_INVALIDATE = 6
OP_CLEAR_WAY = 7

TBL_SESSION = 0
TBL_INSTRUMENT = 1
TBL_ACCOUNT = 2
TBL_EXPOSURE = 3
TBL_POSITION = 4
TBL_ORDER = 5
TBL_INBOUND_SEQ = 6
TBL_FEEDBACK_SEQ = 7
TBL_THROTTLE = 8
TBL_EXCHANGE_SEQ = 9
TBL_CLIENT_SEQ = 10
TBL_ORDER_KEY = 11

REFERENCE_TABLES = (TBL_SESSION, TBL_INSTRUMENT, TBL_ACCOUNT)
SEQUENCE_TABLES = (TBL_INBOUND_SEQ, TBL_FEEDBACK_SEQ, TBL_EXCHANGE_SEQ, TBL_CLIENT_SEQ)
KEY_WAYS = 4
KEY_BANKS = 4

STATUS_OK = 0
STATUS_BAD_COMMAND = 1
STATUS_BAD_INDEX = 2
STATUS_NOT_FOUND = 3
STATUS_UNCORRECTABLE = 4
STATUS_REFUSED = 5

MC_SESSION = 1
MC_ACCOUNT = 2
MC_GLOBAL = 3

RECOVER_ARM = 1
RECOVER_CLEAR = 2


def table_command(op, table, bank=0):
    return op | (table << 8) | (bank << 16)


@dataclass
class Message:
    """One 64-byte message, field by field."""

    type: int = NEW
    session: int = 0
    seq: int = 0
    clord: int = 0
    instrument: int = 0
    side: int = BUY
    price: int = 0
    quantity: int = 0
    kind: int = 0
    aux: int = 0
    flags: int = 0
    reserved: int = 0
    length: int = MESSAGE_BYTES
    version: int = 1
    client: bytes = field(default=bytes(32))

    def encode(self):
        data = bytearray(MESSAGE_BYTES)
        data[0:2] = (self.length & 0xFFFF).to_bytes(2, "little")
        data[2] = self.type & 0xFF
        data[3] = self.version & 0xFF
        data[4:6] = (self.session & 0xFFFF).to_bytes(2, "little")
        data[6] = self.flags & 0xFF
        data[7] = self.reserved & 0xFF
        data[8:12] = (self.seq & MASK32).to_bytes(4, "little")
        data[12:16] = (self.clord & MASK32).to_bytes(4, "little")
        data[16:20] = (self.instrument & MASK32).to_bytes(4, "little")
        data[20] = self.side & 0xFF
        data[21] = self.kind & 0xFF
        data[22:24] = (self.aux & 0xFFFF).to_bytes(2, "little")
        data[24:28] = (self.price & MASK32).to_bytes(4, "little")
        data[28:32] = (self.quantity & MASK32).to_bytes(4, "little")
        data[32:64] = bytes(self.client).ljust(32, b"\0")[:32]
        return bytes(data)

    def copy(self, **changes):
        return replace(self, **changes)


def decode(data):
    """Return the Message held in the first 64 bytes of data (missing bytes read as zero)."""
    data = bytes(data[:MESSAGE_BYTES]).ljust(MESSAGE_BYTES, b"\0")
    return Message(
        length=int.from_bytes(data[0:2], "little"),
        type=data[2],
        version=data[3],
        session=int.from_bytes(data[4:6], "little"),
        flags=data[6],
        reserved=data[7],
        seq=int.from_bytes(data[8:12], "little"),
        clord=int.from_bytes(data[12:16], "little"),
        instrument=int.from_bytes(data[16:20], "little"),
        side=data[20],
        kind=data[21],
        aux=int.from_bytes(data[22:24], "little"),
        price=int.from_bytes(data[24:28], "little"),
        quantity=int.from_bytes(data[28:32], "little"),
        client=data[32:64],
    )


def field_u32(data, offset):
    return int.from_bytes(data[offset : offset + 4], "little")


def with_seq(data, seq):
    out = bytearray(data)
    out[8:12] = (seq & MASK32).to_bytes(4, "little")
    return bytes(out)


def forward_bytes(message_bytes, seq):
    """Forwarded request: the input with bytes 8 to 11 replaced by the exchange number."""
    return with_seq(message_bytes, seq)


def reject_bytes(message_bytes, reason, seq):
    """Gate reject built from the received bytes (missing beats already zero)."""
    src = bytes(message_bytes).ljust(MESSAGE_BYTES, b"\0")
    out = bytearray(MESSAGE_BYTES)
    out[0:2] = MESSAGE_BYTES.to_bytes(2, "little")
    out[2] = REJECT
    out[3] = 1
    out[4:6] = src[4:6]
    out[8:12] = (seq & MASK32).to_bytes(4, "little")
    out[12:21] = src[12:21]
    out[21] = reason
    out[22] = src[2]
    out[24:28] = src[8:12]
    out[32:64] = src[32:64]
    return bytes(out)


def generated_cancel_bytes(session, clord, instrument, side, seq, header=True):
    """Generated cancel; header=False leaves length and version zero as well."""
    return Message(
        length=MESSAGE_BYTES if header else 0,
        version=1 if header else 0,
        type=CANCEL,
        session=session,
        seq=seq,
        clord=clord,
        instrument=instrument,
        side=side,
        flags=FLAG_GENERATED,
    ).encode()


def cancel_notice_bytes(session, clord, instrument, side, scope, seq, header=True):
    return Message(
        length=MESSAGE_BYTES if header else 0,
        version=1 if header else 0,
        type=CANCEL_NOTICE,
        session=session,
        seq=seq,
        clord=clord,
        instrument=instrument,
        side=side,
        kind=scope,
        flags=FLAG_GENERATED,
    ).encode()


def split_words(value, count):
    return [(value >> (32 * i)) & MASK32 for i in range(count)]


def join_words(words):
    value = 0
    for i, word in enumerate(words):
        value |= (word & MASK32) << (32 * i)
    return value
