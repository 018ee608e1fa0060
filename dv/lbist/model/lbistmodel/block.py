# ============================================================================
# block.py : block, clock controller and core, cycle by cycle
# ============================================================================
from dataclasses import dataclass

from . import gf2

# ----------------------------------------------------------------------------
# Register map and fields
# ----------------------------------------------------------------------------
R_CTRL = 0x00
R_STATUS = 0x04
R_SEED = 0x08
R_PATTERNS = 0x0C
R_SHIFT = 0x10
R_CAPTURE = 0x14
R_GOLDEN = 0x18
R_MISR = 0x1C
R_PRPG = 0x20
R_PATTERN = 0x24
R_CONFIG = 0x28
R_CHAINS = 0x2C
R_MASK0 = 0x40

CTRL_START = 1 << 0
CTRL_MODE = 1 << 1
CTRL_ABORT = 1 << 2
CTRL_CLEAR = 1 << 3

ST_BUSY = 0
ST_DONE = 1
ST_PASS = 2
ST_FAIL = 3
ST_ABORTED = 4
ST_REFUSED = 5
ST_MODE = 6
ST_POR_RUN = 7
ST_CAUSE_LSB = 8
ST_START_IGNORED = 16
ST_WRITE_LOCKED = 17
ST_COLLISION = 18
ST_OVERRUN = 19

MODE_SELFTEST = 0
MODE_COMPRESS = 1

N_W = 24
L_W = 13
D_W = 5
I_W = 4
S_W = 4
P_W = 3
D_MAX = 16
P_MAX = 4

CAUSE_N_ZERO = 1
CAUSE_L_SHORT = 2
CAUSE_L_LONG = 3
CAUSE_D_RANGE = 4
CAUSE_S_ZERO = 5
CAUSE_P_RANGE = 6
CAUSE_SEED_ZERO = 7

SETTINGS_ADDRS = (R_SEED, R_PATTERNS, R_SHIFT, R_CAPTURE, R_GOLDEN)
READ_ONLY_ADDRS = (R_STATUS, R_MISR, R_PRPG, R_PATTERN, R_CONFIG, R_CHAINS)

# The model leaves unknown a signature whose unknown bits a random-X run
# fills, and predicts a mismatch with GOLDEN only with at least this many.
RANDOM_MISMATCH_BITS = 24


class ModelError(ValueError):
    """A situation the specification leaves open, or a misuse of the model."""


def mask_words(ch):
    return (ch + 31) // 32


def run_length(n, l, d, s, p):
    """Cycles from the start edge a to the done edge of a self-test run."""
    return (n + 1) * (l - 1) * d + n * (4 * s + p - 1) + 4 * s + 3


def settings_cause(settings, mode, row):
    """Refusal cause of the settings check, 0 when the run may start."""
    if settings.n == 0:
        return CAUSE_N_ZERO
    if settings.l < row.lchain:
        return CAUSE_L_SHORT
    if settings.l > row.lmax:
        return CAUSE_L_LONG
    if settings.d == 0 or settings.d > D_MAX:
        return CAUSE_D_RANGE
    if settings.s == 0:
        return CAUSE_S_ZERO
    if settings.p == 0 or settings.p > P_MAX:
        return CAUSE_P_RANGE
    if settings.seed == 0 and mode == MODE_SELFTEST:
        return CAUSE_SEED_ZERO
    return 0


@dataclass
class Settings:
    seed: int
    n: int
    l: int
    d: int
    i: int
    s: int
    p: int
    golden: int
    mask: int

    @classmethod
    def reset(cls, row):
        return cls(seed=row.seed, n=row.n, l=row.l, d=row.d, i=row.i, s=row.s, p=row.p,
                   golden=row.golden, mask=row.mask & ((1 << row.ch) - 1))

    def copy(self):
        return Settings(**self.__dict__)


@dataclass
class Inputs:
    rst_n: int = 0
    por: int = 0
    ch_valid: int = 0
    ch_word: int = 0
    func: int = 0
    # (write, addr, data, strb) in the access cycle of a transfer
    apb: tuple = None


@dataclass
class Outputs:
    test_mode: int
    scan_en: int
    core_clk_en: int
    done: int
    pass_: int
    pready: int
    ch_out_valid: int
    ch_out: int
    ch_out_x: int
    chain_si: int
    prdata: int = 0
    prdata_x: int = 0
    pslverr: int = 0

    def pins(self):
        return (self.test_mode, self.scan_en, self.core_clk_en, self.done, self.pass_,
                self.pready, self.ch_out_valid, self.ch_out, self.ch_out_x, self.chain_si)


# ----------------------------------------------------------------------------
# Run controller state
# ----------------------------------------------------------------------------
class Run:
    """One run from its start edge a. Loads count from 1; f is the enable
    edge of the load's first shift (the window's opening in compression
    mode), g the enable edge of its last shift once known."""

    def __init__(self, a, mode, settings):
        self.a = a
        self.mode = mode
        self.n = settings.n
        self.l = settings.l
        self.d = settings.d
        self.i = settings.i
        self.s = settings.s
        self.p = settings.p
        self.k = 1
        self.f = a + 1 + 2 * self.s
        self.g = None
        self.shifts = 0
        self.words = 0
        self.last_pulse = None
        self.abort = None
        self.x = None
        self.g_list = []
        self.done = None
        self.signature = None
        self.shift_edges = []
        self.capture_edges = []
        self.dropped = []

    @property
    def done_edge(self):
        return None if self.x is None else self.x + self.s + 1

    def capture_going(self):
        """The capture sequence of the current load is scheduled (its last
        shift enabled, k <= N)."""
        return self.g is not None and self.k <= self.n


# ----------------------------------------------------------------------------
# Block
# ----------------------------------------------------------------------------
class Block:
    """The run controller follows the run tables edge by edge (a, g_k, x and
    the done edge) rather than the unit structure, so that the model stays
    independent of the design."""

    def __init__(self, row, core):
        if core.chains != row.ch:
            raise ModelError('core of %d chains for a row of %d' % (core.chains, row.ch))
        if core.longest > row.lchain:
            raise ModelError('core chain of %d flops above LCHAIN %d' % (core.longest, row.lchain))
        self.row = row
        self.core = core
        self.xmode = 'rand'
        self.edge = 0
        self.events = []
        self.runs = []
        self._reset_all()
        # the reset synchronizer starts asserted, and cycle 1 drives rst_n low
        self.rst_sync1 = 0
        self.rst_sync2 = 0

    # ------------------------------------------------------------------------
    # Reset
    # ------------------------------------------------------------------------
    def _reset_all(self):
        row = self.row
        self.rst_sync1 = 0
        self.rst_sync2 = 0
        self.por_sync1 = 0
        self.por_sync2 = 0
        self.por_edge_q = 0
        self.settings = Settings.reset(row)
        self.busy = 0
        self.done = 0
        self.pass_ = 0
        self.fail = 0
        self.aborted = 0
        self.refused = 0
        self.mode = 0
        self.por_run = 0
        self.cause = 0
        self.start_ignored = 0
        self.write_locked = 0
        self.collision = 0
        self.overrun = 0
        self.start_edge = None
        self.abort_at_go = None
        self.start_mode = 0
        self.check_cause = None
        self.run = None
        self.test_mode = 0
        self.scan_en = 0
        self.core_clk_en = 0
        self.pattern = 0
        self.ring = 0
        self.ch_valid_q = 0
        self.ch_word_q = 0
        self.chain_si = 0
        self.sample_pending = None
        self.chain_q = 0
        self.chain_q_x = 0
        self.chain_q_valid = 0
        self.ch_out = 0
        self.ch_out_x = 0
        self.ch_out_valid = 0
        self.misr = 0
        self.misr_x = 0
        self.misr_enable = 0

    # ------------------------------------------------------------------------
    # Register reads
    # ------------------------------------------------------------------------
    def status(self):
        value = (self.busy << ST_BUSY | self.done << ST_DONE | self.pass_ << ST_PASS
                 | self.fail << ST_FAIL | self.aborted << ST_ABORTED
                 | self.refused << ST_REFUSED | self.mode << ST_MODE
                 | self.por_run << ST_POR_RUN | self.cause << ST_CAUSE_LSB
                 | self.start_ignored << ST_START_IGNORED
                 | self.write_locked << ST_WRITE_LOCKED | self.collision << ST_COLLISION
                 | self.overrun << ST_OVERRUN)
        return value, 0

    def mapped(self, addr):
        if addr in (R_CTRL,) + SETTINGS_ADDRS + READ_ONLY_ADDRS:
            return True
        return R_MASK0 <= addr < R_MASK0 + 4 * mask_words(self.row.ch) and addr % 4 == 0

    def read_value(self, addr):
        """Register value and unknown bits held in this cycle, or None for an
        address outside the map."""
        st = self.settings
        row = self.row
        if not self.mapped(addr):
            return None
        if addr == R_CTRL:
            return 0, 0
        if addr == R_STATUS:
            return self.status()
        if addr == R_SEED:
            return st.seed, 0
        if addr == R_PATTERNS:
            return st.n, 0
        if addr == R_SHIFT:
            return st.l | st.d << 16 | st.i << 24, 0
        if addr == R_CAPTURE:
            return st.s | st.p << 8, 0
        if addr == R_GOLDEN:
            return st.golden, 0
        if addr == R_MISR:
            return self.misr, self.misr_x
        if addr == R_PRPG:
            return self.ring, 0
        if addr == R_PATTERN:
            return self.pattern, 0
        if addr == R_CONFIG:
            return row.ch | row.e << 8 | row.k << 12 | row.lmax << 16, 0
        if addr == R_CHAINS:
            return row.lchain | mask_words(row.ch) << 16, 0
        word = (addr - R_MASK0) // 4
        return (st.mask >> (32 * word)) & 0xFFFFFFFF, 0

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------
    def outputs(self):
        return Outputs(self.test_mode, self.scan_en, self.core_clk_en, self.done, self.pass_,
                       self.rst_sync2, self.ch_out_valid, self.ch_out, self.ch_out_x,
                       self.chain_si)

    def cycle(self, inp):
        """Outputs seen in cycle t with the inputs driven in it, after an
        asynchronous reset of the same cycle, then every register moved
        across edge t."""
        t = self.edge + 1
        if not inp.rst_n:
            self._reset_all()
            out = self.outputs()
            self._core_pulse(inp, t)
            self.edge = t
            return out

        out = self.outputs()
        if not self.rst_sync2:
            if inp.apb is not None:
                raise ModelError('APB access in cycle %d while pready is low' % t)
            self._core_pulse(inp, t)
            self.rst_sync2 = self.rst_sync1
            self.rst_sync1 = 1
            self.edge = t
            return out

        self._edge(inp, t, out)
        self.edge = t
        return out

    def _core_pulse(self, inp, t):
        """The clock controller's pulse at edge t, from the enables seen in
        cycle t. Returns the chain outputs seen before the pulse."""
        enable = self.core_clk_en if self.test_mode else inp.func
        so = self.core.chain_out()
        if enable:
            if self.scan_en:
                self.core.shift(self.chain_si)
            else:
                self.core.capture()
        return so

    def _edge(self, inp, t, out):
        row = self.row
        run = self.run

        # --------------------------------------------------------------------
        # Cycle t values
        # --------------------------------------------------------------------
        rise = self.por_sync2 and not self.por_edge_q
        por_accept = rise and not self.busy
        run_end = run is not None and run.done_edge == t
        refuse_now = bool(self.check_cause) and t == self.start_edge + 2
        go_now = self.check_cause == 0 and t == self.start_edge + 2
        abort_req = run is not None and run.abort is not None and run.abort == t - 1
        word_valid = self.ch_valid_q
        word = self.ch_word_q
        misr_now = (self.misr, self.misr_x)
        misr_valid = self.ch_out_valid and self.misr_enable
        misr_word = (self.ch_out, self.ch_out_x)

        # core pulse of this edge, from the enables of this cycle
        so = self._core_pulse(inp, t)

        # --------------------------------------------------------------------
        # APB access
        # --------------------------------------------------------------------
        sets = set()
        clears = False
        start = None
        abort_now = False
        new_settings = None
        if inp.apb is not None:
            write, addr, data, strb = inp.apb
            if not write:
                value = self.read_value(addr)
                if value is None:
                    out.pslverr = 1
                else:
                    out.prdata, out.prdata_x = value
            else:
                if por_accept:
                    out.pslverr = 1
                    sets.add(ST_COLLISION)
                elif not self.mapped(addr) or addr in READ_ONLY_ADDRS:
                    out.pslverr = 1
                elif strb != 0xF:
                    out.pslverr = 1
                elif addr == R_CTRL:
                    clears = bool(data & CTRL_CLEAR)
                    if data & CTRL_START and self.busy:
                        out.pslverr = 1
                        sets.add(ST_START_IGNORED)
                        abort_now = bool(data & CTRL_ABORT)
                    elif data & CTRL_START:
                        start = (MODE_COMPRESS if data & CTRL_MODE else MODE_SELFTEST, 0)
                    else:
                        abort_now = bool(data & CTRL_ABORT)
                elif self.busy:
                    out.pslverr = 1
                    sets.add(ST_WRITE_LOCKED)
                else:
                    new_settings = self._write_setting(addr, data)
        if por_accept:
            start = (MODE_SELFTEST, 1)
        elif rise:
            sets.add(ST_START_IGNORED)

        # --------------------------------------------------------------------
        # Run controller
        # --------------------------------------------------------------------
        ctrl = self._ctrl_edge(t, run, abort_req, word_valid, word) if run is not None else {}
        if ctrl.get('overrun'):
            sets.add(ST_OVERRUN)

        # --------------------------------------------------------------------
        # Unload pipeline and MISR
        # --------------------------------------------------------------------
        if self.chain_q_valid:
            value, unknown = gf2.compact(self.chain_q, self.chain_q_x, self.settings.mask,
                                         row.cols)
            self.ch_out, self.ch_out_x, self.ch_out_valid = value, unknown, 1
        else:
            self.ch_out_valid = 0
        if self.sample_pending is not None:
            self.chain_q, self.chain_q_x = so
            self.chain_q_valid = self.sample_pending
        else:
            self.chain_q_valid = 0
        self.sample_pending = ctrl.get('sample')
        if misr_valid:
            self.misr, self.misr_x = gf2.misr_update(self.misr, self.misr_x, row.misr_poly,
                                                     row.misr_in, misr_word[0], misr_word[1])

        # --------------------------------------------------------------------
        # Channel input register and synchronizer
        # --------------------------------------------------------------------
        self.ch_valid_q = inp.ch_valid
        self.ch_word_q = inp.ch_word & ((1 << row.e) - 1)
        self.por_edge_q = self.por_sync2
        self.por_sync2 = self.por_sync1
        self.por_sync1 = inp.por

        # --------------------------------------------------------------------
        # Access unit state
        # --------------------------------------------------------------------
        if new_settings is not None:
            self.settings = new_settings
        if refuse_now:
            self.busy = 0
            self.done = 1
            self.refused = 1
            self.cause = self.check_cause
            self.check_cause = None
            self.events.append((t, 'refused %d' % self.cause))
        elif go_now:
            self._run_go(t)
            self.check_cause = None
        if self.start_edge is not None and t == self.start_edge + 1:
            self.check_cause = settings_cause(self.settings, self.start_mode, row)
        if abort_now and self.busy and not run_end and not refuse_now:
            sets.add(ST_ABORTED)
            # At a + 1 the run starts at a + 2 and takes the ABORT as b = a + 1;
            # a refused run only keeps ABORTED.
            if t == self.start_edge + 1:
                if self.check_cause == 0:
                    self.abort_at_go = t
            elif self.run is not None and self.run.abort is None:
                self.run.abort = t
                self.events.append((t, 'abort'))
        if run_end:
            self._run_end(t, misr_now)
        if start is not None:
            self._start(t, *start)
        if clears:
            self.start_ignored = 0
            self.write_locked = 0
            self.collision = 0
            self.overrun = 0
        if ST_ABORTED in sets:
            self.aborted = 1
        self.start_ignored |= ST_START_IGNORED in sets
        self.write_locked |= ST_WRITE_LOCKED in sets
        self.collision |= ST_COLLISION in sets
        self.overrun |= ST_OVERRUN in sets

    def _write_setting(self, addr, data):
        st = self.settings.copy()
        if addr == R_SEED:
            st.seed = data
        elif addr == R_PATTERNS:
            st.n = data & ((1 << N_W) - 1)
        elif addr == R_SHIFT:
            st.l = data & ((1 << L_W) - 1)
            st.d = (data >> 16) & ((1 << D_W) - 1)
            st.i = (data >> 24) & ((1 << I_W) - 1)
        elif addr == R_CAPTURE:
            st.s = data & ((1 << S_W) - 1)
            st.p = (data >> 8) & ((1 << P_W) - 1)
        elif addr == R_GOLDEN:
            st.golden = data
        else:
            word = (addr - R_MASK0) // 4
            field = 0xFFFFFFFF << (32 * word)
            st.mask = (st.mask & ~field) | ((data << (32 * word)) & field)
            st.mask &= (1 << self.row.ch) - 1
        return st

    # ------------------------------------------------------------------------
    # Start, check and end
    # ------------------------------------------------------------------------
    def _start(self, t, mode, por):
        self.busy = 1
        self.mode = mode
        self.por_run = por
        self.done = 0
        self.pass_ = 0
        self.fail = 0
        self.aborted = 0
        self.refused = 0
        self.cause = 0
        self.start_edge = t
        self.start_mode = mode
        if por:
            self.settings = Settings.reset(self.row)
        self.events.append((t, 'start %s%s' % ('compression' if mode else 'self-test',
                                              ' by por_start' if por else '')))

    def _run_go(self, t):
        run = Run(self.start_edge, self.start_mode, self.settings)
        self.run = run
        self.runs.append(run)
        self.test_mode = 1
        self.pattern = 1
        self.misr_enable = int(run.mode == MODE_SELFTEST)
        self.ring = self.settings.seed if run.mode == MODE_SELFTEST else 0
        self.misr, self.misr_x = 0, 0
        self.events.append((t, 'run_go'))
        if self.abort_at_go is not None:
            run.abort = self.abort_at_go
            self.events.append((self.abort_at_go, 'abort'))
            self.abort_at_go = None
            self._abort_exit(run)

    def _run_end(self, t, misr_now):
        run = self.run
        misr, misr_x = misr_now
        self.busy = 0
        self.done = 1
        run.signature = misr_now
        if run.mode == MODE_SELFTEST and not self.aborted:
            golden = self.settings.golden
            if misr_x == 0:
                self.pass_ = int(misr == golden)
                self.fail = 1 - self.pass_
            elif (misr ^ golden) & ~misr_x & gf2.MASK32:
                self.pass_, self.fail = 0, 1
            elif self.xmode == 'rand' and bin(misr_x).count('1') >= RANDOM_MISMATCH_BITS:
                self.pass_, self.fail = 0, 1
                self.events.append((t, 'signature of %d unknown bits predicted to differ '
                                    'from GOLDEN' % bin(misr_x).count('1')))
            else:
                raise ModelError('run ending at edge %d: the signature has unknown bits '
                                 '%08x, so PASS cannot be predicted' % (t, misr_x))
        run.done = t
        self.run = None
        self.events.append((t, 'done'))

    # ------------------------------------------------------------------------
    # Run controller events at edge t
    # ------------------------------------------------------------------------
    def _ctrl_edge(self, t, run, abort_req, word_valid, word):
        row = self.row
        act = {}
        s, p = run.s, run.p
        after_abort = run.abort is not None and t > run.abort

        if abort_req and run.x is None:
            self._abort_exit(run)
        elif abort_req and run.x is not None and run.k <= run.n:
            raise ModelError('exit edge set before an abort in load %d' % run.k)

        # core_clk_en is one cycle long unless set again below
        self.core_clk_en = 0

        # entry
        if t == run.a + 2 + s and not after_abort:
            self.scan_en = 1

        # shifts
        if run.g is None and not after_abort and t >= run.f:
            if run.mode == MODE_SELFTEST:
                if (t - run.f) % run.d == 0:
                    self._shift(t, run, act, 0)
            elif word_valid:
                if run.words < run.i:
                    run.words += 1
                    self.ring = gf2.ring_step(self.ring, row.ring_poly, row.inj, word)
                else:
                    run.words += 1
                    self._shift(t, run, act, word)
                word_valid = 0
        if word_valid and run.mode == MODE_COMPRESS and t >= run.a + 3:
            act['overrun'] = True
            run.dropped.append(t)

        # capture sequence, next load and exit
        g = run.g
        if g is not None and t > g:
            if run.mode == MODE_COMPRESS and t == g + 1:
                self.ring = 0
            if run.k <= run.n:
                if t == g + 1 + s:
                    self.scan_en = 0
                if g + 2 * s <= t < g + 2 * s + p and (run.abort is None or g <= run.abort):
                    self.core_clk_en = 1
                    run.last_pulse = t + 1
                    run.capture_edges.append(t)
                if t == g + 3 * s + p and not after_abort:
                    self.scan_en = 1
                    self.pattern = run.k + 1
                if t == g + 4 * s + p - 1 and not after_abort:
                    run.k += 1
                    run.f = t
                    run.g = None
                    run.shifts = 0
                    run.words = 0
                    if run.mode == MODE_SELFTEST:
                        self._shift(t, run, act, 0)
                    else:
                        self._window_word(t, run, act)

        if run.x is not None:
            if t == run.x:
                self.scan_en = 0
            if t == run.x + s:
                self.test_mode = 0
        return act

    def _window_word(self, t, run, act):
        """A channel word decided at the edge that opens a window."""
        if not self.ch_valid_q:
            return
        if act.get('overrun'):
            act.pop('overrun')
            run.dropped.remove(t)
        if run.words < run.i:
            run.words += 1
            self.ring = gf2.ring_step(self.ring, self.row.ring_poly, self.row.inj, self.ch_word_q)
        else:
            run.words += 1
            self._shift(t, run, act, self.ch_word_q)

    def _shift(self, t, run, act, word):
        row = self.row
        if run.mode == MODE_SELFTEST:
            self.ring = gf2.ring_step(self.ring, row.ring_poly)
        else:
            self.ring = gf2.ring_step(self.ring, row.ring_poly, row.inj, word)
        self.chain_si = gf2.phase_shift(self.ring, row.ps)
        self.core_clk_en = 1
        act['sample'] = int(run.k >= 2)
        run.shifts += 1
        run.last_pulse = t + 1
        run.shift_edges.append((run.k, t))
        if run.shifts == run.l:
            run.g = t
            run.g_list.append(t)
            if run.k == run.n + 1 and run.x is None:
                run.x = t + 1 + run.s

    def _abort_exit(self, run):
        """Exit edge of an ABORT accepted at edge run.abort."""
        b = run.abort
        if run.k == run.n + 1 and run.g is not None:
            return
        if run.capture_going():
            last = run.g + 2 * run.s + run.p
        else:
            last = run.last_pulse
        # lp is b + 1 when the run gave no pulse
        if last is None:
            last = b + 1
        run.x = max(b + 1, last + run.s)
