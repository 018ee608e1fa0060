# ============================================================================
# scenarios_random.py : seeded random runs in every phase
# ============================================================================
import random
from dataclasses import dataclass

from lbistmodel import block as bk
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import good_signature

UNMAPPED = (0x30, 0x34, 0x38, 0x3C, 0xFC)
FIELD_JUNK = {
    bk.R_PATTERNS: 0xFF000000,
    bk.R_SHIFT: 0xF0E0E000,
    bk.R_CAPTURE: 0xFFFFF8F0,
}
KINDS = ('selftest', 'compress', 'abort', 'reset', 'refused', 'por')


# ----------------------------------------------------------------------------
# Row budgets
# ----------------------------------------------------------------------------
@dataclass
class Budget:
    n_max: int
    run_cycles: int
    extra_runs: int
    activity: float


def _budget(row):
    # PROD has 512-flop chains, so its runs stay at N of 1 to 3; LARGE has
    # loads of up to 4,096 shifts
    if row.name == 'PROD':
        return Budget(n_max=3, run_cycles=9000, extra_runs=4, activity=0.01)
    if row.name == 'LARGE':
        return Budget(n_max=4, run_cycles=12000, extra_runs=6, activity=0.01)
    return Budget(n_max=8, run_cycles=4000, extra_runs=30, activity=0.04)


# ----------------------------------------------------------------------------
# Channel inputs
# ----------------------------------------------------------------------------
class Tester:
    """Drives the channel inputs and the core's functional clock enable
    at the start of every cycle. In a compression run it sends words while
    the window that would decide them is open, with random gaps, and stray
    words outside it. Outside compression runs it sends words that the
    block must ignore."""

    def __init__(self, sc, rng):
        self.sc = sc
        self.rng = rng
        self.gap = 0.0
        self.burst = 0.0
        self.stray = 0.0
        self.noise = 0.05
        self.func = 0.0
        self.idle_left = 0
        self.por_low_at = None
        self.words = 0

    def shuffle(self):
        rng = self.rng
        self.gap = rng.choice((0.0, 0.0, 0.1, 0.4))
        self.burst = rng.choice((0.0, 0.01, 0.03))
        self.stray = rng.choice((0.0, 0.0, 0.02, 0.2))
        self.noise = rng.choice((0.0, 0.05, 0.5))
        self.func = rng.choice((0.0, 0.0, 0.1, 0.5))

    def window_open(self, run, edge):
        """Whether a word decided at edge, the edge after this cycle, would
        be taken by the run as the model stands before this cycle."""
        blk = self.sc.block
        now = edge - 1
        if run.abort is not None:
            return False
        per_load = run.i + run.l
        if run.g is None:
            taken = run.words
            if now >= run.f and blk.ch_valid_q:
                taken += 1
            return taken < per_load and edge >= run.f
        if run.k > run.n:
            return False
        opening = run.g + 4 * run.s + run.p - 1
        if now == opening and blk.ch_valid_q and per_load == 1:
            return False
        return edge >= opening

    def __call__(self):
        sc = self.sc
        rng = self.rng
        if self.por_low_at is not None and sc.now >= self.por_low_at:
            sc.set_por(0)
            self.por_low_at = None
        # the clock controller must ignore the functional enable in test mode
        sc.set_func(int(rng.random() < self.func))
        run = sc.block.run
        word = rng.getrandbits(sc.row.e)
        if run is None or run.mode != bk.MODE_COMPRESS:
            sc.set_channel(int(rng.random() < self.noise), word)
            return
        if self.window_open(run, sc.now + 1):
            if self.idle_left > 0:
                self.idle_left -= 1
                sc.set_channel(0, 0)
            elif rng.random() < self.burst:
                self.idle_left = rng.randint(3, 20)
                sc.set_channel(0, 0)
            elif rng.random() < self.gap:
                sc.set_channel(0, 0)
            else:
                self.words += 1
                sc.set_channel(1, word)
        elif rng.random() < self.stray:
            sc.set_channel(1, word)
        else:
            sc.set_channel(0, 0)


# ----------------------------------------------------------------------------
# Random regression
# ----------------------------------------------------------------------------
class Regression:

    def __init__(self, sc):
        self.sc = sc
        self.row = sc.row
        self.rng = random.Random(sc.seed * 1000003 + sc.config)
        self.budget = _budget(sc.row)
        self.tester = Tester(sc, self.rng)
        self.count = dict((name, 0) for name in
                          ('selftest', 'compress', 'pass', 'fail', 'abort', 'reset',
                           'refused', 'por', 'collision', 'abort_go', 'dropped',
                           'locked', 'ignored'))

    # ------------------------------------------------------------------------
    # Settings
    # ------------------------------------------------------------------------
    def legal_settings(self, mode):
        rng = self.rng
        row = self.row
        budget = self.budget
        st = bk.Settings.reset(row)
        st.n = rng.randint(1, budget.n_max)
        low, high = row.lchain, row.lmax
        st.l = rng.choice((low, high, rng.randint(low, high), rng.randint(low, high)))
        st.d = rng.choice((1, 1, 2, 3, rng.randint(1, bk.D_MAX), bk.D_MAX))
        st.i = rng.randint(0, 15)
        st.s = rng.choice((1, rng.randint(1, 15), rng.randint(1, 4)))
        st.p = rng.randint(1, bk.P_MAX)
        st.seed = rng.getrandbits(32) or 1
        if mode == bk.MODE_COMPRESS and rng.random() < 0.2:
            st.seed = 0
        density = rng.choice((0.0, 0.0, 0.1, 0.5, 1.0))
        st.mask = sum(1 << c for c in range(row.ch) if rng.random() < density)
        st.golden = rng.getrandbits(32)

        # shorten long runs, D first, then N
        while bk.run_length(st.n, st.l, st.d, st.s, st.p) > budget.run_cycles and st.d > 1:
            st.d = max(1, st.d // 2)
        while bk.run_length(st.n, st.l, st.d, st.s, st.p) > budget.run_cycles and st.n > 1:
            st.n -= 1
        if mode == bk.MODE_COMPRESS:
            # a gap-free window takes I + L words where self-test takes L D cycles
            while (st.n + 1) * (st.i + st.l) * 2 > budget.run_cycles and st.n > 1:
                st.n -= 1
        return st

    def refused_settings(self, mode):
        """Legal settings with one or more fields out of range."""
        rng = self.rng
        row = self.row
        st = self.legal_settings(mode)
        causes = [bk.CAUSE_N_ZERO, bk.CAUSE_D_RANGE, bk.CAUSE_S_ZERO, bk.CAUSE_P_RANGE]
        if row.lchain > 1:
            causes.append(bk.CAUSE_L_SHORT)
        if row.lmax < (1 << bk.L_W) - 1:
            causes.append(bk.CAUSE_L_LONG)
        if mode == bk.MODE_SELFTEST:
            causes.append(bk.CAUSE_SEED_ZERO)
        for cause in rng.sample(causes, rng.choice((1, 1, 2))):
            if cause == bk.CAUSE_N_ZERO:
                st.n = 0
            elif cause == bk.CAUSE_L_SHORT:
                st.l = rng.randint(0, row.lchain - 1)
            elif cause == bk.CAUSE_L_LONG:
                st.l = rng.randint(row.lmax + 1, (1 << bk.L_W) - 1)
            elif cause == bk.CAUSE_D_RANGE:
                st.d = rng.choice((0, rng.randint(bk.D_MAX + 1, (1 << bk.D_W) - 1)))
            elif cause == bk.CAUSE_S_ZERO:
                st.s = 0
            elif cause == bk.CAUSE_P_RANGE:
                st.p = rng.choice((0, rng.randint(bk.P_MAX + 1, (1 << bk.P_W) - 1)))
            else:
                st.seed = 0
        return st

    def register_values(self, st):
        return {
            bk.R_SEED: st.seed,
            bk.R_PATTERNS: st.n,
            bk.R_SHIFT: st.l | st.d << 16 | st.i << 24,
            bk.R_CAPTURE: st.s | st.p << 8,
        }

    def junk(self, addr, value):
        if addr in FIELD_JUNK and self.rng.random() < 0.3:
            value |= self.rng.getrandbits(32) & FIELD_JUNK[addr]
        return value

    def write_settings(self, st, golden_run):
        """Write the settings in random order, every register or only
        those that change; GOLDEN last, from the model when the run should
        pass."""
        sc = self.sc
        rng = self.rng
        current = sc.settings()
        values = self.register_values(st)
        old = self.register_values(current)
        writes = [addr for addr in values if values[addr] != old[addr] or rng.random() < 0.3]
        words = bk.mask_words(self.row.ch)
        for word in range(words):
            part = (st.mask >> (32 * word)) & 0xFFFFFFFF
            if part != (current.mask >> (32 * word)) & 0xFFFFFFFF or rng.random() < 0.3:
                addr = bk.R_MASK0 + 4 * word
                writes.append(addr)
                # bits of chains at or above CH are ignored
                top = self.row.ch - 32 * word
                if top < 32:
                    part |= rng.getrandbits(32) & (0xFFFFFFFF << top) & 0xFFFFFFFF
                values[addr] = part
        rng.shuffle(writes)
        for addr in writes:
            sc.write(addr, self.junk(addr, values[addr]), err=0)
        if golden_run:
            st.golden = good_signature(sc)
        if golden_run or rng.random() < 0.5:
            sc.write(bk.R_GOLDEN, st.golden, err=0)

    # ------------------------------------------------------------------------
    # Accesses
    # ------------------------------------------------------------------------
    def read_any(self):
        rng = self.rng
        words = bk.mask_words(self.row.ch)
        mapped = [bk.R_CTRL, bk.R_STATUS, bk.R_SEED, bk.R_PATTERNS, bk.R_SHIFT, bk.R_CAPTURE,
                  bk.R_GOLDEN, bk.R_MISR, bk.R_PRPG, bk.R_PATTERN, bk.R_CONFIG, bk.R_CHAINS]
        mapped += [bk.R_MASK0 + 4 * word for word in range(words)]
        if rng.random() < 0.1:
            addr = rng.choice(UNMAPPED + (bk.R_MASK0 + 4 * words,))
        elif rng.random() < 0.4:
            addr = rng.choice((bk.R_STATUS, bk.R_MISR, bk.R_PRPG, bk.R_PATTERN))
        else:
            addr = rng.choice(mapped)
        self.sc.read(addr)

    def settings_write(self):
        """A full write to a setting: taken when idle, locked when busy."""
        rng = self.rng
        addr = rng.choice((bk.R_SEED, bk.R_PATTERNS, bk.R_SHIFT, bk.R_CAPTURE, bk.R_GOLDEN,
                           bk.R_MASK0))
        if addr in (bk.R_SEED, bk.R_GOLDEN, bk.R_MASK0):
            value = rng.getrandbits(32)
        else:
            value = self.register_values(self.legal_settings(bk.MODE_SELFTEST))[addr]
        if self.sc.block.busy:
            self.count['locked'] += 1
        self.sc.write(addr, self.junk(addr, value))

    def error_access(self):
        rng = self.rng
        sc = self.sc
        pick = rng.randrange(3)
        if pick == 0:
            sc.write(rng.choice((bk.R_STATUS, bk.R_MISR, bk.R_PRPG, bk.R_PATTERN, bk.R_CONFIG,
                                 bk.R_CHAINS) + UNMAPPED), rng.getrandbits(32), err=1)
        elif pick == 1:
            strb = rng.choice((0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE))
            addr = rng.choice((bk.R_CTRL, bk.R_SEED, bk.R_SHIFT, bk.R_MASK0))
            data = bk.CTRL_START if addr == bk.R_CTRL else rng.getrandbits(32)
            sc.write(addr, data, strb=strb, err=1)
        else:
            self.read_any()

    def busy_access(self):
        """One access of random kind while a run may be going."""
        rng = self.rng
        sc = self.sc
        pick = rng.random()
        if pick < 0.6:
            self.read_any()
        elif pick < 0.72:
            self.settings_write()
        elif pick < 0.82 and self.busy_until(sc.now + 1):
            data = bk.CTRL_START | rng.choice((0, bk.CTRL_MODE))
            if rng.random() < 0.2:
                data |= bk.CTRL_CLEAR
            self.count['ignored'] += 1
            sc.write(bk.R_CTRL, data, err=1)
        elif pick < 0.85 and not sc.inputs.por and self.busy_until(sc.now + 4):
            # the rise reaches the edge register at now + 2, inside the run
            sc.set_por(1)
            self.tester.por_low_at = sc.now + rng.randint(3, 30)
            self.count['ignored'] += 1
            sc.tick()
        elif pick < 0.9:
            sc.write(bk.R_CTRL, bk.CTRL_CLEAR, err=0)
        else:
            self.error_access()

    def busy_until(self, edge):
        """Whether BUSY is sure to be set in the cycle that ends at edge."""
        run = self.sc.block.run
        if run is None or run.abort is not None and run.x is None:
            return False
        return run.done_edge is None or run.done_edge >= edge

    def activity(self, until, rate):
        """Cycles with random accesses until the condition holds; returns
        with self.sc.now at the first cycle in which it held."""
        sc = self.sc
        for _ in range(10000000):
            if until():
                return
            if self.rng.random() < rate:
                self.busy_access()
            else:
                sc.tick()
        raise ScenarioError('condition not met by cycle %d' % sc.now)

    # ------------------------------------------------------------------------
    # Run endings
    # ------------------------------------------------------------------------
    def ending_target(self, run, long_run, strict):
        """A condition on the model's run and a delay after it, for a random
        phase: entry, load k, capture sequence of load k, exit, the done edge
        or after done. A run too long for the budget is ended in its first
        loads."""
        rng = self.rng
        if long_run:
            phase = rng.choice(('entry', 'load', 'capture'))
            k_max = 1
        else:
            phases = ('entry', 'load', 'load', 'capture', 'capture', 'exit')
            phase = rng.choice(phases if strict else phases + ('done', 'after'))
            k_max = run.n
        k = rng.randint(1, min(k_max, run.n))
        if phase == 'entry':
            edge = run.a + rng.randint(2, 2 * run.s + 1)
            return phase, (lambda: self.sc.now >= edge - 1), 0
        if phase == 'load':
            k = rng.randint(1, min(k_max, run.n) + (0 if long_run else 1))
            j = rng.randint(1, run.l)
            return phase, (lambda: run.k > k or run.k == k and run.shifts >= j), rng.randint(
                0, run.d)
        if phase == 'capture':
            return phase, (lambda: run.k > k or run.k == k and run.g is not None), rng.randint(
                0, 4 * run.s + run.p - 1)
        if phase == 'exit':
            return phase, (lambda: run.x is not None), rng.randint(0, run.s + 1)
        if phase == 'done':
            return phase, (lambda: run.x is not None), None
        return phase, (lambda: run.done is not None), rng.randint(0, 3)

    def abort_at(self, edge):
        """ABORT whose access edge is edge, sometimes beside an ignored
        START."""
        sc = self.sc
        rng = self.rng
        sc.run_to(edge - 2)
        data = bk.CTRL_ABORT | (bk.CTRL_CLEAR if rng.random() < 0.2 else 0)
        if self.busy_until(edge) and rng.random() < 0.25:
            sc.write(bk.R_CTRL, data | bk.CTRL_START, err=1)
        else:
            sc.write(bk.R_CTRL, data, err=0)
        if sc.last_access != edge:
            raise ScenarioError('ABORT at %d, not %d' % (sc.last_access, edge))

    def reset_now(self, depth=0):
        """rst_n low for a few cycles from this cycle, por_start sometimes
        high through the release, and an access at r + 2."""
        sc = self.sc
        rng = self.rng
        por = rng.random() < 0.2 and self.short_reset_run()
        if por:
            sc.set_por(1)
            self.tester.por_low_at = None
        elif sc.inputs.por:
            sc.set_por(0)
        self.count['reset'] += 1
        sc.reset(low_cycles=rng.randint(1, 4))
        r = sc.release_edge
        pick = rng.random()
        if por or pick < 0.5:
            sc.read(rng.choice((bk.R_STATUS, bk.R_PATTERN, bk.R_SHIFT, bk.R_PRPG)))
        elif pick < 0.8:
            self.settings_write()
        else:
            self.error_access()
        if sc.last_access != r + 2:
            raise ScenarioError('first access after reset at %d, r = %d' % (sc.last_access, r))
        if por:
            # the power-on run starts at r + 4
            sc.read(bk.R_STATUS)
            self.count['por'] += 1
            self.tester.por_low_at = sc.now + rng.randint(3, 40)
            self.follow(r + 4, por=True, depth=depth)

    def short_reset_run(self):
        row = self.row
        return bk.run_length(row.n, row.l, row.d, row.s, row.p) <= self.budget.run_cycles

    # ------------------------------------------------------------------------
    # One run
    # ------------------------------------------------------------------------
    def follow(self, a, por=False, ending=None, depth=0, strict=False):
        """Random accesses through the run started at edge a, ended as
        drawn, then the run's checks and reads."""
        sc = self.sc
        rng = self.rng
        self.tester.shuffle()
        sc.run_to(a + 1)
        st = sc.settings()
        cause = sc.block.check_cause
        rate = self.budget.activity * rng.choice((0.0, 1.0, 3.0))
        long_run = por and not self.short_reset_run()
        if ending is None:
            ending = rng.choice(('complete', 'complete', 'abort', 'reset'))
        if ending == 'reset' and depth >= 2:
            ending = 'abort'
        if long_run and ending == 'complete':
            ending = rng.choice(('abort', 'reset'))
        if cause:
            self.count['refused'] += 1
            self.activity(lambda: not sc.block.busy, rate)
            sc.status(busy=0, done=1, refused=1, cause=cause)
            return

        sc.tick()
        run = sc.block.run
        if run is None or run.a != a:
            raise ScenarioError('no model run from %d' % a)
        self.count['compress' if run.mode else 'selftest'] += 1
        if ending != 'complete':
            phase, until, delay = self.ending_target(run, long_run, strict)
            self.activity(lambda: until() or run.done is not None, rate)
            if phase == 'done' and run.x is not None:
                edge = run.x + run.s + 1
            else:
                edge = sc.now + 1 + (delay or 0)
            if ending == 'abort':
                self.abort_at(max(edge, sc.now + 1))
                sc.note('ABORT at %d in phase %s of the run from %d' % (sc.last_access, phase, a))
                if run.abort is not None:
                    self.count['abort'] += 1
            else:
                sc.run_to(max(edge, sc.now) - 1)
                sc.note('rst_n low at %d in phase %s of the run from %d' % (sc.now, phase, a))
                self.reset_now(depth + 1)
                return
        self.activity(lambda: run.done is not None, rate)
        self.check_run(run, st)

    def check_run(self, run, st):
        """Checks of the model's finished run against the run tables, then
        the read-back registers."""
        sc = self.sc
        run_length = bk.run_length(st.n, st.l, st.d, st.s, st.p)
        aborted = sc.block.aborted
        if run.abort is not None:
            if run.done != run.x + run.s + 1:
                raise ScenarioError('aborted run from %d has no exit' % run.a)
        elif run.mode == bk.MODE_SELFTEST and run.done - run.a != run_length:
            raise ScenarioError('run from %d done at %d, run-length formula gives %d'
                                % (run.a, run.done, run.a + run_length))
        if run.mode == bk.MODE_COMPRESS:
            self.count['dropped'] += len(run.dropped)
            if run.signature != (0, 0):
                raise ScenarioError('MISR left its cleared value in a compression run')
            valid = [e for e in sc.ch_out_log if run.a < e[0] <= run.done]
            if run.abort is None and len(valid) != st.n * st.l:
                raise ScenarioError('%d compactor words for %d unload shifts'
                                    % (len(valid), st.n * st.l))
        if run.mode == bk.MODE_COMPRESS and not aborted:
            sc.status(busy=0, done=1, pass_=0, fail=0)
        elif not aborted:
            passed = run.signature == (st.golden, 0)
            self.count['pass' if passed else 'fail'] += 1
            sc.status(busy=0, done=1, pass_=int(passed), fail=int(not passed))
        if aborted:
            sc.status(busy=0, done=1, aborted=1, pass_=0, fail=0)
        for addr in (bk.R_MISR, bk.R_PRPG, bk.R_PATTERN):
            if self.rng.random() < 0.5:
                sc.read(addr)

    def start_run(self, kind):
        """Settings and START of a planned run, then the run."""
        sc = self.sc
        rng = self.rng
        if kind in ('selftest', 'compress'):
            mode = bk.MODE_COMPRESS if kind == 'compress' else bk.MODE_SELFTEST
        else:
            mode = rng.choice((bk.MODE_SELFTEST, bk.MODE_COMPRESS))
        if kind in ('selftest', 'compress'):
            ending = 'complete'
        elif kind in ('abort', 'reset'):
            ending = kind
        else:
            ending = None
        if kind == 'refused':
            st = self.refused_settings(mode)
        else:
            st = self.legal_settings(mode)
        golden_run = mode == bk.MODE_SELFTEST and ending == 'complete' and rng.random() < 0.7
        self.write_settings(st, golden_run)
        for _ in range(rng.choice((0, 0, 1, 3))):
            if rng.random() < 0.5:
                self.read_any()
            else:
                sc.idle(rng.randint(1, 9))
        data = bk.CTRL_START | (bk.CTRL_MODE if mode else 0)
        if rng.random() < 0.2:
            data |= bk.CTRL_CLEAR
        if rng.random() < 0.2:
            data |= bk.CTRL_ABORT
        sc.write(bk.R_CTRL, data, err=0)
        self.follow(sc.last_access, ending=ending, strict=kind in ('abort', 'reset'))

    def por_rise(self):
        """A por_start rise while idle: alone, met by a write at its edge, or
        followed by an ABORT at a + 1; or a rise while busy."""
        sc = self.sc
        rng = self.rng
        if sc.inputs.por:
            sc.set_por(0)
            sc.idle(3)
        # the synchronizer first samples at r + 2
        sc.run_to(max(sc.now - 1, sc.release_edge + 1))
        sc.set_por(1)
        self.tester.por_low_at = sc.now + rng.randint(3, 60)
        q = sc.now
        a = q + 2
        self.count['por'] += 1
        pick = rng.random()
        if pick < 0.3:
            sc.tick()
            self.count['collision'] += 1
            if rng.random() < 0.5:
                sc.write(bk.R_CTRL, bk.CTRL_START | rng.choice((0, bk.CTRL_MODE)), err=1)
            else:
                self.settings_write()
        elif pick < 0.55:
            sc.tick()
            sc.tick()
            sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
            if sc.last_access != a + 1:
                raise ScenarioError('ABORT not at a + 1')
            self.count['abort_go'] += 1
        elif pick < 0.75:
            sc.tick()
            sc.read(bk.R_STATUS)
        self.follow(a, por=True)

    def idle_traffic(self):
        sc = self.sc
        rng = self.rng
        for _ in range(rng.randint(1, 8)):
            pick = rng.random()
            if pick < 0.5:
                self.read_any()
            elif pick < 0.7:
                self.error_access()
            elif pick < 0.85:
                sc.write(bk.R_CTRL, rng.choice((bk.CTRL_CLEAR, bk.CTRL_ABORT, 0)), err=0)
            else:
                sc.idle(rng.randint(1, 20))

    # ------------------------------------------------------------------------
    # Whole test
    # ------------------------------------------------------------------------
    def go(self):
        sc = self.sc
        rng = self.rng
        sc.before_tick = self.tester
        sc.reset()
        plan = list(KINDS) + [rng.choice(KINDS + ('selftest', 'compress'))
                              for _ in range(self.budget.extra_runs)]
        rng.shuffle(plan)
        for kind in plan:
            if rng.random() < 0.3:
                self.idle_traffic()
            if kind == 'reset':
                if rng.random() < 0.3:
                    self.reset_now()
                    continue
                self.start_run('reset')
            elif kind == 'por':
                self.por_rise()
            else:
                self.start_run(kind)
        self.activity(lambda: not sc.block.busy, 0)
        sc.before_tick = None
        sc.set_channel(0, 0)
        sc.set_func(0)
        sc.set_por(0)
        sc.read(bk.R_STATUS)
        sc.finish()
        self.count['words'] = self.tester.words
        sc.note('runs: %s' % ', '.join('%s %d' % item for item in sorted(self.count.items())))
        for name in ('selftest', 'compress', 'abort', 'reset', 'refused', 'por'):
            if not self.count[name]:
                raise ScenarioError('no %s in the regression' % name)


def random_regression(sc):
    """Seeded runs of both modes with settings over their full ranges,
    refused settings, accesses during runs, ABORT and rst_n in a random
    phase, por_start rises and channel word gaps."""
    Regression(sc).go()
