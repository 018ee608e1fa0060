# ============================================================================
# core.py : scan core with chains, capture function and clock control
# ============================================================================

MAX_CHAIN_LEN = 256


def capture_key(seed, chain, position):
    return 1 if (chain * 7 + position * 3 + seed) % 5 == 0 else 0


class CoreModel:
    """A core of one scan host.

    Chain c holds lengths[c] flops. Position 0 takes scan_in at a shift and
    the last position drives scan_out. A capture pulse comes 'latency' edges
    after the edge that samples capture_en high. A pulse while scan_en is high
    is counted as a violation and captures nothing, and so is a shift while
    scan_en is low (which still shifts).
    """

    def __init__(self, lengths, latency=1, seed=0, faults=(), state=None):
        if not lengths or len(lengths) > 32:
            raise ValueError('1 to 32 chains')
        for length in lengths:
            if not 1 <= length <= MAX_CHAIN_LEN:
                raise ValueError('chain length %d out of range' % length)
        if latency < 1:
            raise ValueError('capture latency of at least 1 edge')
        self.lengths = list(lengths)
        self.latency = latency
        self.seed = seed
        self.faults = [tuple(f) for f in faults]
        self.state = list(state) if state else [0] * len(lengths)
        self.pending = []
        self.shifts = 0
        self.captures = 0
        self.shift_violations = 0
        self.capture_violations = 0

    def copy_good(self):
        """Same core without faults, for building expected responses."""
        return CoreModel(self.lengths, self.latency, self.seed, (),
                         self.state)

    @property
    def chains(self):
        return len(self.lengths)

    def scan_out(self):
        value = 0
        for c, length in enumerate(self.lengths):
            value |= ((self.state[c] >> (length - 1)) & 1) << c
        return value

    def shift(self, scan_in, scan_en=1):
        leaving = self.scan_out()
        for c, length in enumerate(self.lengths):
            mask = (1 << length) - 1
            self.state[c] = ((self.state[c] << 1) | ((scan_in >> c) & 1)) & mask
        self.shifts += 1
        if not scan_en:
            self.shift_violations += 1
        return leaving

    def capture_value(self):
        count = len(self.lengths)
        new = []
        for c, length in enumerate(self.lengths):
            nxt = (c + 1) % count
            value = 0
            for i in range(length):
                bit = (self.state[c] >> ((i + 1) % length)) & 1
                bit ^= (self.state[nxt] >> (i % self.lengths[nxt])) & 1
                bit ^= capture_key(self.seed, c, i)
                value |= bit << i
            new.append(value)
        for chain, position, level in self.faults:
            if level:
                new[chain] |= 1 << position
            else:
                new[chain] &= ~(1 << position)
        return new

    def capture(self):
        self.state = self.capture_value()
        self.captures += 1

    # clock control
    def capture_request(self, edge):
        self.pending.append(edge + self.latency)

    def edge(self, edge, scan_shift, scan_en, scan_in):
        """Edge 'edge' with the pins of that cycle. Returns the leaving bits."""
        leaving = None
        pulse = edge in self.pending
        if pulse:
            self.pending = [e for e in self.pending if e != edge]
            if scan_en or scan_shift:
                self.capture_violations += 1
        if scan_shift:
            leaving = self.shift(scan_in, scan_en)
        elif pulse and not scan_en:
            self.capture()
        return leaving
