# ============================================================================
# test_encode.py : test cube encoder against a bit-level decompressor
# ============================================================================
import random

import pytest

from lbistmodel import tables
from lbistmodel.encode import Encoder, encode

ROWS = {
    'MINIMAL': 1,
    'ONEFLOP': 2,
    'LARGE': 3,
    'SMALL': 4,
    'E1': 5,
    'E8': 6,
    'PROD': 0,
}


# ----------------------------------------------------------------------------
# Bit-level decompressor and chains
# ----------------------------------------------------------------------------
class Decompressor:
    """Ring generator, phase shifter and scan chains, one bit per list item."""

    def __init__(self, row, lengths, power_up):
        self.row = row
        self.poly = [(row.ring_poly >> i) & 1 for i in range(32)]
        self.taps = [e * 32 // row.e for e in range(row.e)]
        self.state = [0] * 32
        self.chains = [list(bits) for bits in power_up]
        assert [len(bits) for bits in self.chains] == list(lengths)

    def step(self, word):
        s = self.state
        nxt = [s[31]] + [s[i - 1] ^ (self.poly[i] & s[31]) for i in range(1, 32)]
        for channel in range(self.row.e):
            nxt[self.taps[channel]] ^= (word >> channel) & 1
        self.state = nxt

    def shift(self):
        for chain, bits in enumerate(self.chains):
            scan_in = 0
            for tap in self.row.ps[chain]:
                scan_in ^= self.state[tap]
            bits.insert(0, scan_in)
            bits.pop()

    def load(self, init_words, words):
        self.state = [0] * 32
        for index, word in enumerate(words):
            self.step(word)
            if index >= init_words:
                self.shift()
        return self.chains


def run_load(row, lengths, init_words, words, rng):
    power_up = [[rng.getrandbits(1) for _ in range(length)] for length in lengths]
    return Decompressor(row, lengths, power_up).load(init_words, words)


def chain_lengths(row, rng):
    lengths = [rng.randint(1, row.lchain) for _ in range(row.ch)]
    lengths[rng.randrange(row.ch)] = row.lchain
    return lengths


def cells_of(lengths):
    return [(chain, flop) for chain, length in enumerate(lengths) for flop in range(length)]


def gf2_rank(vectors):
    pivots = {}
    for vector in vectors:
        while vector:
            top = vector.bit_length() - 1
            if top not in pivots:
                pivots[top] = vector
                break
            vector ^= pivots[top]
    return len(pivots)


# ----------------------------------------------------------------------------
# Tables as the specification fixes them
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('name', sorted(ROWS))
def test_injection_taps(name):
    row = tables.row(ROWS[name])
    assert row.inj == [e * 32 // row.e for e in range(row.e)]
    assert row.ring_poly & 1
    assert all(0 <= tap < 32 for taps in row.ps for tap in taps)


# ----------------------------------------------------------------------------
# Cubes taken from a random load always encode
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('name', sorted(ROWS))
def test_consistent_cubes_land(name):
    row = tables.row(ROWS[name])
    rng = random.Random(ROWS[name] * 101 + 7)
    checked = 0
    for trial in range(4 if name in ('PROD', 'LARGE') else 12):
        lengths = chain_lengths(row, rng)
        load_len = rng.randint(row.lchain, min(row.lmax, 2 * row.lchain + 8))
        init_words = rng.choice([0, row.i, 15, rng.randint(0, 15)])
        total = init_words + load_len
        reference = [rng.getrandbits(row.e) for _ in range(total)]
        content = run_load(row, lengths, init_words, reference, rng)

        cells = cells_of(lengths)
        care = rng.randint(1, min(len(cells), max(1, row.e * total // 2)))
        cube = dict((cell, content[cell[0]][cell[1]]) for cell in rng.sample(cells, care))

        words = encode(row, init_words, load_len, lengths, cube, random.Random(trial))
        assert words is not None, 'a cube read from a real load did not encode'
        assert len(words) == total
        assert all(0 <= word < (1 << row.e) for word in words)
        placed = run_load(row, lengths, init_words, words, rng)
        for (chain, flop), value in cube.items():
            assert placed[chain][flop] == value, \
                'chain %d flop %d: %d, cube %d' % (chain, flop, placed[chain][flop], value)
        checked += len(cube)
    assert checked > 0


# ----------------------------------------------------------------------------
# Random cubes: every encoded one lands
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('name', ['MINIMAL', 'E1', 'ONEFLOP', 'SMALL', 'PROD', 'E8'])
def test_random_cubes_land(name):
    row = tables.row(ROWS[name])
    rng = random.Random(ROWS[name] * 31 + 3)
    lengths = chain_lengths(row, rng)
    load_len = row.lchain
    init_words = row.i
    encoder = Encoder(row, init_words, load_len, lengths)
    cells = cells_of(lengths)
    care = max(1, min(len(cells) // 50, encoder.num_vars // 4))
    encoded = 0
    for trial in range(3 if name == 'PROD' else 10):
        cube = dict((cell, rng.getrandbits(1)) for cell in rng.sample(cells, care))
        words = encoder.encode(cube, random.Random(trial))
        if words is None:
            continue
        placed = run_load(row, lengths, init_words, words, rng)
        assert all(placed[c][f] == v for (c, f), v in cube.items())
        encoded += 1
    assert encoded > 0, 'no random cube encoded'


def test_free_bits_follow_the_generator():
    row = tables.row(ROWS['SMALL'])
    lengths = [row.lchain] * row.ch
    cube = {(0, 0): 1, (3, 5): 0, (15, 23): 1}
    first = encode(row, row.i, row.lchain, lengths, cube, random.Random(1))
    again = encode(row, row.i, row.lchain, lengths, cube, random.Random(1))
    other = encode(row, row.i, row.lchain, lengths, cube, random.Random(2))
    assert first == again
    assert first != other
    for words in (first, other):
        placed = run_load(row, lengths, row.i, words, random.Random(0))
        assert all(placed[c][f] == v for (c, f), v in cube.items())


# ----------------------------------------------------------------------------
# Cubes with more care bits than channel bits
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('name,init_words', [('MINIMAL', 0), ('E8', 0), ('E1', 2)])
def test_overdetermined_cube_refused(name, init_words):
    """Every flop is a care bit and one of them is flipped. The flipped flop
    is one whose value the other care bits already fix, so no words exist."""
    row = tables.row(ROWS[name])
    rng = random.Random(ROWS[name] + 500)
    lengths = [row.lchain] * row.ch
    load_len = row.lchain
    total = init_words + load_len
    num_vars = row.e * total
    cells = cells_of(lengths)
    assert len(cells) > num_vars

    # Each cell's channel bits, from one load per channel bit
    response = dict((cell, 0) for cell in cells)
    for var in range(num_vars):
        words = [0] * total
        words[var // row.e] = 1 << (var % row.e)
        content = run_load(row, lengths, init_words, words, rng)
        for chain, flop in cells:
            response[(chain, flop)] |= content[chain][flop] << var
    # A zero start state makes the load linear in the words, so the
    # response also predicts a load with several bits set.
    words = [rng.getrandbits(row.e) for _ in range(total)]
    content = run_load(row, lengths, init_words, words, rng)
    solution = sum(((words[v // row.e] >> (v % row.e)) & 1) << v for v in range(num_vars))
    for chain, flop in cells:
        assert content[chain][flop] == (response[(chain, flop)] & solution).bit_count() & 1

    full_rank = gf2_rank(response.values())
    fixed = None
    for cell in cells:
        others = [response[c] for c in cells if c != cell]
        if gf2_rank(others) == full_rank:
            fixed = cell
            break
    assert fixed is not None

    cube = dict((cell, content[cell[0]][cell[1]]) for cell in cells)
    assert encode(row, init_words, load_len, lengths, cube, random.Random(0)) is not None
    cube[fixed] ^= 1
    assert encode(row, init_words, load_len, lengths, cube, random.Random(0)) is None


def test_flop_outside_chain_refused():
    row = tables.row(ROWS['SMALL'])
    lengths = [row.lchain] * row.ch
    lengths[2] = 5
    encoder = Encoder(row, row.i, row.lchain, lengths)
    with pytest.raises(ValueError):
        encoder.encode({(2, 5): 1})
    with pytest.raises(ValueError):
        Encoder(row, row.i, 4, lengths)
