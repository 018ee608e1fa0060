# ============================================================================
# tables.py : configuration rows read from the cfg include
# ============================================================================
import os
import re
from dataclasses import dataclass

HERE = os.path.dirname(os.path.abspath(__file__))
CFG_INCLUDE = os.path.normpath(
    os.path.join(HERE, '..', '..', '..', '..', 'rtl', 'lbist', 'cfg', 'ast_lbist_cfg.vh'))

# ----------------------------------------------------------------------------
# Packing of the tables
# ----------------------------------------------------------------------------
RING_W = 32
TAP_W = 5
PS_TAPS = 3
COL_W = 8
MISR_W = 32
MAX_E = 8
MAX_CH = 128
MAX_K = 8

INT_FIELDS = ('CH', 'E', 'K', 'LCHAIN', 'LMAX')
VECTOR_FIELDS = {
    'RING_POLY': RING_W,
    'INJ': MAX_E * TAP_W,
    'PS': MAX_CH * PS_TAPS * TAP_W,
    'COLS': MAX_CH * COL_W,
    'MISR_POLY': MISR_W,
    'MISR_IN': MAX_K * MISR_W,
    'SEED': 32,
    'N': 24,
    'L': 13,
    'D': 5,
    'I': 4,
    'S': 4,
    'P': 3,
    'GOLDEN': 32,
    'MASK': MAX_CH,
}


class TableError(ValueError):
    pass


@dataclass
class Row:
    config: int
    name: str
    ch: int
    e: int
    k: int
    lchain: int
    lmax: int
    ring_poly: int
    inj: list
    ps: list
    cols: list
    misr_poly: int
    misr_in: list
    seed: int
    n: int
    l: int
    d: int
    i: int
    s: int
    p: int
    golden: int
    mask: int


def _field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


# ----------------------------------------------------------------------------
# Include parser
# ----------------------------------------------------------------------------
INT_RE = re.compile(r'^localparam\s+integer\s+AST_LBIST_(\w+)\s*=\s*(\d+)\s*;$')
VEC_RE = re.compile(
    r'^localparam\s+\[(\d+)-1:0\]\s+AST_LBIST_(\w+)\s*=\s*(\d+)\'h([0-9a-fA-F_]+)\s*;$')
SELECT_RE = re.compile(r'^localparam\s+(integer|\[\d+-1:0\])\s+AST_LBIST_(\w+)\s*=$')


def parse_include(path=CFG_INCLUDE):
    """Rows of the configuration include, keyed by CONFIG. Every localparam
    line must be a row number, a row value or the start of the selection."""
    numbers = {}
    values = {}
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            line = line.strip()
            if not line.startswith('localparam'):
                continue
            m = INT_RE.match(line)
            if m:
                name, value = m.group(1), int(m.group(2))
                if name.startswith('CFG_'):
                    numbers[name[4:]] = value
                else:
                    values[name] = (None, value)
                continue
            m = VEC_RE.match(line)
            if m:
                width, name, literal_width = int(m.group(1)), m.group(2), int(m.group(3))
                value = int(m.group(4).replace('_', ''), 16)
                if literal_width != width or value >> width:
                    raise TableError('line %d: %s does not fit %d bits' % (line_number, name, width))
                values[name] = (width, value)
                continue
            if SELECT_RE.match(line):
                continue
            raise TableError('line %d not understood: %s' % (line_number, line))
    if not numbers:
        raise TableError('no row numbers in %s' % path)
    return dict((config, _make_row(config, name, values)) for name, config in numbers.items())


def _make_row(config, name, values):
    def get(field, width):
        key = '%s_%s' % (name, field)
        if key not in values:
            raise TableError('%s is missing' % key)
        found_width, value = values[key]
        if found_width != width:
            raise TableError('%s has width %s, not %s' % (key, found_width, width))
        return value

    ints = dict((f, get(f, None)) for f in INT_FIELDS)
    vec = dict((f, get(f, w)) for f, w in VECTOR_FIELDS.items())
    ch, e, k = ints['CH'], ints['E'], ints['K']
    ps = [tuple(_field(vec['PS'], (c * PS_TAPS + t) * TAP_W, TAP_W) for t in range(PS_TAPS))
          for c in range(ch)]
    return Row(
        config=config, name=name, ch=ch, e=e, k=k, lchain=ints['LCHAIN'], lmax=ints['LMAX'],
        ring_poly=vec['RING_POLY'],
        inj=[_field(vec['INJ'], x * TAP_W, TAP_W) for x in range(e)],
        ps=ps,
        cols=[_field(vec['COLS'], c * COL_W, COL_W) for c in range(ch)],
        misr_poly=vec['MISR_POLY'],
        misr_in=[_field(vec['MISR_IN'], x * MISR_W, MISR_W) for x in range(k)],
        seed=vec['SEED'], n=vec['N'], l=vec['L'], d=vec['D'], i=vec['I'], s=vec['S'],
        p=vec['P'], golden=vec['GOLDEN'], mask=vec['MASK'])


_ROWS = {}


def row(config, path=CFG_INCLUDE):
    """One row of the committed include."""
    if path not in _ROWS:
        _ROWS[path] = parse_include(path)
    rows = _ROWS[path]
    if config not in rows:
        raise TableError('no row %d' % config)
    return rows[config]
