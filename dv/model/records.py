"""Descriptor, status record and register layouts."""

import struct
from dataclasses import dataclass

# Opcodes
OP_ENCODE = 1
OP_RELEASE = 2
OP_DECODE = 3
OP_RESUME = 4

# Result codes
RES_OK = 0x00
RES_CORRECTED = 0x01
RES_CORRECTED_SOFT = 0x02
RES_FAILED = 0x03
RES_FAILED_PARKED = 0x04
RES_MALFORMED = 0x10
RES_DESC_READ_ERR = 0x11
RES_DATA_READ_ERR = 0x12
RES_DATA_WRITE_ERR = 0x13
RES_ABORTED = 0x14
RES_CTX_NOT_FREE = 0x15
RES_CTX_EXPIRED = 0x16

RESULT_NAMES = {
    RES_OK: "OK", RES_CORRECTED: "CORRECTED", RES_CORRECTED_SOFT: "CORRECTED_SOFT",
    RES_FAILED: "FAILED", RES_FAILED_PARKED: "FAILED_PARKED", RES_MALFORMED: "MALFORMED",
    RES_DESC_READ_ERR: "DESC_READ_ERR", RES_DATA_READ_ERR: "DATA_READ_ERR",
    RES_DATA_WRITE_ERR: "DATA_WRITE_ERR", RES_ABORTED: "ABORTED",
    RES_CTX_NOT_FREE: "CTX_NOT_FREE", RES_CTX_EXPIRED: "CTX_EXPIRED",
}

# Malformed details
MAL_NONE = 0
MAL_OPCODE = 1
MAL_RESERVED = 2
MAL_PROFILE = 3
MAL_ADDRESS = 4
MAL_MASK_EMPTY = 5
MAL_MASK_NOT_HELD = 6
MAL_RESUME_MASK = 7

# Queue states
QSTATE_DISABLED = 0
QSTATE_RUNNING = 1
QSTATE_ABORTING = 2
QSTATE_ERROR = 3

# Register offsets
REG_ID = 0x000
REG_VERSION = 0x004
REG_IRQ_STATUS = 0x008
REG_IRQ_ENABLE = 0x00C
REG_CTX_TIMEOUT = 0x010
REG_CTX_RELEASE = 0x014
REG_CTX_STATE = 0x018
REG_CTX_OWNER = 0x01C
REG_ERR_ADDR = 0x020
REG_ERR_INFO = 0x024
REG_QCH_STATUS = 0x028
REG_CONFIG = 0x02C

QCH_STOPPED = 1 << 0
QCH_QACTIVE = 1 << 1

ID_VALUE = 0x42544831
VERSION_VALUE = 0x00010000

IRQ_DONE = 0
IRQ_QERR = 4
IRQ_ABORT_DONE = 8
IRQ_CTX_EXPIRED = 12

QCTRL_ENABLE = 1 << 0
QCTRL_ABORT = 1 << 1
QCTRL_SIZE_SHIFT = 8
QCTRL_RESET = 2 << QCTRL_SIZE_SHIFT

QSTATUS_DRAINED = 1 << 2

PROFILE_REGS = 4
NUM_QUEUES = 4
NUM_PROFILES = 8


def reg_qctrl(queue):
    return 0x100 + 0x20 * queue


def reg_qstatus(queue):
    return 0x104 + 0x20 * queue


def reg_desc_base(queue):
    return 0x108 + 0x20 * queue


def reg_stat_base(queue):
    return 0x10C + 0x20 * queue


def reg_prod(queue):
    return 0x110 + 0x20 * queue


def reg_cons(queue):
    return 0x114 + 0x20 * queue


def reg_pcode(profile):
    return 0x200 + 0x10 * profile


def reg_ppunct(profile):
    return 0x204 + 0x10 * profile


def reg_ppolicy(profile):
    return 0x208 + 0x10 * profile


def reg_pstatus(profile):
    return 0x20C + 0x10 * profile


DESC_BYTES = 32
STATUS_BYTES = 16


@dataclass
class Descriptor:
    op: int
    profile: int = 0
    park: int = 0
    ctx: int = 0
    reserved: int = 0
    user_tag: int = 0
    mask: int = 0
    src: int = 0
    rel: int = 0
    dst: int = 0

    def word0(self):
        return ((self.op & 0xF) | (self.profile & 0x7) << 4 | (self.park & 1) << 7 | (self.ctx & 0xF) << 8
                | (self.reserved & 0xF) << 12 | (self.user_tag & 0xFFFF) << 16 | (self.mask & 0xFFFFFFFF) << 32)

    def pack(self):
        mask64 = (1 << 64) - 1
        return struct.pack("<4Q", self.word0(), self.src & mask64, self.rel & mask64, self.dst & mask64)

    @classmethod
    def unpack(cls, raw):
        word0, src, rel, dst = struct.unpack("<4Q", raw)
        return cls(op=word0 & 0xF, profile=(word0 >> 4) & 7, park=(word0 >> 7) & 1, ctx=(word0 >> 8) & 0xF,
                   reserved=(word0 >> 12) & 0xF, user_tag=(word0 >> 16) & 0xFFFF, mask=word0 >> 32,
                   src=src, rel=rel, dst=dst)


# Status word 0 fields: name -> (low bit, width)
STATUS_W0_FIELDS = {
    "result": (0, 8),
    "detail": (8, 8),
    "user_tag": (16, 16),
    "errors": (32, 8),
    "erasures": (40, 8),
    "ctx": (48, 4),
    "soft": (52, 1),
    "parked": (53, 1),
    "reserved": (54, 10),
}

STATUS_W1_FIELDS = {
    "gd": (0, 16),
    "desc_index": (16, 16),
    "reserved": (32, 32),
}


@dataclass
class Status:
    result: int
    detail: int = 0
    user_tag: int = 0
    errors: int = 0
    erasures: int = 0
    ctx: int = 0
    soft: int = 0
    parked: int = 0
    gd: int = 0
    desc_index: int = 0

    def words(self):
        word0 = 0
        for name, (low, width) in STATUS_W0_FIELDS.items():
            if name != "reserved":
                word0 |= (getattr(self, name) & ((1 << width) - 1)) << low
        word1 = (self.gd & 0xFFFF) | (self.desc_index & 0xFFFF) << 16
        return word0, word1

    def pack(self):
        return struct.pack("<2Q", *self.words())

    @classmethod
    def from_words(cls, word0, word1):
        values = {}
        for name, (low, width) in STATUS_W0_FIELDS.items():
            if name != "reserved":
                values[name] = (word0 >> low) & ((1 << width) - 1)
        values["gd"] = word1 & 0xFFFF
        values["desc_index"] = (word1 >> 16) & 0xFFFF
        return cls(**values)


def field_mask(fields, names):
    mask = 0
    for name in names:
        low, width = fields[name]
        mask |= ((1 << width) - 1) << low
    return mask


FULL64 = (1 << 64) - 1


def status_masks(ignore=()):
    """Compare masks for the two status words, leaving out the named fields."""
    mask0 = FULL64 & ~field_mask(STATUS_W0_FIELDS, [name for name in ignore if name in STATUS_W0_FIELDS])
    mask1 = FULL64 & ~field_mask(STATUS_W1_FIELDS, [name for name in ignore if name in STATUS_W1_FIELDS])
    return mask0, mask1


def status_context(desc):
    """CONTEXT echoed in the status record."""
    if (desc.op == OP_DECODE and desc.park) or desc.op == OP_RESUME:
        return desc.ctx
    return 0


def malformed_detail(desc, profile):
    """First failing descriptor check, MAL_NONE when the descriptor is well formed."""
    if desc.op not in (OP_ENCODE, OP_RELEASE, OP_DECODE, OP_RESUME):
        return MAL_OPCODE
    uses_context = (desc.op == OP_DECODE and desc.park) or desc.op == OP_RESUME
    if (desc.reserved or (desc.park and desc.op != OP_DECODE) or (desc.ctx and not uses_context)
            or (desc.mask and desc.op in (OP_ENCODE, OP_DECODE))
            or (desc.rel and desc.op in (OP_ENCODE, OP_RELEASE))):
        return MAL_RESERVED
    if not profile.valid:
        return MAL_PROFILE
    if any(address >> 32 for address in (desc.src, desc.rel, desc.dst)):
        return MAL_ADDRESS
    if desc.op in (OP_RELEASE, OP_RESUME) and desc.mask == 0:
        return MAL_MASK_EMPTY
    if desc.op == OP_RELEASE and (desc.mask >> profile.check or desc.mask & ~profile.punct):
        return MAL_MASK_NOT_HELD
    return MAL_NONE
