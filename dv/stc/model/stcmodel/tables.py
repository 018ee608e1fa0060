# ============================================================================
# tables.py : configuration rows read from the cfg include
# ============================================================================
import os
import re
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
CFG_INCLUDE = os.path.normpath(
    os.path.join(HERE, '..', '..', '..', '..', 'rtl', 'stc', 'cfg', 'ast_stc_cfg.vh'))

# ----------------------------------------------------------------------------
# Entry and register packing
# ----------------------------------------------------------------------------
STEPS = 16
MAX_NE = 16
ENTRY_W = 30
TIMEOUT_LSB = 16
TIMEOUT_W = 12
CRIT_BIT = 28
SOF_BIT = 29
MAX_SHIFT = 20
SYNC_STAGES = 2

INT_FIELDS = ('NE', 'G', 'ACCEPT', 'SLOWEST', 'LATENCY')
VECTOR_FIELDS = {'TABLE': STEPS * ENTRY_W, 'SCHED': 32, 'PERIOD': 32, 'HOLD_WAIT': 24}


class TableError(ValueError):
    pass


@dataclass
class Entry:
    engines: int
    timeout: int
    crit: int
    sof: int

    @classmethod
    def unpack(cls, word):
        return cls(engines=word & 0xFFFF, timeout=(word >> TIMEOUT_LSB) & 0xFFF,
                   crit=(word >> CRIT_BIT) & 1, sof=(word >> SOF_BIT) & 1)

    def pack(self):
        return (self.engines & 0xFFFF) | (self.timeout & 0xFFF) << TIMEOUT_LSB \
            | (self.crit & 1) << CRIT_BIT | (self.sof & 1) << SOF_BIT


@dataclass
class Row:
    config: int
    name: str
    ne: int
    g: int
    accept: int
    slowest: int
    latency: int
    table: list = field(default_factory=list)
    sched: int = 0
    period: int = 0
    hold_wait: int = 0

    @property
    def por_first(self):
        return (self.sched >> 8) & 0xF

    @property
    def por_last(self):
        return (self.sched >> 12) & 0xF

    @property
    def field_first(self):
        return self.sched & 0xF

    @property
    def field_last(self):
        return (self.sched >> 4) & 0xF

    @property
    def shift(self):
        return (self.sched >> 16) & 0x1F

    @property
    def periodic(self):
        return (self.sched >> 24) & 1

    @property
    def engine_mask(self):
        return (1 << self.ne) - 1

    def entry(self, step):
        return Entry.unpack(self.table[step])

    def limits_ok(self):
        """The row check of the configuration section."""
        if not (1 <= self.ne <= MAX_NE and 4 <= self.g <= 64 and 4 <= self.accept <= 255
                and 1 <= self.slowest <= 62 and 1 <= self.latency <= 250):
            return False
        if self.g < self.slowest + SYNC_STAGES or self.accept < self.latency + 3:
            return False
        if self.shift > MAX_SHIFT or self.hold_wait == 0:
            return False
        for first, last in ((self.por_first, self.por_last),
                            (self.field_first, self.field_last)):
            if first > last:
                return False
            for step in range(first, last + 1):
                entry = self.entry(step)
                if entry.engines & self.engine_mask == 0:
                    return False
                if entry.timeout << self.shift < self.accept + self.g:
                    return False
        return True


# ----------------------------------------------------------------------------
# Include parser
# ----------------------------------------------------------------------------
INT_RE = re.compile(r'^localparam\s+integer\s+AST_STC_(\w+)\s*=\s*(\d+)\s*;$')
VEC_RE = re.compile(
    r'^localparam\s+\[(\d+)-1:0\]\s+AST_STC_(\w+)\s*=\s*(\d+)\'h([0-9a-fA-F_]+)\s*;$')
SELECT_RE = re.compile(r'^localparam\s+(integer|\[[\w+-]+-1:0\])\s+AST_STC_(\w+)\s*=\s*$')


def parse_include(path=CFG_INCLUDE):
    """Rows of the configuration include, keyed by CONFIG. Lines after the
    row values (the selection, limits and check) are not read."""
    numbers = {}
    values = {}
    with open(path) as handle:
        for line_number, line in enumerate(handle, 1):
            line = line.strip()
            if line.startswith('// Selected row'):
                break
            if not line.startswith('localparam'):
                continue
            m = INT_RE.match(line)
            if m:
                name, value = m.group(1), int(m.group(2))
                if name.startswith('CFG_'):
                    if name != 'CFG_ROWS':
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
            raise TableError('line %d not understood: %s' % (line_number, line))
    if not numbers:
        raise TableError('no row numbers in %s' % path)
    return dict((config, _make_row(config, name, values)) for name, config in numbers.items())


def _make_row(config, name, values):
    def get(item, width):
        key = '%s_%s' % (name, item)
        if key not in values:
            raise TableError('%s is missing' % key)
        found_width, value = values[key]
        if found_width != width:
            raise TableError('%s has width %s, not %s' % (key, found_width, width))
        return value

    ints = dict((f, get(f, None)) for f in INT_FIELDS)
    vec = dict((f, get(f, w)) for f, w in VECTOR_FIELDS.items())
    table = [(vec['TABLE'] >> (step * ENTRY_W)) & ((1 << ENTRY_W) - 1) for step in range(STEPS)]
    return Row(config=config, name=name, ne=ints['NE'], g=ints['G'], accept=ints['ACCEPT'],
               slowest=ints['SLOWEST'], latency=ints['LATENCY'], table=table,
               sched=vec['SCHED'], period=vec['PERIOD'], hold_wait=vec['HOLD_WAIT'])


_ROWS = None


def rows():
    global _ROWS
    if _ROWS is None:
        _ROWS = parse_include()
    return _ROWS


def row(config):
    found = rows()
    if config not in found:
        raise TableError('no configuration row %s' % config)
    return found[config]
