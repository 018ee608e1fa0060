# ============================================================================
# steps.py : scenario building blocks shared by the test scenarios
# ============================================================================
from . import block as bk
from .scenario import ScenarioError

FIRST_FREE = 5


def boot(sc, run=30, spread=3, **setup):
    """Engines passing with run + spread x j cycles, then the power-on
    schedule with por_go high through the release. Returns the schedule."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=run + spread * j, **setup)
    sched = sc.power_on()
    if not sched.passed:
        raise ScenarioError('power-on schedule did not pass')
    return sched


def table(sc, steps, first=None, **sched_fields):
    """Write steps (a list of (engines, timeout, crit, sof)) from step first
    on, and the field range over them."""
    first = FIRST_FREE if first is None else first
    for offset, (engines, timeout, crit, sof) in enumerate(steps):
        sc.write_step(first + offset, engines, timeout, crit, sof)
    sc.write_sched(first=first, last=first + len(steps) - 1, **sched_fields)
    return first


def field(sc, at=None, limit=400000):
    """Keyed START and the whole field schedule. Returns the schedule."""
    a = sc.start(at=at)
    sched = sc.block.schedules[-1]
    if sched.request != a:
        raise ScenarioError('START at %d took no request' % a)
    if sched.refused:
        return sched
    sc.wait_end(limit)
    return sched


def want_outcomes(sched, step_index, wanted):
    """Require the model's outcome codes of the engines of one step."""
    for step in sched.steps:
        if step.index == step_index:
            for j, code in wanted.items():
                got = step.outcomes.get(j, (None,))[0]
                if got != code:
                    raise ScenarioError('step %d engine %d: outcome %s, scenario wants %s'
                                        % (step_index, j, got, bk.OUTCOME_NAMES[code]))
            return step
    raise ScenarioError('step %d did not start' % step_index)


def want_results(sc, wanted):
    for k, code in wanted.items():
        if sc.block.results[k] != code:
            raise ScenarioError('step %d result %s, scenario wants %s'
                                % (k, bk.RESULT_NAMES[sc.block.results[k]],
                                   bk.RESULT_NAMES[code]))


def settle(sc, cycles=40):
    """Idle until every engine is idle and its done high again."""
    sc.until(lambda: all(e.state == 0 for e in sc.engines), 100000, 'engines idle')
    sc.idle(cycles)
