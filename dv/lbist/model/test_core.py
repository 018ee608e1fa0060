# ============================================================================
# test_core.py : testbench core, its generator, core.txt and the X list
# ============================================================================
import random

import pytest

from lbistmodel import tables
from lbistmodel.core import (OP_AND, OP_BUF, OP_XOR, OP_XSRC, LOGIC_OPS, X, TestCore, read_core,
                             standard_core, with_x_sources, with_x_spread)

TEST_ROWS = (1, 2, 3, 4, 5, 6)


def hand_core():
    """Chain 0 holds an X source at flop 1. Chain 1 flop 0 buffers it, chain
    2 flop 2 ANDs chain 1 flop 0 with chain 3 flop 0, chain 3 flop 1 XORs
    chain 2 flop 2 with itself. Every other flop buffers flop 0 of chain 4,
    which inverts itself."""
    lengths = [3, 2, 3, 2, 1]
    funcs = [[(OP_BUF, 4, 0, 0, 0) for _ in range(n)] for n in lengths]
    funcs[0][1] = (OP_XSRC, 0, 0, 0, 0)
    funcs[1][0] = (OP_BUF, 0, 1, 0, 0)
    funcs[2][2] = (OP_AND, 1, 0, 3, 0)
    funcs[3][1] = (OP_XOR, 2, 2, 3, 1)
    funcs[4][0] = (1, 4, 0, 0, 0)
    return TestCore(lengths, funcs)


def test_x_list_of_the_hand_core():
    core = hand_core()
    assert core.x_chains(1) == [0]
    assert core.x_chains(2) == [0, 1]
    assert core.x_chains(3) == [0, 1, 2]
    assert core.x_chains(4) == [0, 1, 2, 3]
    assert core.x_flops(2) == {(0, 1), (1, 0)}


def test_x_list_covers_simulated_unknowns():
    """Over random loads, every flop the simulation leaves unknown after P
    pulses is in the list, and the BUF and XOR path shows it is reached."""
    core = hand_core()
    rng = random.Random(3)
    for pulses in (1, 2, 3, 4):
        seen = set()
        for _ in range(50):
            sim = core.copy()
            sim.values = [[rng.getrandbits(1) for _ in range(n)] for n in sim.lengths]
            for _ in range(pulses):
                sim.capture()
            seen |= set((c, i) for c, i in sim.flops() if sim.values[c][i] == X)
        assert seen <= core.x_flops(pulses)
        assert sorted(set(c for c, _ in seen)) == core.x_chains(pulses)


def test_and_with_zero_blocks_an_unknown():
    core = hand_core()
    core.values = [[0] * n for n in core.lengths]
    core.values[3][0] = 0
    core.capture()
    core.capture()
    assert core.values[1][0] == X
    assert core.values[2][2] == 0


@pytest.mark.parametrize('config', TEST_ROWS)
def test_standard_core(config):
    row = tables.row(config)
    core = standard_core(row)
    assert core.chains == row.ch
    assert max(core.lengths) == row.lchain
    if row.lchain == 1:
        assert set(core.lengths) == {1}
    else:
        assert len(set(core.lengths)) > 1
    ops = set(core.funcs[c][i][0] for c, i in core.flops())
    assert ops == set(LOGIC_OPS)
    other = sum(1 for c, i in core.flops() if core.funcs[c][i][1] != c)
    assert other > len(list(core.flops())) // 2
    assert core.x_chains(4) == []
    assert standard_core(row).funcs == core.funcs


def test_core_file_round_trip(tmp_path):
    row = tables.row(4)
    core = with_x_sources(standard_core(row), [(3, 2), (7, 0)])
    path = tmp_path / 'core.txt'
    core.write(str(path))
    back = read_core(str(path))
    assert back.lengths == core.lengths
    assert back.funcs == core.funcs
    assert back.x_sources() == [(3, 2), (7, 0)]


def test_isolated_and_spread_x_cores():
    row = tables.row(4)
    base = standard_core(row)
    isolated = with_x_sources(base, [(3, 2), (7, 0)])
    for pulses in (1, 2, 3, 4):
        assert isolated.x_chains(pulses) == [3, 7]
    spread = with_x_spread(base, (1, 4), (2, 0))
    assert spread.x_chains(1) == [1]
    assert spread.x_chains(2) == [1, 2]
    assert spread.x_chains(4) == [1, 2]
