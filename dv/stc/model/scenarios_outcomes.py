# ============================================================================
# scenarios_outcomes.py : engine outcomes, step results and faults
# ============================================================================
from stcmodel import block as bk
from stcmodel.scenario import ScenarioError
from stcmodel.steps import boot, field, settle, table, want_outcomes, want_results

# On the TEST row an engine whose done is high sees the start rise one edge
# after s and, with lat 1, lowers done at s + 2; done then rises at s + 2 +
# run, so the outcome falls at o = s + 6 + run.
T_TEST = 200


def _one_step(sc, crit, special, code, result, partner_run=30):
    """A field schedule of one step naming engines 0 and 1, engine 0 with
    the special behaviour (a callable run before START)."""
    table(sc, [(0x3, T_TEST, crit, 0)])
    sc.program(1, run=partner_run)
    special()
    sched = field(sc)
    step = want_outcomes(sched, 5, {0: code, 1: bk.OUT_PASS})
    want_results(sc, {5: result})
    sc.read_results()
    fault = 'fault_crit' if crit else 'fault_noncrit'
    other = 'fault_noncrit' if crit else 'fault_crit'
    wanted = {fault: int(result != bk.RES_PASS), other: 0, 'pass_': int(result == bk.RES_PASS),
              'done': 1, 'busy': 0}
    sc.status(**wanted)
    sc.clear()
    sc.status(fault_crit=0, fault_noncrit=0, end=0)
    settle(sc)
    return step


def _each_kind(sc, special, code, result):
    boot(sc)
    for crit in (1, 0):
        _one_step(sc, crit, special, code, result)
    sc.finish()


def outcome_fail(sc):
    """An engine ending with pass low, on a critical and a non-critical step."""
    _each_kind(sc, lambda: sc.program(0, pass_=0), bk.OUT_FAIL, bk.RES_FAIL)


def outcome_refused_high(sc):
    """An engine refusing its start by keeping done high."""
    _each_kind(sc, lambda: sc.program(0, kind='R'), bk.OUT_REFUSED, bk.RES_FAIL)


def outcome_refused_pulse(sc):
    """An engine refusing with a short low pulse of done, high again before
    the end of the accept window."""
    _each_kind(sc, lambda: sc.program(0, kind='P', lat=1, width=2), bk.OUT_REFUSED,
               bk.RES_FAIL)


def outcome_busy(sc):
    """An engine busy with a run that the test started itself."""
    _each_kind(sc, lambda: sc.own(0, 300), bk.OUT_BUSY, bk.RES_FAIL)


def outcome_timeout(sc):
    """An engine running past the watchdog, left hung until its late done."""
    _each_kind(sc, lambda: sc.program(0, run=400), bk.OUT_TIMEOUT, bk.RES_TIMEOUT)


def outcome_pass_late(sc):
    """Pass resolving one cycle after done, with pass high and with pass low;
    pass shows the other value in the cycle of the done rise."""
    boot(sc)
    for crit in (1, 0):
        _one_step(sc, crit, lambda: sc.program(0, late=1), bk.OUT_PASS, bk.RES_PASS)
        _one_step(sc, crit, lambda: sc.program(0, late=1, pass_=0), bk.OUT_FAIL, bk.RES_FAIL)
    sc.finish()


# ----------------------------------------------------------------------------
# Watchdog edge
# ----------------------------------------------------------------------------
def timeout_edge(sc):
    """Outcomes of rule 5 at s + T - 1 (PASS), at s + T (TIMEOUT), and done
    seen high at s + T or seen low there with a rise one edge later."""
    boot(sc)
    for run, code, hung in ((T_TEST - 7, bk.OUT_PASS, 0), (T_TEST - 6, bk.OUT_TIMEOUT, 0),
                            (T_TEST - 5, bk.OUT_TIMEOUT, 0), (T_TEST - 4, bk.OUT_TIMEOUT, 1)):
        table(sc, [(0x1, T_TEST, 0, 0)])
        sc.program(0, run=run)
        sched = field(sc)
        step = want_outcomes(sched, 5, {0: code})
        o = step.outcomes[0][1]
        if o != step.s + min(run + 6, T_TEST):
            raise ScenarioError('run %d decided at s + %d' % (run, o - step.s))
        sc.note('run %d: %s at s + %d, hung flag %d for one edge'
                % (run, bk.OUTCOME_NAMES[code], o - step.s, hung))
        sc.read_results()
        sc.clear()
        settle(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# HUNG
# ----------------------------------------------------------------------------
def hung_later_step(sc):
    """A TIMEOUT leaves engine 0 hung: the next step gives HUNG without a
    start; its late done clears the flag, and the step after passes."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 0), (0x3, T_TEST + 100, 0, 0), (0x1, T_TEST, 1, 0)])
    sc.program(0, run=400)
    sc.program(1, run=230)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_TIMEOUT})
    want_outcomes(sched, 6, {0: bk.OUT_HUNG, 1: bk.OUT_PASS})
    want_outcomes(sched, 7, {0: bk.OUT_PASS})
    want_results(sc, {5: bk.RES_TIMEOUT, 6: bk.RES_FAIL, 7: bk.RES_PASS})
    sc.read_results()
    sc.status(fault_noncrit=1, fault_crit=0)
    sc.finish()


def hung_read(sc):
    """HUNG read while set and after the late done; a step naming the hung
    engine alone ends one cycle after its start edge."""
    boot(sc)
    table(sc, [(0x3, T_TEST, 0, 0)])
    sc.program(0, run=600)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_TIMEOUT, 1: bk.OUT_PASS})
    sc.read(bk.R_HUNG, want=0x1)
    table(sc, [(0x1, T_TEST, 1, 0)])
    sched = field(sc)
    step = want_outcomes(sched, 5, {0: bk.OUT_HUNG})
    if step.end != step.s + 1:
        raise ScenarioError('hung step ends at s + %d' % (step.end - step.s))
    sc.read_results()
    sc.status(fault_crit=1)
    sc.until(lambda: sc.block.engines[0].hung == 0, 2000, 'HUNG clear')
    sc.read(bk.R_HUNG, want=0)
    sc.finish()


# ----------------------------------------------------------------------------
# SR1: BUSY and stale done
# ----------------------------------------------------------------------------
def sr1_stale_timeout(sc):
    """Done high from the previous run at s, the run accepted and timed out:
    HUNG holds through two later steps and clears only at the engine's own
    late done; the high done of the earlier run never cleared it."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 0)])
    sc.program(0, run=900)
    sched = field(sc)
    step = want_outcomes(sched, 5, {0: bk.OUT_TIMEOUT})
    if step.outcomes[0][2] != step.s + sc.row.accept:
        raise ScenarioError('run not accepted at the window end')
    for _ in range(2):
        sc.read(bk.R_HUNG, want=1)
        sched = field(sc)
        want_outcomes(sched, 5, {0: bk.OUT_HUNG})
    sc.until(lambda: sc.block.engines[0].hung == 0, 2000, 'HUNG clear')
    sc.read(bk.R_HUNG, want=0)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_PASS})
    sc.read_results()
    sc.finish()


def sr1_busy_own_run(sc):
    """An engine started by the test, seen high before: BUSY at s without a
    start. After the run ends the engine is accepted again."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 1, 0), (0x2, T_TEST, 0, 0)])
    sc.own(0, 250)
    sched = field(sc)
    step = want_outcomes(sched, 5, {0: bk.OUT_BUSY})
    if step.outcomes[0][1] != step.s:
        raise ScenarioError('BUSY not decided at s')
    sc.status(fault_crit=1)
    settle(sc)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_PASS})
    sc.read_results()
    sc.finish()


def sr1_engine_reset(sc):
    """An engine reset alone after the power-on schedule lowers done and
    never raises it: SEEN stays set, so every step gives BUSY until a run of
    the engine's own ends."""
    boot(sc)
    table(sc, [(0x3, T_TEST, 0, 0)])
    sc.set_erst(0)
    sc.idle(2)
    sc.set_erst(1)
    sc.idle(4)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_BUSY, 1: bk.OUT_BUSY})
    sc.read_results()
    sc.own(0, 10, 1)
    sc.own(1, 10, 0)
    sc.idle(30)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_PASS, 1: bk.OUT_PASS})
    sc.read_results()
    sc.finish()


def sr1_accept_window(sc):
    """Done seen low exactly at the end of the accept window (accepted) and
    one cycle too late (REFUSED, the engine then runs on and is BUSY)."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 0)])
    sc.program(0, lat=4)
    sched = field(sc)
    step = want_outcomes(sched, 5, {0: bk.OUT_PASS})
    if step.outcomes[0][2] != step.s + sc.row.accept:
        raise ScenarioError('not accepted at the window end')
    settle(sc)
    sc.program(0, lat=5, run=60)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_REFUSED})
    sc.idle(4)
    sched = field(sc)
    want_outcomes(sched, 5, {0: bk.OUT_BUSY})
    sc.read_results()
    sc.finish()


# ----------------------------------------------------------------------------
# Stop-on-fail
# ----------------------------------------------------------------------------
def sof_stop(sc):
    """A non-critical SOF step fails: the schedule ends at its end edge, the
    critical step after it stays NOT_RUN and sets fault_crit (SR3). A
    passing SOF step lets the schedule go on."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 1), (0x2, T_TEST, 1, 0), (0x4, T_TEST, 0, 0)])
    sc.program(0, pass_=0)
    sched = field(sc)
    if sched.z != sched.steps[0].end or len(sched.steps) != 1:
        raise ScenarioError('stop-on-fail did not end the schedule at f')
    want_results(sc, {5: bk.RES_FAIL, 6: bk.RES_NOT_RUN, 7: bk.RES_NOT_RUN})
    sc.read_results()
    sc.status(fault_crit=1, fault_noncrit=1, pass_=0, aborted=0, step=5)
    sc.clear()
    settle(sc)
    sched = field(sc)
    want_results(sc, {5: bk.RES_PASS, 6: bk.RES_PASS, 7: bk.RES_PASS})
    sc.status(fault_crit=0, fault_noncrit=0, pass_=1, step=7)
    sc.finish()


def sof_noncrit_left(sc):
    """Stop-on-fail leaving only non-critical steps NOT_RUN sets no
    fault_crit; a critical SOF step failing sets it at its own end."""
    boot(sc)
    table(sc, [(0x1, T_TEST, 0, 1), (0x2, T_TEST, 0, 0)])
    sc.program(0, pass_=0)
    field(sc)
    sc.status(fault_crit=0, fault_noncrit=1)
    sc.clear()
    settle(sc)
    table(sc, [(0x1, T_TEST, 1, 1), (0x2, T_TEST, 0, 0)])
    sc.program(0, kind='R')
    field(sc)
    want_results(sc, {5: bk.RES_FAIL, 6: bk.RES_NOT_RUN})
    sc.status(fault_crit=1, fault_noncrit=0)
    sc.finish()


def por_sof_fail(sc):
    """The TEST row's power-on step 1 (critical, SOF) fails: step 2 stays
    NOT_RUN, sys_release still rises, and the field START works after it."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=30 + 2 * j)
    sc.program(2, pass_=0)
    sched = sc.power_on()
    if sched.passed or len(sched.steps) != 2:
        raise ScenarioError('power-on schedule did not stop at step 1')
    sc.read_results()
    sc.status(released=1, fault_crit=1, pass_=0, done=1, step=1)
    sched = field(sc)
    sc.read_results()
    sc.finish()


# ----------------------------------------------------------------------------
# Consecutive steps on one engine (SR5)
# ----------------------------------------------------------------------------
def sr5_shared_engine(sc):
    """Steps that share engine 0, with runs of different lengths and
    outcomes: every start rises exactly G after the last outcome edge."""
    boot(sc)
    steps = [(0x1, T_TEST, 0, 0), (0x3, T_TEST, 0, 0), (0x1, T_TEST, 0, 0),
             (0x9, T_TEST, 0, 0), (0x1, T_TEST, 0, 0)]
    table(sc, steps)
    sc.program(0, run=10)
    sc.program(0, run=50)
    sc.program(1, run=80)
    sc.program(0, kind='R')
    sc.program(0, run=12, pass_=0)
    sc.program(3, run=5)
    sc.program(0, run=7)
    sched = field(sc)
    for before, after in zip(sched.steps, sched.steps[1:]):
        o = max(item[1] for item in before.outcomes.values())
        if after.s != o + sc.row.g:
            raise ScenarioError('step %d starts at o + %d' % (after.index, after.s - o))
    sc.read_results()
    sc.finish()


def sr5_slow_engine(sc):
    """SLOW row: consecutive steps on the engine clocked at one eighth of
    clk, which samples start through a flop of its own clock and lowers done
    at the edge that sees the rise; G = 10 lets it see every start low. The
    fast engine's pass resolves one cycle after its done."""
    sc.setup_engine(0, run=40)
    sc.setup_engine(1, div=8, phase=5, esync=1, lat=0, run=6)
    sched = sc.power_on()
    if not sched.passed:
        raise ScenarioError('power-on schedule did not pass')
    steps = [(0x2, 400, 1, 0), (0x2, 400, 1, 0), (0x3, 400, 0, 0), (0x2, 400, 0, 0)]
    table(sc, steps, first=3)
    sc.program(1, lat=0, run=5)
    sc.program(1, lat=0, run=3, pass_=0)
    sc.program(1, lat=0, run=4)
    sc.program(1, lat=0, run=2)
    sc.program(0, run=30, late=1)
    sched = field(sc)
    want_outcomes(sched, 3, {1: bk.OUT_PASS})
    want_outcomes(sched, 4, {1: bk.OUT_FAIL})
    want_outcomes(sched, 5, {0: bk.OUT_PASS, 1: bk.OUT_PASS})
    want_outcomes(sched, 6, {1: bk.OUT_PASS})
    sc.read_results()
    sc.finish()
