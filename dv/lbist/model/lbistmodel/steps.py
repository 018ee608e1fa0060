# ============================================================================
# steps.py : scenario steps shared by the scenario files
# ============================================================================
from . import block as bk
from . import runs
from .scenario import ScenarioError

ALL_READS = (bk.R_CTRL, bk.R_STATUS, bk.R_SEED, bk.R_PATTERNS, bk.R_SHIFT, bk.R_CAPTURE,
             bk.R_GOLDEN, bk.R_MISR, bk.R_PRPG, bk.R_PATTERN, bk.R_CONFIG, bk.R_CHAINS)
RUN_READS = (bk.R_STATUS, bk.R_MISR, bk.R_PRPG, bk.R_PATTERN)


def identity_reads(sc):
    """Every register of the map, as after reset, with the fields the
    specification fixes checked by the scenario as well as the model."""
    row = sc.row
    sc.read(bk.R_CTRL, want=0)
    sc.status()
    for addr in ALL_READS[2:]:
        sc.read(addr)
    sc.read(bk.R_CONFIG, want=row.ch | row.e << 8 | row.k << 12 | row.lmax << 16)
    sc.read(bk.R_CHAINS, want=row.lchain | bk.mask_words(row.ch) << 16)
    for word in range(bk.mask_words(row.ch)):
        sc.read(bk.R_MASK0 + 4 * word)


def run_reads(sc):
    for addr in RUN_READS:
        sc.read(addr)


def good_signature(sc, core=None, faults=(), **settings):
    """Model signature of a START run with the scenario's core, the model's
    current settings changed by the given ones, and the given faults."""
    base = sc.settings()
    merged = dict(seed=base.seed, n=base.n, l=base.l, d=base.d, i=base.i, s=base.s, p=base.p,
                  mask=base.mask)
    merged.update(settings)
    signature, _, _ = runs.selftest_signature(sc.config, core=core or sc.core,
                                              faults=faults, **merged)
    if signature[1]:
        raise ScenarioError('signature with unknown bits %08x' % signature[1])
    return signature[0]


def poll_run(sc, addrs=RUN_READS, gap=0):
    """Read the given registers in turn until the done pin is seen; returns
    the done edge."""
    index = 0
    while True:
        sc.read(addrs[index % len(addrs)])
        index += 1
        if sc.last_pins[3] and sc.block.run is None:
            break
        sc.idle(gap)
        if sc.last_pins[3] and sc.block.run is None:
            break
    run = sc.last_run()
    return run.done


def passing_run(sc, poll=False, **settings):
    """Write GOLDEN as the model's signature of the run, START it, check the
    run length, PASS and the read-back registers. Returns (a, done, run)."""
    golden = good_signature(sc, **settings)
    sc.write_settings(golden=golden, **settings)
    st = sc.settings()
    a = sc.start()
    if poll:
        done = poll_run(sc)
    else:
        done = sc.wait_done()
    run = sc.last_run()
    want = a + bk.run_length(st.n, st.l, st.d, st.s, st.p)
    if run.a != a or done != want:
        raise ScenarioError('run from %d done at %d, run-length formula gives %d'
                            % (a, done, want))
    if run.signature != (golden, 0):
        raise ScenarioError('run signature differs from the separate model run')
    sc.status(busy=0, done=1, pass_=1, fail=0, aborted=0, refused=0, mode=0, cause=0)
    sc.read(bk.R_MISR, want=golden)
    sc.read(bk.R_PRPG)
    sc.read(bk.R_PATTERN, want=st.n + 1)
    return a, done, run


def failing_run(sc, faults, good, **settings):
    """GOLDEN is the good signature; the faults must make the model's
    signature differ, and the run must FAIL with that signature."""
    bad = good_signature(sc, faults=faults, **settings)
    if bad == good:
        raise ScenarioError('faults %s leave the signature at %08x' % (faults, good))
    sc.write_settings(golden=good, **settings)
    st = sc.settings()
    a = sc.start()
    done = sc.wait_done()
    if done != a + bk.run_length(st.n, st.l, st.d, st.s, st.p):
        raise ScenarioError('faulty run length differs from the formula')
    sc.status(busy=0, done=1, pass_=0, fail=1, aborted=0)
    sc.read(bk.R_MISR, want=bad)
    sc.read(bk.R_PATTERN, want=st.n + 1)
    return bad


def first_capture_end(sc, a, st):
    """Edge of the last capture pulse of load 1 of a self-test run from a."""
    g1 = a + 1 + 2 * st.s + (st.l - 1) * st.d
    return g1 + 2 * st.s + st.p


def g_edge(a, st, k):
    """Enable edge of the last shift of load k of a self-test run from a."""
    load = (st.l - 1) * st.d
    return a + 1 + 2 * st.s + load + (k - 1) * (4 * st.s + st.p - 1 + load)
