"""Widths, codes and the message header of Ashtabula-TL, as software and the link see them."""

from dataclasses import dataclass, replace
from enum import IntEnum

NUM_TAGS = 512
NUM_LOCAL_TOKENS = NUM_TAGS // 8
GEN_W = 4
GEN_MOD = 1 << GEN_W
SESSION_MOD = 16
NUM_IDS = 256
NUM_DEST = 1024
NUM_CLASSES = 4
MAX_BEATS = 4
BEAT_BYTES = 64
DATA_W = 512
PAGE_BYTES = 4096
EPOCHS_PER_TIMEOUT = 32
DUE_AGE = 33
SWEEP_WORDS = 64

RX_DEPTH = {0: 32, 1: 64}


class MsgType(IntEnum):
    RD_REQ = 0
    WR_REQ = 1
    DRAIN_MARKER = 2
    RD_RSP = 4
    WR_RSP = 5
    DRAIN_ANSWER = 6


class RspStatus(IntEnum):
    OKAY = 0
    SLVERR = 1
    DECERR = 2
    TIMEOUT = 3


class ErrCode(IntEnum):
    NONE = 0
    UNSUPPORTED = 1
    DECODE = 2
    DEST_FAILED = 3
    TAGS_QUARANTINED = 4
    NOT_SENT = 5
    READ_TIMEOUT = 6
    WRITE_UNKNOWN = 7
    DEST_ABORT_READ = 8
    DEST_ABORT_WRITE_UNKNOWN = 9
    REMOTE_SLVERR = 10
    REMOTE_DECERR = 11
    REMOTE_TIMEOUT = 12


class Verdict(IntEnum):
    CLAIM = 0
    LATE = 1
    STALE = 2
    DUPLICATE = 3
    MALFORMED = 4


class LinkState(IntEnum):
    FREE = 0
    PENDING = 1
    OUTSTANDING = 2
    QUARANTINED = 3
    ABORTED_UNSENT = 4


class DestState(IntEnum):
    HEALTHY = 0
    SUSPECT = 1
    FAILED = 2
    DRAINING = 3


AXI_OKAY = 0
AXI_SLVERR = 2
AXI_DECERR = 3

BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2


def axi_resp_of(code):
    if code == ErrCode.NONE:
        return AXI_OKAY
    if code in (ErrCode.DECODE, ErrCode.REMOTE_DECERR):
        return AXI_DECERR
    return AXI_SLVERR


REMOTE_CODE = {
    RspStatus.OKAY: ErrCode.NONE,
    RspStatus.SLVERR: ErrCode.REMOTE_SLVERR,
    RspStatus.DECERR: ErrCode.REMOTE_DECERR,
    RspStatus.TIMEOUT: ErrCode.REMOTE_TIMEOUT,
}


# Header fields as (low bit, width)
HDR_FIELDS = {
    "mtype": (0, 3),
    "tag": (3, 9),
    "gen": (12, 4),
    "session": (16, 4),
    "src": (20, 10),
    "dst": (30, 10),
    "tclass": (40, 2),
    "len": (42, 2),
    "status": (44, 2),
    "marker": (46, 2),
    "prot": (48, 3),
    "addr": (64, 64),
}


@dataclass(frozen=True)
class Header:
    mtype: int = 0
    tag: int = 0
    gen: int = 0
    session: int = 0
    src: int = 0
    dst: int = 0
    tclass: int = 0
    len: int = 0
    status: int = 0
    marker: int = 0
    prot: int = 0
    addr: int = 0

    def pack(self):
        word = 0
        for name, (low, width) in HDR_FIELDS.items():
            value = getattr(self, name)
            if value < 0 or value >= (1 << width):
                raise ValueError(f"header field {name}={value} does not fit {width} bits")
            word |= int(value) << low
        return word

    @classmethod
    def unpack(cls, word):
        word = int(word)
        values = {name: (word >> low) & ((1 << width) - 1) for name, (low, width) in HDR_FIELDS.items()}
        return cls(**values)

    def with_fields(self, **changes):
        return replace(self, **changes)

    @property
    def beats(self):
        return self.len + 1


def reserved_bits(word):
    return (int(word) >> 51) & ((1 << 13) - 1)


def message_beats(header):
    """Data-lane beats of a message, or 0 for a header-lane message."""
    if header.mtype in (MsgType.RD_REQ, MsgType.DRAIN_MARKER):
        return 0
    if header.mtype == MsgType.WR_REQ:
        return header.beats
    if header.mtype == MsgType.RD_RSP:
        return header.beats if header.status == RspStatus.OKAY else 1
    return 1


def message_vc(header):
    return 0 if header.mtype in (MsgType.RD_REQ, MsgType.WR_REQ, MsgType.DRAIN_MARKER) else 1


def message_credits(header):
    return max(1, message_beats(header))
