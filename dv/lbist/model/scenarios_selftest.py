# ============================================================================
# scenarios_selftest.py : good-core self-test runs and their settings
# ============================================================================
from lbistmodel import block as bk
from lbistmodel import runs
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import good_signature, identity_reads, passing_run, run_reads

SHORT_PATTERNS = 3


# ----------------------------------------------------------------------------
# Good core on each row
# ----------------------------------------------------------------------------
def _good_row(sc, **settings):
    sc.reset()
    identity_reads(sc)
    passing_run(sc, poll=True, **settings)
    run_reads(sc)
    sc.finish()


def good_small(sc):
    _good_row(sc)


def good_minimal(sc):
    _good_row(sc)


def good_e1(sc):
    _good_row(sc)


def good_e8(sc):
    _good_row(sc)


def good_large(sc):
    _good_row(sc, n=2)


# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
def shift_delay(sc):
    sc.reset()
    for d in (1, 2, 16):
        passing_run(sc, n=3, d=d)
    sc.finish()


def capture_setup(sc):
    sc.reset()
    for s in (1, 15):
        passing_run(sc, n=3, s=s)
    sc.finish()


def capture_pulses(sc):
    sc.reset()
    for p in (1, 2, 3, 4):
        passing_run(sc, n=3, p=p)
    sc.finish()


def patterns_one(sc):
    sc.reset()
    passing_run(sc, n=1)
    passing_run(sc, n=1, s=1, p=1)
    sc.finish()


def patterns_many(sc):
    sc.reset()
    passing_run(sc, n=1000)
    sc.finish()


def load_lchain(sc):
    """L = LCHAIN first after reset, so chains shorter than LCHAIN take
    pass-through bits and the core's power-up content never reaches the
    MISR, then L above LCHAIN."""
    lengths = sc.core.lengths
    if len(set(lengths)) < 2 or max(lengths) != sc.row.lchain:
        raise ScenarioError('the core needs unequal chains with one of LCHAIN flops')
    sc.reset()
    passing_run(sc, n=4, l=sc.row.lchain)
    passing_run(sc, n=2, l=sc.row.lchain + 9)
    sc.finish()


def load_oneflop(sc):
    if sc.row.lchain != 1:
        raise ScenarioError('load_oneflop needs a row with LCHAIN = 1')
    sc.reset()
    identity_reads(sc)
    passing_run(sc, l=1)
    passing_run(sc, l=1, n=1, s=1, p=1)
    passing_run(sc, l=1, n=3, d=16, p=4)
    sc.finish()


# ----------------------------------------------------------------------------
# Read-back and outputs during a run
# ----------------------------------------------------------------------------
def reads_during_run(sc):
    """MISR, PRPG, PATTERN and STATUS read back to back and with gaps during
    runs with D of 1 and 3."""
    sc.reset()
    passing_run(sc, poll=True, n=4, d=1)
    passing_run(sc, poll=True, n=3, d=3, p=3)
    sc.finish()


def selftest_ch_out(sc):
    """ch_out in self-test runs, with chains masked and a D that spaces the
    compactor words."""
    sc.reset()
    mask = (1 << 0) | (1 << 5) | (1 << (sc.row.ch - 1))
    passing_run(sc, n=4, mask=mask)
    passing_run(sc, n=3, d=3, mask=0)
    if not sc.ch_out_log:
        raise ScenarioError('no compactor word seen')
    sc.finish()


# ----------------------------------------------------------------------------
# Short runs of the production row, also run on its netlist
# ----------------------------------------------------------------------------
def _short_settings(sc):
    """Every setting of a self-test run, the row's own but for N."""
    row = sc.row
    return dict(seed=row.seed, n=SHORT_PATTERNS, l=row.l, d=row.d, i=row.i, s=row.s, p=row.p,
                mask=0)


def _need_prod(sc):
    if sc.config != 0:
        raise ScenarioError('written for the production row, not row %s' % sc.row.name)


def selftest_prod(sc):
    _need_prod(sc)
    sc.reset()
    passing_run(sc, **_short_settings(sc))
    sc.read(bk.R_GOLDEN)
    sc.finish()


def selftest_prod_fail(sc):
    """GOLDEN one bit away from the model's signature, so the run must end
    with FAIL and the MISR must still read the model's signature."""
    _need_prod(sc)
    settings = _short_settings(sc)
    sc.reset()
    good = good_signature(sc, **settings)
    wrong = good ^ 1
    sc.write_settings(golden=wrong, **settings)
    st = sc.settings()
    a = sc.start()
    done = sc.wait_done()
    if done != a + bk.run_length(st.n, st.l, st.d, st.s, st.p):
        raise ScenarioError('run length differs from the formula')
    if sc.last_run().signature != (good, 0):
        raise ScenarioError('run signature differs from the separate model run')
    sc.status(busy=0, done=1, pass_=0, fail=1, aborted=0, refused=0, mode=0, cause=0)
    sc.read(bk.R_MISR, want=good)
    sc.read(bk.R_GOLDEN, want=wrong)
    sc.read(bk.R_PATTERN, want=st.n + 1)
    sc.finish()


# ----------------------------------------------------------------------------
# Reset runs with the row's GOLDEN
# ----------------------------------------------------------------------------
def _golden_row(sc):
    signature, _, _ = runs.reset_run(sc.config)
    if signature != sc.row.golden:
        raise ScenarioError('row %s: GOLDEN reset value %08x is not the model\'s reset-run '
                            'signature %08x' % (sc.row.name, sc.row.golden, signature))
    sc.set_por(1)
    sc.reset()
    sc.status(busy=0)
    done = sc.wait_done()
    run = sc.last_run()
    row = sc.row
    if run.a != sc.release_edge + 4:
        raise ScenarioError('reset run started at %d, not r + 4' % run.a)
    if done != run.a + bk.run_length(row.n, row.l, row.d, row.s, row.p):
        raise ScenarioError('reset run length differs from the formula')
    sc.status(busy=0, done=1, pass_=1, fail=0, por_run=1, mode=0)
    sc.read(bk.R_MISR, want=row.golden)
    sc.read(bk.R_GOLDEN, want=row.golden)
    run_reads(sc)
    sc.finish()


def golden_minimal(sc):
    _golden_row(sc)


def golden_oneflop(sc):
    _golden_row(sc)


def golden_large(sc):
    _golden_row(sc)


def golden_small(sc):
    _golden_row(sc)


def golden_e1(sc):
    _golden_row(sc)


def golden_e8(sc):
    _golden_row(sc)
