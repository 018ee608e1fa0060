# ============================================================================
# test_tables.py : configuration rows of the include against the datasheet
# ============================================================================
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from stcmodel import tables  # noqa: E402

# the rows as the specification's configuration tables give them
CONSTANTS = {
    'PROD': (0, 5, 4, 16, 1, 6),
    'MINIMAL': (1, 1, 4, 8, 1, 3),
    'WIDE': (2, 16, 4, 16, 1, 6),
    'TEST': (3, 4, 4, 8, 1, 3),
    'SLOW': (4, 2, 10, 24, 8, 16),
    'TIMER': (5, 2, 4, 8, 1, 3),
    'OVERSIZE': (6, 17, 4, 16, 1, 6),
}
SETTINGS = {
    'PROD': (0, 2, 3, 3, 10, 96000000, 0, 9600),
    'MINIMAL': (0, 0, 1, 1, 0, 1000, 0, 16),
    'WIDE': (0, 1, 2, 2, 4, 5000, 0, 32),
    'TEST': (0, 2, 3, 4, 0, 500, 0, 20),
    'SLOW': (0, 1, 2, 2, 0, 2000, 0, 40),
    'TIMER': (0, 0, 1, 1, 0, 300, 1, 12),
}
STEPS = {
    'PROD': [(0x3, 700, 1, 0), (0xC, 2000, 1, 0), (0x10, 2200, 1, 0), (0x3, 700, 0, 0)],
    'MINIMAL': [(0x1, 64, 1, 0), (0x1, 64, 0, 0)],
    'WIDE': [(0xFF, 256, 1, 0), (0xFF00, 256, 1, 0), (0xFFFF, 256, 0, 0)],
    'TEST': [(0x3, 200, 1, 0), (0x4, 200, 1, 1), (0x8, 200, 1, 0), (0x1, 200, 0, 0),
             (0x6, 200, 0, 1)],
    'SLOW': [(0x1, 400, 1, 0), (0x3, 400, 1, 0), (0x1, 400, 0, 0)],
    'TIMER': [(0x3, 100, 1, 0), (0x3, 100, 0, 0)],
}


def by_name():
    return dict((row.name, row) for row in tables.rows().values())


def test_constants():
    rows = by_name()
    assert set(rows) == set(CONSTANTS)
    for name, (config, ne, g, accept, slowest, latency) in CONSTANTS.items():
        row = rows[name]
        assert (row.config, row.ne, row.g, row.accept, row.slowest, row.latency) == \
            (config, ne, g, accept, slowest, latency)


def test_reset_settings_and_steps():
    rows = by_name()
    for name, values in SETTINGS.items():
        row = rows[name]
        assert (row.por_first, row.por_last, row.field_first, row.field_last, row.shift,
                row.period, row.periodic, row.hold_wait) == values
        steps = STEPS[name]
        for step in range(tables.STEPS):
            entry = row.entry(step)
            want = steps[step] if step < len(steps) else (0, 0, 0, 0)
            assert (entry.engines, entry.timeout, entry.crit, entry.sof) == want


def test_row_check():
    rows = by_name()
    assert all(rows[name].limits_ok() for name in SETTINGS)
    assert not rows['OVERSIZE'].limits_ok()
