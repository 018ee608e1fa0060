# ============================================================================
# scenarios_abort.py : ABORT in every phase of a schedule
# ============================================================================
from stcmodel import block as bk
from stcmodel.scenario import ScenarioError
from stcmodel.steps import boot, settle, table, want_results

T_TEST = 200
# two critical steps and a non-critical one
STEPS = [(0x1, T_TEST, 1, 0), (0x2, T_TEST, 1, 0), (0x4, T_TEST, 0, 0)]


def _want(condition, text):
    if not condition:
        raise ScenarioError(text)


def _request(sc):
    a = sc.start()
    sched = sc.block.schedules[-1]
    if sched.request != a or sched.refused:
        raise ScenarioError('START at %d started no schedule' % a)
    return a, sched


def _step_started(k):
    return lambda probe: len(probe.block.sched.steps) > k


def _step_ended(k):
    return lambda probe: len(probe.block.sched.steps) > k and \
        probe.block.sched.steps[k].end is not None


def _aborted_at(sc, sched, x, z, fault_crit):
    if sched.abort_edge != x or sched.z != z or not sched.aborted:
        raise ScenarioError('ABORT at %d: schedule ended at %s, scenario wants %d'
                            % (x, sched.z, z))
    sc.read_results()
    sc.status(busy=0, done=1, aborted=1, pass_=0, end=1, missed=0, fault_crit=fault_crit)
    sc.clear()
    settle(sc)


# ----------------------------------------------------------------------------
# Hold wait
# ----------------------------------------------------------------------------
def abort_hold_wait(sc):
    """ABORT in the hold wait, before the grant, and at a + HOLD_WAIT where
    the window would be missed: the schedule ends at x, sys_hold_req falls,
    no MISSED; the critical steps left NOT_RUN set fault_crit, and a range
    without critical steps does not."""
    boot(sc)
    sc.set_system(grant=None)
    table(sc, STEPS)
    hold_wait = sc.block.hold_wait
    for offset in (6, hold_wait):
        a, sched = _request(sc)
        x = sc.abort(at=a + offset)
        _aborted_at(sc, sched, x, x, 1)
    table(sc, [(0x1, T_TEST, 0, 0)])
    a, sched = _request(sc)
    x = sc.abort(at=a + 3)
    _aborted_at(sc, sched, x, x, 0)
    sc.read(bk.R_COUNTS)
    sc.finish()


def abort_before_first_step(sc):
    """ABORT after the grant and before s_0: ends at x, no start rises."""
    boot(sc)
    table(sc, STEPS)
    a, sched = _request(sc)
    g = sc.peek(lambda probe: probe.block.sched.go is not None) - 1
    x = sc.abort(at=g + 2)
    _aborted_at(sc, sched, x, x, 1)
    sc.finish()


def abort_at_grant(sc):
    """ABORT at the edge of a hold grant wins: the schedule ends there with
    ABORTED, FIELD_RUNS does not count, no start rises and NO_GRANT stays
    clear. A grant seen exactly at a + HOLD_WAIT loses to an ABORT there
    as well."""
    boot(sc)
    table(sc, STEPS)
    runs = sc.block.field_runs
    a, sched = _request(sc)
    g = sc.peek(lambda probe: probe.block.sched.go is not None) - 1
    x = sc.abort(at=g)
    _want(sched.go is None and sc.block.field_runs == runs and not sched.steps,
          'grant at %d counted or started a step' % g)
    sc.read(bk.R_COUNTS, want=runs)
    sc.status(no_grant=0, fault_noncrit=0, missed=0)
    _aborted_at(sc, sched, x, x, 1)

    hold_wait = sc.block.hold_wait
    sc.set_ack(0)
    a, sched = _request(sc)
    sc.run_to(a + hold_wait - 3)
    sc.set_ack(1)
    x = sc.abort(at=a + hold_wait)
    _want(sched.go is None and not sched.missed and sc.block.field_runs == runs,
          'grant at a + HOLD_WAIT beat the ABORT')
    sc.set_ack(0)
    sc.read(bk.R_COUNTS, want=runs)
    sc.status(no_grant=0, fault_noncrit=0, missed=0)
    _aborted_at(sc, sched, x, x, 1)
    sc.finish()


def abort_at_hold_end(sc):
    """ABORT at a + HOLD_WAIT without a grant wins: no MISSED count or flag
    for the window, NO_GRANT clear and no fault_noncrit. With PERIOD equal to
    HOLD_WAIT a timer request falls at the same edge, and only that request
    counts in MISSED."""
    boot(sc)
    sc.set_system(grant=None)
    table(sc, [(0x1, T_TEST, 0, 0)])
    hold_wait = sc.block.hold_wait
    a, sched = _request(sc)
    x = sc.abort(at=a + hold_wait)
    _want(not sched.missed and sc.block.missed_count == 0, 'window counted at the ABORT')
    sc.read(bk.R_COUNTS, want=0)
    sc.status(no_grant=0, fault_noncrit=0, fault_crit=0)
    _aborted_at(sc, sched, x, x, 0)

    sc.write(bk.R_PERIOD, hold_wait)
    sc.write_sched(periodic=1)
    sc.until(lambda: sc.block.busy, 2 * hold_wait, 'timer request')
    sched = sc.block.sched
    a = sched.request
    x = sc.abort(at=a + hold_wait)
    _want(not sched.missed and sched.aborted and sc.block.missed_count == 1,
          'ABORT at a timer request and the window end: MISSED %d' % sc.block.missed_count)
    sc.write_sched(periodic=0)
    sc.read(bk.R_COUNTS, want=1 << 16)
    sc.status(no_grant=0, fault_noncrit=0, missed=1, aborted=1)
    sc.clear()
    sc.finish()


def abort_at_request(sc):
    """ABORT at the edge of a request finds BUSY clear and changes nothing:
    a timer request and a START taken at the ABORT's edge both run their
    schedule to its end."""
    boot(sc)
    sc.write(bk.R_PERIOD, 300)
    sc.write_sched(periodic=1)
    edge = sc.block.timer_next
    sc.abort(at=edge)
    sched = sc.block.sched
    _want(sched.request == edge and sc.block.busy, 'timer request at the ABORT not taken')
    sc.write_sched(periodic=0, err=1)
    sc.wait_end()
    _want(sched.passed and not sched.aborted, 'ABORT at the request edge acted')
    sc.status(aborted=0, pass_=1, busy=0)
    sc.write_sched(periodic=0, err=0)
    sc.ctrl(bk.CTRL_START | bk.CTRL_ABORT, err=0)
    sched = sc.block.sched
    sc.wait_end()
    _want(sched.passed and not sched.aborted, 'ABORT with START acted')
    sc.read(bk.R_COUNTS, want=2)
    sc.status(aborted=0, pass_=1)
    sc.finish()


# ----------------------------------------------------------------------------
# Step edges
# ----------------------------------------------------------------------------
def abort_start_edge(sc):
    """ABORT at the start edge of the first and of the second step: no
    start rises and the schedule ends at that edge."""
    boot(sc)
    table(sc, STEPS)
    for k in (0, 1):
        a, sched = _request(sc)
        s = sc.peek(_step_started(k)) - 1
        x = sc.abort(at=s)
        if len(sched.steps) != k:
            raise ScenarioError('step %d started at the ABORT edge' % k)
        _aborted_at(sc, sched, x, x, 1)
    sc.finish()


def abort_between_steps(sc):
    """ABORT in the gap after a step's end edge, one and two edges after it."""
    boot(sc)
    table(sc, STEPS)
    for offset in (1, 2):
        a, sched = _request(sc)
        f = sc.peek(_step_ended(0)) - 1
        x = sc.abort(at=f + offset)
        want_results(sc, {5: bk.RES_PASS, 6: bk.RES_NOT_RUN})
        _aborted_at(sc, sched, x, x, 1)
    sc.finish()


def abort_end_edge(sc):
    """ABORT at the end edge of the first step and of the last step: the
    result is written and the schedule ends there."""
    boot(sc)
    table(sc, STEPS)
    for k, fault in ((0, 1), (2, 0)):
        a, sched = _request(sc)
        f = sc.peek(_step_ended(k)) - 1
        x = sc.abort(at=f)
        if sched.steps[k].result != bk.RES_PASS:
            raise ScenarioError('step %d result not written at the ABORT edge' % k)
        _aborted_at(sc, sched, x, f, fault)
    sc.finish()


def abort_running(sc):
    """ABORT with engines running: they are followed to their outcomes, or
    to the watchdog, and the schedule ends at the step's end edge."""
    boot(sc)
    table(sc, [(0x3, T_TEST, 1, 0), (0x4, T_TEST, 1, 0)])
    for offset, program in ((1, dict(run=40)), (20, dict(run=400)), (9, dict(pass_=0))):
        sc.program(0, **program)
        a, sched = _request(sc)
        s = sc.peek(_step_started(0)) - 1
        x = sc.abort(at=s + offset)
        sc.wait_end()
        if len(sched.steps) != 1:
            raise ScenarioError('a step started after the ABORT')
        _aborted_at(sc, sched, x, sched.steps[0].end, 1)
    sc.finish()


# ----------------------------------------------------------------------------
# Power-on schedule
# ----------------------------------------------------------------------------
def abort_power_on(sc):
    """ABORT of the power-on schedule in its first step: sys_release rises
    at z like any other end, ABORTED is set and the critical steps left
    NOT_RUN set fault_crit. The field START then works."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 3 * j)
    sc.reset(por=1)
    s = sc.peek(lambda probe: probe.block.sched is not None and
                len(probe.block.sched.steps) > 0) - 1
    sc.abort(at=s + 7)
    sched = sc.block.sched
    sc.wait_end()
    if not sched.aborted or sched.z != sched.steps[0].end:
        raise ScenarioError('power-on ABORT did not end at f_0')
    sc.read_results()
    sc.status(released=1, aborted=1, fault_crit=1, pass_=0, busy=0)
    settle(sc)
    sc.start()
    sc.wait_end()
    sc.read_results()
    sc.finish()


# ----------------------------------------------------------------------------
# Collisions
# ----------------------------------------------------------------------------
def abort_collide(sc):
    """ABORT while idle changes nothing; START and ABORT in one write act as
    START when idle, and as START_IGNORED with the ABORT when busy; a keyed
    write with no command bit gets no error."""
    boot(sc)
    table(sc, STEPS)
    sc.abort(err=0)
    sc.ctrl(0, err=0)
    sc.status(aborted=0, start_ignored=0, busy=0)
    sc.ctrl(bk.CTRL_START | bk.CTRL_ABORT, err=0)
    sched = sc.block.sched
    if not sc.block.busy or sched.request != sc.last_access:
        raise ScenarioError('START with ABORT did not start when idle')
    s = sc.peek(_step_started(0)) - 1
    sc.ctrl(bk.CTRL_START | bk.CTRL_ABORT, at=s + 3, err=1)
    sc.wait_end()
    if not sched.aborted:
        raise ScenarioError('ABORT with START did not act when busy')
    sc.status(start_ignored=1, aborted=1)
    sc.finish()
