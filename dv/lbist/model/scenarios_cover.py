# ============================================================================
# scenarios_cover.py : compression ABORT and dropped-word scenarios
# ============================================================================
import random

from lbistmodel import block as bk
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import run_reads
from scenarios_compress import CompressionDriver, _encoded_loads, _encoded_run


# ----------------------------------------------------------------------------
# ABORT in a compression load
# ----------------------------------------------------------------------------
def _abort_in_load(sc, rng, words, tail_words):
    """Compression run with a stray word in the entry, load 1 complete and
    the ABORT write set up after the first ``words`` words of load 2. The
    next word is held valid through the write's two cycles, so it is taken
    once, at the ABORT's own edge, and dropped once after it, with the words
    of the tail_words cycles that follow. Returns the model's run and the
    shifts of load 2."""
    st = sc.settings()
    cubes, loads = _encoded_loads(sc, st, rng, 0.05)
    a = sc.start(mode=bk.MODE_COMPRESS)
    driver = CompressionDriver(sc, a, cubes)

    # decision edge a + 3, the first in the run and ahead of the window
    driver.stray_word(a + 2, rng.getrandbits(sc.row.e))
    driver.loads(loads[:1])

    window = driver.g_edges[0] - 1 + 4 * st.s + st.p - 1
    driver.idle(window - sc.now)
    for word in loads[1][:words]:
        driver.word(word)
    if driver.checks:
        raise ScenarioError('care bits of load 1 not checked before the ABORT')

    sc.set_channel(1, loads[1][words])
    sc.write(bk.R_CTRL, bk.CTRL_ABORT, err=0)
    b = sc.last_access
    for _ in range(tail_words):
        sc.set_channel(1, rng.getrandbits(sc.row.e))
        sc.tick()
    sc.set_channel(0, 0)
    sc.wait_done()

    run = sc.last_run()
    if run.a != a or run.abort != b:
        raise ScenarioError('the model took no ABORT at %d in the run from %d' % (b, a))
    shifts = [edge for load, edge in run.shift_edges if load == 2]
    if any(edge > b for edge in shifts) or len(shifts) != max(0, words + 1 - st.i):
        raise ScenarioError('load 2 shifts at %s, ABORT at %d' % (shifts, b))
    late = [edge for edge in run.dropped if edge > b]
    if a + 3 not in run.dropped or len(late) != tail_words + 1:
        raise ScenarioError('model dropped words at %s, ABORT at %d' % (run.dropped, b))
    sc.note('run from %d: ABORT at %d after %d shifts of load 2, words dropped at %s'
            % (a, b, len(shifts), run.dropped))
    sc.status(busy=0, done=1, aborted=1, pass_=0, fail=0, mode=1, overrun=1)
    sc.read(bk.R_PATTERN, want=2)
    run_reads(sc)
    return run, shifts


def cover_compress_abort(sc):
    """ABORT in the middle of a compression load and among its
    initialization words, with words arriving before and after it and a word
    dropped in the entry; CLEAR, then an encoded run works."""
    rng = random.Random(sc.seed + 0xAB)
    sc.reset()
    sc.write_settings(n=3, s=2, p=2, i=6)
    st = sc.settings()
    _abort_in_load(sc, rng, st.i + st.l // 2, 4)
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR)
    sc.status(done=1, aborted=1, overrun=0)

    _abort_in_load(sc, rng, st.i // 2, 1)
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR)
    _encoded_run(sc, rng, share=0.05, n=2)
    sc.finish()
