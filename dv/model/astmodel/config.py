# ============================================================================
# config.py : test cluster geometry read from the include file
# ============================================================================
import math
import re
from dataclasses import dataclass, field
from pathlib import Path

REPO_ROOT = Path(__file__).resolve().parents[3]
TEST_CLUSTER_FILE = REPO_ROOT / "dv" / "include" / "ast_cluster_cfg.vh"

MAX_PORTS = 8
DATA_BITS = 72
FIFO_DEPTH = 16
ORDER_DEPTH = 16


@dataclass(frozen=True)
class Port:
    number: int
    words: int
    cmux: int
    width: int
    latency: int
    group: int


@dataclass
class Group:
    number: int
    ports: list
    words: int
    cmux: int
    latency: int

    @property
    def rows(self):
        return self.words // self.cmux

    @property
    def address_bits(self):
        return max(0, math.ceil(math.log2(self.words)))

    @property
    def column_bits(self):
        return self.cmux.bit_length() - 1


@dataclass
class Cluster:
    number: int
    name: str
    ports: list = field(default_factory=list)

    def groups(self, port_enable=None):
        """Groups in ascending number, holding only the enabled ports."""
        if port_enable is None:
            port_enable = (1 << len(self.ports)) - 1
        result = []
        for number in sorted({port.group for port in self.ports}):
            members = [port for port in self.ports if port.group == number]
            enabled = [port for port in members if (port_enable >> port.number) & 1]
            if not enabled:
                continue
            result.append(
                Group(
                    number=number,
                    ports=enabled,
                    words=members[0].words,
                    cmux=members[0].cmux,
                    # Lg is a collar parameter, so disabled ports count too
                    latency=max(port.latency for port in members),
                )
            )
        return result


# ----------------------------------------------------------------------------
# Include file parser
# ----------------------------------------------------------------------------
_NUMBER_RE = re.compile(r"localparam\s+integer\s+AST_CLUSTER_(\w+)\s*=\s*(\d+)\s*;")
_PORTS_RE = re.compile(r"localparam\s+integer\s+AST_(\w+?)_PORTS\s*=\s*(\d+)\s*;")
_TABLE_RE = re.compile(
    r"localparam\s+\[[^\]]*\]\s+AST_(\w+?)_(WORDS|CMUX|WIDTH|LAT|GROUP)\s*=\s*\{([^}]*)\}\s*;"
)


def _table_values(text):
    values = [int(item.split("'d")[1]) for item in text.split(",")]
    return list(reversed(values))


def load_clusters(path=TEST_CLUSTER_FILE):
    source = Path(path).read_text()
    numbers = {name: int(value) for name, value in _NUMBER_RE.findall(source)}
    counts = {name: int(value) for name, value in _PORTS_RE.findall(source)}
    tables = {}
    for name, kind, body in _TABLE_RE.findall(source):
        tables.setdefault(name, {})[kind] = _table_values(body)

    clusters = {}
    for name, number in numbers.items():
        table = tables[name]
        ports = [
            Port(
                number=port,
                words=table["WORDS"][port],
                cmux=table["CMUX"][port],
                width=table["WIDTH"][port],
                latency=table["LAT"][port],
                group=table["GROUP"][port],
            )
            for port in range(counts[name])
        ]
        clusters[number] = Cluster(number=number, name=name.lower(), ports=ports)
    return clusters


_CACHE = {}


def cluster(number):
    if not _CACHE:
        _CACHE.update(load_clusters())
    return _CACHE[number]
