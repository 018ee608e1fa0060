# ============================================================================
# scan.py : scan host model with shift, compare and capture timing
# ============================================================================
from . import packets as pk

MASK32 = 0xFFFFFFFF
ID_TAG = 0xA5
ID_KIND_SCAN = 1
CAPTURE_RESET = 0x00000402
FAIL_COUNT_MAX = 0xFFFF

# SH_STATUS bits
SHS_FAIL = 0
SHS_CAPTURE = 1
SHS_FIELD = 2
SHS_WRITE = 3
SHS_CMD = 4
SHS_BUSY = 5


class ScanHostModel:
    """Scan host of one node with its core.

    The network calls frame_word() and the register methods for the word at
    the host in cycle c, then end_cycle(c), which applies edge c.
    """

    def __init__(self, node, w, core=None):
        self.node = node
        self.w = w
        self.ch = node.chains
        self.core = core
        self.shift_events = []
        self.capture_events = []
        self.enable_events = []
        self.responses_seen = []
        self.shift_values = []
        self._reset_state()
        self.prev_scan_en = 0

    # ------------------------------------------------------------------
    # State
    # ------------------------------------------------------------------
    def _reset_state(self):
        self.ctrl = 0
        self.offset = 0
        self.capture = CAPTURE_RESET
        self.status = 0
        self.shifts = 0
        self.fail_count = 0
        self.first_shift = 0
        self.first_mask = 0
        self.first_done = False
        self.frame_no = 0
        self.frame_in = 0
        self.responses = {}
        self.shift_at = {}
        self.seq = None
        self.seq_start = None
        self.edge_actions = {}
        self.pending_write = None
        self.segment = 0

    def reset(self, cycle, segment):
        self._reset_state()
        self.segment = segment
        if self.prev_scan_en:
            self.enable_events.append((segment, cycle, 0))
        self.prev_scan_en = 0

    @property
    def enabled(self):
        return self.ctrl & 1

    @property
    def compare(self):
        return (self.ctrl >> 1) & 1

    @property
    def field_width(self):
        return 3 * self.ch if self.compare else self.ch

    def _at_edge(self, edge, action):
        self.edge_actions.setdefault(edge, []).append(action)

    # ------------------------------------------------------------------
    # Registers
    # ------------------------------------------------------------------
    def reg_read(self, cycle, idx):
        if idx == pk.R_SH_ID:
            return self.ch | (ID_KIND_SCAN << 20) | (ID_TAG << 24)
        if idx == pk.R_SH_CTRL:
            return self.ctrl
        if idx == pk.R_SH_OFFSET:
            return self.offset
        if idx == pk.R_SH_CAPTURE:
            return self.capture
        if idx == pk.R_SH_STATUS:
            busy = 1 if self.seq and self.seq[0] <= cycle <= self.seq[3] else 0
            return self.status | (busy << SHS_BUSY)
        if idx == pk.R_SH_SHIFTS:
            return self.shifts
        if idx == pk.R_SH_FAIL_COUNT:
            return self.fail_count
        if idx == pk.R_SH_FIRST_SHIFT:
            return self.first_shift
        if idx == pk.R_SH_FIRST_MASK:
            return self.first_mask
        return 0

    def reg_write(self, cycle, idx, value, bcast, segment):
        if idx >= 16:
            if not bcast:
                self.pending_write = (segment, 'err', 0)
            return
        self.pending_write = (segment, idx, value & MASK32)

    def _apply_write(self, cycle, segment, idx, value):
        self.segment = segment
        if idx == 'err':
            self.status |= 1 << SHS_WRITE
        elif idx == pk.R_SH_CTRL:
            self.ctrl = value & 3
            if not self.enabled:
                self.seq = None
                self.seq_start = None
        elif idx == pk.R_SH_OFFSET:
            self.offset = value & 0x7FF
        elif idx == pk.R_SH_CAPTURE:
            self.capture = value & 0xFFFF
        elif idx == pk.R_SH_CMD:
            if value & ~1:
                self.status |= 1 << SHS_CMD
            elif value & 1:
                self.shifts = 0
                self.fail_count = 0
                self.first_shift = 0
                self.first_mask = 0
                self.first_done = False
                self.status &= ~0x1F
        else:
            self.status |= 1 << SHS_WRITE

    # ------------------------------------------------------------------
    # Frame words
    # ------------------------------------------------------------------
    def frame_word(self, cycle, data, fword, fend, capt, lshift, segment):
        w = self.w
        if fword == 0:
            self.frame_no += 1
            self.frame_in = 0
        self.frame_in |= data << (w * fword)
        frame = self.frame_no
        lo = w * fword
        offset = self.offset

        # response of frame f - 2, or zeros
        if self.enabled:
            response = self.responses.get(frame - 2, 0)
            for b in range(lo, lo + w):
                k = b - offset
                if 0 <= k < self.ch:
                    bit = (response >> k) & 1
                    data = (data & ~(1 << (b - lo))) | (bit << (b - lo))

        if fend and not capt:
            self._shift_frame(cycle, fword + 1, lshift, segment)
        return data

    def _shift_frame(self, cycle, p, lshift, segment):
        if not self.enabled:
            return
        self.segment = segment
        ch = self.ch
        width = self.field_width
        if self.offset + width > p * self.w:
            self._at_edge(cycle + 2, ('status', 1 << SHS_FIELD))
            return
        if self.seq and cycle < self.seq[3]:
            self._at_edge(cycle + 2, ('status', 1 << SHS_CAPTURE))
            return
        field = self.frame_in >> self.offset
        mask = (1 << ch) - 1
        shift = {
            'frame': self.frame_no,
            'scan_in': field & mask,
            'expected': (field >> ch) & mask,
            'care': (field >> (2 * ch)) & mask,
            'compare': self.compare,
            'segment': segment,
        }
        self.shift_at[cycle + 1] = shift
        if lshift:
            self.seq_start = cycle

    def _start_sequence(self, t):
        # S and Q as held in cycle t + 1, after the writes of edge t, so a
        # later write acts from the next sequence only
        settle = self.capture & 0xFF
        wait = (self.capture >> 8) & 0xFF
        total = 2 * settle + wait + 1
        # low from, capture cycle, low to, end
        self.seq = (t + 2, t + 2 + settle, t + 2 + settle + wait,
                    t + 1 + total)

    # ------------------------------------------------------------------
    # Pins and edges
    # ------------------------------------------------------------------
    def pins(self, cycle):
        shift = self.shift_at.get(cycle)
        scan_shift = 1 if shift else 0
        scan_in = shift['scan_in'] if shift else 0
        in_low = self.seq and self.seq[0] <= cycle <= self.seq[2]
        scan_en = 1 if self.enabled and not in_low else 0
        capture_en = 1 if (self.enabled and self.seq
                           and cycle == self.seq[1]) else 0
        return scan_en, scan_shift, capture_en, scan_in

    def end_cycle(self, cycle):
        scan_en, scan_shift, capture_en, scan_in = self.pins(cycle)
        if scan_en != self.prev_scan_en:
            self.enable_events.append((self.segment, cycle, scan_en))
            self.prev_scan_en = scan_en
        if capture_en:
            self.capture_events.append((self.segment, cycle))
            if self.core:
                self.core.capture_request(cycle)
        shift = self.shift_at.pop(cycle, None)
        if scan_shift:
            self.shift_events.append((shift['segment'], cycle))
            self.shift_values.append((cycle, scan_in))
        leaving = None
        if self.core:
            leaving = self.core.edge(cycle, scan_shift, scan_en, scan_in)
        if shift:
            if leaving is None:
                leaving = 0
            mask = (1 << self.ch) - 1
            if shift['compare']:
                response = (leaving ^ shift['expected']) & shift['care'] & mask
            else:
                response = leaving & mask
            self.responses[shift['frame']] = response
            self.responses_seen.append((shift['frame'], leaving, response))
            self._at_edge(cycle + 1, ('shift', shift['compare'], response))
        if self.seq and cycle >= self.seq[3]:
            self.seq = None

        for action in self.edge_actions.pop(cycle, []):
            self._apply(action)
        if self.pending_write:
            segment, idx, value = self.pending_write
            self.pending_write = None
            self._apply_write(cycle, segment, idx, value)

        # sequence of a last shift frame at the host in this cycle
        if self.seq_start == cycle:
            self.seq_start = None
            if self.enabled:
                self._start_sequence(cycle)

        stale = [f for f in self.responses if f < self.frame_no - 4]
        for f in stale:
            del self.responses[f]

    def _apply(self, action):
        if action[0] == 'status':
            self.status |= action[1]
            return
        _, compare, response = action
        number = self.shifts
        if self.shifts < MASK32:
            self.shifts += 1
        if compare and response:
            self.status |= 1 << SHS_FAIL
            if self.fail_count < FAIL_COUNT_MAX:
                self.fail_count += 1
            if not self.first_done:
                self.first_done = True
                self.first_shift = number
                self.first_mask = response
