# ============================================================================
# test_exhaustive.py : the repairability search against plain enumeration
# ============================================================================
import itertools
import random

import pytest

from psnmodel.exhaustive import fail_cells, min_spares, repairable, search


def enumerate_all(spare_rows, spare_ios, cells, used_rows=(), used_ios=()):
    """Fewest spares over every row set and every IO set, or None."""
    all_rows = sorted(set(r for r, _ in cells) | set(used_rows))
    all_ios = sorted(set(c for _, c in cells) | set(used_ios))
    best = None
    for nr in range(spare_rows + 1):
        for rows in itertools.combinations(all_rows, nr):
            if not set(used_rows) <= set(rows):
                continue
            for nc in range(spare_ios + 1):
                for ios in itertools.combinations(all_ios, nc):
                    if not set(used_ios) <= set(ios):
                        continue
                    if all(r in rows or c in ios for r, c in cells):
                        if best is None or nr + nc < best:
                            best = nr + nc
    return best


# ----------------------------------------------------------------------------
# Directed maps
# ----------------------------------------------------------------------------
def test_empty_map_needs_nothing():
    assert search(2, 2, set()) == (True, set(), set())
    assert min_spares(0, 1, set()) == 0


def test_one_row_of_many_bits():
    cells = {(3, b) for b in range(5)}
    assert repairable(1, 0, cells)
    assert not repairable(0, 2, cells)
    assert min_spares(1, 2, cells) == 1


def test_one_column_of_many_rows():
    cells = {(r, 4) for r in range(6)}
    assert repairable(0, 1, cells)
    assert not repairable(2, 0, cells)


def test_cross_needs_row_and_io():
    cells = {(1, b) for b in range(4)} | {(r, 2) for r in range(5)}
    assert not repairable(1, 0, cells)
    assert not repairable(0, 1, cells)
    assert repairable(1, 1, cells)
    assert min_spares(2, 2, cells) == 2


def test_diagonal_of_three():
    cells = {(0, 0), (1, 1), (2, 2)}
    assert not repairable(1, 1, cells)
    assert repairable(2, 1, cells)
    assert repairable(1, 2, cells)


def test_spares_in_use_count_and_cover():
    cells = {(5, 0), (6, 1)}
    ok, rows, ios = search(1, 1, cells, used_rows={5})
    assert ok and rows == {5} and ios == {1}
    assert not repairable(1, 1, cells | {(7, 2)}, used_rows={5})
    assert min_spares(2, 2, set(), used_rows={1}, used_ios={3}) == 2


def test_fail_cells_of_events():
    events = [(0x0D, 0b101), (0x0C, 0b100), (0x20, 1 << 9)]
    assert fail_cells(4, 9, events) == {(3, 0), (3, 2)}


# ----------------------------------------------------------------------------
# Random maps against enumeration
# ----------------------------------------------------------------------------
PAIRS = [(r, c) for r in range(3) for c in range(3) if r + c > 0]


@pytest.mark.parametrize('spare_rows,spare_ios', PAIRS)
def test_random_against_enumeration(spare_rows, spare_ios):
    rng = random.Random(1000 * spare_rows + spare_ios)
    for _ in range(400):
        rows = rng.randint(1, 6)
        ios = rng.randint(1, 6)
        cells = set()
        for _ in range(rng.randint(0, 7)):
            cells.add((rng.randrange(rows), rng.randrange(ios)))
        used_rows = set(rng.sample(range(rows), rng.randint(0, min(spare_rows, rows))))
        used_ios = set(rng.sample(range(ios), rng.randint(0, min(spare_ios, ios))))
        expected = enumerate_all(spare_rows, spare_ios, cells, used_rows, used_ios)
        ok, got_rows, got_ios = search(spare_rows, spare_ios, cells, used_rows, used_ios)
        assert ok == (expected is not None)
        if ok:
            assert len(got_rows) + len(got_ios) == expected
            assert len(got_rows) <= spare_rows and len(got_ios) <= spare_ios
            assert used_rows <= got_rows and used_ios <= got_ios
            assert all(r in got_rows or c in got_ios for r, c in cells)
