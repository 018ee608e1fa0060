# ============================================================================
# scenarios_power_on.py : power-on schedules of every row
# ============================================================================
from stcmodel import block as bk
from stcmodel.scenario import ScenarioError


def _por_rows(sc, run=30):
    """Passing engines with run lengths spread over the engines."""
    for j in range(sc.ne):
        sc.setup_engine(j, run=run + 3 * j)
    sched = sc.power_on()
    if not sched.passed or sched.z is None:
        raise ScenarioError('power-on schedule did not pass')
    sc.read_all()
    sc.status(busy=0, done=1, pass_=1, released=1, field=0, end=1)
    sc.finish()


def por_prod(sc):
    """Power-on schedule of the production row, every engine passing."""
    _por_rows(sc)


def por_minimal(sc):
    _por_rows(sc)


def por_wide(sc):
    _por_rows(sc, run=20)


def por_test(sc):
    _por_rows(sc)


def por_slow(sc):
    sc.setup_engine(1, div=8, phase=3, esync=1, lat=0, run=12)
    sc.setup_engine(0, run=40)
    sched = sc.power_on()
    if not sched.passed:
        raise ScenarioError('power-on schedule did not pass')
    sc.read_all()
    sc.finish()


def por_timer(sc):
    _por_rows(sc)
