# ============================================================================
# test_packets.py : header CRC, packet words and configuration rows
# ============================================================================
import os

import pytest

from psnmodel import config as cfg
from psnmodel import packets as pk

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..', '..'))
CFG_INCLUDE = os.path.join(ROOT, 'rtl', 'psn', 'cfg', 'ast_psn_cfg.vh')


def crc8_by_division(value24):
    """Remainder of value24 * x^8 divided by x^8 + x^2 + x + 1."""
    poly = 0x107
    rem = value24 << 8
    for bit in range(31, 7, -1):
        if (rem >> bit) & 1:
            rem ^= poly << (bit - 8)
    return rem & 0xFF


def test_specification_examples():
    assert pk.header(pk.OP_REG_WRITE, 1, 0, 1) == 0x2C004011
    assert pk.crc_ok(pk.SYNC_HEADER)
    assert pk.fields(pk.SYNC_HEADER)['opcode'] == pk.OP_SYNC


@pytest.mark.parametrize('value', [0, 1, 0x800000, 0xFFFFFF, 0x123456,
                                   0xA96BFA, 0x004011])
def test_crc_is_polynomial_remainder(value):
    assert pk.crc8(value) == crc8_by_division(value)


def test_crc_random():
    import random
    rng = random.Random(7)
    for _ in range(500):
        value = rng.getrandbits(24)
        assert pk.crc8(value) == crc8_by_division(value)


@pytest.mark.parametrize('w', [8, 16, 32])
def test_split_join(w):
    value = 0xDEADBEEF
    words = pk.split(value, w)
    assert len(words) == 32 // w
    assert words[0] == value & ((1 << w) - 1)
    assert pk.join(words, w) == value


def test_frame_bits():
    words = pk.frame_words(0x1234_5678_9A, 3, 16)
    assert words == [0x789A, 0x3456, 0x12]
    assert pk.frame_bits(words, 16) == 0x1234_5678_9A


def test_rows_match_include():
    rows = cfg.parse_include(CFG_INCLUDE)
    assert sorted(rows) == list(range(9))
    for config, parsed in rows.items():
        assert parsed == cfg.row(config), 'row %d differs from the include' % config


def test_derived_values():
    prod = cfg.row(0)
    assert (prod.n, prod.num_scan, prod.num_repair, prod.w) == (22, 4, 18, 16)
    tcm64k = prod.node(19)
    assert (tcm64k.row_w, tcm64k.io_w, tcm64k.rw) == (11, 7, 2 * 12 + 2 * 8)
    dma = prod.node(22)
    assert dma.row_w == 9
    small = cfg.row(1)
    assert [nd.kind for nd in small.nodes[:3]] == ['scan', 'repair', 'scan']
    assert small.node(5).rw == 2 * (1 + 3)
    assert small.node(9).host_num == 6
    assert small.node(3).host_num == 1
    assert not cfg.row(6).ok and cfg.row(6).problems == ['31 nodes']
    for config in (0, 1, 2, 3, 4, 5, 7, 8):
        assert cfg.row(config).ok
    scan_only = cfg.row(7)
    assert (scan_only.num_scan, scan_only.num_repair, scan_only.rwmax) == (2, 0, 1)
