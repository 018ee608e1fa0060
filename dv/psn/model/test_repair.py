# ============================================================================
# test_repair.py : analyzer against the search, repair host cycle rules
# ============================================================================
import random

import pytest

from psnmodel import config
from psnmodel.exhaustive import fail_cells, search
from psnmodel.repair import (
    CMD_APPLY, CMD_CLEAR, CMD_LOAD_CLEAR, CMD_TRANSFER, RH_CMD, RH_CTRL,
    RH_ID, RH_LOAD_HI, RH_LOAD_LO, RH_REP_HI, RH_REP_LO, RH_SOL_HI,
    RH_SOL_LO, RH_STATUS, ST_CLEAN, ST_CMD_ERR, ST_REPAIRABLE,
    ST_TRANSFER_ERR, ST_UNREPAIRABLE, ST_WRITE_ERR, RepairHostModel,
    analyse, covers, pack_word, sub_orders, unpack_word, word_pins)

SMALL = config.row(1)
SYSTEM = config.row(4)
PROD = config.row(0)


def node_with(rows, cols):
    for nd in SMALL.repair_nodes():
        if (nd.rows, nd.cols) == (rows, cols):
            return nd
    raise LookupError((rows, cols))


PAIRS = [(r, c) for r in range(3) for c in range(3) if r + c > 0]


# ----------------------------------------------------------------------------
# Repair word
# ----------------------------------------------------------------------------
def test_orders_of_two_and_two():
    assert [''.join(o) for o in sub_orders(2, 2)] == [
        'rrcc', 'rcrc', 'rccr', 'crrc', 'crcr', 'ccrr']
    assert [''.join(o) for o in sub_orders(1, 1)] == ['rc', 'cr']
    assert [''.join(o) for o in sub_orders(0, 2)] == ['cc']


def test_word_layout_by_hand():
    # node 7 of the small rows: 64 words, mux 2, 9 bits, R 1, C 2
    nd = SMALL.node(7)
    assert (nd.row_w, nd.io_w, nd.rw) == (5, 4, 16)
    word = pack_word(nd, [0x15], [None, 8])
    assert word == (1 | 0x15 << 1) | ((1 | 8 << 1) << 11)
    assert unpack_word(nd, word) == ([0x15], [None, 8])
    pins = word_pins(nd, word)
    assert pins == {'row_en': [1, 0], 'row_addr': [0x15, 0],
                    'col_en': [0, 1], 'col_io': [0, 8]}


@pytest.mark.parametrize('cfg', [0, 1, 4])
def test_word_round_trip(cfg):
    rng = random.Random(cfg)
    for nd in config.row(cfg).repair_nodes():
        for _ in range(200):
            rows = [rng.choice([None, rng.randrange(1 << nd.row_w)])
                    for _ in range(nd.rows)]
            ios = [rng.choice([None, rng.randrange(nd.width)])
                   for _ in range(nd.cols)]
            word = pack_word(nd, rows, ios)
            assert word < (1 << nd.rw)
            assert unpack_word(nd, word) == (rows, ios)


# ----------------------------------------------------------------------------
# Analyzer against the exhaustive search
# ----------------------------------------------------------------------------
def random_events(rng, nd, spare_rows, spare_ios):
    """A fail map near the edge of what the spares can repair."""
    nrows = nd.words // nd.cmux
    hot_rows = rng.sample(range(nrows), min(nrows, rng.randint(1, spare_rows + 3)))
    hot_ios = rng.sample(range(nd.width), min(nd.width, rng.randint(1, spare_ios + 3)))
    events = []
    for _ in range(rng.randint(1, 12)):
        row = rng.choice(hot_rows)
        addr = (row << nd.cmux_log2) | rng.randrange(nd.cmux)
        bits = 0
        shape = rng.random()
        if shape < 0.15:
            bits = ((1 << nd.width) - 1) & rng.getrandbits(nd.width)
        else:
            for _ in range(rng.randint(1, 3)):
                bits |= 1 << rng.choice(hot_ios)
        if rng.random() < 0.05:
            bits = 0
        events.append((addr, bits))
    return events


@pytest.mark.parametrize('spare_rows,spare_ios', PAIRS)
def test_analyzer_against_search(spare_rows, spare_ios):
    nd = node_with(spare_rows, spare_ios)
    rng = random.Random(77 + 10 * spare_rows + spare_ios)
    outcomes = {True: 0, False: 0}
    for _ in range(3000):
        events = random_events(rng, nd, spare_rows, spare_ios)
        cells = fail_cells(nd.cmux, nd.width, events)
        ok, rows, ios = search(spare_rows, spare_ios, cells)
        got = analyse(nd, events)
        assert got['repairable'] == ok, (events, cells)
        outcomes[ok] += 1
        if ok:
            assert covers(nd, got['solution'], cells)
            assert got['rows_used'] + got['ios_used'] == len(rows) + len(ios)
            assert got['rows_used'] <= spare_rows
            assert got['ios_used'] <= spare_ios
    assert outcomes[True] > 200 and outcomes[False] > 200, outcomes


@pytest.mark.parametrize('spare_rows,spare_ios', PAIRS)
def test_second_insertion_against_search(spare_rows, spare_ios):
    nd = node_with(spare_rows, spare_ios)
    rng = random.Random(500 + 10 * spare_rows + spare_ios)
    for _ in range(1500):
        first = random_events(rng, nd, spare_rows, spare_ios)
        before = analyse(nd, first)
        if not before['repairable']:
            continue
        preload = before['solution']
        pre_rows, pre_ios = unpack_word(nd, preload)
        used_rows = set(r for r in pre_rows if r is not None)
        used_ios = set(c for c in pre_ios if c is not None)
        second = random_events(rng, nd, spare_rows, spare_ios)
        cells = fail_cells(nd.cmux, nd.width, second)
        ok, rows, ios = search(spare_rows, spare_ios, cells, used_rows, used_ios)
        got = analyse(nd, second, preload)
        assert got['repairable'] == ok
        if ok:
            new_rows, new_ios = unpack_word(nd, got['solution'])
            # spares in use keep their slots
            for i, r in enumerate(pre_rows):
                if r is not None:
                    assert new_rows[i] == r
            for i, c in enumerate(pre_ios):
                if c is not None:
                    assert new_ios[i] == c
            assert covers(nd, got['solution'], cells)
            assert got['rows_used'] + got['ios_used'] == len(rows) + len(ios)


def test_choice_fewest_then_lowest():
    nd = node_with(2, 2)
    # one failing bit: rrcc takes a row, ccrr takes an IO, both one spare
    got = analyse(nd, [(0x4, 1 << 2)])
    assert got['sub'] == 0
    assert unpack_word(nd, got['solution']) == ([2, None], [None, None])
    # a row of three bits and a column: row first wins with two spares
    events = [(0x6, 0b0111)] + [((r << 1), 1 << 3) for r in range(5, 9)]
    got = analyse(nd, events)
    assert got['repairable'] and got['rows_used'] == 1 and got['ios_used'] == 1


def test_token_skip_after_spares_in_use():
    nd = node_with(1, 1)
    # row 2 already repaired: every order skips its row token
    preload = pack_word(nd, [2], [None])
    got = analyse(nd, [(3 << nd.cmux_log2, 1 << 5)], preload)
    assert got['repairable']
    assert unpack_word(nd, got['solution']) == ([2], [5])
    got = analyse(nd, [(3 << nd.cmux_log2, 0b11)], preload)
    assert not got['repairable']


def test_bits_above_width_ignored_and_counted():
    nd = node_with(0, 1)   # width 5
    got = analyse(nd, [(0, 1 << 5), (1, 1 << 60)])
    assert got['clean'] and got['count'] == 2 and got['solution'] == 0


# ----------------------------------------------------------------------------
# Repair host cycle rules
# ----------------------------------------------------------------------------
def host(rows=1, cols=1):
    return RepairHostModel(node_with(rows, cols))


def status(h, cycle):
    return h.reg_read(cycle, RH_STATUS)


def test_reset_values():
    h = host(2, 2)
    nd = h.node
    assert status(h, 5) == 0x3
    assert h.reg_read(5, RH_ID) == (2 | 2 << 2 | nd.row_w << 4 | nd.io_w << 9
                                    | nd.width << 12 | 2 << 20 | 0xA5 << 24)
    for idx in (RH_CTRL, RH_CMD, RH_SOL_LO, RH_SOL_HI, RH_REP_LO, RH_REP_HI,
                RH_LOAD_LO, RH_LOAD_HI, 26, 31):
        assert h.reg_read(5, idx) == 0
    assert h.pins(5) == {'row_en': [0, 0], 'row_addr': [0, 0],
                         'col_en': [0, 0], 'col_io': [0, 0]}


def test_enable_write_acts_from_next_cycle():
    h = host()
    h.reg_write(100, RH_CTRL, 1, False)
    h.fail_event(100, 0x10, 1)        # ENABLE still 0 in cycle 100
    h.fail_event(101, 0x14, 1)        # taken
    assert status(h, 104) >> 16 == 0
    assert status(h, 105) >> 16 == 1
    assert not status(h, 105) & (1 << ST_CLEAN)
    h.reg_write(200, RH_CTRL, 0, False)
    h.fail_event(200, 0x20, 2)        # ENABLE still 1 in cycle 200
    h.fail_event(201, 0x24, 2)        # not taken
    assert status(h, 210) >> 16 == 2


def test_clear_orders_events():
    h = host(2, 2)
    h.reg_write(10, RH_CTRL, 1, False)
    for d in range(20, 30):
        h.fail_event(d, d << 1, 1)
    h.reg_write(29, RH_CMD, CMD_CLEAR, False)
    # events 20 to 28 are gone, 27 analysed at edge 29 and 28 behind it
    # are discarded, 29 is analysed after the CLEAR
    assert status(h, 32) >> 16 == 0
    assert status(h, 33) >> 16 == 1
    assert h.taken_events()[-1][0] == 29
    assert [e[0] for e in h.taken_events()] == list(range(20, 27)) + [29]


def test_transfer_copies_events_up_to_four_cycles_before():
    h = host(2, 2)
    nd = h.node
    h.reg_write(10, RH_CTRL, 1, False)
    h.fail_event(50, 1 << nd.cmux_log2, 1 << 1)
    h.fail_event(51, 2 << nd.cmux_log2, 1 << 2)
    h.reg_write(54, RH_CMD, CMD_TRANSFER, False)
    # the event of cycle 51 is not yet in the solution at edge 54
    rep = h.repair_word(55)
    assert unpack_word(nd, rep) == ([1, None], [None, None])
    assert h.pins(54)['row_en'] == [0, 0]
    assert h.pins(55)['row_en'] == [1, 0]
    assert h.reg_read(60, RH_SOL_LO) == pack_word(nd, [1, 2], [None, None])


def test_transfer_refused_when_unrepairable():
    h = host(0, 1)
    h.reg_write(10, RH_CTRL, 1, False)
    h.fail_event(20, 0, 0b11)
    h.reg_write(30, RH_CMD, CMD_TRANSFER, False)
    value = status(h, 31)
    assert value & (1 << ST_UNREPAIRABLE) and not value & (1 << ST_REPAIRABLE)
    assert value & (1 << ST_TRANSFER_ERR)
    assert h.reg_read(31, RH_REP_LO) == 0
    h.reg_write(40, RH_CMD, CMD_CLEAR, False)
    assert status(h, 41) == (0x3 | 1 << 3)


def test_clear_loads_spares_in_use():
    h = host(1, 1)
    nd = h.node
    h.reg_write(10, RH_REP_LO, pack_word(nd, [3], [None]), False)
    h.reg_write(11, RH_REP_HI, 0, False)
    h.reg_write(12, RH_CTRL, 1, False)
    h.reg_write(13, RH_CMD, CMD_CLEAR, False)
    assert h.reg_read(14, RH_SOL_LO) == pack_word(nd, [3], [None])
    h.fail_event(20, 3 << nd.cmux_log2, 0xFF)
    h.fail_event(21, 4 << nd.cmux_log2, 1 << 6)
    assert h.reg_read(30, RH_SOL_LO) == pack_word(nd, [3], [6])


def test_register_errors_and_commands():
    h = host(1, 1)
    nd = h.node
    h.reg_write(10, RH_STATUS, 1, False)
    assert status(h, 11) & (1 << ST_WRITE_ERR)
    h.reg_write(12, RH_CMD, CMD_CLEAR | CMD_TRANSFER, False)
    assert status(h, 13) & (1 << ST_CMD_ERR)
    h.reg_write(14, RH_CMD, CMD_CLEAR, False)
    assert not status(h, 15) & (1 << ST_CMD_ERR | 1 << ST_WRITE_ERR)
    h.reg_write(16, 3, 1, True)       # broadcast to a scan host index
    assert not status(h, 17) & (1 << ST_WRITE_ERR)
    h.reg_write(18, 3, 1, False)
    assert status(h, 19) & (1 << ST_WRITE_ERR)
    h.reg_write(20, RH_SOL_LO, 1, True)
    h.reg_write(21, RH_CMD, CMD_CLEAR, False)
    # load, then apply
    word = pack_word(nd, [5], [7])
    h.reg_write(30, RH_LOAD_LO, word | 0xFFFF0000, False)
    h.reg_write(31, RH_LOAD_HI, 0xFFFFFFFF, False)
    assert h.reg_read(32, RH_LOAD_LO) == word
    assert h.reg_read(32, RH_LOAD_HI) == 0
    h.reg_write(40, RH_CMD, CMD_APPLY, True)
    assert h.reg_read(41, RH_REP_LO) == word
    h.reg_write(50, RH_CMD, CMD_LOAD_CLEAR, True)
    assert h.reg_read(51, RH_LOAD_LO) == 0 and h.reg_read(51, RH_REP_LO) == word


def test_high_write_takes_whole_word():
    h = host(2, 2)
    nd = h.node
    word = pack_word(nd, [1, 2], [3, None])
    h.reg_write(10, RH_REP_LO, word & 0xFFFFFFFF, False)
    assert h.reg_read(11, RH_REP_LO) == 0
    h.reg_write(20, RH_REP_HI, word >> 32, False)
    assert h.reg_read(20, RH_REP_LO) == 0
    assert h.reg_read(21, RH_REP_LO) == word & 0xFFFFFFFF
    assert h.pin_history() == [(0, word_pins(nd, 0)), (21, word_pins(nd, word))]


def test_event_count_saturates():
    h = host(0, 1)
    h.reg_write(1, RH_CTRL, 1, False)
    for d in range(2, 2 + 0x10005):
        h.fail_event(d, 0, 0)
    assert status(h, 0x10010) >> 16 == 0xFFFF


def test_fail_on_every_cycle_at_full_rate():
    nd = node_with(2, 2)
    h = RepairHostModel(nd)
    h.reg_write(1, RH_CTRL, 1, False)
    events = [(0x10 + d, (d * 5) << nd.cmux_log2 | 1, 1 << (d % 3)) for d in range(6)]
    for d, addr, bits in events:
        h.fail_event(d, addr, bits)
    expected = analyse(nd, [(a, b) for _, a, b in events])
    assert h.reg_read(0x10 + 5 + 4, RH_SOL_LO) == expected['solution']
    assert h.reg_read(0x10 + 5 + 4, RH_SOL_HI) == expected['solution'] >> 32
    assert h.reg_read(0x10 + 5 + 3, RH_SOL_LO) != expected['solution']
