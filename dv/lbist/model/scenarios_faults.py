# ============================================================================
# scenarios_faults.py : stuck-at, transition, two-chain and X source runs
# ============================================================================
import random

from lbistmodel import block as bk
from lbistmodel import runs
from lbistmodel.core import with_x_sources, with_x_spread
from lbistmodel.scenario import ScenarioError
from lbistmodel.steps import (failing_run, first_capture_end, good_signature, passing_run,
                              run_reads)

# model runs tried when looking for a fault site that a setting detects
SITE_TRIES = 40


# ----------------------------------------------------------------------------
# Site search
# ----------------------------------------------------------------------------
def _detected_site(sc, kinds, seed, **settings):
    """First (kind, chain, flop) in a seeded order whose fault changes the
    model's signature under the given settings."""
    good = good_signature(sc, **settings)
    rng = random.Random(seed)
    flops = list(sc.core.flops())
    rng.shuffle(flops)
    for chain, flop in flops[:SITE_TRIES]:
        kind = kinds[rng.randrange(len(kinds))]
        if good_signature(sc, faults=[(kind, chain, flop)], **settings) != good:
            return kind, chain, flop
    raise ScenarioError('no detected %s site in %d tries' % ('/'.join(kinds), SITE_TRIES))


# ----------------------------------------------------------------------------
# Stuck-at faults
# ----------------------------------------------------------------------------
def _stuck(sc, kind, seed, **settings):
    sc.reset()
    good = good_signature(sc, **settings)
    kind, chain, flop = _detected_site(sc, (kind,), seed, **settings)
    sc.note('stuck-at site %s on flop (%d, %d)' % (kind, chain, flop))
    passing_run(sc, **settings)
    sc.fault(kind, chain, flop)

    # the flop holds its stuck value after load 1's capture sequence
    bad = good_signature(sc, faults=[(kind, chain, flop)], **settings)
    sc.write_settings(golden=good)
    st = sc.settings()
    a = sc.start()
    sc.run_to(first_capture_end(sc, a, st))
    if sc.check_flop(chain, flop) != (1 if kind == 'sa1' else 0):
        raise ScenarioError('stuck flop does not hold its stuck value in the model')
    done = sc.wait_done()
    if done != a + bk.run_length(st.n, st.l, st.d, st.s, st.p):
        raise ScenarioError('faulty run length differs from the formula')
    sc.status(done=1, pass_=0, fail=1)
    sc.read(bk.R_MISR, want=bad)
    run_reads(sc)

    # and again from other seeds, the first one that the model says detects it
    fault = [(kind, chain, flop)]
    for seed in (0x13579BDF, 0x2468ACE0, 0x0F1E2D3C, 0x7A6B5C4D):
        good = good_signature(sc, seed=seed, **settings)
        if good_signature(sc, faults=fault, seed=seed, **settings) != good:
            failing_run(sc, fault, good, seed=seed, **settings)
            break
    else:
        raise ScenarioError('no second seed detects the fault in the model')
    sc.finish()


def stuck_small_a(sc):
    _stuck(sc, 'sa0', 1, n=6)


def stuck_small_b(sc):
    _stuck(sc, 'sa1', 2, n=6, p=3)


def stuck_minimal(sc):
    _stuck(sc, 'sa0', 3)


def stuck_e1(sc):
    _stuck(sc, 'sa1', 4, n=4)


def stuck_e8(sc):
    _stuck(sc, 'sa0', 5, n=4)


def stuck_large(sc):
    _stuck(sc, 'sa1', 6, n=2)


def stuck_oneflop(sc):
    _stuck(sc, 'sa0', 7)


# ----------------------------------------------------------------------------
# Transition faults
# ----------------------------------------------------------------------------
def _transition(sc, kind, seed):
    """A transition fault that P = 2 detects: P = 1 passes with the good
    signature, P = 2 fails with the model's signature."""
    sc.reset()
    base = dict(n=8)
    _, chain, flop = _detected_site(sc, (kind,), seed, p=2, **base)
    sc.note('%s site on flop (%d, %d)' % (kind, chain, flop))
    fault = [(kind, chain, flop)]
    if good_signature(sc, faults=fault, p=1, **base) != good_signature(sc, p=1, **base):
        raise ScenarioError('P = 1 saw the transition fault in the model')
    sc.fault(kind, chain, flop)
    passing_run(sc, p=1, **base)
    failing_run(sc, fault, good_signature(sc, p=2, **base), p=2, **base)
    sc.finish()


def transition_rise(sc):
    _transition(sc, 'str', 11)


def transition_fall(sc):
    _transition(sc, 'stf', 12)


# ----------------------------------------------------------------------------
# Errors in two chains a few shifts apart
# ----------------------------------------------------------------------------
TWO_CHAIN_DISTANCE = 3


def two_chain_errors(sc):
    """One pattern, two stuck-at faults chosen against that pattern's good
    capture, so chain A and chain B each give one error, B's
    TWO_CHAIN_DISTANCE shifts after A's in the same unload. The model's
    signature must differ from the good one."""
    settings = dict(n=1, p=1)
    captured = runs.core_after_first_capture(sc.config, sc.core, **settings)
    lengths = sc.core.lengths
    pair = None
    for chain_a in range(sc.row.ch):
        for chain_b in range(sc.row.ch):
            if chain_b == chain_a:
                continue
            for flop_a in range(lengths[chain_a]):
                shift_a = lengths[chain_a] - 1 - flop_a
                flop_b = lengths[chain_b] - 1 - (shift_a + TWO_CHAIN_DISTANCE)
                if 0 <= flop_b < lengths[chain_b]:
                    pair = (chain_a, flop_a, chain_b, flop_b)
                    break
            if pair:
                break
        if pair:
            break
    chain_a, flop_a, chain_b, flop_b = pair
    faults = [('sa1' if captured[chain_a][flop_a] == 0 else 'sa0', chain_a, flop_a),
              ('sa1' if captured[chain_b][flop_b] == 0 else 'sa0', chain_b, flop_b)]
    sc.note('faults %s and %s, unload shifts %d and %d'
            % (faults[0], faults[1], lengths[chain_a] - 1 - flop_a,
               lengths[chain_b] - 1 - flop_b))
    sc.reset()
    good = good_signature(sc, **settings)
    passing_run(sc, **settings)
    for kind, chain, flop in faults:
        sc.fault(kind, chain, flop)
    bad = failing_run(sc, faults, good, **settings)
    sc.note('good %08x, two-chain error %08x' % (good, bad))
    sc.finish()


# ----------------------------------------------------------------------------
# X sources
# ----------------------------------------------------------------------------
def _isolated_x_core(sc, count, seed):
    rng = random.Random(seed)
    chains = rng.sample(range(sc.row.ch), count)
    sources = [(c, rng.randrange(sc.core.lengths[c])) for c in chains]
    return with_x_sources(sc.core, sources, seed=seed)


def _spread_core(sc):
    """X source in chain 1, read through a BUF by a flop of chain 2."""
    source = (1, sc.core.lengths[1] // 2)
    target = (2, sc.core.lengths[2] - 2)
    core = with_x_spread(sc.core, source, target)
    if core.x_chains(1) != [1] or core.x_chains(2) != [1, 2]:
        raise ScenarioError('X list %s at P = 1 and %s at P = 2'
                            % (core.x_chains(1), core.x_chains(2)))
    return core


def _mask_of(chains):
    mask = 0
    for chain in chains:
        mask |= 1 << chain
    return mask


def x_masked(sc):
    """X sources masked as the model lists them: the model's signature for
    two X seeds."""
    sc.use_core(_isolated_x_core(sc, 3, 21))
    p = 2
    mask = _mask_of(sc.core.x_chains(p))
    sc.reset()
    for seed in (1, 2):
        sc.xseed(seed)
        passing_run(sc, n=6, p=p, mask=mask)
    sc.finish()


def x_spread_masked(sc):
    """P = 2: the X reaches a second chain, and with both chains masked as
    the model lists them the run passes with the model's signature."""
    sc.use_core(_spread_core(sc))
    sc.reset()
    sc.xseed(5)
    passing_run(sc, n=6, p=2, mask=_mask_of(sc.core.x_chains(2)))
    sc.xseed(6)
    passing_run(sc, n=6, p=2, mask=_mask_of(sc.core.x_chains(2)))
    sc.finish()


def _unmasked_spread_run(sc, seed):
    sc.xseed(seed)
    sc.start()
    sc.wait_done()
    run = sc.last_run()
    if not run.signature[1]:
        raise ScenarioError('the unmasked X did not reach the MISR in the model')
    sc.status(done=1, pass_=0, fail=1)
    return run


def x_spread_unmasked(sc):
    """P = 2 with only the P = 1 list masked: the X reaches the MISR, and two
    runs with different X seeds give different signatures."""
    sc.use_core(_spread_core(sc))
    settings = dict(n=6, p=2, mask=_mask_of(sc.core.x_chains(1)))
    sc.reset()
    sc.write_settings(golden=good_signature(sc, **dict(settings, mask=_mask_of([1, 2]))),
                      **settings)
    run = _unmasked_spread_run(sc, 7)
    sc.note('signature unknown bits %08x' % run.signature[1])
    sc.save(bk.R_MISR, 0)
    _unmasked_spread_run(sc, 8)
    sc.differ(bk.R_MISR, 0)
    sc.read(bk.R_PATTERN)
    sc.read(bk.R_PRPG)
    sc.finish()


def x_fourstate_masked(sc):
    """Four-state X sources masked as the model lists them."""
    sc.use_core(_isolated_x_core(sc, 3, 22))
    sc.reset()
    sc.xmode('x')
    passing_run(sc, n=5, p=3, mask=_mask_of(sc.core.x_chains(3)))
    sc.finish()


def x_fourstate_unmasked(sc):
    """Four-state X reaching ch_out: the bits the model gives as unknown must
    be x. The run is aborted in its last load, so STATUS stays known."""
    sc.use_core(_spread_core(sc))
    sc.reset()
    sc.xmode('x')
    sc.write_settings(n=4, p=2, mask=_mask_of(sc.core.x_chains(1)))
    st = sc.settings()
    sc.start()
    sc.idle(2)
    run = sc.current_run()
    while run.k <= st.n or len(run.shift_edges) < st.n * st.l + st.l // 2:
        sc.tick()
    sc.write(bk.R_CTRL, bk.CTRL_ABORT)
    sc.wait_done()
    if not any(x for _, _, x in sc.ch_out_log):
        raise ScenarioError('no unknown compactor bit in the model')
    sc.status(done=1, pass_=0, fail=0, aborted=1)
    sc.read(bk.R_PATTERN, want=st.n + 1)
    sc.read(bk.R_PRPG)
    sc.finish()
