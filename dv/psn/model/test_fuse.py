# ============================================================================
# test_fuse.py : fuse records, load stream and program
# ============================================================================
import random

import pytest

from psnmodel import config
from psnmodel.fuse import (
    FS_DONE, FS_FULL, FS_INTERRUPTED, FS_NODE, FS_PARITY, FS_REFUSED,
    FS_VERIFY, FS_WRITE, FUSE_CMD, FUSE_END, FUSE_NODE, FUSE_PULSE,
    FUSE_REC_HI, FUSE_REC_LO, FUSE_SLOT, FUSE_STATUS, FuseModel, crc8,
    header, parity, slot_fields, slot_value)
from psnmodel.repair import pack_word

SMALL8 = config.row(1)
SMALL32 = config.row(3)
SYSTEM = config.row(4)


# ----------------------------------------------------------------------------
# Stream decoder, written from the packet format
# ----------------------------------------------------------------------------
def decode_stream(w, words):
    """Packets of a word stream as (opcode, node, index, payload values)."""
    per = 32 // w

    def value_at(k):
        return sum(words[k + j] << (j * w) for j in range(per))

    packets = []
    k = 0
    while k < len(words):
        head = value_at(k)
        k += per
        body = head & 0xFFFFFF
        assert head >> 24 == crc8(body), 'bad CRC in %08x' % head
        opcode, node = body & 0xF, (body >> 4) & 0x1F
        index, length = (body >> 9) & 0x1F, body >> 14
        if opcode == 0xA:
            assert head == 0xF8A96BFA
            packets.append(('SYNC', 0, 0, []))
            continue
        assert opcode == 0x1
        values = [value_at(k + per * j) for j in range(length)]
        k += per * length
        packets.append(('WRITE', node, index, values))
    return packets


def put_slot(model, index, value):
    size = model.row.slot_bits
    for b in range(size):
        model.bits[index * size + b] = (value >> b) & 1


# ----------------------------------------------------------------------------
# Header and slot format
# ----------------------------------------------------------------------------
def test_header_example_and_sync_crc():
    assert header(0x1, 1, 0, 1) == 0x2C004011
    assert crc8(0xA96BFA) == 0xF8


def test_slot_geometry():
    assert (SMALL8.rwmax, SMALL8.slot_bits, SMALL8.slots) == (16, 23, 22)
    assert (SYSTEM.rwmax, SYSTEM.slot_bits, SYSTEM.slots) == (26, 33, 31)
    assert (config.row(0).rwmax, config.row(0).slots) == (40, 87)


def test_slot_pack_and_parity():
    rng = random.Random(3)
    for _ in range(500):
        node = rng.randrange(32)
        word = rng.getrandbits(SYSTEM.rwmax)
        value = slot_value(SYSTEM, node, word)
        fields = slot_fields(SYSTEM, value)
        assert fields == {'valid': 1, 'parity': parity(node, word),
                          'node': node, 'word': word}
        ones = bin(value).count('1')
        # parity makes the node and word bits plus parity even
        assert (ones - 1) % 2 == 0
        assert value < (1 << SYSTEM.slot_bits)


def test_slot_bits_straddle_words():
    model = FuseModel(SYSTEM)
    put_slot(model, 1, slot_value(SYSTEM, 7, 0x3FFFFFF))
    words = model.image_words()
    assert words[1] & 1 == 0 and (words[1] >> 1) & 1 == 1   # slot 1 at bit 33
    again = FuseModel.from_words(SYSTEM, words)
    assert again.slot_read(1) == model.slot_read(1)


# ----------------------------------------------------------------------------
# Load stream
# ----------------------------------------------------------------------------
@pytest.mark.parametrize('row', [SMALL8, config.row(2), SMALL32, SYSTEM])
def test_blank_load(row):
    model = FuseModel(row)
    packets = decode_stream(row.w, model.load())
    assert packets == [('SYNC', 0, 0, []), ('WRITE', 31, 18, [4]),
                       ('WRITE', 31, 18, [8])]
    assert model.reg_read(FUSE_END) == row.slots << 16
    assert (model.reg_read(FUSE_STATUS) >> 16) & 0xFF == 0


def test_load_records_and_skips():
    row = SMALL8
    model = FuseModel(row)
    n2 = row.node(2)
    n4 = row.node(4)
    put_slot(model, 0, slot_value(row, 2, pack_word(n2, [3], [None])))
    put_slot(model, 1, slot_value(row, 4, pack_word(n4, [1, None], [2, 3])))
    put_slot(model, 2, slot_value(row, 4, pack_word(n4, [1, 5], [2, 3])) & ~1)
    put_slot(model, 3, slot_value(row, 2, pack_word(n2, [9], [None])) ^ 2)
    put_slot(model, 4, slot_value(row, 3, 1))                 # a scan host
    put_slot(model, 5, slot_value(row, 2, pack_word(n2, [4], [1])))
    put_slot(model, 7, slot_value(row, 5, 1))                 # after a blank
    packets = decode_stream(row.w, model.load())
    assert packets == [
        ('SYNC', 0, 0, []), ('WRITE', 31, 18, [4]),
        ('WRITE', 2, 24, [pack_word(n2, [3], [None]), 0]),
        ('WRITE', 4, 24, [pack_word(n4, [1, None], [2, 3]), 0]),
        ('WRITE', 2, 24, [pack_word(n2, [4], [1]), 0]),
        ('WRITE', 31, 18, [8])]
    value = model.reg_read(FUSE_STATUS)
    for flag in (FS_INTERRUPTED, FS_PARITY, FS_NODE):
        assert value & (1 << flag)
    assert (value >> 16) & 0xFF == 3
    assert model.reg_read(FUSE_END) == (row.slots << 16) | 6
    assert model.applied_words() == {2: pack_word(n2, [4], [1]),
                                     4: pack_word(n4, [1, None], [2, 3])}


def test_full_list_ends_at_slot_count():
    row = config.row(5)      # 128 bits, RWMAX 8, 15-bit slots
    assert (row.rwmax, row.slots) == (8, 8)
    model = FuseModel(row)
    for k in range(row.slots):
        put_slot(model, k, slot_value(row, 2, k & 0x7F))
    packets = decode_stream(row.w, model.load())
    assert len(packets) == 3 + row.slots
    assert model.reg_read(FUSE_END) & 0xFFFF == row.slots
    assert model.load_bound() == (2 * 4 + (5 + 3 * 8) * 4 + 3 + 32)


# ----------------------------------------------------------------------------
# Program
# ----------------------------------------------------------------------------
def program(model, node, word):
    model.reg_write(FUSE_NODE, node)
    model.reg_write(FUSE_REC_LO, word & 0xFFFFFFFF)
    model.reg_write(FUSE_REC_HI, word >> 32)
    assert model.reg_write(FUSE_CMD, 2) == 'program'
    return model.program()


def test_program_blows_ascending_valid_last():
    row = SYSTEM
    model = FuseModel(row)
    model.load()
    word = pack_word(row.node(7), [3, None], [70, 1])
    program(model, 7, word)
    index, order = 0, model.last_blown
    value = slot_value(row, 7, word)
    expected = [b for b in range(1, row.slot_bits) if (value >> b) & 1] + [0]
    assert order == expected
    assert model.slot_read(index) == value
    status = model.reg_read(FUSE_STATUS)
    assert status & (1 << FS_DONE) and not status & (1 << FS_VERIFY)
    assert model.reg_read(FUSE_SLOT) == 0
    assert model.reg_read(FUSE_END) & 0xFFFF == 1
    word = pack_word(row.node(2), [5], [None])
    timeline = program(model, 2, word)
    assert model.reg_read(FUSE_SLOT) == 1
    ones = bin(slot_value(row, 2, word)).count('1')
    assert timeline['done'] == (9 + 2 * row.rdlat + 2 * 2 + row.slot_bits
                                + ones * (100 + 2))


def test_program_steps_over_used_slots_and_fills():
    row = config.row(5)
    model = FuseModel(row)
    model.load()
    put_slot(model, 0, 0b100)       # interrupted, seen only by the program
    program(model, 2, 1)
    assert model.reg_read(FUSE_SLOT) == 1
    for k in range(2, row.slots):
        program(model, 2, k & 0x7F)
    assert not model.reg_read(FUSE_STATUS) & (1 << FS_FULL)
    before = model.image_words()
    program(model, 2, 5)
    assert model.reg_read(FUSE_STATUS) & (1 << FS_FULL)
    assert model.image_words() == before and model.last_blown == []


def test_verify_fail_on_stuck_bit():
    row = SMALL8
    base = 0
    model = FuseModel(row, stuck_zero=[base + 2 + 1])   # node bit 1
    model.load()
    program(model, 2, pack_word(row.node(2), [3], [None]))
    status = model.reg_read(FUSE_STATUS)
    assert status & (1 << FS_VERIFY) and status & (1 << FS_DONE)
    model.reset()
    model.load()
    assert model.reg_read(FUSE_STATUS) & (1 << FS_PARITY)
    assert model.applied_words() == {}


def test_interrupted_program_is_skipped_and_stepped_over():
    row = SMALL8
    model = FuseModel(row)
    model.load()
    model.reg_write(FUSE_NODE, 4)
    model.reg_write(FUSE_REC_LO, pack_word(row.node(4), [1, 2], [3, None]))
    model.reg_write(FUSE_REC_HI, 0)
    model.program(interrupt_after=3)
    model.reset()
    packets = decode_stream(row.w, model.load())
    assert len(packets) == 3
    assert model.reg_read(FUSE_STATUS) & (1 << FS_INTERRUPTED)
    assert model.reg_read(FUSE_END) & 0xFFFF == 1
    program(model, 2, pack_word(row.node(2), [7], [None]))
    assert model.reg_read(FUSE_SLOT) == 1


def test_register_rules():
    model = FuseModel(SMALL8)
    model.reg_write(FUSE_PULSE, 0)
    assert model.reg_read(FUSE_STATUS) & (1 << FS_WRITE)
    assert model.reg_read(FUSE_PULSE) == 100
    model.reg_write(FUSE_STATUS, 1 << FS_WRITE)
    assert not model.reg_read(FUSE_STATUS) & (1 << FS_WRITE)
    assert model.reg_write(FUSE_CMD, 3) == ''
    assert model.reg_read(FUSE_STATUS) & (1 << FS_REFUSED)
    model.busy = 1
    model.reg_write(FUSE_STATUS, 1 << FS_REFUSED)
    assert model.reg_write(FUSE_CMD, 1) == ''
    assert model.reg_read(FUSE_STATUS) & (1 << FS_REFUSED | 1)
    model.reg_write(FUSE_END, 5)
    assert model.reg_read(FUSE_STATUS) & (1 << FS_WRITE)
    assert model.reg_read(30) == 0


def test_blank_readback_keeps_the_end():
    row = config.row(5)
    model = FuseModel(row, dead_programs=[1])
    put_slot(model, 1, slot_value(row, 2, 9))
    model.load()
    assert model.reg_read(FUSE_END) & 0xFFFF == 0
    program(model, 2, 1)
    assert model.reg_read(FUSE_END) & 0xFFFF == 1
    model.reg_write(FUSE_STATUS, 0x3FC)

    # the dead PROGRAM steps over slot 1 and finds slot 2 blank after it
    program(model, 2, 3)
    status = model.reg_read(FUSE_STATUS)
    assert status & (1 << FS_DONE) and status & (1 << FS_VERIFY)
    assert model.reg_read(FUSE_SLOT) == 2
    assert model.reg_read(FUSE_END) & 0xFFFF == 2
    assert model.slot_read(2) == 0
    first = bin(slot_value(row, 2, 1)).count('1')
    assert model.dead_pulses == [(first, bin(slot_value(row, 2, 3)).count('1'))]
    model.reg_write(FUSE_STATUS, 0x3FC)

    program(model, 2, 5)
    assert model.reg_read(FUSE_SLOT) == 2
    assert model.reg_read(FUSE_END) & 0xFFFF == 3
    assert not model.reg_read(FUSE_STATUS) & (1 << FS_VERIFY)
    model.load()
    assert model.applied_words() == {2: 5}


def test_full_after_stepping_sets_the_end_to_the_slot_count():
    row = config.row(5)
    model = FuseModel(row)
    model.load()
    for k in range(1, row.slots):
        put_slot(model, k, slot_value(row, 2, k))
    program(model, 2, 1)
    assert model.reg_read(FUSE_END) & 0xFFFF == 1
    program(model, 2, 2)
    assert model.reg_read(FUSE_STATUS) & (1 << FS_FULL)
    assert model.reg_read(FUSE_END) & 0xFFFF == row.slots


# ----------------------------------------------------------------------------
# Program timing
# ----------------------------------------------------------------------------
def slot_span(row, index):
    size = row.slot_bits
    return (index * size + size - 1) // 32 - index * size // 32 + 1


def check_cycle(row, edge, end, j):
    """Blank check read of slot end + j, without a held-back read."""
    size = row.slot_bits

    def words(jj):
        return ((end + jj) * size + size - 1) // 32 - end * size // 32 + 1

    return edge + 5 + row.rdlat + max(words(0) + j, words(j))


@pytest.mark.parametrize('config_row', [0, 1, 2, 3, 4, 5])
def test_program_cycles_follow_the_formula(config_row):
    row = config.row(config_row)
    rng = random.Random(config_row)
    for _ in range(40):
        model = FuseModel(row)
        end = rng.randrange(row.slots - 3)
        steps = rng.randrange(3)
        for k in range(end + steps):
            put_slot(model, k, slot_value(row, 2, rng.getrandbits(row.rwmax)))
        model.load()
        assert model.end == end + steps
        model.end = end
        pulse = rng.randint(1, 40)
        word = rng.getrandbits(row.rwmax)
        node = rng.randrange(32)
        model.reg_write(FUSE_PULSE, pulse)
        model.reg_write(FUSE_NODE, node)
        model.reg_write(FUSE_REC_LO, word & 0xFFFFFFFF)
        model.reg_write(FUSE_REC_HI, word >> 32)
        edge = rng.randrange(1000)
        timeline = model.start_program(edge)
        ones = bin(slot_value(row, node, word)).count('1')
        slot = end + steps
        last = check_cycle(row, edge, end, steps)
        expected = (last + row.slot_bits + ones * (pulse + 2) + 4 + row.rdlat
                    + slot_span(row, slot))
        assert timeline['reads'] == [check_cycle(row, edge, end, j)
                                     for j in range(steps + 1)]
        assert timeline['done'] == timeline['busy_last'] == expected
        if not steps:
            assert expected == (edge + 9 + 2 * row.rdlat + 2 * slot_span(row, end)
                                + row.slot_bits + ones * (pulse + 2))

        # BUSY through the read-back, DONE and the slot one edge later
        model.advance(expected)
        assert model.reg_read(FUSE_STATUS) & 1
        assert not model.reg_read(FUSE_STATUS) & (1 << FS_DONE)
        assert model.reg_read(FUSE_END) & 0xFFFF == slot
        model.advance(expected + 1)
        assert not model.reg_read(FUSE_STATUS) & 1
        assert model.reg_read(FUSE_STATUS) & (1 << FS_DONE)
        assert model.reg_read(FUSE_SLOT) == slot
        assert model.reg_read(FUSE_END) & 0xFFFF == slot + 1
        assert model.slot_read(slot) == slot_value(row, node, word)


def test_steps_move_the_end_at_each_check():
    row = config.row(1)
    model = FuseModel(row)
    for k in range(4):
        put_slot(model, k, slot_value(row, 4, k + 1))
    model.end = 1
    timeline = model.start_program(0)
    reads = timeline['reads']
    assert reads == [check_cycle(row, 0, 1, j) for j in range(4)]
    for j in range(3):
        model.advance(reads[j])
        assert model.end == 1 + j
        model.advance(reads[j] + 1)
        assert model.end == 2 + j


def test_full_timing():
    row = config.row(5)
    model = FuseModel(row)
    for k in range(row.slots):
        put_slot(model, k, slot_value(row, 2, k + 1))
    model.end = row.slots
    timeline = model.start_program(50)
    assert timeline['busy_last'] == 51
    model.advance(51)
    assert model.busy and not model.reg_read(FUSE_STATUS) & (1 << FS_FULL)
    model.advance(52)
    assert not model.busy and model.reg_read(FUSE_STATUS) & (1 << FS_FULL)

    # stepping over the last three slots, then FULL at the last check
    model = FuseModel(row)
    for k in range(row.slots):
        put_slot(model, k, slot_value(row, 2, k + 1))
    model.end = row.slots - 3
    timeline = model.start_program(50)
    last = check_cycle(row, 50, row.slots - 3, 2)
    assert timeline['busy_last'] == last
    model.advance(last)
    assert not model.reg_read(FUSE_STATUS) & (1 << FS_FULL)
    model.advance(last + 1)
    assert model.reg_read(FUSE_STATUS) & (1 << FS_FULL)
    assert model.reg_read(FUSE_END) & 0xFFFF == row.slots
    assert not model.reg_read(FUSE_STATUS) & (1 << FS_DONE)


def test_refused_while_busy():
    row = config.row(1)
    model = FuseModel(row)
    timeline = model.start_program(10)
    model.advance(timeline['busy_last'])
    assert model.reg_write(FUSE_CMD, 1) == ''
    assert model.reg_write(FUSE_CMD, 2) == ''
    assert model.reg_read(FUSE_STATUS) & (1 << FS_REFUSED)
    model.advance(timeline['busy_last'] + 1)
    assert model.reg_write(FUSE_CMD, 1) == 'reload'


@pytest.mark.parametrize('config_row', [0, 1, 2, 3, 4, 5, 7, 8])
def test_no_read_held_back_within_two_steps(config_row):
    row = config.row(config_row)
    model = FuseModel(row)
    for end in range(row.slots):
        model.end = end
        count = min(3, row.slots - end)
        assert model.check_cycles(0, count) == [check_cycle(row, 0, end, j)
                                               for j in range(count)]


def test_long_run_holds_reads_back():
    row = config.row(1)
    model = FuseModel(row)
    reads = model.check_cycles(0, row.slots)
    late = [j for j in range(row.slots) if reads[j] > check_cycle(row, 0, 0, j)]
    assert late and min(late) > 2
