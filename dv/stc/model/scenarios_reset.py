# ============================================================================
# scenarios_reset.py : reset in every phase, por_go timing and wide rows
# ============================================================================
from stcmodel import block as bk
from stcmodel.scenario import ScenarioError
from stcmodel.steps import boot, field, settle, table, want_outcomes

T_TEST = 200


def _want(condition, text):
    if not condition:
        raise ScenarioError(text)


def _reset_here(sc, engines=True):
    """rst_n low now; after the release an access at the first access edge
    r + 2, then the power-on schedule again (por_go stays high)."""
    r = sc.reset(low_cycles=2, engines=engines, por=1)
    sc.status(busy=0, released=0, done=0, end=0, fault_crit=0, fault_noncrit=0)
    _want(sc.last_access == r + 2, 'first access not at r + 2')
    sc.read(bk.R_RESULTS, want=0)
    sc.read(bk.R_OUTCOME_LO, want=0)
    sched = sc.wait_end()
    _want(sched.request == r + 4, 'power-on request at r + %d' % (sched.request - r))
    return sched


def reset_phases(sc):
    """Reset in the hold wait, in a step, in the gap between steps, at a
    step's end edge and after the release; each followed by a read at the
    first access edge and a new power-on schedule."""
    boot(sc)
    sc.set_system(grant=12, release=2)
    sc.start()
    sc.idle(6)
    _want(sc.block.phase == bk.HOLD, 'not in the hold wait')
    _reset_here(sc)
    sc.set_system(grant=2, release=2)
    sc.write_sched(first=3, last=4)
    sc.start()
    sc.until(lambda: sc.block.phase == bk.STEP, 400, 'step')
    sc.idle(9)
    _reset_here(sc)
    sc.start()
    sc.until(lambda: sc.block.sched.steps and sc.block.sched.steps[0].end is not None, 400,
             'step end')
    sc.idle(1)
    _want(sc.block.phase == bk.GAP, 'not in the gap')
    _reset_here(sc)
    sc.start()
    f = sc.peek(lambda probe: probe.block.sched.steps and
                probe.block.sched.steps[0].end is not None) - 1
    sc.run_to(f - 1)
    sc.set_rst(0)
    sc.set_erst(0)
    sc.idle(2)
    sc.set_rst(1)
    sc.set_erst(1)
    r = sc.now
    sc.tick()
    sc.read(bk.R_STATUS)
    _want(sc.last_access == r + 2, 'first access not at r + 2')
    sc.wait_end()
    sc.idle(20)
    _reset_here(sc)
    sc.read_all()
    sc.finish()


def reset_engine_running(sc):
    """The block is reset while an engine runs and the engines are not: the
    new power-on step takes the old run's done, because its done was low and
    never seen high since the reset."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 0)])
    sc.program(0, run=150, pass_=0)
    sc.start()
    sc.until(lambda: sc.block.phase == bk.STEP, 400, 'step')
    sc.idle(20)
    sched = _reset_here(sc, engines=False)
    step = want_outcomes(sched, 0, {0: bk.OUT_FAIL, 1: bk.OUT_PASS})
    _want(step.outcomes[0][2] == step.s, 'old run not accepted at once')
    sc.read_results()
    sc.finish()


def por_go_timing(sc):
    """por_go held through the release gives p = r + 4; raised late it is
    taken two edges after the pin; a pulse during reset alone is never
    seen; a one-cycle pulse after the release is; later edges are ignored."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=20 + 3 * j)
    r = sc.reset(por=1)
    sched = sc.wait_end()
    _want(sched.request == r + 4, 'p = r + %d' % (sched.request - r))
    sc.set_por(0)
    sc.idle(4)
    sc.set_por(1)
    sc.idle(10)
    _want(len(sc.block.schedules) == 1, 'a second por_go rise was taken')
    r = sc.reset(por=0)
    sc.idle(10)
    sc.set_por(1)
    c = sc.now
    sc.tick()
    sc.set_por(0)
    sched = sc.wait_end()
    _want(sched.request == c + 2, 'late one-cycle por_go taken at %d, pin at %d'
          % (sched.request, c))
    sc.set_rst(0)
    sc.set_erst(0)
    sc.set_por(1)
    sc.idle(3)
    sc.set_por(0)
    sc.set_rst(1)
    sc.set_erst(1)
    sc.idle(40)
    _want(sc.block.sched is None, 'a por_go pulse inside reset was taken')
    sc.status(released=0, busy=0)
    sc.set_por(1)
    sc.until(lambda: sc.block.sched is not None, 40, 'request')
    sc.wait_end()
    sc.status(released=1)
    sc.finish()


# ----------------------------------------------------------------------------
# Wide and production rows
# ----------------------------------------------------------------------------
def wide_outcomes(sc):
    """WIDE row: one field step over all sixteen engines with every outcome,
    read through OUTCOME_LO and OUTCOME_HI; then the hung engine's HUNG."""
    boot(sc, run=20, spread=2)
    sc.program(1, pass_=0)
    sc.program(2, kind='R')
    sc.program(3, kind='P', lat=2, width=3)
    sc.program(5, late=1, pass_=0)
    sc.program(6, late=1)
    sc.program(9, run=5000)
    sc.program(11, pass_=0, run=70)
    sc.program(14, kind='R')
    sc.own(4, 600)
    sched = field(sc, limit=20000)
    want_outcomes(sched, 2, {0: bk.OUT_PASS, 1: bk.OUT_FAIL, 2: bk.OUT_REFUSED,
                             3: bk.OUT_REFUSED, 4: bk.OUT_BUSY, 5: bk.OUT_FAIL,
                             6: bk.OUT_PASS, 9: bk.OUT_TIMEOUT, 11: bk.OUT_FAIL,
                             14: bk.OUT_REFUSED, 15: bk.OUT_PASS})
    sc.read_results()
    sc.status(fault_noncrit=1)
    sched = field(sc, limit=20000)
    want_outcomes(sched, 2, {9: bk.OUT_HUNG})
    sc.read_results()
    settle(sc)
    sched = field(sc, limit=20000)
    want_outcomes(sched, 2, dict((j, bk.OUT_PASS) for j in range(16)))
    sc.read_results()
    sc.finish()


def prod_field(sc):
    """Production row: power-on schedule, then a field schedule with the
    row's hold wait and SHIFT 10, and a field range of the MBIST engines."""
    boot(sc, run=40, spread=5)
    sched = field(sc)
    _want(sched.passed and sched.steps[0].t == 700 << 10, 'production field schedule')
    sc.read_results()
    sc.read(bk.R_CONFIG, want=5 | 4 << 8 | 16 << 16)
    sc.finish()
