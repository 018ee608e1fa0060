# ============================================================================
# counters.py : failing-read, failing-row and per-bit counters
# ============================================================================
from .capture import STORED
from .config import DATA_BITS, MAX_PORTS
from .program import MODE_NORMAL

TOTAL_MAX = (1 << 32) - 1
IO_MAX = (1 << 16) - 1


class Counters:
    """FAIL_TOTAL, FAIL_ROWS and IO_COUNT as the register map shows them."""

    def __init__(self, io_select=0):
        self.io_select = io_select
        self.clear()

    def clear(self):
        self.total = [0] * MAX_PORTS
        self.rows = [0] * MAX_PORTS
        self.io = [0] * DATA_BITS
        self.last_row = [None] * MAX_PORTS
        self.element = None

    def pass_start(self):
        self.last_row = [None] * MAX_PORTS
        self.element = None

    def observe(self, record, outcome, mode, element, column_bits):
        """One failing read at stage F. element identifies the running element."""
        if element != self.element:
            self.element = element
            self.last_row = [None] * MAX_PORTS
        row = record.address >> column_bits
        new_row = self.last_row[record.port] != row
        # Every failing read moves the row tracker, counted or not, so a
        # rerun that skips stored records still compares against the true
        # previous failing row of the element.
        self.last_row[record.port] = row
        counted = mode == MODE_NORMAL or outcome == STORED
        if not counted:
            return
        port = record.port
        self.total[port] = min(self.total[port] + 1, TOTAL_MAX)
        if new_row:
            self.rows[port] = min(self.rows[port] + 1, TOTAL_MAX)
        if port == self.io_select:
            for bit in range(DATA_BITS):
                if (record.bits >> bit) & 1:
                    self.io[bit] = min(self.io[bit] + 1, IO_MAX)

    def lines(self, port_count):
        text = [f"counters {port} {self.total[port]} {self.rows[port]}" for port in range(port_count)]
        text += [f"iocount {bit} {count}" for bit, count in enumerate(self.io) if count]
        return text
