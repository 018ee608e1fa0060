# ============================================================================
# core.py : testbench scan core, its generator and core.txt
# ============================================================================
import random

# ----------------------------------------------------------------------------
# Capture functions and faults
# ----------------------------------------------------------------------------
OP_BUF = 0
OP_INV = 1
OP_AND = 2
OP_OR = 3
OP_XOR = 4
OP_NAND = 5
OP_NOR = 6
OP_XNOR = 7
OP_XSRC = 8
LOGIC_OPS = tuple(range(OP_BUF, OP_XNOR + 1))
ONE_INPUT_OPS = (OP_BUF, OP_INV)

FAULT_KINDS = ('sa0', 'sa1', 'str', 'stf')

# Flop values are 0, 1 or X (unknown).
X = 2


class CoreError(ValueError):
    pass


def _inv(a):
    return X if a == X else 1 - a


def _and(a, b):
    if a == 0 or b == 0:
        return 0
    if a == X or b == X:
        return X
    return 1


def _or(a, b):
    if a == 1 or b == 1:
        return 1
    if a == X or b == X:
        return X
    return 0


def _xor(a, b):
    if a == X or b == X:
        return X
    return a ^ b


def _table(function):
    return tuple(function(a, b) for a in (0, 1, X) for b in (0, 1, X))


# result of op for inputs a, b at index a * 3 + b
OP_TABLE = (
    _table(lambda a, b: a),
    _table(lambda a, b: _inv(a)),
    _table(_and),
    _table(_or),
    _table(_xor),
    _table(lambda a, b: _inv(_and(a, b))),
    _table(lambda a, b: _inv(_or(a, b))),
    _table(lambda a, b: _inv(_xor(a, b))),
)


# ----------------------------------------------------------------------------
# Core
# ----------------------------------------------------------------------------
class TestCore:
    """Chains of flops with one capture function each.

    ``funcs[c][i]`` is ``(op, a_chain, a_flop, b_chain, b_flop)``. Values
    start unknown, as the testbench starts the core from a random state.
    A capture sequence is the run of capture pulses since the last shift.
    """

    __test__ = False

    def __init__(self, lengths, funcs):
        if len(lengths) != len(funcs):
            raise CoreError('%d lengths for %d chains' % (len(lengths), len(funcs)))
        self.lengths = list(lengths)
        self.funcs = [list(chain) for chain in funcs]
        for chain, length in enumerate(self.lengths):
            if length < 1 or len(self.funcs[chain]) != length:
                raise CoreError('chain %d has %d flops and %d functions'
                                % (chain, length, len(self.funcs[chain])))
            for flop, func in enumerate(self.funcs[chain]):
                self._check_func(chain, flop, func)
        self.values = [[X] * length for length in self.lengths]
        self.faults = {}
        self.func_prev = {}
        self.sequence_pulse = 0
        self.shifts = 0
        self.captures = 0

    def _check_func(self, chain, flop, func):
        op, a_chain, a_flop, b_chain, b_flop = func
        if not OP_BUF <= op <= OP_XSRC:
            raise CoreError('flop (%d, %d) has op %d' % (chain, flop, op))
        for c, i in ((a_chain, a_flop), (b_chain, b_flop)):
            if not (0 <= c < len(self.lengths) and 0 <= i < self.lengths[c]):
                raise CoreError('flop (%d, %d) reads (%d, %d) outside the core'
                                % (chain, flop, c, i))

    @property
    def chains(self):
        return len(self.lengths)

    @property
    def longest(self):
        return max(self.lengths)

    def copy(self):
        return TestCore(self.lengths, self.funcs)

    def flops(self):
        for chain, length in enumerate(self.lengths):
            for flop in range(length):
                yield chain, flop

    def x_sources(self):
        return [(c, i) for c, i in self.flops() if self.funcs[c][i][0] == OP_XSRC]

    def readers(self, chain, flop):
        """Flops whose capture function reads (chain, flop)."""
        found = []
        for c, i in self.flops():
            op, ac, ai, bc, bi = self.funcs[c][i]
            if op == OP_XSRC:
                continue
            if (ac, ai) == (chain, flop) or (op not in ONE_INPUT_OPS and (bc, bi) == (chain, flop)):
                found.append((c, i))
        return found

    # ------------------------------------------------------------------------
    # Faults
    # ------------------------------------------------------------------------
    def set_fault(self, kind, chain, flop):
        if kind not in FAULT_KINDS:
            raise CoreError('fault kind %s' % kind)
        if not (0 <= chain < self.chains and 0 <= flop < self.lengths[chain]):
            raise CoreError('fault on flop (%d, %d) outside the core' % (chain, flop))
        if self.funcs[chain][flop][0] == OP_XSRC:
            raise CoreError('fault on the X source (%d, %d)' % (chain, flop))
        self.faults[(chain, flop)] = kind

    # ------------------------------------------------------------------------
    # Pulses
    # ------------------------------------------------------------------------
    def chain_out(self):
        """Scan outputs as (bits, unknown bits), chain c at bit c."""
        bits = 0
        unknown = 0
        for chain, flops in enumerate(self.values):
            v = flops[-1]
            if v == X:
                unknown |= 1 << chain
            elif v:
                bits |= 1 << chain
        return bits, unknown

    def shift(self, chain_si):
        self.shifts += 1
        self.sequence_pulse = 0
        for chain, flops in enumerate(self.values):
            flops.insert(0, (chain_si >> chain) & 1)
            flops.pop()

    def function_value(self, chain, flop):
        op, ac, ai, bc, bi = self.funcs[chain][flop]
        if op == OP_XSRC:
            return X
        return OP_TABLE[op][self.values[ac][ai] * 3 + self.values[bc][bi]]

    def capture(self):
        self.captures += 1
        self.sequence_pulse += 1
        pulse = self.sequence_pulse
        nxt = []
        for chain, flops in enumerate(self.values):
            row = []
            for flop in range(len(flops)):
                value = self.function_value(chain, flop)
                kind = self.faults.get((chain, flop))
                if kind is not None:
                    prev = self.func_prev.get((chain, flop), X)
                    self.func_prev[(chain, flop)] = value
                    if kind == 'sa0':
                        value = 0
                    elif kind == 'sa1':
                        value = 1
                    elif pulse >= 2 and kind == 'str':
                        value = _and(prev, value)
                    elif pulse >= 2 and kind == 'stf':
                        value = _or(prev, value)
                row.append(value)
            nxt.append(row)
        self.values = nxt

    # ------------------------------------------------------------------------
    # X reach
    # ------------------------------------------------------------------------
    def x_flops(self, pulses):
        """Flops that can hold an unknown value after a capture sequence of
        the given number of pulses, whatever the loaded values were. An X
        source is unknown after every pulse, and a flop whose function reads
        a flop that could be unknown before a pulse can be unknown after it."""
        unknown = set()
        for _ in range(pulses):
            nxt = set()
            for c, i in self.flops():
                op, ac, ai, bc, bi = self.funcs[c][i]
                if op == OP_XSRC:
                    nxt.add((c, i))
                elif (ac, ai) in unknown:
                    nxt.add((c, i))
                elif op not in ONE_INPUT_OPS and (bc, bi) in unknown:
                    nxt.add((c, i))
                elif self.faults.get((c, i)) in ('str', 'stf') and (c, i) in unknown:
                    nxt.add((c, i))
            unknown = nxt
        return unknown

    def x_chains(self, pulses):
        """Chains that can hold an unknown value after the last capture pulse
        of a sequence of the given length: the chains to mask."""
        return sorted(set(c for c, _ in self.x_flops(pulses)))

    # ------------------------------------------------------------------------
    # core.txt
    # ------------------------------------------------------------------------
    def lines(self):
        out = ['chains %d' % self.chains]
        for chain, length in enumerate(self.lengths):
            out.append('chain %d %d' % (chain, length))
        for c, i in self.flops():
            op, ac, ai, bc, bi = self.funcs[c][i]
            out.append('flop %d %d %d %d %d %d %d' % (c, i, op, ac, ai, bc, bi))
        return out

    def write(self, path):
        with open(path, 'w') as handle:
            handle.write('\n'.join(self.lines()) + '\n')


def read_core(path):
    chains = None
    lengths = {}
    funcs = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            try:
                values = [int(w) for w in words[1:]]
            except ValueError:
                raise CoreError('core.txt line %d not understood' % number)
            if words[0] == 'chains' and len(values) == 1:
                chains = values[0]
            elif words[0] == 'chain' and len(values) == 2:
                lengths[values[0]] = values[1]
            elif words[0] == 'flop' and len(values) == 7:
                funcs[(values[0], values[1])] = tuple(values[2:])
            else:
                raise CoreError('core.txt line %d not understood' % number)
    if chains is None or sorted(lengths) != list(range(chains)):
        raise CoreError('core.txt lacks its chains or a chain length')
    rows = []
    for c in range(chains):
        try:
            rows.append([funcs[(c, i)] for i in range(lengths[c])])
        except KeyError as missing:
            raise CoreError('core.txt has no line for flop %s' % (missing,))
    return TestCore([lengths[c] for c in range(chains)], rows)


# ----------------------------------------------------------------------------
# Generator
# ----------------------------------------------------------------------------
def standard_lengths(rng, chains, lchain):
    """Unequal lengths with the longest exactly LCHAIN, every chain one flop
    long when LCHAIN is 1."""
    if lchain == 1:
        return [1] * chains
    low = max(1, lchain // 3)
    lengths = [rng.randint(low, lchain) for _ in range(chains)]
    lengths[rng.randrange(chains)] = lchain
    if len(set(lengths)) == 1:
        lengths[(lengths.index(lchain) + 1) % chains] = low
    shortest = rng.randrange(chains)
    while lengths[shortest] == lchain and lengths.count(lchain) == 1:
        shortest = rng.randrange(chains)
    lengths[shortest] = low
    return lengths


def standard_core(row, seed=None):
    """The row's standard core: fixed seed, unequal chains, every op used,
    capture inputs drawn from several chains so that an error spreads."""
    if seed is None:
        seed = 0x1B157000 + row.config
    rng = random.Random(seed)
    lengths = standard_lengths(rng, row.ch, row.lchain)
    flops = [(c, i) for c in range(row.ch) for i in range(lengths[c])]
    ops = list(LOGIC_OPS) + [rng.choice(LOGIC_OPS) for _ in range(len(flops) - len(LOGIC_OPS))]
    rng.shuffle(ops)
    funcs = [[None] * length for length in lengths]
    for n, (c, i) in enumerate(flops):
        op = ops[n]
        a = flops[rng.randrange(len(flops))]
        # one input in four comes from the flop's own chain
        if rng.random() < 0.25:
            a = (c, rng.randrange(lengths[c]))
        b = flops[rng.randrange(len(flops))]
        if op in ONE_INPUT_OPS:
            b = (0, 0)
        funcs[c][i] = (op, a[0], a[1], b[0], b[1])
    return TestCore(lengths, funcs)


def _rewire_readers(core, source, avoid, rng):
    """Point every reader of source at a flop outside avoid."""
    pool = [f for f in core.flops() if f not in avoid]
    for c, i in core.readers(*source):
        op, ac, ai, bc, bi = core.funcs[c][i]
        if (ac, ai) == source:
            ac, ai = pool[rng.randrange(len(pool))]
        if op not in ONE_INPUT_OPS and (bc, bi) == source:
            bc, bi = pool[rng.randrange(len(pool))]
        core.funcs[c][i] = (op, ac, ai, bc, bi)


def with_x_sources(core, sources, seed=7, isolate=True):
    """A copy of core with X sources at the given flops. With isolate, no
    other flop reads an X source, so X stays in the sources' chains."""
    new = core.copy()
    rng = random.Random(seed)
    for c, i in sources:
        new.funcs[c][i] = (OP_XSRC, 0, 0, 0, 0)
    if isolate:
        for source in sources:
            _rewire_readers(new, source, set(sources), rng)
    return new


def with_x_spread(core, source, target, seed=11):
    """A copy of core with an X source at source, read only by target
    through a BUF. At P of 2 or more the X reaches target's chain, and no
    other flop reads target, so nothing else picks it up at a third pulse."""
    if source[0] == target[0]:
        raise CoreError('the X spread needs two chains')
    new = with_x_sources(core, [source], seed=seed, isolate=True)
    new.funcs[target[0]][target[1]] = (OP_BUF, source[0], source[1], 0, 0)
    rng = random.Random(seed + 1)
    _rewire_readers(new, target, {source, target}, rng)
    return new
