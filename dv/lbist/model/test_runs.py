# ============================================================================
# test_runs.py : run timing and signatures against independent computations
# ============================================================================
import random

import pytest

from lbistmodel import block as bk
from lbistmodel import runs, tables
from lbistmodel.core import (OP_AND, OP_BUF, OP_INV, OP_NAND, OP_NOR, OP_OR, OP_XNOR, OP_XOR,
                             standard_core)
from lbistmodel.scenario import Scenario

TEST_ROWS = (1, 2, 3, 4, 5, 6)


# ----------------------------------------------------------------------------
# Cycle record of one run
# ----------------------------------------------------------------------------
def record_run(config, **settings):
    """Pins of every cycle of one START self-test run, with its start edge
    and its settings."""
    sc = Scenario(config, 'record')
    sc.reset()
    sc.write_settings(**settings)
    st = sc.settings()
    a = sc.start()
    pins = {}
    while True:
        cycle = sc.now
        out = sc.tick()
        pins[cycle] = out
        if out.done:
            break
    sc.idle(2 * st.s + 4)
    return a, st, pins, sc


def spec_edges(a, st):
    """The run's edges from the table of the Self-test run section."""
    n, l, d, s, p = st.n, st.l, st.d, st.s, st.p
    g = []
    first = a + 1 + 2 * s
    for k in range(1, n + 2):
        g.append(first + (l - 1) * d)
        first = g[-1] + 4 * s + p - 1
    shifts = [(k + 1, gk - (l - 1) * d + j * d) for k, gk in enumerate(g) for j in range(l)]
    captures = [gk + 2 * s + i for gk in g[:n] for i in range(p)]
    scan_rise = [a + 2 + s] + [gk + 3 * s + p for gk in g[:n]]
    scan_fall = [gk + 1 + s for gk in g]
    return dict(g=g, shifts=shifts, captures=captures, scan_rise=scan_rise,
                scan_fall=scan_fall, test_rise=a + 2, test_fall=g[-1] + 1 + 2 * s,
                done=g[-1] + 2 + 2 * s)


def edges_where(pins, name, value):
    """Edges at which a registered pin takes value (seen from the next
    cycle)."""
    cycles = sorted(pins)
    found = []
    for before, after in zip(cycles, cycles[1:]):
        if getattr(pins[after], name) == value and getattr(pins[before], name) != value:
            found.append(before)
    return found


def random_settings(rng, row):
    return dict(n=rng.randint(1, 5), l=rng.randint(row.lchain, min(row.lmax, row.lchain + 8)),
                d=rng.randint(1, 16), s=rng.randint(1, 15), p=rng.randint(1, 4),
                seed=rng.getrandbits(32) | 1)


SETTING_CASES = []
for _config in (1, 2, 4, 6):
    _rng = random.Random(_config)
    _row = tables.row(_config)
    for _ in range(10):
        SETTING_CASES.append((_config, random_settings(_rng, _row)))
SETTING_CASES += [(4, dict(n=1, l=24, d=1, s=1, p=1)), (4, dict(n=2, l=64, d=16, s=15, p=4)),
                  (2, dict(n=3, l=1, d=1, s=1, p=1)), (2, dict(n=2, l=16, d=3, s=2, p=4))]


@pytest.mark.parametrize('config,settings', SETTING_CASES)
def test_run_follows_the_edge_table(config, settings):
    a, st, pins, _ = record_run(config, **settings)
    spec = spec_edges(a, st)
    done = spec['done']
    assert done - a == bk.run_length(st.n, st.l, st.d, st.s, st.p)
    assert edges_where(pins, 'done', 1) == [done]
    assert edges_where(pins, 'test_mode', 1) == [spec['test_rise']]
    assert edges_where(pins, 'test_mode', 0) == [spec['test_fall']]
    assert edges_where(pins, 'scan_en', 1) == spec['scan_rise']
    assert edges_where(pins, 'scan_en', 0) == spec['scan_fall']

    enables = sorted(c - 1 for c, out in pins.items() if out.core_clk_en)
    assert enables == sorted([e for _, e in spec['shifts']] + spec['captures'])

    # compactor words three edges after the enable of every shift of load 2 on
    valid = sorted(c for c, out in pins.items() if out.ch_out_valid)
    assert valid == [e + 3 for k, e in spec['shifts'] if k >= 2]

    # scan_en changes at least S edges away from every pulse edge
    changes = spec['scan_rise'] + spec['scan_fall']
    for enable in enables:
        assert all(abs(change - (enable + 1)) >= st.s for change in changes)

    # chain_si changes only after a shift's enable edge
    si_changes = [c - 1 for c in sorted(pins)[1:] if pins[c].chain_si != pins[c - 1].chain_si]
    shift_edges = set(e for _, e in spec['shifts'])
    assert set(si_changes) <= shift_edges


# ----------------------------------------------------------------------------
# Independent self-test run
# ----------------------------------------------------------------------------
def ref_step(bits, poly):
    """One step on a list of 32 bits, written from the specification."""
    top = bits[31]
    return [top] + [bits[i - 1] ^ (((poly >> i) & 1) & top) for i in range(1, 32)]


def to_bits(value):
    return [(value >> i) & 1 for i in range(32)]


def to_int(bits):
    return sum(b << i for i, b in enumerate(bits))


def ref_function(op, a, b):
    return {OP_BUF: a, OP_INV: 1 - a, OP_AND: a & b, OP_OR: a | b, OP_XOR: a ^ b,
            OP_NAND: 1 - (a & b), OP_NOR: 1 - (a | b), OP_XNOR: 1 - (a ^ b)}[op]


def reference_selftest(row, core, seed, n, l, p, mask=0, faults=()):
    """Signature and compactor words of a self-test run, load by load, with
    no cycle timing: load 1 is never compacted, every later load is."""
    fault = dict(((c, i), kind) for kind, c, i in faults)
    ring = to_bits(seed)
    misr = [0] * 32
    chains = [[None] * length for length in core.lengths]
    words = []
    previous = {}
    for load in range(1, n + 2):
        unload = [[] for _ in chains]
        for _ in range(l):
            ring = ref_step(ring, row.ring_poly)
            for c, flops in enumerate(chains):
                unload[c].append(flops[-1])
                bit = 0
                for tap in row.ps[c]:
                    bit ^= ring[tap]
                chains[c] = [bit] + flops[:-1]
        if load >= 2:
            for j in range(l):
                y = 0
                for c in range(len(chains)):
                    if not (mask >> c) & 1 and unload[c][j]:
                        y ^= row.cols[c]
                words.append(y)
                misr = ref_step(misr, row.misr_poly)
                for k in range(row.k):
                    if (y >> k) & 1:
                        stages = to_bits(row.misr_in[k])
                        misr = [m ^ s for m, s in zip(misr, stages)]
        if load <= n:
            for pulse in range(1, p + 1):
                new = []
                for c, flops in enumerate(chains):
                    row_values = []
                    for i in range(len(flops)):
                        op, ac, ai, bc, bi = core.funcs[c][i]
                        value = ref_function(op, chains[ac][ai], chains[bc][bi])
                        kind = fault.get((c, i))
                        old = previous.get((c, i))
                        previous[(c, i)] = value
                        if kind == 'sa0':
                            value = 0
                        elif kind == 'sa1':
                            value = 1
                        elif kind == 'str' and pulse >= 2 and old == 0 and value == 1:
                            value = 0
                        elif kind == 'stf' and pulse >= 2 and old == 1 and value == 0:
                            value = 1
                        row_values.append(value)
                    new.append(row_values)
                chains = new
    return to_int(misr), words


def model_run(config, core, faults=(), **settings):
    sc = Scenario(config, 'compare')
    sc.use_core(core.copy())
    sc.reset()
    for fault in faults:
        sc.fault(*fault)
    sc.write_settings(**settings)
    a = sc.start()
    sc.wait_done()
    run = sc.last_run()
    words = [value for cycle, value, unknown in sc.ch_out_log if cycle > a]
    assert all(unknown == 0 for cycle, _, unknown in sc.ch_out_log)
    return run.signature[0], words


SIGNATURE_CASES = []
for _config in TEST_ROWS:
    _rng = random.Random(100 + _config)
    _row = tables.row(_config)
    for _ in range(3):
        _settings = random_settings(_rng, _row)
        _settings['mask'] = _rng.getrandbits(_row.ch) & _rng.getrandbits(_row.ch)
        SIGNATURE_CASES.append((_config, _settings))


@pytest.mark.parametrize('config,settings', SIGNATURE_CASES)
def test_signature_matches_the_load_by_load_run(config, settings):
    row = tables.row(config)
    core = standard_core(row)
    want, want_words = reference_selftest(row, core, settings['seed'], settings['n'],
                                          settings['l'], settings['p'], settings['mask'])
    got, got_words = model_run(config, core, **settings)
    assert got_words == want_words
    assert got == want


@pytest.mark.parametrize('config', TEST_ROWS)
def test_faulty_signature_matches_the_load_by_load_run(config):
    row = tables.row(config)
    core = standard_core(row)
    rng = random.Random(200 + config)
    flops = list(core.flops())
    for kind in ('sa0', 'sa1', 'str', 'stf'):
        site = flops[rng.randrange(len(flops))]
        settings = dict(n=4, l=row.lchain, d=1, s=1, p=rng.randint(1, 4), seed=row.seed)
        faults = [(kind, site[0], site[1])]
        want, _ = reference_selftest(row, core, row.seed, 4, row.lchain, settings['p'],
                                     faults=faults)
        got, _ = model_run(config, core, faults=faults, **settings)
        assert got == want, (kind, site)


@pytest.mark.parametrize('config', TEST_ROWS)
def test_reset_run_matches_the_load_by_load_run(config):
    row = tables.row(config)
    want, _ = reference_selftest(row, standard_core(row), row.seed, row.n, row.l, row.p,
                                 row.mask)
    signature, a, done = runs.reset_run(config)
    assert signature == want
    assert done - a == bk.run_length(row.n, row.l, row.d, row.s, row.p)


def test_transition_fault_needs_two_pulses():
    row = tables.row(4)
    core = standard_core(row)
    for c, i in list(core.flops())[:40]:
        for kind in ('str', 'stf'):
            faulty, _ = reference_selftest(row, core, row.seed, 3, row.l, 1,
                                           faults=[(kind, c, i)])
            good, _ = reference_selftest(row, core, row.seed, 3, row.l, 1)
            assert faulty == good
            got, _ = model_run(4, core, faults=[(kind, c, i)], n=3, p=1)
            assert got == good
