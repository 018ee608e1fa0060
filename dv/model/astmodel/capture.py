# ============================================================================
# capture.py : fail records and the fail FIFO
# ============================================================================
from dataclasses import dataclass

from .config import FIFO_DEPTH
from .program import MODE_NORMAL, MODE_STOP, MODE_RERUN

STORED = "stored"
DROPPED = "dropped"
BELOW_SKIP = "below_skip"
BLOCKED = "blocked"


@dataclass(frozen=True)
class Record:
    port: int
    address: int
    bits: int
    entry: int
    op_index: int
    loop0: int
    loop1: int
    op_number: int

    @property
    def position(self):
        return (self.op_number, self.port)

    def line(self):
        return (
            f"rec {self.port:x} {self.address:x} {self.bits:018x} {self.entry} {self.op_index} "
            f"{self.loop0} {self.loop1} {self.op_number:x}"
        )

    def event_line(self):
        return f"event {self.port:x} {self.address:x} {self.bits:018x}"


class FailFifo:
    """Fail FIFO as seen by a testbench that never pops while ops issue."""

    def __init__(self, depth=FIFO_DEPTH):
        self.depth = depth
        self.records = []
        self.overflow = False
        self.skip = (0, 0)
        self.resume = None
        self.normal_blocked = False

    def pass_start(self, skip):
        self.skip = skip
        self.resume = None

    def offer(self, record, mode):
        if record.position < self.skip:
            return BELOW_SKIP
        if mode == MODE_NORMAL and self.normal_blocked:
            return BLOCKED
        if len(self.records) < self.depth:
            self.records.append(record)
            return STORED
        self.overflow = True
        if self.resume is None:
            self.resume = record.position
        if mode == MODE_NORMAL:
            self.normal_blocked = True
        return DROPPED

    def drain(self):
        records, self.records = self.records, []
        return records


def stops_issue(outcome, mode):
    """True when this record's outcome stops issue in the given mode."""
    if mode == MODE_STOP:
        return outcome in (STORED, DROPPED)
    if mode == MODE_RERUN:
        return outcome == DROPPED
    return False
