# ============================================================================
# exhaustive.py : repairability by search over spare row choices
# ============================================================================
# Written without the sub-analyzer method: every set of spare rows among the
# failing rows is tried, and the IOs left failing must fit the spare IOs.
import itertools


def fail_cells(cmux, width, events):
    """Failing (row, io) cells of (addr, bits) events of one memory."""
    shift = (cmux - 1).bit_length()
    cells = set()
    for addr, bits in events:
        for io in range(width):
            if (bits >> io) & 1:
                cells.add((addr >> shift, io))
    return cells


def search(spare_rows, spare_ios, cells, used_rows=(), used_ios=()):
    """Smallest repair of 'cells' with the spares left after 'used_rows' and
    'used_ios' are in use.

    Returns (repairable, rows, ios): the fewest spares in all, counting the
    ones in use, and the rows and IOs of one such repair. Rows and IOs are
    sets; both are None when no repair exists.
    """
    used_rows = set(used_rows)
    used_ios = set(used_ios)
    free_rows = spare_rows - len(used_rows)
    free_ios = spare_ios - len(used_ios)
    if free_rows < 0 or free_ios < 0:
        raise ValueError('more spares in use than the memory has')
    open_cells = [(r, c) for r, c in cells
                  if r not in used_rows and c not in used_ios]
    candidate_rows = sorted(set(r for r, _ in open_cells))
    best = None
    for count in range(0, min(free_rows, len(candidate_rows)) + 1):
        for chosen in itertools.combinations(candidate_rows, count):
            chosen = set(chosen)
            left_ios = set(c for r, c in open_cells if r not in chosen)
            if len(left_ios) > free_ios:
                continue
            total = len(chosen) + len(left_ios)
            if best is None or total < best[0]:
                best = (total, chosen, left_ios)
    if best is None:
        return False, None, None
    return True, used_rows | best[1], used_ios | best[2]


def repairable(spare_rows, spare_ios, cells, used_rows=(), used_ios=()):
    return search(spare_rows, spare_ios, cells, used_rows, used_ios)[0]


def min_spares(spare_rows, spare_ios, cells, used_rows=(), used_ios=()):
    ok, rows, ios = search(spare_rows, spare_ios, cells, used_rows, used_ios)
    return len(rows) + len(ios) if ok else None
