# ============================================================================
# scenarios_control.py : ABORT and rst_n in every phase of a run
# ============================================================================
from lbistmodel import block as bk
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import g_edge, good_signature, identity_reads, passing_run, run_reads


def _begin(sc, **settings):
    """Write settings with the model's GOLDEN and START; returns (a, the
    settings of the run)."""
    golden = good_signature(sc, **settings)
    sc.write_settings(golden=golden, **settings)
    st = sc.settings()
    return sc.start(), st


def _run_of(sc, a):
    run = sc.last_run()
    if run is None or run.a != a:
        raise ScenarioError('no model run from %d' % a)
    return run


def _abort_at(sc, edge):
    """ABORT whose access edge is edge."""
    if edge < sc.now + 1:
        raise ScenarioError('ABORT edge %d already passed (now %d)' % (edge, sc.now))
    sc.run_to(edge - 2)
    sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
    if sc.last_access != edge:
        raise ScenarioError('ABORT landed at %d, not %d' % (sc.last_access, edge))


def _tick_until(sc, condition, limit=100000):
    for _ in range(limit):
        if condition():
            return
        sc.tick()
    raise ScenarioError('condition not met in %d cycles' % limit)


def _after_abort(sc, run, pattern=None):
    sc.wait_done()
    if run.x is None or run.done != run.x + run.s + 1:
        raise ScenarioError('aborted run has no exit in the model')
    sc.status(busy=0, done=1, aborted=1, pass_=0, fail=0)
    sc.read(bk.R_MISR)
    sc.read(bk.R_PRPG)
    sc.read(bk.R_PATTERN, want=pattern)


# ----------------------------------------------------------------------------
# ABORT
# ----------------------------------------------------------------------------
def abort_load(sc):
    """ABORT inside a load, at a shift's enable edge and between shifts,
    then a second ABORT, then a good run."""
    sc.reset()
    settings = dict(n=4, d=2)
    for offset in (0, 1):
        a, st = _begin(sc, **settings)
        middle = g_edge(a, st, 3) - (st.l // 2) * st.d
        _abort_at(sc, middle + offset)
        run = _run_of(sc, a)
        sc.status(busy=1, aborted=1)
        sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
        _after_abort(sc, run, pattern=3)
        sc.note('ABORT at %d in load 3, exit edge %d' % (run.abort, run.x))
    passing_run(sc, **settings)
    sc.finish()


def abort_capture(sc):
    """ABORT at a load's last shift, between capture pulses, and in the gap
    after the capture sequence: the sequence completes as scheduled."""
    sc.reset()
    settings = dict(n=4, s=2, p=4)
    s, p = settings['s'], settings['p']
    for name, place in (('last shift', lambda g: g), ('between pulses', lambda g: g + 2 * s + 1),
                        ('after the sequence', lambda g: g + 3 * s + p - 1)):
        a, st = _begin(sc, **settings)
        g = g_edge(a, st, 2)
        _abort_at(sc, place(g))
        run = _run_of(sc, a)
        _after_abort(sc, run, pattern=2)
        if len(run.capture_edges) != 2 * p:
            raise ScenarioError('capture sequence of load 2 cut short in the model')
        sc.note('ABORT %s at %d, g = %d, exit edge %d' % (name, run.abort, g, run.x))
    passing_run(sc, **settings)
    sc.finish()


def abort_entry(sc):
    """ABORT before the first shift: at the run's first edge, before and at
    the scan_en rise, and just before the first shift."""
    sc.reset()
    settings = dict(n=2, s=3)
    s = settings['s']
    for offset in (2, 4, 2 + s, 2 * s):
        a, st = _begin(sc, **settings)
        _abort_at(sc, a + offset)
        run = _run_of(sc, a)
        _after_abort(sc, run, pattern=1)
        if run.shift_edges:
            raise ScenarioError('a shift was enabled after an ABORT in the entry')
        sc.note('ABORT at a + %d, exit edge a + %d' % (offset, run.x - a))
    passing_run(sc, **settings)
    sc.finish()


def abort_after_por(sc):
    """ABORT in the cycle after a por_start rise, after a run that was itself
    aborted: the power-on run takes it as b = a + 1 and exits S edges after
    a + 2 without a shift, in self-test and at S = 1 and the row's S."""
    sc.reset()
    for s in (1, sc.row.s):
        a, st = _begin(sc, n=2, s=s)
        _abort_at(sc, a + 2 + 2 * s)
        _after_abort(sc, _run_of(sc, a))
        sc.set_por(1)
        q = sc.now
        sc.tick()
        sc.tick()
        sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
        if sc.last_access != q + 3:
            raise ScenarioError('ABORT not at the edge after the rise')
        sc.tick()
        run = _run_of(sc, q + 2)
        _after_abort(sc, run, pattern=1)
        if run.shift_edges or run.x != q + 4 + run.s:
            raise ScenarioError('the power-on run did not exit at a + 2 + S')
        sc.status(por_run=1)
        sc.set_por(0)
        sc.idle(3)
    passing_run(sc, n=2)
    sc.finish()


def abort_exit(sc):
    """ABORT after load N + 1's last shift changes no timing and leaves PASS
    and FAIL low; ABORT at the done edge has no effect; ABORT while idle
    does nothing."""
    sc.reset()
    settings = dict(n=3, s=2)
    for offset in (0, 1, 3):
        a, st = _begin(sc, **settings)
        _abort_at(sc, g_edge(a, st, st.n + 1) + offset)
        done = sc.wait_done()
        if done != a + bk.run_length(st.n, st.l, st.d, st.s, st.p):
            raise ScenarioError('ABORT in the exit changed the run length')
        sc.status(busy=0, done=1, aborted=1, pass_=0, fail=0)
        run_reads(sc)

    a, st = _begin(sc, **settings)
    done = a + bk.run_length(st.n, st.l, st.d, st.s, st.p)
    _abort_at(sc, done)
    sc.wait_done()
    sc.status(busy=0, done=1, aborted=0, pass_=1, fail=0)
    sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
    sc.status(busy=0, done=1, aborted=0, pass_=1)
    run_reads(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# rst_n during a run
# ----------------------------------------------------------------------------
def _reset_inside(sc, settings, condition, low_cycles):
    a, _ = _begin(sc, **settings)
    sc.idle(2)
    run = _run_of(sc, a)
    _tick_until(sc, lambda: condition(run))
    sc.reset(low_cycles=low_cycles)
    # first access edge after the release is r + 2
    sc.status(busy=0, done=0, aborted=0, start_ignored=0, write_locked=0)
    if sc.last_access != sc.release_edge + 2:
        raise ScenarioError('first access after reset not at r + 2')
    identity_reads(sc)
    run_reads(sc)


def reset_load(sc):
    """rst_n low in a load, an access in the first cycle after it, then a
    good run."""
    sc.reset()
    settings = dict(n=4, d=2)
    _reset_inside(sc, settings, lambda run: run.k == 2 and run.shifts == 5, 3)
    _reset_inside(sc, settings, lambda run: run.k == 1 and run.shifts == 1, 1)
    passing_run(sc, **settings)
    sc.finish()


def reset_capture(sc):
    """rst_n low in a capture sequence, an access in the first cycle after
    it, then a good run."""
    sc.reset()
    settings = dict(n=4, p=4, s=2)
    _reset_inside(sc, settings, lambda run: len(run.capture_edges) == 6, 2)
    _reset_inside(sc, settings, lambda run: len(run.capture_edges) == 1, 1)
    passing_run(sc, **settings)
    sc.finish()
