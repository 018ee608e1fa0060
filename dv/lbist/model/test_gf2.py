# ============================================================================
# test_gf2.py : ring, MISR, phase shifter and compactor against GF(2) algebra
# ============================================================================
import itertools
import random

import numpy as np
import pytest

from lbistmodel import gf2, tables

TEST_ROWS = (1, 2, 3, 4, 5, 6)
ALL_ROWS = (0,) + TEST_ROWS
# prime factors of 2^32 - 1
ORDER = (1 << 32) - 1
ORDER_PRIMES = (3, 5, 17, 257, 65537)


# ----------------------------------------------------------------------------
# Matrices over GF(2)
# ----------------------------------------------------------------------------
def companion(poly):
    """Step matrix of the specification's equations: s'[0] = s[31],
    s'[i] = s[i-1] ^ (poly[i] & s[31])."""
    a = np.zeros((32, 32), dtype=np.uint8)
    a[0, 31] = 1
    for i in range(1, 32):
        a[i, i - 1] = 1
        a[i, 31] ^= (poly >> i) & 1
    return a


def matmul(a, b):
    return (a.astype(np.int64) @ b.astype(np.int64) % 2).astype(np.uint8)


def matpow(a, n):
    result = np.eye(a.shape[0], dtype=np.uint8)
    base = a.copy()
    while n:
        if n & 1:
            result = matmul(result, base)
        base = matmul(base, base)
        n >>= 1
    return result


def to_vec(value):
    return np.array([(value >> i) & 1 for i in range(32)], dtype=np.uint8)


def from_vec(vec):
    return sum(int(b) << i for i, b in enumerate(vec))


def apply(a, value):
    return from_vec(a.astype(np.int64) @ to_vec(value).astype(np.int64) % 2)


# ----------------------------------------------------------------------------
# Ring generator
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('config', ALL_ROWS)
def test_ring_step_is_the_companion_matrix(config):
    row = tables.row(config)
    a = companion(row.ring_poly)
    rng = random.Random(config)
    for _ in range(200):
        state = rng.getrandbits(32)
        assert gf2.ring_step(state, row.ring_poly) == apply(a, state)


@pytest.mark.parametrize('config', ALL_ROWS)
def test_ring_steps_match_matrix_powers(config):
    row = tables.row(config)
    a = companion(row.ring_poly)
    state = tables.row(config).seed
    expected = {n: apply(matpow(a, n), state) for n in (1, 7, 64, 1000, 4097)}
    value = state
    for n in range(1, max(expected) + 1):
        value = gf2.ring_step(value, row.ring_poly)
        if n in expected:
            assert value == expected[n], n


@pytest.mark.parametrize('config', ALL_ROWS)
def test_ring_and_misr_have_full_period(config):
    row = tables.row(config)
    for poly in (row.ring_poly, row.misr_poly):
        a = companion(poly)
        assert np.array_equal(matpow(a, ORDER), np.eye(32, dtype=np.uint8))
        for prime in ORDER_PRIMES:
            assert not np.array_equal(matpow(a, ORDER // prime), np.eye(32, dtype=np.uint8))


@pytest.mark.parametrize('config', ALL_ROWS)
def test_injection_adds_the_word_at_its_taps(config):
    row = tables.row(config)
    taps = [(e * 32) // row.e for e in range(row.e)]
    assert row.inj == taps
    a = companion(row.ring_poly)
    rng = random.Random(config + 100)
    for _ in range(200):
        state = rng.getrandbits(32)
        word = rng.getrandbits(row.e)
        injected = 0
        for e, tap in enumerate(taps):
            injected ^= ((word >> e) & 1) << tap
        assert gf2.ring_step(state, row.ring_poly, row.inj, word) == apply(a, state) ^ injected


@pytest.mark.parametrize('config', ALL_ROWS)
def test_phase_shifter_xors_three_taps(config):
    row = tables.row(config)
    rng = random.Random(config + 200)
    for _ in range(50):
        state = rng.getrandbits(32)
        bits = gf2.phase_shift(state, row.ps)
        for chain, taps in enumerate(row.ps):
            mask = sum(1 << t for t in taps)
            assert (bits >> chain) & 1 == bin(state & mask).count('1') % 2


# ----------------------------------------------------------------------------
# MISR
# ----------------------------------------------------------------------------
def misr_input_matrix(row):
    b = np.zeros((32, row.k), dtype=np.uint8)
    for k, stages in enumerate(row.misr_in):
        b[:, k] = to_vec(stages)
    return b


@pytest.mark.parametrize('config', ALL_ROWS)
def test_misr_update_is_linear(config):
    row = tables.row(config)
    a = companion(row.misr_poly)
    b = misr_input_matrix(row)
    rng = random.Random(config + 300)
    for _ in range(200):
        state = rng.getrandbits(32)
        word = rng.getrandbits(row.k)
        want = (a.astype(np.int64) @ to_vec(state).astype(np.int64)
                + b.astype(np.int64) @ np.array([(word >> k) & 1 for k in range(row.k)])) % 2
        assert gf2.misr_update(state, 0, row.misr_poly, row.misr_in, word) == (from_vec(want), 0)


@pytest.mark.parametrize('config', TEST_ROWS)
def test_misr_unknown_bits_follow_dependencies(config):
    """A stage is unknown after an update exactly when the matrices make it
    depend on an unknown stage or an unknown compactor bit."""
    row = tables.row(config)
    a = companion(row.misr_poly)
    b = misr_input_matrix(row)
    rng = random.Random(config + 400)
    for _ in range(200):
        state = rng.getrandbits(32)
        unknown = rng.getrandbits(32) & rng.getrandbits(32) & rng.getrandbits(32)
        word = rng.getrandbits(row.k)
        word_x = rng.getrandbits(row.k) & rng.getrandbits(row.k)
        dep = (a.astype(np.int64) @ to_vec(unknown).astype(np.int64)
               + b.astype(np.int64) @ np.array([(word_x >> k) & 1 for k in range(row.k)]))
        want_x = from_vec((dep > 0).astype(np.uint8))
        value, value_x = gf2.misr_update(state, unknown, row.misr_poly, row.misr_in, word, word_x)
        assert value_x == want_x
        # the known stages equal the update with the unknown inputs at 0 and
        # at any other value
        for _ in range(3):
            fill = rng.getrandbits(32) & unknown
            fill_word = rng.getrandbits(row.k) & word_x
            other, _ = gf2.misr_update(state ^ fill, 0, row.misr_poly, row.misr_in,
                                       (word & ~word_x) | fill_word)
            assert other & ~want_x == value


@pytest.mark.parametrize('config', TEST_ROWS)
def test_two_chain_errors_never_cancel(config):
    """One error in chain c and one in chain c' up to LMAX shifts later,
    run through the model's compactor and MISR, change the signature."""
    row = tables.row(config)
    rng = random.Random(config + 500)
    pairs = list(itertools.permutations(range(row.ch), 2))
    if len(pairs) > 400:
        pairs = rng.sample(pairs, 400)
    for first, second in pairs:
        distance = rng.randrange(row.lmax + 1)
        tail = rng.randrange(4)
        state_x = 0
        state = 0
        words = [0] * (distance + 1 + tail)
        words[0] ^= gf2.compact(1 << first, 0, 0, row.cols)[0]
        words[distance] ^= gf2.compact(1 << second, 0, 0, row.cols)[0]
        for word in words:
            state, state_x = gf2.misr_update(state, state_x, row.misr_poly, row.misr_in, word)
        assert state != 0, (first, second, distance)


# ----------------------------------------------------------------------------
# Compactor
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('config', ALL_ROWS)
def test_compactor_columns(config):
    row = tables.row(config)
    assert row.ch <= 1 << (row.k - 1)
    assert len(set(row.cols)) == row.ch
    weights = [bin(col).count('1') for col in row.cols]
    assert all(w % 2 == 1 for w in weights)
    assert all(col >> row.k == 0 for col in row.cols)
    assert weights == sorted(weights)
    assert row.cols[:row.k] == [1 << k for k in range(row.k)]


@pytest.mark.parametrize('config', TEST_ROWS)
def test_compactor_sees_one_two_and_odd_failing_chains(config):
    row = tables.row(config)
    rng = random.Random(config + 600)
    good = rng.getrandbits(row.ch)
    base = gf2.compact(good, 0, 0, row.cols)[0]
    for chain in range(row.ch):
        assert gf2.compact(good ^ (1 << chain), 0, 0, row.cols)[0] != base
    for first, second in itertools.combinations(range(row.ch), 2):
        errors = (1 << first) | (1 << second)
        assert gf2.compact(good ^ errors, 0, 0, row.cols)[0] != base
    for _ in range(300):
        count = rng.choice([c for c in range(1, row.ch + 1, 2)])
        errors = sum(1 << c for c in rng.sample(range(row.ch), count))
        assert gf2.compact(good ^ errors, 0, 0, row.cols)[0] != base


@pytest.mark.parametrize('config', TEST_ROWS)
def test_compactor_mask_and_unknown_outputs(config):
    row = tables.row(config)
    rng = random.Random(config + 700)
    for _ in range(100):
        outputs = rng.getrandbits(row.ch)
        unknown = rng.getrandbits(row.ch) & rng.getrandbits(row.ch)
        mask = rng.getrandbits(row.ch)
        value, value_x = gf2.compact(outputs, unknown, mask, row.cols)
        want = 0
        want_x = 0
        for chain in range(row.ch):
            if (mask >> chain) & 1:
                continue
            if (unknown >> chain) & 1:
                want_x |= row.cols[chain]
            elif (outputs >> chain) & 1:
                want ^= row.cols[chain]
        assert value_x == want_x
        assert value == want & ~want_x
