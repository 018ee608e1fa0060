# ============================================================================
# scenarios_capture.py : SH_CAPTURE writes inside a capture sequence
# ============================================================================
from psnmodel import packets as pk
from psnmodel.scenario import ScenarioError, scan_host_setup

# scan host, starting S and Q, and core latency of each word width
ROWS = {
    8: {'host': 0, 'settle': 12, 'wait': 10, 'latency': 2},
    32: {'host': 1, 'settle': 6, 'wait': 5, 'latency': 1},
}

# S and Q written inside the sequence, by kind and word width
CHANGES = {
    's_up': {8: (20, 10), 32: (11, 5)},
    's_down': {8: (6, 10), 32: (2, 5)},
    'q_up': {8: (12, 24), 32: (6, 12)},
    'q_down': {8: (12, 3), 32: (6, 1)},
}

# Effect edge of the write, by phase, with t the cycle in which the last
# shift frame ends at the host. No write can take effect at edge t or t + 1,
# because the frame's own word is at the host in cycle t and a write packet
# holds 2·32/W words, so 'before' and 'after' are the nearest edges a stream
# can reach on either side of the shift edge.
PHASES = ('before', 'after', 'settle', 'capture', 'wait', 'final', 'last', 'next')

# Probe of each step: the next shift frame just inside or just outside the
# sequence, a BUSY read at its end, or (for the late phases) the earliest
# read or frame after the write.
PROBES = {
    'before': ('inside', 'outside', 'busy'),
    'after': ('inside', 'outside', 'busy'),
    'settle': ('inside', 'outside', 'busy'),
    'capture': ('inside', 'outside', 'busy'),
    'wait': ('inside', 'outside', 'busy'),
    'final': ('inside', 'outside', 'busy'),
    'last': ('read',),
    'next': ('frame',),
}

def total(settle, wait):
    return 2 * settle + wait + 1


class CaptureRun:
    """One scan host at P = 1, L = 1 and C = 2, driven word by word.

    Each step ends a last shift frame at the host in cycle t, writes the new
    S and Q with its effect edge in one phase, probes the sequence, runs the
    next sequence with the new values and then restores the old ones. The
    steps are kept in self.steps for the model's own tests.
    """

    def __init__(self, s, kind):
        if s.w not in ROWS:
            raise ScenarioError('no capture settings for W = %d' % s.w)
        spec = ROWS[s.w]
        self.s = s
        self.w = s.w
        self.wpr = s.wpr
        self.host = spec['host']
        self.nd = s.row.scan_nodes()[self.host]
        self.node = self.nd.node_id
        self.old = (spec['settle'], spec['wait'])
        self.new = CHANGES[kind][s.w]
        self.steps = []

        for nd in s.row.scan_nodes():
            lengths = [2 + (3 * c + nd.host_num) % 7 for c in range(nd.chains)]
            s.core(nd.host_num, lengths, latency=spec['latency'], seed=nd.host_num + 2)
        s.boot()
        s.frame_format(1, 2, 1)
        scan_host_setup(s, self.host, 0, 0, self.old[0], self.old[1])
        s.idle(self.old[0] + 2)
        self.restart = True

    # ------------------------------------------------------------------
    # Words at the host
    # ------------------------------------------------------------------
    def next_at_host(self):
        return self.s.now + 1 + self.node

    def send(self, words):
        """Words without a gap; returns the cycle of the last at the host."""
        self.s.words(words, 0)
        return self.s.now + self.node

    def send_at(self, words, anchor, cycle, at_least=False):
        """Word 'anchor' at the host in 'cycle', the rest without a gap.

        With at_least, a later cycle is taken when 'cycle' has passed.
        Returns the cycle of the anchored word."""
        s = self.s
        s.words(words[:anchor], 0)
        delay = cycle - self.next_at_host()
        if delay < 0:
            if not at_least:
                raise ScenarioError('word due at the host in cycle %d, %d cycles late'
                                    % (cycle, -delay))
            delay = 0
        s.idle(delay)
        anchored = self.next_at_host()
        s.words(words[anchor:], 0)
        return anchored

    def frame(self):
        return [self.s.rng.getrandbits(self.w)]

    def shift_packet(self, capture_frames=0):
        frames = sum((self.frame() for _ in range(capture_frames + 1)), [])
        header = pk.scan_header_words(self.w, capture_frames + 1, self.restart)
        self.restart = False
        return header + frames

    def capture_packet(self):
        return pk.scan_header_words(self.w, 2) + self.frame() + self.frame()

    def capture_write(self, settle, wait):
        return pk.reg_write_words(self.w, self.node, pk.R_SH_CAPTURE, [settle | (wait << 8)])

    def status_read(self):
        first = self.s.ingress_index + self.wpr
        words = pk.reg_read_words(self.w, self.node, pk.R_SH_STATUS, 1,
                                  self.s.rng.getrandbits(self.w))
        return words, first

    # ------------------------------------------------------------------
    # One step
    # ------------------------------------------------------------------
    def effect_edge(self, phase, t):
        settle, wait = self.old
        return {
            'after': t + 2 * self.wpr,
            'settle': t + 1 + settle,
            'capture': t + 2 + settle,
            'wait': t + 3 + settle + wait // 2,
            'final': t + 3 + settle + wait,
            'last': t + 1 + total(settle, wait),
            'next': t + 1 + total(settle, wait),
        }[phase]

    def step(self, phase, probe, parity=0):
        wpr = self.wpr
        new_total = total(*self.new)
        own = new_total if phase == 'before' else total(*self.old)
        other = total(*self.old) if phase == 'before' else new_total
        record = {'phase': phase, 'probe': probe, 'own': own, 'reads': []}
        write = self.capture_write(*self.new)

        # last shift frame at t, the write just before it in phase 'before'
        shift = self.shift_packet()
        lead = len(shift) + (len(write) if phase == 'before' else 0)
        t = self.next_at_host() + lead + 2
        if phase == 'before':
            edge = self.send_at(write, len(write) - 1, t - len(shift))
            if self.send(shift) != t:
                raise ScenarioError('shift frame missed cycle %d' % t)
        else:
            self.send_at(shift, len(shift) - 1, t)
            edge = self.effect_edge(phase, t)
        record['t'] = t
        record['edge'] = edge

        # items after t in stream order: kind, cycle, later cycle allowed
        items = []
        if phase != 'before':
            items.append(('write', edge, False))
        if probe == 'busy':
            last = t + 1 + own
            items.append(('read', last if other < own else last + 1, False))
            items.append(('frame', t + 1 + own, True))
        elif probe == 'inside':
            items.append(('frame', t + own, False))
        elif probe == 'outside':
            items.append(('frame', t + 1 + own, False))
        elif probe == 'read':
            items.append(('read', edge + wpr + 1, True))
            items.append(('frame', t + 1 + own, True))
        elif probe == 'frame':
            items.append(('frame', t + 1 + own, True))
        else:
            raise ScenarioError('unknown probe %s' % probe)

        # capture frames ahead of the first item when they fit, else in the
        # probe frame's packet
        capture = self.capture_packet()
        kind, cycle, _ = items[0]
        ahead = {'write': len(write) - 1, 'read': wpr, 'frame': wpr}[kind]
        merged = cycle - ahead < t + 1 + len(capture)
        if not merged:
            self.send(capture)

        probe_frame = None
        for kind, cycle, at_least in items:
            if kind == 'write':
                self.send_at(write, len(write) - 1, cycle)
            elif kind == 'read':
                words, first = self.status_read()
                at = self.send_at(words, wpr, cycle, at_least)
                record['reads'].append((at, first))
            else:
                words = self.shift_packet(2 if merged else 0)
                probe_frame = self.send_at(words, len(words) - 1, cycle, at_least)
        record['probe_frame'] = probe_frame
        record['refused'] = probe_frame < t + 1 + own

        # next sequence, with the new values
        if record['refused']:
            t2 = self.send(self.shift_packet(2))
        else:
            t2 = probe_frame
        record['t2'] = t2
        self.send(self.capture_packet())
        words, first = self.status_read()
        at = self.send_at(words, wpr, t2 + 1 + new_total + parity)
        record['reads'].append((at, first))

        # sticky bits and shift count, then the old values back
        self.s.idle(4)
        first = self.s.ingress_index + wpr
        self.send(pk.reg_read_words(self.w, self.node, pk.R_SH_STATUS, 2))
        record['status'] = first
        self.send(pk.reg_write_words(self.w, self.node, pk.R_SH_CAPTURE,
                                     [self.old[0] | (self.old[1] << 8), 1]))
        self.s.idle(2)
        self.steps.append(record)
        return record

    def all_steps(self):
        count = 0
        for phase in PHASES:
            for probe in PROBES[phase]:
                self.step(phase, probe, count % 2)
                count += 1
        return self


def capture_run(s, kind):
    run = CaptureRun(s, kind)
    run.all_steps()
    s.capture_run = run
    return s


# ----------------------------------------------------------------------------
# Tests of the list
# ----------------------------------------------------------------------------
def cap_mid_s_up_w8(s):
    return capture_run(s, 's_up')


def cap_mid_s_down_w8(s):
    return capture_run(s, 's_down')


def cap_mid_q_up_w8(s):
    return capture_run(s, 'q_up')


def cap_mid_q_down_w8(s):
    return capture_run(s, 'q_down')


def cap_mid_s_up_w32(s):
    return capture_run(s, 's_up')


def cap_mid_s_down_w32(s):
    return capture_run(s, 's_down')


def cap_mid_q_up_w32(s):
    return capture_run(s, 'q_up')


def cap_mid_q_down_w32(s):
    return capture_run(s, 'q_down')
