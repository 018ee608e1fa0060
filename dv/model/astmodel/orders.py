# ============================================================================
# orders.py : address order sequences
# ============================================================================
import re
from functools import lru_cache

import numpy as np

from .config import REPO_ROOT

RULE_TABLE_FILE = REPO_ROOT / "rtl" / "ast_ca_rules.vh"

ORDER_LINEAR = 0
ORDER_ROWFAST = 1
ORDER_COMPLEMENT = 2
ORDER_POW2 = 3
ORDER_GRAY = 4
ORDER_AUTOMATON = 5
ORDER_LOOPVAR = 7


class PendingSpec(NotImplementedError):
    """Raised when the automaton rule table is missing from the repository."""


# ----------------------------------------------------------------------------
# Hybrid rule-90/150 automaton
# ----------------------------------------------------------------------------
_RULE_RE = re.compile(r"5'd(\d+):\s*ast_ca_rule\s*=\s*16'h([0-9a-fA-F]+)\s*;")
_LAST_RE = re.compile(r"5'd(\d+):\s*ast_ca_last\s*=\s*16'h([0-9a-fA-F]+)\s*;")


@lru_cache(maxsize=None)
def _table(pattern):
    if not RULE_TABLE_FILE.exists():
        raise PendingSpec("the automaton rule vector table is not in the repository")
    text = RULE_TABLE_FILE.read_text()
    return {int(width): int(value, 16) for width, value in pattern.findall(text)}


def ca_rule(width):
    table = _table(_RULE_RE)
    if width not in table:
        raise PendingSpec(f"no rule vector for width {width}")
    return table[width]


def ca_table_last(width):
    return _table(_LAST_RE)[width]


def ca_step(state, width, rule=None):
    if rule is None:
        rule = ca_rule(width)
    full = (1 << width) - 1
    return ((state << 1) ^ (state >> 1) ^ (rule & state)) & full


def ca_states(width):
    """Seed first, then forward steps until the seed comes back."""
    rule = ca_rule(width)
    states = [1]
    state = ca_step(1, width, rule)
    while state != 1:
        if state == 0 or len(states) >= (1 << width):
            raise ValueError(f"rule vector of width {width} is not maximal")
        states.append(state)
        state = ca_step(state, width, rule)
    if len(states) != (1 << width) - 1:
        raise ValueError(f"rule vector of width {width} is not maximal")
    return states


def cell_to_address_bit(address_bits, column_bits):
    """Even cells take row bits and odd cells column bits, lowest first."""
    rows = list(range(column_bits, address_bits))
    columns = list(range(column_bits))
    mapping = []
    for cell in range(address_bits):
        first, second = (rows, columns) if cell % 2 == 0 else (columns, rows)
        mapping.append(first.pop(0) if first else second.pop(0))
    return mapping


def _is_power_of_two(value):
    return value > 0 and value & (value - 1) == 0


def up_sequence(order, rows, cmux, step_log2=0):
    words = rows * cmux
    column_bits = cmux.bit_length() - 1

    if order == ORDER_LINEAR:
        return np.arange(words, dtype=np.int64)

    if order == ORDER_ROWFAST:
        row = np.tile(np.arange(rows, dtype=np.int64), cmux)
        column = np.repeat(np.arange(cmux, dtype=np.int64), rows)
        return (row << column_bits) | column

    if order == ORDER_COMPLEMENT:
        low = np.arange(words, dtype=np.int64)
        high = words - 1 - low
        sequence = np.empty(words, dtype=np.int64)
        sequence[0::2] = low[: (words + 1) // 2]
        sequence[1::2] = high[: words // 2]
        return sequence

    if order == ORDER_POW2:
        stride = 1 << step_log2
        parts = [np.arange(residue, words, stride, dtype=np.int64) for residue in range(min(stride, words))]
        return np.concatenate(parts)

    if order == ORDER_GRAY:
        if not _is_power_of_two(rows):
            raise ValueError("Gray order needs a power-of-two row count")
        value = np.arange(words, dtype=np.int64)
        return value ^ (value >> 1)

    if order == ORDER_AUTOMATON:
        if not _is_power_of_two(rows):
            raise ValueError("automaton order needs a power-of-two row count")
        address_bits = words.bit_length() - 1
        mapping = cell_to_address_bit(address_bits, column_bits)
        visit = [0]
        for state in ca_states(address_bits):
            address = 0
            for cell, bit in enumerate(mapping):
                address |= ((state >> cell) & 1) << bit
            visit.append(address)
        return np.array(visit, dtype=np.int64)

    raise ValueError(f"order code {order} has no sequence")


def sequence(order, rows, cmux, down, step_log2=0):
    up = up_sequence(order, rows, cmux, step_log2)
    return up[::-1].copy() if down else up
