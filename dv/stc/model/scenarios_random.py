# ============================================================================
# scenarios_random.py : random tables, engines, commands, acks and resets
# ============================================================================
import copy
import random

from stcmodel import block as bk
from stcmodel import engine as en
from stcmodel import tables
from stcmodel.scenario import ScenarioError

# Programs queued per engine at the start, below the testbench's limit of
# 512; a start rise after the last one takes the engine's default program.
PROGRAMS = 400

# Cycles of stimulus per test, so that each run stays within about 20 s
BUDGET = {'TEST': 60000, 'SLOW': 60000, 'WIDE': 50000, 'TIMER': 40000, 'MINIMAL': 40000,
          'PROD': 60000}

# A row whose watchdog of some power-on step is longer than this many cycles
# cannot wait out a start that an engine ignores with its done low from
# reset, so on such a row a refusal drawn for the next start of an engine
# that is idle with its done low becomes an accepting run.
LONG_WATCHDOG = 20000

UNMAPPED = (0x2C, 0x30, 0x38, 0x3C, 0x42, 0x80, 0xC4, 0xFC)
READ_ONLY = (bk.R_STATUS, bk.R_RESULTS, bk.R_HUNG, bk.R_COUNTS, bk.R_OUTCOME_LO,
             bk.R_OUTCOME_HI, bk.R_CONFIG)
READABLE = (bk.R_CTRL,) + READ_ONLY + bk.SETTING_ADDRS


def _want(condition, text):
    if not condition:
        raise ScenarioError(text)


# ----------------------------------------------------------------------------
# Engines
# ----------------------------------------------------------------------------
def _program(rng, div):
    """A random program for one start rise, counted in the engine's edges."""
    pick = rng.random()
    if pick < 0.08:
        return dict(kind='R')
    if pick < 0.16:
        width = rng.randint(1, 4) if rng.random() < 0.8 else rng.randint(5, 14)
        return dict(kind='P', lat=rng.randint(0, 2), width=max(1, width // div))
    pick = rng.random()
    if pick < 0.75:
        run = rng.randint(1, 60)
    elif pick < 0.9:
        run = rng.randint(60, 250)
    else:
        run = rng.randint(250, 1200)
    lat = rng.choice((0, 1, 1, 1, 2, 2)) if rng.random() < 0.95 else 3
    if div > 1:
        lat = 0 if rng.random() < 0.9 else 1
    return dict(kind='A', lat=lat, run=max(1, run // div), pass_=int(rng.random() < 0.8),
                late=int(rng.random() < 0.15))


def _engines(sc, rng):
    """Engine clocks and default programs, then a program for every start
    rise. On a row whose SLOWEST is above 1, engine 0 runs at that fraction of
    clk and samples start through one flop of its own clock."""
    slowest = sc.row.slowest
    for j in range(sc.ne):
        if slowest > 1 and j == 0:
            div, phase, esync, lat = slowest, rng.randrange(slowest), 1, 0
        else:
            div, phase, esync, lat = 1, 0, rng.choice((0, 0, 1, 2)), 1
        sc.setup_engine(j, div=div, phase=phase, esync=esync, kind='A', lat=lat,
                        run=max(1, rng.randint(5, 40) // div), pass_=1)
        for _ in range(PROGRAMS):
            sc.program(j, **_program(rng, div))


def _long_watchdog(sc):
    """True when a power-on step's watchdog exceeds LONG_WATCHDOG cycles."""
    row = sc.row
    shift = min(row.shift, tables.MAX_SHIFT)
    return any(row.entry(step).timeout << shift > LONG_WATCHDOG
               for step in range(row.por_first, row.por_last + 1))


def _accept_next(sc, rng):
    """An engine that is idle with its done low (after its reset) would hold
    a step until the watchdog if it ignored the next start, so its next
    program becomes an accepting run when it was a refusal by ignoring."""
    for engine in sc.engines:
        if engine.state != en.IDLE or engine.done:
            continue
        program = engine.programs.get(engine.taken)
        if program is not None and program.kind == en.REFUSE:
            div = engine.setup.div
            engine.programs[engine.taken] = en.Program(
                en.ACCEPT, lat=1, run=max(1, rng.randint(5, 200) // div),
                pass_=int(rng.random() < 0.8), late=0, width=2)


def _own_run(sc, rng):
    idle = [j for j, engine in enumerate(sc.engines) if engine.state == 0]
    if idle:
        j = rng.choice(idle)
        sc.own(j, rng.randint(5, 300) // sc.engines[j].setup.div + 1,
               int(rng.random() < 0.7))


def _engine_reset(sc, rng):
    """The engines alone are reset; each then starts a run of its own, so
    that their done rises again and BUSY ends."""
    sc.set_erst(0)
    sc.idle(rng.randint(1, 3))
    sc.set_erst(1)
    sc.tick()
    for j, engine in enumerate(sc.engines):
        sc.own(j, rng.randint(5, 120) // engine.setup.div + 1, 1)


# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
def _entry_word(sc, rng):
    if rng.random() < 0.06:
        engines = 0
    else:
        engines = rng.getrandbits(16) & sc.row.engine_mask
        if rng.random() < 0.5:
            engines &= 1 << rng.randrange(sc.ne)
        engines = engines or 1 << rng.randrange(sc.ne)
        if rng.random() < 0.1:
            engines |= rng.getrandbits(16)
    timeout = rng.randint(3, 250) if rng.random() < 0.9 else rng.randint(0, 4095)
    crit = int(rng.random() < 0.4)
    sof = int(rng.random() < 0.25)
    return engines | timeout << 16 | crit << 28 | sof << 29 | rng.getrandbits(2) << 30


def _sched_word(sc, rng):
    b = sc.block
    first = rng.randrange(tables.STEPS)
    last = min(tables.STEPS - 1, first + rng.choice((0, 0, 1, 1, 2, 3, 5)))
    if rng.random() < 0.06 and first > 0:
        last = rng.randrange(first)
    pick = rng.random()
    shift = 0 if pick < 0.85 else rng.randint(1, 3) if pick < 0.95 else rng.randint(0, 31)
    return (first | last << 4 | rng.getrandbits(8) << 8 | shift << 16 | b.periodic << 24
            | int(rng.random() < 0.5) << 28 | int(rng.random() < 0.5) << 29
            | rng.getrandbits(32) & ~bk.SCHED_RW_MASK & ~(0xFF << 8))


def _hold_wait(rng):
    pick = rng.random()
    if pick < 0.05:
        return 0
    if pick < 0.15:
        return rng.randint(1, 7)
    return rng.randint(8, 60) | (rng.getrandbits(8) << 24 if rng.random() < 0.1 else 0)


def _settings(sc, rng):
    for _ in range(rng.randint(1, 4)):
        pick = rng.random()
        if pick < 0.6:
            sc.write(bk.R_STEP0 + 4 * rng.randrange(tables.STEPS), _entry_word(sc, rng))
        elif pick < 0.85:
            sc.write(bk.R_SCHED, _sched_word(sc, rng))
        else:
            sc.write(bk.R_HOLD_WAIT, _hold_wait(rng))


def _timer(sc, rng):
    """Period timer on with a random PERIOD, or off."""
    if sc.block.periodic and rng.random() < 0.6:
        sc.write(bk.R_SCHED, sc.block.sched_word() & ~(1 << 24))
        return
    pick = rng.random()
    if pick < 0.2:
        period = rng.randint(1, 5)
    elif pick < 0.7:
        period = rng.randint(50, 600)
    else:
        period = rng.randint(600, 3000)
    sc.write(bk.R_PERIOD, period)
    sc.write(bk.R_SCHED, sc.block.sched_word() | 1 << 24)


def _at_timer(sc, rng):
    """A START or a setting write at the edge of the next timer request."""
    b = sc.block
    if not b.periodic or b.timer_next is None or b.timer_next < sc.now + 1:
        return
    if b.timer_next > sc.now + 4000:
        return
    if rng.random() < 0.5:
        sc.ctrl(bk.CTRL_START, at=b.timer_next)
    else:
        sc.write_at(b.timer_next, rng.choice(bk.SETTING_ADDRS), rng.getrandbits(32))


# ----------------------------------------------------------------------------
# Accesses
# ----------------------------------------------------------------------------
def _bad_access(sc, rng):
    pick = rng.random()
    if pick < 0.3:
        sc.read(rng.choice(UNMAPPED))
    elif pick < 0.5:
        sc.write(rng.choice(UNMAPPED), rng.getrandbits(32))
    elif pick < 0.7:
        sc.write(rng.choice(READ_ONLY), rng.getrandbits(32))
    else:
        addr = rng.choice((bk.R_CTRL,) + bk.SETTING_ADDRS)
        data = rng.getrandbits(32)
        if addr == bk.R_CTRL:
            data = data & 0xF | bk.KEYED
        sc.write(addr, data, strb=rng.choice((0x0, 0x1, 0x7, 0x8, 0xE)))


def _key_error(sc, rng):
    key = rng.getrandbits(16)
    if key == bk.KEY:
        key ^= 1
    sc.write(bk.R_CTRL, rng.getrandbits(4) | key << 16)


def _command(sc, rng):
    """A keyed CTRL write with random command bits, STOP often while the
    timer runs, LOCK rarely."""
    bits = rng.getrandbits(3) | rng.getrandbits(11) << 5
    if rng.random() < (0.5 if sc.block.periodic else 0.1):
        bits |= bk.CTRL_STOP
    if rng.random() < 0.03:
        bits |= bk.CTRL_LOCK
    sc.ctrl(bits)


# ----------------------------------------------------------------------------
# Edges ahead
# ----------------------------------------------------------------------------
def _signature(block):
    sched = block.sched
    if sched is None:
        return (len(block.schedules), None)
    ended = sum(1 for step in sched.steps if step.end is not None)
    return (len(block.schedules), sched.go, len(sched.steps), ended, sched.z,
            sched.hold_rise)


def _probe(sc):
    """A copy of the scenario to run ahead. It shares what its cycles only
    read (the engine programs and the schedules that have ended) and leaves
    out the written case."""
    memo = {id(sc.stim): [], id(sc.expect): [], id(sc.notes): [], id(sc.block.events): [],
            id(sc.done_trace): list(sc.done_trace)}
    for engine in sc.engines:
        memo[id(engine.programs)] = engine.programs
    for sched in sc.block.schedules:
        if sched is not sc.block.sched:
            memo[id(sched)] = sched
    return copy.deepcopy(sc, memo)


def _next_event(sc, limit=800):
    """Edge of the next request, grant, hold request rise, step start, step
    end or schedule end, found by running a copy; None if none comes."""
    now = _signature(sc.block)
    probe = _probe(sc)
    for _ in range(limit):
        if _signature(probe.block) != now:
            return probe.now - 1
        probe.tick()
    return None


def _near_event(sc, rng):
    """An edge at or next to the next event, at least one edge ahead."""
    edge = _next_event(sc)
    if edge is None:
        return None
    edge += rng.choice((-1, 0, 0, 0, 1))
    return edge if edge >= sc.now + 1 else None


def _abort(sc, rng):
    if rng.random() < 0.5:
        edge = _near_event(sc, rng)
        if edge is not None:
            sc.ctrl(bk.CTRL_ABORT | (bk.CTRL_START if rng.random() < 0.15 else 0), at=edge)
            return
    sc.idle(rng.randint(0, 40))
    sc.ctrl(bk.CTRL_ABORT)


def _clear(sc, rng):
    edge = _near_event(sc, rng) if rng.random() < 0.5 else None
    sc.ctrl(bk.CTRL_CLEAR, at=edge)


# ----------------------------------------------------------------------------
# System side
# ----------------------------------------------------------------------------
def _system(sc, rng):
    pick = rng.random()
    if pick < 0.75:
        sc.auto_ack = True
        sc.set_system(grant=rng.choice((0, 1, 2, 2, 3, 5, 10, 20, 40, None)),
                      release=rng.choice((0, 1, 2, 2, 5, 20, 60)),
                      drop_after=None if rng.random() < 0.8 else rng.randint(1, 50))
    elif pick < 0.9:
        # acknowledge held high, as by a system that never lets go
        sc.set_ack(1)
    else:
        sc.set_ack(rng.getrandbits(1))


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
def _reset(sc, rng):
    """rst_n low at a random edge or next to an event, the engines reset with
    the block or not, por_go high through the release or left low, and an
    access at the first access edge r + 2."""
    if rng.random() < 0.5:
        edge = _near_event(sc, rng)
        if edge is not None:
            sc.run_to(edge - 1)
    phase = sc.block.phase if sc.block.released else 'unreleased'
    sc.reset_phases[phase] = sc.reset_phases.get(phase, 0) + 1
    engines = rng.random() < 0.85
    por = int(rng.random() < 0.7)
    r = sc.reset(low_cycles=rng.randint(1, 4), engines=engines, por=por)
    if sc.accept_after_reset:
        _accept_next(sc, rng)
    if rng.random() < 0.5:
        sc.read(rng.choice(READABLE))
    else:
        sc.write(rng.choice(bk.SETTING_ADDRS + (bk.R_CTRL,)), rng.getrandbits(32))
    _want(sc.last_access == r + 2, 'first access at %d, not r + 2 = %d'
          % (sc.last_access, r + 2))


def _por(sc, rng):
    if sc.inputs.por_go:
        sc.set_por(0)
        sc.idle(rng.randint(1, 8))
    sc.set_por(1)


# ----------------------------------------------------------------------------
# Waits
# ----------------------------------------------------------------------------
def _start(sc, rng):
    sc.start(err=None)


def _wait(sc, rng):
    sc.idle(rng.randint(1, 200))


def _wait_idle(sc, rng):
    if sc.block.busy:
        sc.until(lambda: not sc.block.busy, 200000, 'schedule end')
    sc.idle(rng.randint(0, 30))


def _reads(sc, rng):
    for _ in range(rng.randint(1, 4)):
        sc.read(rng.choice(READABLE))


# ----------------------------------------------------------------------------
# Random test
# ----------------------------------------------------------------------------
ACTIONS = (
    (_settings, 14), (_start, 16), (_wait, 10), (_wait_idle, 12),
    (_reads, 10), (_abort, 6), (_clear, 4), (_command, 3), (_key_error, 1),
    (_bad_access, 3), (_system, 5), (_timer, 3), (_at_timer, 3), (_own_run, 3),
    (_engine_reset, 0.5), (_reset, 1.5), (_por, 1),
)


def _random(sc, seed):
    """Random actions until the row's budget of cycles is used, then a read
    of every register. The notes count what the run reached."""
    rng = random.Random('%s/%d' % (sc.row.name, seed))
    sc.reset_phases = {}
    budget = BUDGET[sc.row.name]
    _engines(sc, rng)
    sc.accept_after_reset = _long_watchdog(sc)
    if sc.accept_after_reset:
        _accept_next(sc, rng)
    sc.set_system(grant=2, release=2)

    # Settings written before the release are refused, and the power-on
    # schedule runs the row's values.
    if rng.random() < 0.5:
        sc.reset(por=0)
        for _ in range(rng.randint(1, 3)):
            _settings(sc, rng)
        sc.start(err=1)
        sc.set_por(1)
    else:
        sc.reset(por=1)

    functions = [action for action, _ in ACTIONS]
    weights = [weight for _, weight in ACTIONS]
    counts = dict((action.__name__, 0) for action in functions)
    while sc.now < budget:
        action = rng.choices(functions, weights)[0]
        action(sc, rng)
        counts[action.__name__] += 1
        if sc.accept_after_reset:
            _accept_next(sc, rng)

    sc.auto_ack = True
    sc.set_system(grant=2, release=2)
    _wait_idle(sc, rng)
    sc.read_all()
    sc.finish()

    schedules = sc.block.schedules
    kinds = dict((name, 0) for name in ('por', 'field', 'refused', 'missed', 'aborted',
                                        'dropped'))
    for sched in schedules:
        kinds[sched.kind] += 1
        kinds['refused'] += bool(sched.refused)
        kinds['missed'] += sched.missed
        kinds['aborted'] += sched.aborted
        kinds['dropped'] += sched.dropped
    outcomes = dict((name, 0) for name in bk.OUTCOME_NAMES)
    for sched in schedules:
        for step in sched.steps:
            for code, _, _ in step.outcomes.values():
                outcomes[bk.OUTCOME_NAMES[code]] += 1
    sc.note('seed %d: %s' % (seed, ', '.join('%s %d' % item for item in sorted(kinds.items()))))
    sc.note('outcomes: %s' % ', '.join('%s %d' % item for item in outcomes.items()))
    ends = sorted(_abort_ends(sc).items())
    sc.note('ABORT ends: %s' % ', '.join('%s %d' % item for item in ends))
    sc.note('resets: %s' % ', '.join('%s %d' % item for item in sorted(sc.reset_phases.items())))
    joined = sum(1 for _, text in sc.block.events if '(start+timer)' in text)
    stale = sum(1 for sched in schedules if sched.hold_rise is not None
                and sched.hold_rise > sched.request + 1)
    sc.note('START and timer at one edge %d, request held back by the acknowledge %d'
            % (joined, stale))
    sc.note('actions: %s' % ', '.join('%s %d' % item for item in sorted(counts.items())))
    _want(kinds['field'] > kinds['refused'] + kinds['missed'],
          'no field schedule ran its steps')


def _abort_ends(sc):
    """Aborted schedules by the phase of the ABORT edge x."""
    g = sc.row.g
    phases = {}
    for sched in sc.block.schedules:
        if not sched.aborted:
            continue
        x = sched.abort_edge
        ended = [step for step in sched.steps if step.end is not None]
        if sched.go is None:
            phase = 'hold'
        elif sched.steps and sched.steps[-1].end == sched.z and x < sched.z:
            phase = 'running'
        elif sched.steps and sched.steps[-1].end == x:
            phase = 'end edge'
        elif x == (ended[-1].end - 1 + g if ended else sched.go + g):
            phase = 'start edge'
        else:
            phase = 'gap'
        phases[phase] = phases.get(phase, 0) + 1
    return phases


def random_test_1(sc):
    """Random field tables, engine programs, commands, acknowledges, timer
    requests and resets on one seed, every pin against the model."""
    _random(sc, 1)


def random_test_2(sc):
    """As random_test_1 on another seed."""
    _random(sc, 2)


def random_test_3(sc):
    """As random_test_1 on another seed."""
    _random(sc, 3)


def random_slow_1(sc):
    """Random test on the row whose engine 0 runs at one eighth of clk."""
    _random(sc, 1)


def random_wide_1(sc):
    """Random test on the sixteen-engine row."""
    _random(sc, 1)


def random_timer_1(sc):
    """Random test on the row whose period timer runs from reset."""
    _random(sc, 1)


def random_minimal_1(sc):
    """Random test on the one-engine row."""
    _random(sc, 1)


def random_prod_1(sc):
    """Random test on the production row. Its power-on watchdogs are too
    long to wait out, so an engine whose done is low from its reset never
    ignores a start (see _accept_next)."""
    _random(sc, 1)


def random_prod_2(sc):
    """As random_prod_1 on another seed."""
    _random(sc, 2)
