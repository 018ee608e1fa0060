# ============================================================================
# gf2.py : ring generator, phase shifter, compactor and MISR steps
# ============================================================================
WIDTH = 32
MASK32 = (1 << WIDTH) - 1


def parity(value):
    return bin(value).count('1') & 1


# ----------------------------------------------------------------------------
# Ring generator
# ----------------------------------------------------------------------------
def ring_step(state, poly, inj=(), word=0):
    """One internal-XOR step, then the channel word injected at its taps."""
    top = (state >> (WIDTH - 1)) & 1
    state = ((state << 1) & MASK32) ^ (poly if top else 0)
    for channel, tap in enumerate(inj):
        if (word >> channel) & 1:
            state ^= 1 << tap
    return state


def phase_shift(state, ps):
    """Chain input bits of a ring state, chain c at bit c."""
    bits = 0
    for chain, taps in enumerate(ps):
        bit = 0
        for tap in taps:
            bit ^= (state >> tap) & 1
        bits |= bit << chain
    return bits


# ----------------------------------------------------------------------------
# Compactor
# ----------------------------------------------------------------------------
def compact(outputs, unknown, mask, cols):
    """Compactor value and unknown mask of chain output bits. A masked chain
    gives 0 even when its output is unknown."""
    value = 0
    xmask = 0
    live = ~mask
    for chain, col in enumerate(cols):
        if not (live >> chain) & 1:
            continue
        if (unknown >> chain) & 1:
            xmask |= col
        elif (outputs >> chain) & 1:
            value ^= col
    return value & ~xmask, xmask


# ----------------------------------------------------------------------------
# MISR
# ----------------------------------------------------------------------------
def misr_update(state, unknown, poly, misr_in, word, word_unknown=0):
    """One MISR update with compactor output word. Unknown bits travel with
    the state: an unknown top stage makes every feedback stage unknown."""
    top = (state >> (WIDTH - 1)) & 1
    top_x = (unknown >> (WIDTH - 1)) & 1
    nxt = ((state << 1) & MASK32) ^ (poly if top else 0)
    nxt_x = ((unknown << 1) & MASK32) | (poly if top_x else 0)
    for k, stages in enumerate(misr_in):
        if (word_unknown >> k) & 1:
            nxt_x |= stages
        elif (word >> k) & 1:
            nxt ^= stages
    return nxt & ~nxt_x, nxt_x
