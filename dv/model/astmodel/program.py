# ============================================================================
# program.py : order file, loops, pauses and the program check
# ============================================================================
from dataclasses import dataclass, field

import numpy as np

from .config import DATA_BITS, ORDER_DEPTH
from .orders import ORDER_POW2, ORDER_GRAY, ORDER_AUTOMATON, ORDER_LOOPVAR, sequence
from .rom import ROM, ROM_USED, CLASS_ALL

KIND_ELEMENT = 0
KIND_LOOP = 1
KIND_PAUSE = 2
KIND_END = 3

MODE_NORMAL = 0
MODE_STOP = 1
MODE_RERUN = 2

ERR_NONE = 0
ERR_BUSY = 1
ERR_PORTS = 2
ERR_ENTRY = 3
ERR_LOOP = 4
ERR_PAUSE = 5
ERR_ORDER = 6
ERR_MODE = 7
ERR_TRANSPARENT = 8

POWER_ON_PROGRAM = (0x00000000, 0x00000004, 0x00000005, 0x00000024, 0x00000025, 0x00000002) + (
    0xC0000000,
) * 10

VALID_BACKGROUNDS = range(0, 5)
VALID_ORDERS = range(0, 6)


# ----------------------------------------------------------------------------
# Register state
# ----------------------------------------------------------------------------
@dataclass
class Registers:
    port_count: int
    port_enable: int = -1
    grant_timeout: int = 1024
    pause: list = field(default_factory=lambda: [1, 1])
    loop0: int = 0x100
    loop1: int = 0x100
    mask: int = 0
    seed: int = 1
    order: list = field(default_factory=lambda: list(POWER_ON_PROGRAM))
    mode: int = 0
    transparent: int = 0
    io_select: int = 0
    tr_ctrl: int = 0
    tr_base: int = 0

    def __post_init__(self):
        if self.port_enable < 0:
            self.port_enable = (1 << self.port_count) - 1

    @property
    def loop_first(self):
        return (self.loop0 & 0x7, self.loop1 & 0x1F)

    @property
    def loop_count(self):
        return ((self.loop0 >> 8) & 0xF, (self.loop1 >> 8) & 0x1F)

    @property
    def mask_bits(self):
        return np.array([(self.mask >> j) & 1 for j in range(DATA_BITS)], dtype=np.uint8)

    def write(self, offset, value):
        value &= 0xFFFFFFFF
        if offset == 0x004:
            self.mode = (value >> 4) & 0x3
            self.transparent = (value >> 6) & 1
        elif offset == 0x010:
            self.port_enable = value & ((1 << self.port_count) - 1)
        elif offset == 0x01C:
            self.grant_timeout = value
        elif offset in (0x020, 0x024):
            self.pause[(offset - 0x020) // 4] = value
        elif offset == 0x028:
            self.loop0 = value & 0x0F07
        elif offset == 0x02C:
            self.loop1 = value & 0x1F1F
        elif offset in (0x030, 0x034, 0x038):
            shift = (offset - 0x030) // 4 * 32
            field_mask = (0xFF if offset == 0x038 else 0xFFFFFFFF) << shift
            self.mask = (self.mask & ~field_mask) | ((value << shift) & field_mask)
        elif offset == 0x03C:
            self.seed = value & 0xFFFF
        elif offset == 0x140:
            self.io_select = value & 0x7
        elif offset == 0x180:
            self.tr_ctrl = value & 0x77
        elif offset == 0x184:
            self.tr_base = value & 0xFFFF
        elif 0x040 <= offset < 0x080:
            self.order[(offset - 0x040) // 4] = value
        else:
            raise ValueError(f"register offset {offset:03x} is not modelled")


# ----------------------------------------------------------------------------
# Entry decoding
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Entry:
    index: int
    kind: int
    rom: int = 0
    down: int = 0
    invert: int = 0
    order: int = 0
    bg: int = 0
    level: int = 0
    target: int = 0
    select: int = 0


def decode(index, word):
    kind = (word >> 30) & 0x3
    if kind == KIND_ELEMENT:
        return Entry(
            index=index,
            kind=kind,
            rom=word & 0x1F,
            down=(word >> 5) & 1,
            invert=(word >> 6) & 1,
            order=(word >> 8) & 0x7,
            bg=(word >> 12) & 0x7,
        )
    if kind == KIND_LOOP:
        return Entry(index=index, kind=kind, level=word & 1, target=(word >> 4) & 0xF)
    if kind == KIND_PAUSE:
        return Entry(index=index, kind=kind, select=word & 1)
    return Entry(index=index, kind=kind)


def live_entries(registers):
    """Entries up to, not including, the first END."""
    entries = []
    for index in range(ORDER_DEPTH):
        entry = decode(index, registers.order[index])
        if entry.kind == KIND_END:
            break
        entries.append(entry)
    return entries


# ----------------------------------------------------------------------------
# Program check
# ----------------------------------------------------------------------------
def _enclosing_loop(entries, index, level):
    for entry in entries:
        if entry.kind == KIND_LOOP and entry.level == level and entry.target <= index < entry.index:
            return entry
    return None


def _variable_values(registers, entries, index, level, address_bits):
    first = registers.loop_first[level]
    if _enclosing_loop(entries, index, level) is None:
        return [first]
    count = registers.loop_count[level]
    if level == 1 and count == 0:
        count = address_bits
    return [first + step for step in range(count)]


def _loop_rules_broken(registers, entries, groups):
    loops = [entry for entry in entries if entry.kind == KIND_LOOP]
    for loop in loops:
        if loop.target >= loop.index:
            return True
        body = entries[loop.target:loop.index]
        if not any(entry.kind == KIND_ELEMENT for entry in body):
            return True
    for outer in loops:
        for inner in loops:
            if inner is outer:
                continue
            overlap = inner.target <= outer.index and outer.target <= inner.index
            contains = outer.target <= inner.target and inner.index <= outer.index
            contained = inner.target <= outer.target and outer.index <= inner.index
            if overlap and not contains and not contained:
                return True
            if contains and inner.level == outer.level:
                return True
    count0, count1 = registers.loop_count
    # Refused whether or not the program holds a LOOP entry, as the rule is worded.
    if count0 == 0 or count1 > 16:
        return True
    # A resolved variable outside the defined codes (including 7 and above) is refused.
    # With no group (a transparent port beyond the cluster) only A-independent values are known.
    widths = [group.address_bits for group in groups] or [0]
    for entry in entries:
        if entry.kind != KIND_ELEMENT:
            continue
        for address_bits in widths:
            if entry.bg == 7:
                values = _variable_values(registers, entries, entry.index, 0, address_bits)
                if any(value not in VALID_BACKGROUNDS for value in values):
                    return True
            if entry.order == ORDER_LOOPVAR:
                values = _variable_values(registers, entries, entry.index, 1, address_bits)
                if any(value not in VALID_ORDERS for value in values):
                    return True
    return False


def _order_rules_broken(registers, entries, groups):
    for entry in entries:
        if entry.kind != KIND_ELEMENT:
            continue
        for group in groups:
            values = _variable_values(registers, entries, entry.index, 1, group.address_bits)
            for value in values:
                order = value if entry.order == ORDER_LOOPVAR else entry.order
                rows = group.rows
                if order in (ORDER_GRAY, ORDER_AUTOMATON) and rows & (rows - 1):
                    return True
                if order == ORDER_POW2 and value >= group.address_bits:
                    return True
    return False


def _transparent_form_broken(entries):
    elements = [entry for entry in entries if entry.kind == KIND_ELEMENT]
    if len(elements) != len(entries) or not elements:
        return True
    if len({entry.order for entry in elements}) != 1 or elements[0].order == ORDER_LOOPVAR:
        return True
    polarity = 0
    for entry in elements:
        ops = ROM[entry.rom]
        if entry.invert or any(op.cls != CLASS_ALL for op in ops):
            return True
        if len(ops) == 1 and ops[0].read:
            pass
        elif len(ops) == 2 and ops[0].read and not ops[1].read:
            pass
        else:
            return True
        if ops[0].pa != polarity:
            return True
        if len(ops) == 2:
            polarity = ops[1].pa
    return polarity != 0


def _transparent_groups(registers, cluster):
    """The selected port's group, which fixes A for a LOOP1 COUNT of 0."""
    port = registers.tr_ctrl & 0x7
    if port >= len(cluster.ports):
        return []
    return cluster.groups(1 << port)


def check_start(registers, cluster, busy=False):
    """Start error code, 0 when the start is accepted."""
    if busy:
        return ERR_BUSY
    # PORTS and ORDER do not apply to a transparent start
    transparent = bool(registers.transparent)
    if not transparent and registers.port_enable & ((1 << len(cluster.ports)) - 1) == 0:
        return ERR_PORTS
    entries = live_entries(registers)
    if transparent:
        groups = _transparent_groups(registers, cluster)
    else:
        groups = cluster.groups(registers.port_enable)

    for entry in entries:
        if entry.kind == KIND_ELEMENT and (entry.rom >= ROM_USED or entry.order == 6 or entry.bg in (5, 6)):
            return ERR_ENTRY

    if _loop_rules_broken(registers, entries, groups):
        return ERR_LOOP

    for position, entry in enumerate(entries):
        if entry.kind != KIND_PAUSE:
            continue
        if registers.pause[entry.select] == 0:
            return ERR_PAUSE
        # a PAUSE just before END, or in entry 15, has no element after it
        if position + 1 >= len(entries) or entries[position + 1].kind != KIND_ELEMENT:
            return ERR_PAUSE

    if not transparent and _order_rules_broken(registers, entries, groups):
        return ERR_ORDER

    if registers.mode == 3 or (registers.transparent and registers.mode != MODE_NORMAL):
        return ERR_MODE
    if registers.mode == MODE_RERUN:
        first = decode(0, registers.order[0])
        if first.kind != KIND_ELEMENT or any(op.read or op.cls != CLASS_ALL for op in ROM[first.rom]):
            return ERR_MODE

    from .transparent import slice_rules_broken

    if registers.transparent and (_transparent_form_broken(entries) or slice_rules_broken(registers, cluster)):
        return ERR_TRANSPARENT
    return ERR_NONE


# ----------------------------------------------------------------------------
# Op stream
# ----------------------------------------------------------------------------
@dataclass
class OpStream:
    """One pass of a group. cycle is the stage I edge minus the grant edge."""

    read: np.ndarray
    element: list          # per op, index into segments
    op_index: np.ndarray
    address: np.ndarray
    cycle: np.ndarray
    segments: list
    pause_cycles: int

    def __len__(self):
        return len(self.address)


@dataclass(frozen=True)
class Segment:
    entry: int
    rom: int
    down: int
    invert: int
    order: int
    step_log2: int
    bg: int
    loop0: int
    loop1: int
    first_op: int
    pause_before: int


def expand(registers, group):
    first0, first1 = registers.loop_first
    count0, count1 = registers.loop_count
    counts = (count0, count1 if count1 else group.address_bits)

    counters = [0, 0]
    segments = []
    reads, elements, op_indices, addresses, cycles = [], [], [], [], []
    op_total = 0
    pause_total = 0
    pending_pause = 0
    index = 0
    while index < ORDER_DEPTH:
        entry = decode(index, registers.order[index])
        if entry.kind == KIND_END:
            break

        if entry.kind == KIND_LOOP:
            level = entry.level
            if counters[level] < counts[level] - 1:
                counters[level] += 1
                index = entry.target
            else:
                counters[level] = 0
                index += 1
            continue

        if entry.kind == KIND_PAUSE:
            pending_pause += registers.pause[entry.select]
            index += 1
            continue

        variable0 = first0 + counters[0]
        variable1 = first1 + counters[1]
        bg = variable0 if entry.bg == 7 else entry.bg
        order = variable1 if entry.order == ORDER_LOOPVAR else entry.order
        pause_total += pending_pause
        segment = Segment(
            entry=index,
            rom=entry.rom,
            down=entry.down,
            invert=entry.invert,
            order=order,
            step_log2=variable1,
            bg=bg,
            loop0=counters[0],
            loop1=counters[1],
            first_op=op_total,
            pause_before=pending_pause,
        )
        pending_pause = 0
        ops = ROM[entry.rom]
        visit = sequence(order, group.rows, group.cmux, entry.down, variable1 if order == ORDER_POW2 else 0)
        count = len(visit) * len(ops)
        number = np.arange(op_total, op_total + count, dtype=np.int64)
        reads.append(np.tile(np.array([op.read for op in ops], dtype=bool), len(visit)))
        elements.append(np.full(count, len(segments), dtype=np.int64))
        op_indices.append(np.tile(np.arange(len(ops), dtype=np.int64), len(visit)))
        addresses.append(np.repeat(visit, len(ops)))
        cycles.append(number + 1 + pause_total)
        segments.append(segment)
        op_total += count
        index += 1

    def join(parts, dtype):
        return np.concatenate(parts) if parts else np.zeros(0, dtype=dtype)

    return OpStream(
        read=join(reads, bool),
        element=join(elements, np.int64),
        op_index=join(op_indices, np.int64),
        address=join(addresses, np.int64),
        cycle=join(cycles, np.int64),
        segments=segments,
        pause_cycles=pause_total,
    )
