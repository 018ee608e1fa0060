# ============================================================================
# packets.py : header CRC, packet building and word splitting
# ============================================================================

# ----------------------------------------------------------------------------
# Codes
# ----------------------------------------------------------------------------
OP_REG_WRITE = 0x1
OP_REG_READ = 0x2
OP_SCAN = 0x3
OP_SYNC = 0xA
SYNC_HEADER = 0xF8A96BFA
CRC_POLY = 0x07
BCAST = 31

# root registers
R_ROOT_ID = 0
R_ROOT_STATUS = 1
R_FRAME = 2
R_FUSE_CMD = 16
R_FUSE_STATUS = 17

# ROOT_STATUS bits
ST_CRC = 0
ST_OPCODE = 1
ST_BCAST_READ = 2
ST_LENGTH = 3
ST_ABSENT = 4
ST_DROP = 5
ST_FORMAT = 6
ST_WRITE = 7

# scan host registers
R_SH_ID = 0
R_SH_CTRL = 1
R_SH_OFFSET = 2
R_SH_CAPTURE = 3
R_SH_CMD = 4
R_SH_STATUS = 5
R_SH_SHIFTS = 6
R_SH_FAIL_COUNT = 7
R_SH_FIRST_SHIFT = 8
R_SH_FIRST_MASK = 9

# repair host registers
R_RH_CMD = 18
RHCMD_LOAD_CLEAR = 1 << 2
RHCMD_APPLY = 1 << 3


# ----------------------------------------------------------------------------
# Header
# ----------------------------------------------------------------------------
def crc8(value24):
    """CRC-8, polynomial 0x07, over bits 23:0 sent most significant first."""
    crc = 0
    for bit in range(23, -1, -1):
        top = ((crc >> 7) & 1) ^ ((value24 >> bit) & 1)
        crc = (crc << 1) & 0xFF
        if top:
            crc ^= CRC_POLY
    return crc


def header(opcode, node=0, index=0, length=0, crc=None):
    body = ((opcode & 0xF) | ((node & 0x1F) << 4) | ((index & 0x1F) << 9)
            | ((length & 0x3FF) << 14))
    if crc is None:
        crc = crc8(body)
    return body | ((crc & 0xFF) << 24)


def fields(value):
    return {
        'opcode': value & 0xF,
        'node': (value >> 4) & 0x1F,
        'index': (value >> 9) & 0x1F,
        'length': (value >> 14) & 0x3FF,
        'crc': (value >> 24) & 0xFF,
    }


def crc_ok(value):
    return crc8(value & 0xFFFFFF) == (value >> 24) & 0xFF


# ----------------------------------------------------------------------------
# Words
# ----------------------------------------------------------------------------
def split(value, w):
    """32-bit value as 32/W words, least significant first."""
    mask = (1 << w) - 1
    return [(value >> (w * i)) & mask for i in range(32 // w)]


def join(words, w):
    value = 0
    for i, word in enumerate(words):
        value |= (word & ((1 << w) - 1)) << (w * i)
    return value


def sync_words(w):
    return split(SYNC_HEADER, w)


def reg_write_words(w, node, index, values):
    words = split(header(OP_REG_WRITE, node, index, len(values)), w)
    for value in values:
        words += split(value & 0xFFFFFFFF, w)
    return words


def reg_read_words(w, node, index, length, fill=0):
    words = split(header(OP_REG_READ, node, index, length), w)
    for _ in range(length):
        words += split(fill, w)
    return words


def scan_header_words(w, length, restart=False, node=0):
    return split(header(OP_SCAN, node, 1 if restart else 0, length), w)


def frame_words(bits, p, w):
    """P words of a frame whose bit b is bit b mod W of word b / W."""
    mask = (1 << w) - 1
    return [(bits >> (w * i)) & mask for i in range(p)]


def frame_bits(words, w):
    value = 0
    for i, word in enumerate(words):
        value |= word << (w * i)
    return value
