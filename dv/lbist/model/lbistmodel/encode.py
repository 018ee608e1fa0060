# ============================================================================
# encode.py : test cube encoding for the compression decompressor
# ============================================================================
"""Channel words of a compression load that place a test cube in the chains.

A load starts from the zero ring state and takes I initialization words and
then L shift words. Every chain bit is therefore a linear function over GF(2)
of the E * (I + L) channel bits of the load. The encoder follows the ring
symbolically, each state bit as a Python int whose bit j * E + e is channel e
of word j, and solves the care bits by Gaussian elimination. Free channel
bits take values from the caller's generator.

    encoder = Encoder(row, init_words, load_len, lengths)
    words = encoder.encode({(chain, flop): value, ...}, rng)

``row`` needs ``e``, ``ring_poly``, ``inj`` and ``ps`` (a row of
``lbistmodel.tables``). ``words`` is a list of I + L ints of E bits, or None
when the cube has no solution.
"""
import random

RING_W = 32
RING_MASK = (1 << RING_W) - 1


class Encoder:

    def __init__(self, row, init_words, load_len, lengths):
        if load_len < 1:
            raise ValueError('a load needs at least one shift word')
        if len(lengths) != len(row.ps):
            raise ValueError('%d chain lengths for %d chains' % (len(lengths), len(row.ps)))
        for chain, length in enumerate(lengths):
            if not 1 <= length <= load_len:
                raise ValueError('chain %d has %d flops, load has %d shifts'
                                 % (chain, length, load_len))
        self.e = row.e
        self.ring_poly = row.ring_poly
        self.inj = list(row.inj)
        self.ps = [tuple(taps) for taps in row.ps]
        self.init_words = init_words
        self.load_len = load_len
        self.lengths = list(lengths)
        self.num_vars = self.e * (init_words + load_len)
        self.shift_states = self._symbolic_load()

    # ------------------------------------------------------------------------
    # Symbolic ring
    # ------------------------------------------------------------------------
    def _step(self, state, word_index):
        top = state[RING_W - 1]
        nxt = [top] + [state[i - 1] ^ (top if (self.ring_poly >> i) & 1 else 0)
                       for i in range(1, RING_W)]
        for channel, tap in enumerate(self.inj):
            nxt[tap] ^= 1 << (word_index * self.e + channel)
        return nxt

    def _symbolic_load(self):
        state = [0] * RING_W
        for word_index in range(self.init_words):
            state = self._step(state, word_index)
        shift_states = []
        for shift in range(self.load_len):
            state = self._step(state, self.init_words + shift)
            shift_states.append(state)
        return shift_states

    def chain_bit(self, chain, shift):
        """Variables whose XOR is chain input ``chain`` at shift ``shift``."""
        state = self.shift_states[shift]
        a, b, c = self.ps[chain]
        return state[a] ^ state[b] ^ state[c]

    def flop_equation(self, chain, flop):
        if not 0 <= flop < self.lengths[chain]:
            raise ValueError('chain %d has no flop %d' % (chain, flop))
        return self.chain_bit(chain, self.load_len - 1 - flop)

    # ------------------------------------------------------------------------
    # Solver
    # ------------------------------------------------------------------------
    def solve(self, cube):
        """Reduced equations of the cube keyed by pivot variable, or None.
        The value of an equation sits in bit num_vars."""
        value_bit = 1 << self.num_vars
        pivots = {}
        for (chain, flop), value in cube.items():
            equation = self.flop_equation(chain, flop) | (value_bit if value else 0)
            while True:
                variables = equation & (value_bit - 1)
                if not variables:
                    if equation:
                        return None
                    break
                pivot = variables.bit_length() - 1
                if pivot not in pivots:
                    pivots[pivot] = equation
                    break
                equation ^= pivots[pivot]
        return pivots

    def encode(self, cube, rng=None):
        if rng is None:
            rng = random.Random(0)
        pivots = self.solve(cube)
        if pivots is None:
            return None
        value_bit = 1 << self.num_vars
        free = rng.getrandbits(self.num_vars) if self.num_vars else 0
        for pivot in pivots:
            free &= ~(1 << pivot)

        # Every other variable of a pivot row lies below its pivot, so
        # solving in rising pivot order sees only settled variables.
        solution = free
        for pivot in sorted(pivots):
            equation = pivots[pivot]
            rest = equation & (value_bit - 1) & ~(1 << pivot)
            bit = (1 if equation & value_bit else 0) ^ ((rest & solution).bit_count() & 1)
            solution |= bit << pivot

        mask = (1 << self.e) - 1
        return [(solution >> (word * self.e)) & mask
                for word in range(self.init_words + self.load_len)]


def encode(row, init_words, load_len, lengths, cube, rng=None):
    """Channel words for one cube, or None when it does not encode."""
    return Encoder(row, init_words, load_len, lengths).encode(cube, rng)


# ----------------------------------------------------------------------------
# Concrete load
# ----------------------------------------------------------------------------
def ring_step(row, state, word):
    top = state >> (RING_W - 1)
    state = ((state << 1) & RING_MASK) ^ ((row.ring_poly & ~1) if top else 0) ^ top
    for channel, tap in enumerate(row.inj):
        if (word >> channel) & 1:
            state ^= 1 << tap
    return state


def shift_states(row, init_words, words):
    """Ring states after each shift word's step, from the zero state."""
    state = 0
    states = []
    for index, word in enumerate(words):
        state = ring_step(row, state, word)
        if index >= init_words:
            states.append(state)
    return states


def cube_holds(row, init_words, load_len, words, cube):
    """True if the words place every care bit of the cube."""
    if len(words) != init_words + load_len:
        return False
    states = shift_states(row, init_words, words)
    for (chain, flop), value in cube.items():
        state = states[load_len - 1 - flop]
        bit = 0
        for tap in row.ps[chain]:
            bit ^= (state >> tap) & 1
        if bit != value:
            return False
    return True
