"""Port message layouts, as packed in smn_pkg (first field is the most significant)."""

from enum import IntEnum


class Layout:
    def __init__(self, name, fields):
        self.name = name
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self._slots = []
        shift = self.width
        for field, width in fields:
            shift -= width
            self._slots.append((field, shift, (1 << width) - 1))

    def pack(self, **values):
        word = 0
        for field, shift, mask in self._slots:
            value = int(values.get(field, 0))
            if value & ~mask:
                raise ValueError(f"{self.name}.{field} = {value:#x} does not fit")
            word |= value << shift
        return word

    def unpack(self, word):
        return {field: (word >> shift) & mask for field, shift, mask in self._slots}


class Op(IntEnum):
    READ_SHARED = 0
    READ_UNIQUE = 1
    CLEAN_UNIQUE = 2
    READ_ONCE = 3
    WRITE_BACK_DIRTY = 4
    EVICT_CLEAN = 5
    WRITE_STASH = 6
    CLEAN_SHARED = 7
    CLEAN_INVALID = 8
    ATOMIC = 9


class Priv(IntEnum):
    I = 0
    S = 1
    E = 2
    M = 3


class Err(IntEnum):
    NONE = 0
    DATA = 1
    TAG = 2
    PROTOCOL = 3
    WRITE = 4
    UNSUPPORTED = 5


class SrspKind(IntEnum):
    SNOOP = 0
    STASH_ACCEPT = 1
    STASH_DECLINE = 2
    COMP_ACK = 3


class RspKind(IntEnum):
    COMP = 0
    DBID_RESP = 1


class SnpKind(IntEnum):
    INVALIDATE = 0
    SHARED = 1
    STASH = 2


class Tier(IntEnum):
    INVALID = 0
    UNHELD = 1
    OWN = 2
    RANDOM = 3


NUM_CORES = 16
NUM_AGENTS = 17
IO_AGENT = 16
WAYS = 16
ADDR_W = 46
LINE_ADDR_W = 40
BEAT_BYTES = 32
LINE_BYTES = 64
TXN_IDS = 256
REQ_CREDITS = 32
WDAT_CREDITS = 8
SRSP_CREDITS = 8

HANDLE_W = 7

REQ = Layout("req_t", [
    ("opcode", 4), ("addr", 46), ("core_id", 4), ("cls", 4), ("txn_id", 8),
    ("atomic_op", 3), ("atomic_size", 1), ("stash_target", 4)])

WDAT = Layout("wdat_t", [("data", 256), ("beat", 1), ("slice", 4), ("handle", HANDLE_W)])

SRSP = Layout("srsp_t", [
    ("kind", 2), ("slice", 4), ("handle", HANDLE_W), ("state", 2), ("data_follows", 1)])

RDAT = Layout("rdat_t", [
    ("data", 256), ("beat", 1), ("last", 1), ("txn_id", 8), ("slice", 4),
    ("handle", HANDLE_W), ("state", 2), ("err", 3), ("stash", 1)])

RSP = Layout("rsp_t", [
    ("kind", 2), ("txn_id", 8), ("slice", 4), ("handle", HANDLE_W), ("state", 2), ("err", 3)])

SNP = Layout("snp_t", [("kind", 2), ("line_addr", 40), ("slice", 4), ("handle", HANDLE_W)])


def handle_is_snoop(handle):
    return bool(handle >> (HANDLE_W - 1))


def snoop_handle(handle):
    return handle | (1 << (HANDLE_W - 1))


def beat_of(data, beat):
    """One 32-byte beat of a 64-byte line as the integer on the data bus."""
    return int.from_bytes(data[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES], "little")


def line_from_beats(beats):
    return b"".join(int(beats[index]).to_bytes(BEAT_BYTES, "little") for index in range(2))
