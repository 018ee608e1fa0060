# ============================================================================
# misr.py : 72-bit signature register, forward and inverse steps
# ============================================================================
MISR_BITS = 72
MISR_FULL = (1 << MISR_BITS) - 1

# low terms of x^72 + x^66 + x^25 + x^19 + 1
MISR_POLY = (1 << 66) | (1 << 25) | (1 << 19) | 1


def forward(state, word):
    feedback = MISR_POLY if (state >> (MISR_BITS - 1)) & 1 else 0
    return (((state << 1) & MISR_FULL) ^ feedback ^ word) & MISR_FULL


def inverse(state, word):
    shifted = (state ^ word) & MISR_FULL
    top = shifted & 1
    if top:
        shifted ^= MISR_POLY
    return (shifted >> 1) | (top << (MISR_BITS - 1))


def compact(words, start=0):
    state = start
    for word in words:
        state = forward(state, word)
    return state


def uncompact(words, start):
    """Inverse steps over words in the order given."""
    state = start
    for word in words:
        state = inverse(state, word)
    return state
