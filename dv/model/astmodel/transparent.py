# ============================================================================
# transparent.py : transparent slice test with signature prediction
# ============================================================================
from dataclasses import dataclass, field

import numpy as np

from .capture import Record
from .config import DATA_BITS
from .data import bits_to_int, int_to_bits
from .misr import compact, inverse
from .orders import ORDER_AUTOMATON, ORDER_COMPLEMENT, ORDER_GRAY, ORDER_LINEAR, sequence
from .program import KIND_ELEMENT, live_entries
from .rom import ROM

WRITE_LAG = 8
SIZE_CODES = range(0, 5)
TRANSPARENT_ORDERS = (ORDER_LINEAR, ORDER_COMPLEMENT, ORDER_GRAY, ORDER_AUTOMATON)
ENABLE_ALL = np.ones(DATA_BITS, dtype=np.uint8)


# ----------------------------------------------------------------------------
# Register fields
# ----------------------------------------------------------------------------
def slice_port(tr_ctrl):
    return tr_ctrl & 0x7


def slice_size(tr_ctrl):
    return 16 << ((tr_ctrl >> 4) & 0x7)


def slice_base(tr_base, size):
    return tr_base & 0xFFFF & ~(size - 1)


def next_base(base, size, words):
    """TR_BASE after a completed run: the next slice, or 0 when it would pass WORDS."""
    following = base + size
    return following if following + size <= words else 0


def slice_rules_broken(registers, cluster):
    """Rules of the transparent form that need the geometry or TR_CTRL."""
    entries = live_entries(registers)
    if any(entry.kind == KIND_ELEMENT and entry.order not in TRANSPARENT_ORDERS for entry in entries):
        return True
    port = slice_port(registers.tr_ctrl)
    # A port number beyond the cluster has no words, so it is taken as too small.
    words = cluster.ports[port].words if port < len(cluster.ports) else 0
    code = (registers.tr_ctrl >> 4) & 0x7
    if code not in SIZE_CODES:
        return True
    size = slice_size(registers.tr_ctrl)
    return size > words or slice_base(registers.tr_base, size) + size > words


# ----------------------------------------------------------------------------
# Issue schedule
# ----------------------------------------------------------------------------
def element_schedule(size, has_write, lag=WRITE_LAG):
    """(is_read, visit index) in issue order for one element."""
    if not has_write:
        return [(True, index) for index in range(size)]
    ops = [(True, index) for index in range(lag)]
    for index in range(lag, size):
        ops.append((False, index - lag))
        ops.append((True, index))
    ops += [(False, index) for index in range(size - lag, size)]
    return ops


def ops_per_address(registers):
    return sum(len(ROM[entry.rom]) for entry in live_entries(registers))


def hold_window(size, k, group_latency):
    """r - g of a transparent run."""
    return size + k * size + group_latency + 4


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
@dataclass
class TransparentResult:
    records: list
    mismatch: bool
    misr: int
    window: int
    base: int
    next_base: int
    predicted: tuple
    trace: list = field(default_factory=list)    # (is_read, address, data) in issue order


def run_transparent(registers, cluster, sram, group_latency):
    size = slice_size(registers.tr_ctrl)
    port = slice_port(registers.tr_ctrl)
    width = cluster.ports[port].width
    width_mask = (1 << width) - 1
    base = slice_base(registers.tr_base, size)
    entries = live_entries(registers)
    order = entries[0].order
    up = [base + int(offset) for offset in sequence(order, size, 1, 0)]

    trace = []
    number = 0

    # prediction pass
    content = []
    for address in up:
        word = bits_to_int(sram.read(address))
        trace.append((True, address, word))
        content.append(word)
        number += 1
    predicted = (compact(content), compact([word ^ width_mask for word in content]))

    records = []
    mismatch = False
    state = 0
    for entry in entries:
        ops = ROM[entry.rom]
        read_polarity = ops[0].pa
        has_write = len(ops) == 2
        invert = width_mask if has_write and ops[1].pa != read_polarity else 0
        visit = up[::-1] if entry.down else up
        read_data = {}
        last_read = None
        for is_read, index in element_schedule(size, has_write):
            address = visit[index]
            if is_read:
                word = bits_to_int(sram.read(address))
                read_data[index] = word
                last_read = number
                trace.append((True, address, word))
            else:
                word = read_data[index] ^ invert
                sram.write(address, int_to_bits(word), ENABLE_ALL)
                trace.append((False, address, word))
            number += 1

        words = [read_data[index] for index in range(size)]
        if entry.down:
            state = predicted[read_polarity]
            for word in words:
                state = inverse(state, word)
            expected = 0
        else:
            state = compact(words)
            expected = predicted[read_polarity]
        if state != expected:
            mismatch = True
            records.append(Record(port=port, address=base, bits=state ^ expected, entry=entry.index,
                                  op_index=0, loop0=0, loop1=0, op_number=last_read))

    k = sum(len(ROM[entry.rom]) for entry in entries)
    return TransparentResult(
        records=records,
        mismatch=mismatch,
        misr=state,
        window=hold_window(size, k, group_latency),
        base=base,
        next_base=next_base(base, size, cluster.ports[port].words),
        predicted=predicted,
        trace=trace,
    )


def transparent_lines(result, port_group):
    """Expected log of an accepted transparent run with a granted hold."""
    lines = [record.line() for record in result.records]
    lines.append(f"end {int(not result.mismatch)} 0 0 0")
    lines.append(f"cycles {port_group} {result.window}")
    lines.append(f"tr {int(result.mismatch):x} {result.window} {result.next_base:x}")
    lines.append(f"misr {result.misr:018x}")
    return lines


