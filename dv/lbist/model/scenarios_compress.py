# ============================================================================
# scenarios_compress.py : compression runs of encoded test cubes
# ============================================================================
import random

from lbistmodel import block as bk
from lbistmodel.core import with_x_sources
from lbistmodel.encode import Encoder
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import passing_run, run_reads

CUBE_TRIES = 200


# ----------------------------------------------------------------------------
# Cubes and channel words
# ----------------------------------------------------------------------------
def _care_count(encoder, cells, share):
    return max(1, min(int(len(cells) * share), encoder.num_vars // 2))


def _encoded_loads(sc, st, rng, share):
    """N + 1 loads of channel words. Loads 1 to N carry an encoded random
    cube each; the last load only unloads and takes random words."""
    encoder = Encoder(sc.row, st.i, st.l, sc.core.lengths)
    cells = list(sc.core.flops())
    care = _care_count(encoder, cells, share)
    cubes = []
    loads = []
    for _ in range(st.n):
        for _ in range(CUBE_TRIES):
            cube = dict((cell, rng.getrandbits(1)) for cell in rng.sample(cells, care))
            words = encoder.encode(cube, rng)
            if words is not None:
                break
        else:
            raise ScenarioError('no cube of %d care bits encoded in %d tries'
                                % (care, CUBE_TRIES))
        cubes.append(cube)
        loads.append(words)
    loads.append([rng.getrandbits(sc.row.e) for _ in range(st.i + st.l)])
    sc.note('%d cubes of %d care bits, %d channel bits a load'
            % (len(cubes), care, encoder.num_vars))
    return cubes, loads


# ----------------------------------------------------------------------------
# Driving a run
# ----------------------------------------------------------------------------
class CompressionDriver:
    """Drives the channel words of one compression run cycle by cycle and
    requires every care bit of load k in the core in the cycle that ends at
    the first capture pulse edge of load k (g_k + 2S + 1)."""

    def __init__(self, sc, a, cubes):
        self.sc = sc
        self.a = a
        self.cubes = cubes
        self.st = sc.settings()
        self.checks = {}
        self.checked = 0
        self.g_edges = []
        self.dropped = []

    def tick(self):
        sc = self.sc
        cube = self.checks.pop(sc.now, None)
        if cube is not None:
            for (chain, flop), value in sorted(cube.items()):
                if sc.check_flop(chain, flop) != value:
                    raise ScenarioError('cycle %d: the model holds flop (%d, %d) not at %d'
                                        % (sc.now, chain, flop, value))
                self.checked += 1
        sc.tick()

    def idle(self, cycles):
        if cycles > 0:
            self.sc.set_channel(0, 0)
        for _ in range(cycles):
            self.tick()

    def word(self, word):
        self.sc.set_channel(1, word)
        self.tick()

    def stray_word(self, cycle, word=1):
        """A word driven in the given cycle that the run must drop."""
        if cycle < self.sc.now:
            raise ScenarioError('cycle %d already driven' % cycle)
        self.idle(cycle - self.sc.now)
        self.word(word)
        self.dropped.append(cycle + 1)
        self.sc.set_channel(0, 0)

    def loads(self, loads, gaps=None, after_load=None):
        """``gaps(load, index)`` gives the idle cycles put before word index
        of a load; ``after_load(load, last)`` runs after the cycle of a
        load's last word."""
        st = self.st
        next_cycle = self.a + 2 * st.s
        for index, words in enumerate(loads):
            for position, word in enumerate(words):
                wait = gaps(index, position) if gaps is not None else 0
                self.idle(max(self.sc.now, next_cycle) + wait - self.sc.now)
                self.word(word)
            last = self.sc.now - 1
            self.g_edges.append(last + 1)
            if index < len(self.cubes):
                self.checks[last + 1 + 2 * st.s + 1] = self.cubes[index]
            self.sc.set_channel(0, 0)
            if after_load is not None:
                after_load(index, last)
            next_cycle = max(self.sc.now, last + 4 * st.s + st.p - 1)
        self.sc.set_channel(0, 0)

    def finish(self):
        """Wait for done and compare the run with what was driven."""
        sc = self.sc
        st = self.st
        while sc.block.run is not None or not sc.last_pins[3]:
            self.tick()
        run = sc.last_run()
        if run.a != self.a:
            raise ScenarioError('the model ran no compression run from %d' % self.a)
        if self.checks:
            raise ScenarioError('care bits of %d loads never checked' % len(self.checks))
        if run.g_list != self.g_edges:
            raise ScenarioError('model ends loads at %s, the words at %s'
                                % (run.g_list, self.g_edges))
        if run.dropped != self.dropped:
            raise ScenarioError('model dropped words at %s, the scenario at %s'
                                % (run.dropped, self.dropped))
        valid = [entry for entry in sc.ch_out_log if self.a < entry[0] <= run.done]
        if len(valid) != st.n * st.l:
            raise ScenarioError('%d compactor words for %d unload shifts'
                                % (len(valid), st.n * st.l))
        if run.signature != (0, 0):
            raise ScenarioError('MISR left its cleared value in a compression run')
        return run


def _start(sc):
    return sc.start(mode=bk.MODE_COMPRESS)


def _encoded_run(sc, rng, share=0.01, gaps=None, after_load=None, **settings):
    if settings:
        sc.write_settings(**settings)
    st = sc.settings()
    cubes, loads = _encoded_loads(sc, st, rng, share)
    driver = CompressionDriver(sc, _start(sc), cubes)
    driver.loads(loads, gaps, after_load)
    run = driver.finish()
    sc.note('run from %d: %d care bits checked, %d compactor words'
            % (run.a, driver.checked, st.n * st.l))
    sc.status(busy=0, done=1, pass_=0, fail=0, aborted=0, refused=0, mode=1,
              overrun=int(bool(driver.dropped)))
    return driver


# ----------------------------------------------------------------------------
# Encoded cubes on the production and channel-count rows
# ----------------------------------------------------------------------------
def compress_prod(sc):
    rng = random.Random(sc.seed + 0xC0)
    sc.reset()
    _encoded_run(sc, rng, n=2)
    sc.read(bk.R_PATTERN, want=3)
    run_reads(sc)
    sc.finish()


def compress_e1(sc):
    rng = random.Random(sc.seed + 0xC1)
    sc.reset()
    _encoded_run(sc, rng, share=0.05, n=4)
    _encoded_run(sc, rng, share=0.05, n=2, s=1, p=2)
    run_reads(sc)
    sc.finish()


def compress_e8(sc):
    rng = random.Random(sc.seed + 0xC8)
    sc.reset()
    _encoded_run(sc, rng, share=0.05, n=4)
    _encoded_run(sc, rng, share=0.05, n=2, s=2, p=1)
    run_reads(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# Gaps in the word stream
# ----------------------------------------------------------------------------
def compress_gaps(sc):
    """Random gaps, with one inside the initialization words and one before
    the last shift word of every load."""
    rng = random.Random(sc.seed + 0xA0)
    sc.reset()
    st = sc.settings()
    inside_init = max(1, st.i // 2)
    last_word = st.i + st.l - 1

    def gaps(load, index):
        if index in (inside_init, last_word):
            return rng.randint(1, 5)
        return rng.choice((0, 0, 0, 1, 2, 7))

    _encoded_run(sc, rng, share=0.05, gaps=gaps, n=4)
    _encoded_run(sc, rng, share=0.05, gaps=lambda load, index: 1 if index == 0 else 0, n=2)
    run_reads(sc)
    sc.finish()


# ----------------------------------------------------------------------------
# Dropped words
# ----------------------------------------------------------------------------
def compress_overrun(sc):
    """Words in the capture sequences and after the last load are dropped
    with OVERRUN, and the run's loads are unchanged."""
    rng = random.Random(sc.seed + 0x0E)
    sc.reset()
    sc.write_settings(n=3, s=2, p=3)
    st = sc.settings()
    holder = {}

    def after_load(load, last):
        driver = holder['driver']
        g = last + 1
        if load < st.n:
            # decision edges g + 1 and g + 2S + 1 (a capture pulse edge)
            driver.stray_word(g, 2)
            driver.stray_word(g + 2 * st.s, 3)
        else:
            driver.stray_word(g + 1, 1)

    cubes, loads = _encoded_loads(sc, st, rng, 0.05)
    driver = CompressionDriver(sc, _start(sc), cubes)
    holder['driver'] = driver
    driver.loads(loads, after_load=after_load)
    driver.finish()
    sc.note('run from %d: words dropped at decision edges %s' % (driver.a, driver.dropped))
    sc.status(busy=0, done=1, pass_=0, fail=0, mode=1, overrun=1)

    # a word outside a run is ignored, and CLEAR ends the flag
    sc.write(bk.R_CTRL, bk.CTRL_CLEAR)
    sc.set_channel(1, 1)
    sc.idle(3)
    sc.set_channel(0, 0)
    sc.status(done=1, overrun=0)

    # a clean run afterwards leaves OVERRUN low
    _encoded_run(sc, rng, share=0.05, n=1)
    sc.finish()


# ----------------------------------------------------------------------------
# Initialization words
# ----------------------------------------------------------------------------
def compress_init_zero(sc):
    rng = random.Random(sc.seed + 0x10)
    sc.reset()
    _encoded_run(sc, rng, share=0.03, n=4, i=0)
    sc.read(bk.R_SHIFT)
    sc.finish()


def compress_init_max(sc):
    rng = random.Random(sc.seed + 0x1F)
    sc.reset()
    _encoded_run(sc, rng, share=0.05, n=4, i=15)
    sc.read(bk.R_SHIFT)
    sc.finish()


# ----------------------------------------------------------------------------
# Four-state X source on an unmasked chain
# ----------------------------------------------------------------------------
def compress_x_fourstate(sc):
    """An X source whose chain is not masked: ch_out is x exactly where the
    model gives unknown bits."""
    rng = random.Random(sc.seed + 0x58)
    source_chain = rng.randrange(sc.row.ch)
    source = (source_chain, rng.randrange(sc.core.lengths[source_chain]))
    sc.use_core(with_x_sources(sc.core, [source], seed=19))
    sc.reset()
    sc.xmode('x')
    _encoded_run(sc, rng, share=0.05, n=3, mask=0)
    unknown = sum(1 for _, _, x in sc.ch_out_log if x)
    known = sum(1 for _, _, x in sc.ch_out_log if not x)
    if not unknown or not known:
        raise ScenarioError('%d unknown and %d known compactor words in the model'
                            % (unknown, known))
    sc.note('X source at %s: %d unknown and %d known compactor words'
            % (source, unknown, known))
    sc.finish()


# ----------------------------------------------------------------------------
# Compression run, then a self-test run
# ----------------------------------------------------------------------------
def compress_then_selftest(sc):
    rng = random.Random(sc.seed + 0x5E)
    sc.reset()
    _encoded_run(sc, rng, share=0.05, n=3)
    passing_run(sc, n=4)
    _encoded_run(sc, rng, share=0.05, n=1)
    sc.finish()


# ----------------------------------------------------------------------------
# rst_n in a compression load
# ----------------------------------------------------------------------------
def compress_reset_load(sc):
    """rst_n low in the middle of load 2, with words arriving in reset and
    in the cycles after it; an encoded run then works."""
    rng = random.Random(sc.seed + 0x25)
    sc.reset()
    sc.write_settings(n=3)
    st = sc.settings()
    cubes, loads = _encoded_loads(sc, st, rng, 0.05)
    driver = CompressionDriver(sc, _start(sc), cubes)
    driver.loads(loads[:1])
    window = driver.g_edges[0] - 1 + 4 * st.s + st.p - 1
    driver.idle(window - sc.now)
    for word in loads[1][:st.i + st.l // 2]:
        driver.word(word)
    run = sc.block.run
    if run is None or run.k != 2 or not 0 < run.shifts < st.l or driver.checks:
        raise ScenarioError('cycle %d is not the middle of load 2' % sc.now)

    # words held valid through the reset and the first cycles after it
    sc.set_channel(1, rng.getrandbits(sc.row.e) | 1)
    sc.reset(low_cycles=3)
    sc.status(busy=0, done=0, aborted=0, overrun=0, mode=0)
    if sc.last_access != sc.release_edge + 2:
        raise ScenarioError('first access after reset not at r + 2')
    sc.set_channel(0, 0)
    sc.status(busy=0, done=0, overrun=0)
    sc.read(bk.R_PRPG, want=0)
    sc.read(bk.R_PATTERN)

    _encoded_run(sc, rng, share=0.05, n=2)
    sc.finish()
