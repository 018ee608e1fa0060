# ============================================================================
# block.py : cycle model of the self-test controller
# ============================================================================
from dataclasses import dataclass, field

from . import tables
from .tables import Entry

# ----------------------------------------------------------------------------
# Register map and codes
# ----------------------------------------------------------------------------
R_CTRL = 0x00
R_STATUS = 0x04
R_SCHED = 0x08
R_PERIOD = 0x0C
R_HOLD_WAIT = 0x10
R_RESULTS = 0x14
R_HUNG = 0x18
R_COUNTS = 0x1C
R_OUTCOME_LO = 0x20
R_OUTCOME_HI = 0x24
R_CONFIG = 0x28
R_STEP0 = 0x40

KEY = 0xC35A
CTRL_START = 1 << 0
CTRL_ABORT = 1 << 1
CTRL_CLEAR = 1 << 2
CTRL_LOCK = 1 << 3
CTRL_STOP = 1 << 4
KEYED = KEY << 16

SCHED_RW_MASK = 0x311F00FF

ST_BUSY = 0
ST_FIELD = 1
ST_DONE = 2
ST_PASS = 3
ST_ABORTED = 4
ST_REFUSED = 5
ST_NO_GRANT = 6
ST_RELEASED = 7
ST_STEP_LSB = 8
ST_CAUSE_LSB = 12
ST_LOCKED = 15
ST_END = 16
ST_MISSED = 17
ST_START_IGNORED = 18
ST_WRITE_LOCKED = 19
ST_KEY_ERROR = 20
ST_ACK_DROP = 21
ST_FAULT_CRIT = 22
ST_FAULT_NONCRIT = 23

RES_NOT_RUN = 0
RES_PASS = 1
RES_FAIL = 2
RES_TIMEOUT = 3

OUT_NONE = 0
OUT_PASS = 1
OUT_FAIL = 2
OUT_BUSY = 3
OUT_REFUSED = 4
OUT_TIMEOUT = 5
OUT_HUNG = 6
OUTCOME_NAMES = ('NONE', 'PASS', 'FAIL', 'BUSY', 'REFUSED', 'TIMEOUT', 'HUNG')
RESULT_NAMES = ('NOT_RUN', 'PASS', 'FAIL', 'TIMEOUT')

CAUSE_NONE = 0
CAUSE_RANGE = 1
CAUSE_NO_ENGINE = 2
CAUSE_SHORT = 3
CAUSE_NO_WAIT = 4

STICKY_BITS = ('end', 'missed', 'start_ignored', 'write_locked', 'key_error', 'ack_drop',
               'fault_crit', 'fault_noncrit')

SETTING_ADDRS = (R_SCHED, R_PERIOD, R_HOLD_WAIT) + tuple(R_STEP0 + 4 * i for i in range(16))
READ_ONLY_ADDRS = (R_STATUS, R_RESULTS, R_HUNG, R_COUNTS, R_OUTCOME_LO, R_OUTCOME_HI, R_CONFIG)

# phases of the sequencer
IDLE = 'idle'
HOLD = 'hold'
GAP = 'gap'
STEP = 'step'


class ModelError(RuntimeError):
    pass


def timeout_cycles(timeout, shift):
    return timeout << min(shift, tables.MAX_SHIFT)


# ----------------------------------------------------------------------------
# Pins
# ----------------------------------------------------------------------------
@dataclass
class Inputs:
    rst_n: int = 0
    por_go: int = 0
    ack: int = 0
    done: int = 0
    pass_: int = 0
    # (write, addr, data, strb) in an access cycle, else None
    apb: tuple = None


@dataclass
class Outputs:
    eng_start: int = 0
    sys_release: int = 0
    sys_hold_req: int = 0
    done: int = 0
    pass_: int = 0
    fault_crit: int = 0
    fault_noncrit: int = 0
    irq: int = 0
    pready: int = 0
    prdata: int = 0
    pslverr: int = 0

    def bits(self):
        return (self.sys_release, self.sys_hold_req, self.done, self.pass_, self.fault_crit,
                self.fault_noncrit, self.irq, self.pready)


# ----------------------------------------------------------------------------
# Records of steps and schedules
# ----------------------------------------------------------------------------
@dataclass
class StepRecord:
    index: int
    s: int
    t: int
    engines: int
    crit: int
    sof: int
    # engine -> (outcome, decision edge o, acceptance edge c or None)
    outcomes: dict = field(default_factory=dict)
    end: int = None
    result: int = None


@dataclass
class Schedule:
    kind: str
    request: int
    first: int
    last: int
    go: int = None
    z: int = None
    steps: list = field(default_factory=list)
    aborted: int = 0
    abort_edge: int = None
    sof_stop: int = 0
    refused: int = 0
    missed: int = 0
    hold_rise: int = None
    passed: int = 0
    dropped: int = 0


# ----------------------------------------------------------------------------
# Engine port
# ----------------------------------------------------------------------------
class EnginePort:
    def __init__(self, index, accept):
        self.index = index
        self.accept = accept
        self.reset()

    def reset(self):
        self.done_meta = 0
        self.done_sync = 0
        self.pass_meta = 0
        self.pass_sync = 0
        self.done_prev = 0
        self.seen = 0
        self.hung = 0
        self.start = 0
        self.running = 0
        self.outcome = OUT_NONE
        self.mode = None
        self.window_end = None
        self.accept_edge = None
        self.rise_edge = None
        self.deadline = None
        self.decided = None

    def edge(self, t, pin_done, pin_pass, go, sel, t_cycles):
        """One clock edge. Returns (outcome, o, c) when an outcome is decided
        at this edge, else None."""
        d = self.done_sync
        p = self.pass_sync
        decided = None
        hung_before = self.hung
        seen_before = self.seen

        if self.running:
            if t == self.deadline:
                decided = (OUT_TIMEOUT, t, self.accept_edge)
                if d == 0:
                    self.hung = 1
            elif self.mode == 'window' and t == self.window_end:
                if d == 0:
                    self.mode = 'wait'
                    self.accept_edge = t
                else:
                    decided = (OUT_REFUSED, t, None)
            elif self.mode == 'wait' and d == 1:
                self.mode = 'resolve'
                self.rise_edge = t
            elif self.mode == 'resolve':
                decided = (OUT_PASS if p else OUT_FAIL, t, self.accept_edge)
            if decided is not None:
                self.running = 0
                self.start = 0
                self.mode = None
        elif go and sel:
            if hung_before:
                decided = (OUT_HUNG, t, None)
            elif d == 0 and seen_before:
                decided = (OUT_BUSY, t, None)
            else:
                self.start = 1
                self.running = 1
                self.deadline = t + t_cycles
                self.accept_edge = None
                self.rise_edge = None
                if d == 0:
                    self.mode = 'wait'
                    self.accept_edge = t
                else:
                    self.mode = 'window'
                    self.window_end = t + self.accept
        if decided is not None:
            self.outcome = decided[0]

        # hung clears on a seen rise after the edge that set it
        if hung_before and d == 1 and self.done_prev == 0:
            self.hung = 0
        if d:
            self.seen = 1
        self.done_prev = d
        self.done_meta, self.done_sync = pin_done, self.done_meta
        self.pass_meta, self.pass_sync = pin_pass, self.pass_meta
        return decided


# ----------------------------------------------------------------------------
# Block
# ----------------------------------------------------------------------------
class Block:
    """The block at cycle level. ``cycle(inputs)`` gives the outputs of the
    current cycle and then applies the edge that ends it."""

    def __init__(self, row):
        self.row = row
        self.ne = row.ne
        self.engines = [EnginePort(j, row.accept) for j in range(row.ne)]
        self.t = 0
        self.schedules = []
        self.events = []
        self.r = None
        self.rs_meta = 0
        self.rs_sync = 0
        self._reset_registers()

    # ------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------
    def _reset_registers(self):
        row = self.row
        mask = row.engine_mask
        self.table = [Entry.unpack(word) for word in row.table]
        for entry in self.table:
            entry.engines &= mask
        self.field_first = row.field_first
        self.field_last = row.field_last
        self.shift = row.shift
        self.periodic = row.periodic
        self.end_ie = (row.sched >> 28) & 1
        self.missed_ie = (row.sched >> 29) & 1
        self.period = row.period
        self.hold_wait = row.hold_wait
        self.locked = 0
        self.busy = 0
        self.field = 0
        self.done = 0
        self.pass_ = 0
        self.aborted = 0
        self.refused = 0
        self.no_grant = 0
        self.released = 0
        self.step = 0
        self.cause = 0
        self.flags = dict((name, 0) for name in STICKY_BITS)
        self.results = [RES_NOT_RUN] * tables.STEPS
        self.field_runs = 0
        self.missed_count = 0
        self.count_missed = 0
        self.hold_req = 0
        self.por_meta = 0
        self.por_sync = 0
        self.por_prev = 0
        self.por_taken = 0
        self.ack_meta = 0
        self.ack_sync = 0
        self.timer_next = None
        self.phase = IDLE
        self.sched = None
        self.cur = None
        self.next_start = None
        self.abort_pending = 0
        self.granted = 0
        for port in self.engines:
            port.reset()

    def _async_reset(self):
        if self.sched is not None and self.sched.z is None:
            self.sched.dropped = 1
        self._reset_registers()
        self.rs_meta = 0
        self.rs_sync = 0
        self.r = None

    # ------------------------------------------------------------------
    # Register values
    # ------------------------------------------------------------------
    def status_word(self):
        f = self.flags
        return (self.busy << ST_BUSY | self.field << ST_FIELD | self.done << ST_DONE
                | self.pass_ << ST_PASS | self.aborted << ST_ABORTED | self.refused << ST_REFUSED
                | self.no_grant << ST_NO_GRANT | self.released << ST_RELEASED
                | self.step << ST_STEP_LSB | self.cause << ST_CAUSE_LSB
                | self.locked << ST_LOCKED | f['end'] << ST_END | f['missed'] << ST_MISSED
                | f['start_ignored'] << ST_START_IGNORED | f['write_locked'] << ST_WRITE_LOCKED
                | f['key_error'] << ST_KEY_ERROR | f['ack_drop'] << ST_ACK_DROP
                | f['fault_crit'] << ST_FAULT_CRIT | f['fault_noncrit'] << ST_FAULT_NONCRIT)

    def sched_word(self):
        return (self.field_first | self.field_last << 4 | self.row.por_first << 8
                | self.row.por_last << 12 | self.shift << 16 | self.periodic << 24
                | self.end_ie << 28 | self.missed_ie << 29)

    def results_word(self):
        return sum(code << (2 * i) for i, code in enumerate(self.results))

    def hung_word(self):
        return sum(port.hung << j for j, port in enumerate(self.engines))

    def outcome_word(self, high):
        word = 0
        for j, port in enumerate(self.engines):
            if (j >= 8) == high:
                word |= port.outcome << (4 * (j % 8))
        return word

    def read_value(self, addr):
        """Returns (value, pslverr) of a read in the current cycle."""
        if addr == R_CTRL:
            return 0, 0
        if addr == R_STATUS:
            return self.status_word(), 0
        if addr == R_SCHED:
            return self.sched_word(), 0
        if addr == R_PERIOD:
            return self.period, 0
        if addr == R_HOLD_WAIT:
            return self.hold_wait, 0
        if addr == R_RESULTS:
            return self.results_word(), 0
        if addr == R_HUNG:
            return self.hung_word(), 0
        if addr == R_COUNTS:
            return self.field_runs | self.missed_count << 16, 0
        if addr == R_OUTCOME_LO:
            return self.outcome_word(False), 0
        if addr == R_OUTCOME_HI:
            return self.outcome_word(True), 0
        if addr == R_CONFIG:
            return self.ne | self.row.g << 8 | self.row.accept << 16, 0
        if R_STEP0 <= addr < R_STEP0 + 64 and addr % 4 == 0:
            return self.table[(addr - R_STEP0) // 4].pack(), 0
        return 0, 1

    # ------------------------------------------------------------------
    # Range check of a field request
    # ------------------------------------------------------------------
    def refusal_cause(self):
        if self.field_first > self.field_last:
            return CAUSE_RANGE
        steps = range(self.field_first, self.field_last + 1)
        if any(self.table[k].engines == 0 for k in steps):
            return CAUSE_NO_ENGINE
        minimum = self.row.accept + self.row.g
        if any(timeout_cycles(self.table[k].timeout, self.shift) < minimum for k in steps):
            return CAUSE_SHORT
        if self.hold_wait == 0:
            return CAUSE_NO_WAIT
        return CAUSE_NONE

    # ------------------------------------------------------------------
    # Outputs of the current cycle
    # ------------------------------------------------------------------
    def outputs(self, inputs):
        out = Outputs()
        if not inputs.rst_n:
            self._async_reset()
        out.pready = self.rs_sync
        out.eng_start = sum(port.start << j for j, port in enumerate(self.engines))
        out.sys_release = self.released
        out.sys_hold_req = self.hold_req
        out.done = self.done
        out.pass_ = self.pass_
        out.fault_crit = self.flags['fault_crit']
        out.fault_noncrit = self.flags['fault_noncrit']
        out.irq = (self.flags['end'] & self.end_ie) | (self.flags['missed'] & self.missed_ie)
        if inputs.apb is not None and out.pready:
            write, addr, data, strb = inputs.apb
            if write:
                out.pslverr = self._write_error(addr, data, strb)
            else:
                out.prdata, out.pslverr = self.read_value(addr)
        return out

    def _timer_req(self, t):
        return self.periodic and self.timer_next == t

    def _write_error(self, addr, data, strb):
        t = self.t + 1
        if addr == R_CTRL:
            if strb != 0xF:
                return 1
            if (data >> 16) != KEY:
                return 1
            if data & CTRL_START and (self.busy or not self.released):
                return 1
            if data & CTRL_STOP and self.locked:
                return 1
            return 0
        if addr not in SETTING_ADDRS:
            return 1
        if strb != 0xF:
            return 1
        if self.locked or self.busy or not self.released:
            return 1
        if self._timer_req(t):
            return 1
        return 0

    # ------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------
    def cycle(self, inputs):
        out = self.outputs(inputs)
        self.t += 1
        t = self.t
        if not inputs.rst_n:
            return out
        if not self.rs_sync:
            if self.rs_meta == 0 and self.r is None:
                self.r = t
                if self.periodic:
                    self.timer_next = t + 1 + self._interval()
            self.rs_meta, self.rs_sync = 1, self.rs_meta
            return out
        self._edge(t, inputs, out)
        return out

    def _interval(self):
        return self.period if self.period else 1 << 32

    def _log(self, t, text):
        self.events.append((t, text))

    def _edge(self, t, inputs, out):
        row = self.row
        por_seen = self.por_sync
        ack_seen = self.ack_sync
        busy = self.busy
        released = self.released
        timer_req = self._timer_req(t)
        if timer_req:
            self.timer_next = t + self._interval()
        sets = dict((name, 0) for name in STICKY_BITS)

        # access decode
        cmd_start = cmd_abort = cmd_clear = cmd_lock = cmd_stop = 0
        write_reg = None
        if inputs.apb is not None:
            write, addr, data, strb = inputs.apb
            if write and addr == R_CTRL and strb == 0xF:
                if (data >> 16) != KEY:
                    sets['key_error'] = 1
                    sets['fault_noncrit'] = 1
                    self._log(t, 'KEY_ERROR')
                else:
                    cmd_start = (data >> 0) & 1
                    cmd_abort = (data >> 1) & 1
                    cmd_clear = (data >> 2) & 1
                    cmd_lock = (data >> 3) & 1
                    cmd_stop = (data >> 4) & 1
            elif write and not out.pslverr:
                write_reg = (addr, data)
            elif write and addr in SETTING_ADDRS and strb == 0xF:
                sets['write_locked'] = 1
                self._log(t, 'WRITE_LOCKED at 0x%02x' % addr)

        # STOP while locked is refused like a setting write, and its other
        # command bits still act
        if cmd_stop and self.locked:
            cmd_stop = 0
            sets['write_locked'] = 1
            self._log(t, 'STOP refused, WRITE_LOCKED')

        start_taken = cmd_start and released and not busy
        timer_taken = timer_req and released and not busy
        if cmd_start and not start_taken:
            sets['start_ignored'] = 1
            self._log(t, 'START ignored')
        if timer_req and not timer_taken:
            sets['missed'] = 1
            self.count_missed += 1
            self._log(t, 'timer request missed')

        # sequencer
        if busy:
            self._busy_edge(t, ack_seen, cmd_abort, sets)
        elif not self.por_taken and por_seen and not self.por_prev:
            self.por_taken = 1
            self._begin(t, 'por', row.por_first, row.por_last)
            self.sched.go = t
            self.next_start = t + row.g
            self.phase = GAP
            self._log(t, 'power-on request p')
        elif start_taken or timer_taken:
            cause = self.refusal_cause()
            kind = 'start' if start_taken else 'timer'
            if start_taken and timer_taken:
                kind = 'start+timer'
            if cause:
                self.done = 1
                self.pass_ = 0
                self.refused = 1
                self.cause = cause
                self.aborted = 0
                self.no_grant = 0
                self.field = 1
                sets['end'] = 1
                sets['fault_noncrit'] = 1
                self.schedules.append(Schedule(kind='field', request=t, first=self.field_first,
                                               last=self.field_last, refused=cause, z=t))
                self._log(t, 'field request (%s) refused, cause %d' % (kind, cause))
            else:
                self._begin(t, 'field', self.field_first, self.field_last)
                self.phase = HOLD
                self.hold_end = t + self.hold_wait
                self.granted = 0
                self._log(t, 'field request (%s) a' % kind)

        # engine ports
        go = 0
        sel = 0
        t_cycles = 0
        if self.phase == GAP and self.next_start == t:
            k = self.step
            entry = self.table[k]
            go = 1
            sel = entry.engines
            t_cycles = timeout_cycles(entry.timeout, self.shift)
            self.cur = StepRecord(index=k, s=t, t=t_cycles, engines=entry.engines,
                                  crit=entry.crit, sof=entry.sof)
            self.sched.steps.append(self.cur)
            self.phase = STEP
            self._log(t, 'step %d starts s' % k)
        for j, port in enumerate(self.engines):
            decided = port.edge(t, (inputs.done >> j) & 1, (inputs.pass_ >> j) & 1, go,
                                (sel >> j) & 1, t_cycles)
            if decided is not None:
                if self.cur is None or j in self.cur.outcomes:
                    raise ModelError('engine %d decided outside a step at %d' % (j, t))
                self.cur.outcomes[j] = decided
                self._log(t, 'engine %d %s' % (j, OUTCOME_NAMES[decided[0]]))

        # a missed window and a timer request not taken at one edge count two
        if self.count_missed:
            self.missed_count = min(self.missed_count + self.count_missed, 0xFFFF)
            self.count_missed = 0

        # sticky flags, CLEAR and LOCK
        for name in STICKY_BITS:
            cleared = 0 if cmd_clear else self.flags[name]
            self.flags[name] = cleared | sets[name]
        if cmd_lock:
            self.locked = 1

        # The timer request of this edge was made above, and none follows.
        if cmd_stop:
            self.periodic = 0
            self.timer_next = None
            self._log(t, 'STOP clears PERIODIC')

        # setting writes
        if write_reg is not None:
            self._write_setting(t, *write_reg)

        # synchronizers
        self.por_prev = por_seen
        self.por_meta, self.por_sync = inputs.por_go, self.por_meta
        self.ack_meta, self.ack_sync = inputs.ack, self.ack_meta

    def _begin(self, t, kind, first, last):
        self.busy = 1
        self.field = 1 if kind == 'field' else 0
        self.done = 0
        self.pass_ = 0
        self.aborted = 0
        self.refused = 0
        self.no_grant = 0
        self.cause = 0
        self.results = [RES_NOT_RUN] * tables.STEPS
        self.step = first
        self.abort_pending = 0
        self.cur = None
        self.sched = Schedule(kind=kind, request=t, first=first, last=last)
        self.schedules.append(self.sched)

    def _busy_edge(self, t, ack_seen, cmd_abort, sets):
        """Sequencer edge while BUSY was set in the cycle."""
        sched = self.sched
        late = sets

        if sched.kind == 'field' and self.granted and ack_seen == 0:
            late['ack_drop'] = 1

        if self.phase == HOLD:
            if cmd_abort:
                self._end(t, 1, sets)
                return
            if not self.hold_req:
                if ack_seen == 0 and t < self.hold_end:
                    self.hold_req = 1
                    sched.hold_rise = t
                    self._log(t, 'sys_hold_req rises h')
            elif ack_seen == 1 and t <= self.hold_end:
                self.granted = 1
                self.field_runs = min(self.field_runs + 1, 0xFFFF)
                sched.go = t
                self.next_start = t + self.row.g
                self.phase = GAP
                self._log(t, 'hold granted g')
                return
            if t == self.hold_end:
                self.no_grant = 1
                self.count_missed += 1
                late['missed'] = 1
                late['fault_noncrit'] = 1
                sched.missed = 1
                self._end(t, 0, sets)
            return

        if self.phase == GAP:
            if cmd_abort:
                self._end(t, 1, sets)
            return

        if self.phase == STEP:
            cur = self.cur
            if cmd_abort and t > cur.s:
                self.abort_pending = 1
                if sched.abort_edge is None:
                    sched.abort_edge = t
            if t > cur.s and not any(port.running for port in self.engines):
                self._step_end(t, late)

    def _step_end(self, t, late):
        cur = self.cur
        codes = [cur.outcomes[j][0] for j in cur.outcomes]
        if len(cur.outcomes) != bin(cur.engines).count('1'):
            raise ModelError('step %d at %d: %d outcomes for engines %04x'
                             % (cur.index, t, len(cur.outcomes), cur.engines))
        if any(code == OUT_TIMEOUT for code in codes):
            result = RES_TIMEOUT
        elif all(code == OUT_PASS for code in codes):
            result = RES_PASS
        else:
            result = RES_FAIL
        cur.end = t
        cur.result = result
        self.results[cur.index] = result
        if result != RES_PASS:
            late['fault_crit' if cur.crit else 'fault_noncrit'] = 1
        self._log(t, 'step %d ends f, %s' % (cur.index, RESULT_NAMES[result]))
        o_k = t - 1
        if self.abort_pending:
            self._end(t, 1, late)
        elif cur.sof and result != RES_PASS:
            self.sched.sof_stop = 1
            self._end(t, 0, late)
        elif cur.index >= self.sched.last:
            self._end(t, 0, late)
        else:
            self.step = cur.index + 1
            self.next_start = o_k + self.row.g
            self.phase = GAP

    def _end(self, t, aborted, late):
        sched = self.sched
        if aborted and sched.abort_edge is None:
            sched.abort_edge = t
        sched.z = t
        sched.aborted = aborted
        self.busy = 0
        self.done = 1
        self.aborted = aborted
        late['end'] = 1
        steps = range(sched.first, sched.last + 1)
        passed = all(self.results[k] == RES_PASS for k in steps) and not aborted \
            and not sched.missed
        self.pass_ = 1 if passed else 0
        sched.passed = self.pass_
        if aborted or sched.sof_stop:
            if any(self.table[k].crit and self.results[k] == RES_NOT_RUN for k in steps):
                late['fault_crit'] = 1
        if sched.kind == 'por':
            self.released = 1
        self.hold_req = 0
        self.phase = IDLE
        self.granted = 0
        self.cur = None
        self._log(t, 'schedule ends z%s' % (', aborted' if aborted else ''))

    # ------------------------------------------------------------------
    # Setting writes
    # ------------------------------------------------------------------
    def _write_setting(self, t, addr, data):
        if addr == R_SCHED:
            periodic = (data >> 24) & 1
            if periodic and not self.periodic:
                self.timer_next = t + self._interval()
            if not periodic:
                self.timer_next = None
            self.field_first = data & 0xF
            self.field_last = (data >> 4) & 0xF
            self.shift = (data >> 16) & 0x1F
            self.periodic = periodic
            self.end_ie = (data >> 28) & 1
            self.missed_ie = (data >> 29) & 1
        elif addr == R_PERIOD:
            self.period = data & 0xFFFFFFFF
        elif addr == R_HOLD_WAIT:
            self.hold_wait = data & 0xFFFFFF
        else:
            entry = Entry.unpack(data)
            entry.engines &= self.row.engine_mask
            self.table[(addr - R_STEP0) // 4] = entry
