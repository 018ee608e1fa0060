# ============================================================================
# config.py : scan network configuration rows
# ============================================================================
import math
import re
from dataclasses import dataclass, field

# ----------------------------------------------------------------------------
# Network limits
# ----------------------------------------------------------------------------
MAX_NODES = 30
MAX_SCAN = 8
MAX_REPAIR = 24
BCAST_ID = 31


class ConfigError(ValueError):
    pass


def clog2(value):
    bits = 0
    v = value - 1
    while v > 0:
        v >>= 1
        bits += 1
    return bits


# ----------------------------------------------------------------------------
# Node and row
# ----------------------------------------------------------------------------
@dataclass
class NodeCfg:
    node_id: int
    kind: str
    chains: int = 0
    words: int = 0
    cmux: int = 0
    width: int = 0
    rows: int = 0
    cols: int = 0
    row_w: int = 0
    io_w: int = 0
    rw: int = 0
    host_num: int = 0

    @property
    def cmux_log2(self):
        return clog2(self.cmux) if self.kind == 'repair' else 0


@dataclass
class RowCfg:
    config: int
    name: str
    w: int
    nodes: list
    fuse_bits: int
    rdlat: int
    rwmax: int = 0
    slot_bits: int = 0
    slots: int = 0
    num_scan: int = 0
    num_repair: int = 0
    fuse_words: int = 0
    fuse_wa: int = 0
    fuse_ba: int = 0
    ok: bool = True
    problems: list = field(default_factory=list)

    @property
    def n(self):
        return len(self.nodes)

    @property
    def wpr(self):
        return 32 // self.w

    @property
    def latency(self):
        return self.n + 3

    def node(self, node_id):
        return self.nodes[node_id - 1]

    def scan_nodes(self):
        return [nd for nd in self.nodes if nd.kind == 'scan']

    def repair_nodes(self):
        return [nd for nd in self.nodes if nd.kind == 'repair']


def scan(chains):
    return ('scan', chains)


def repair(words, cmux, width, rows, cols):
    return ('repair', words, cmux, width, rows, cols)


def make_node(node_id, desc):
    if desc[0] == 'scan':
        return NodeCfg(node_id=node_id, kind='scan', chains=desc[1])
    _, words, cmux, width, rows, cols = desc
    row_w = max(1, clog2(words // cmux))
    io_w = max(1, clog2(width))
    rw = rows * (1 + row_w) + cols * (1 + io_w)
    return NodeCfg(node_id=node_id, kind='repair', words=words, cmux=cmux,
                   width=width, rows=rows, cols=cols, row_w=row_w, io_w=io_w,
                   rw=rw)


def make_row(config, name, w, descs, fuse_bits, rdlat):
    nodes = [make_node(k + 1, d) for k, d in enumerate(descs)]
    counts = {'scan': 0, 'repair': 0}
    for nd in nodes:
        nd.host_num = counts[nd.kind]
        counts[nd.kind] += 1
    r = RowCfg(config=config, name=name, w=w, nodes=nodes,
               fuse_bits=fuse_bits, rdlat=rdlat)
    r.num_scan = counts['scan']
    r.num_repair = counts['repair']
    # a row without repair hosts keeps a one-bit repair word
    r.rwmax = max([nd.rw for nd in nodes if nd.kind == 'repair'], default=1)
    r.slot_bits = 7 + r.rwmax
    r.slots = fuse_bits // r.slot_bits
    r.fuse_words = fuse_bits // 32
    r.fuse_wa = clog2(r.fuse_words) if r.fuse_words > 1 else 1
    r.fuse_ba = max(1, clog2(fuse_bits))
    if not 1 <= r.n <= MAX_NODES:
        r.problems.append('%d nodes' % r.n)
    if r.num_scan > MAX_SCAN:
        r.problems.append('%d scan hosts' % r.num_scan)
    if r.num_repair > MAX_REPAIR:
        r.problems.append('%d repair hosts' % r.num_repair)
    if w not in (8, 16, 32):
        r.problems.append('W = %d' % w)
    if fuse_bits % 32:
        r.problems.append('fuse size %d' % fuse_bits)
    r.ok = not r.problems
    return r


# ----------------------------------------------------------------------------
# Rows of the specification
# ----------------------------------------------------------------------------
SMALL_NODES = [
    scan(3),
    repair(64, 4, 8, 1, 1),
    scan(5),
    repair(32, 2, 4, 2, 2),
    repair(16, 1, 6, 0, 2),
    repair(128, 8, 12, 2, 0),
    repair(64, 2, 9, 1, 2),
    repair(32, 1, 3, 2, 1),
    repair(16, 2, 5, 0, 1),
    repair(64, 4, 16, 1, 0),
]

PROD_NODES = ([scan(16), scan(8), scan(8), scan(4)]
              + [repair(16384, 16, 64, 2, 2)] * 4
              + [repair(4096, 8, 72, 1, 2)] * 8
              + [repair(32768, 16, 39, 2, 1)] * 2
              + [repair(65536, 32, 72, 2, 2)]
              + [repair(2048, 4, 64, 1, 1)] * 2
              + [repair(1536, 4, 32, 1, 1)])

SYSTEM_NODES = [
    scan(4),
    repair(64, 4, 72, 1, 1),
    repair(64, 4, 9, 2, 0),
    repair(32, 2, 16, 0, 2),
    repair(48, 4, 24, 1, 2),
    repair(48, 4, 33, 2, 1),
    repair(48, 4, 72, 2, 2),
    repair(16, 1, 8, 1, 0),
    repair(16, 1, 40, 0, 1),
]

CHAIN3_NODES = [scan(2), repair(16, 1, 4, 1, 1), scan(1)]

OVERSIZE_NODES = [scan(1)] * 8 + [repair(16, 1, 4, 1, 1)] * 23

SCANONLY_NODES = [scan(8), scan(3)]

LAYOUT_NODES = [scan(16), repair(16384, 16, 64, 2, 2), scan(4), repair(16384, 16, 64, 2, 2)]

SPEC_ROWS = {
    0: ('PROD', 16, PROD_NODES, 4096, 2),
    1: ('SMALL8', 8, SMALL_NODES, 512, 1),
    2: ('SMALL16', 16, SMALL_NODES, 512, 2),
    3: ('SMALL32', 32, SMALL_NODES, 512, 1),
    4: ('SYSTEM', 16, SYSTEM_NODES, 1024, 2),
    5: ('CHAIN3', 8, CHAIN3_NODES, 128, 1),
    6: ('OVERSIZE', 16, OVERSIZE_NODES, 1024, 2),
    7: ('SCANONLY', 16, SCANONLY_NODES, 256, 1),
    8: ('LAYOUT', 16, LAYOUT_NODES, 4096, 2),
}


def row(config):
    """Row CONFIG of the specification's tables."""
    if config not in SPEC_ROWS:
        raise ConfigError('no configuration row %r' % (config,))
    name, w, descs, fuse_bits, rdlat = SPEC_ROWS[config]
    return make_row(config, name, w, descs, fuse_bits, rdlat)


# ----------------------------------------------------------------------------
# Include file parser
# ----------------------------------------------------------------------------
def _int_param(text, name):
    m = re.search(r'localparam\s+integer\s+%s\s*=\s*(\d+)\s*;' % name, text)
    if not m:
        raise ConfigError('%s not found' % name)
    return int(m.group(1))


def parse_include(path):
    """Rows of the configuration include, keyed by CONFIG."""
    with open(path) as handle:
        text = handle.read()
    numbers = dict((m.group(1), int(m.group(2))) for m in re.finditer(
        r'localparam\s+integer\s+AST_PSN_CFG_(\w+)\s*=\s*(\d+)\s*;', text))
    rows = {}
    for name, config in numbers.items():
        w = _int_param(text, 'AST_PSN_%s_W' % name)
        count = _int_param(text, 'AST_PSN_%s_NODES' % name)
        fuse_bits = _int_param(text, 'AST_PSN_%s_FUSE' % name)
        rdlat = _int_param(text, 'AST_PSN_%s_RDLAT' % name)
        m = re.search(r'AST_PSN_%s_DESC\s*=\s*\{(.*?)\};' % name, text, re.S)
        if not m:
            raise ConfigError('descriptor list of %s not found' % name)
        body = re.sub(r'//[^\n]*', '', m.group(1))
        calls = re.findall(r'ast_psn_(scan|repair)_desc\(([^)]*)\)', body)
        descs = []
        for kind, args in reversed(calls):
            values = [int(a.strip()) for a in args.split(',')]
            descs.append(tuple([kind] + values))
        if len(descs) != count:
            raise ConfigError('%s lists %d nodes, not %d'
                              % (name, len(descs), count))
        rows[config] = make_row(config, name, w, descs, fuse_bits, rdlat)
    return rows
