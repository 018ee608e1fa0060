# ============================================================================
# test_model.py : hand-worked checks of the reference model
# ============================================================================
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from astmodel import Case, Fault, Registers, Sram, check_start, cluster, expand, run  # noqa: E402
from astmodel.sram import UndecidedTiming  # noqa: E402
from astmodel.shipped import SHIPPED  # noqa: E402
from astmodel.inject import CLASSES, FaultPicker  # noqa: E402
from astmodel.run import parse_case  # noqa: E402
from astmodel.data import background, op_data, random_bit  # noqa: E402
from astmodel.orders import ca_rule, ca_states, ca_step, ca_table_last, cell_to_address_bit, sequence  # noqa: E402
from astmodel.rom import ROM, parse_op  # noqa: E402
import gen_cases  # noqa: E402
from gen_cases import END, elem, loop, pause, program_regs  # noqa: E402

STOP = 0x11
RERUN = 0x21


def make_case(number, registers=(), faults=(), start=0x01, grants=None):
    item = Case(cluster=number, registers=list(registers), start=start)
    for port, fault in faults:
        item.add_fault(port, fault)
    item.grants = dict(grants or {})
    return item


def all_fails(item):
    """Every failing read of one pass, taken with a FIFO too deep to fill."""
    normal = make_case(item.cluster, item.registers, [], 0x01)
    normal.faults = item.faults
    return run(normal, fifo_depth=1 << 20).records


# ----------------------------------------------------------------------------
# Power-on program
# ----------------------------------------------------------------------------
def test_power_on_program_op_order():
    group = cluster(0).groups()[0]
    stream = expand(Registers(port_count=1), group)
    words = 16
    up = list(range(words))
    down = up[::-1]
    expected = [("w", 0, a) for a in up]
    expected += [op for a in up for op in (("r", 0, a), ("w", 1, a))]
    expected += [op for a in up for op in (("r", 1, a), ("w", 0, a))]
    expected += [op for a in down for op in (("r", 0, a), ("w", 1, a))]
    expected += [op for a in down for op in (("r", 1, a), ("w", 0, a))]
    expected += [("r", 0, a) for a in up]
    seen = []
    for number in range(len(stream)):
        op = ROM[stream.segments[stream.element[number]].rom][stream.op_index[number]]
        seen.append(("r" if op.read else "w", op.pa, int(stream.address[number])))
    assert seen == expected
    assert len(stream) == 10 * words
    assert [segment.entry for segment in stream.segments] == [0, 1, 2, 3, 4, 5]
    assert list(stream.cycle[:3]) == [1, 2, 3]


@pytest.mark.parametrize(
    "number, groups",
    [
        (0, [(16, 1)]),
        (1, [(64, 1)]),
        (2, [(64, 2)]),
        (3, [(48, 3)]),
        (6, [(32, 3)]),
        (7, [(16, 1), (32, 2), (24, 3), (16, 1)]),
    ],
)
def test_power_on_cycle_counts(number, groups):
    result = run(make_case(number))
    assert result.lines[0] == "end 1 0 0 0"
    expected = [f"cycles {index} {10 * words + latency + 4}" for index, (words, latency) in enumerate(groups)]
    assert result.lines[1:] == expected


def test_pause_cycles_add_to_the_window():
    paused = [elem(0), pause(0), elem(4), elem(5), pause(1), elem(4, down=1), elem(5, down=1), pause(0), elem(2)]
    result = run(make_case(0, [(0x020, 100), (0x024, 3)] + program_regs(paused)))
    assert result.lines[-1] == f"cycles 0 {160 + 100 + 3 + 100 + 1 + 4}"


def test_pause_delays_stage_i():
    registers = Registers(port_count=1)
    registers.write(0x020, 7)
    for offset, value in program_regs([elem(0), pause(0), elem(2)]):
        registers.write(offset, value)
    stream = expand(registers, cluster(0).groups()[0])
    assert stream.cycle[15] == 16
    assert stream.cycle[16] == 17 + 7


# ----------------------------------------------------------------------------
# Start refusals
# ----------------------------------------------------------------------------
REFUSALS = [
    ("ports", [(0x010, 0)], 0x01, 2),
    ("rom", program_regs([elem(0), elem(21)]), 0x01, 3),
    ("order6", program_regs([elem(0, order=6)]), 0x01, 3),
    ("bg5", program_regs([elem(0, bg=5)]), 0x01, 3),
    ("loop_target", program_regs([elem(0), elem(4), loop(0, 2)]), 0x01, 4),
    ("loop_empty", program_regs([elem(0), elem(2), pause(0), loop(0, 2)]), 0x01, 4),
    ("loop_overlap", program_regs([elem(0), elem(4), elem(5), loop(0, 1), loop(1, 2)]), 0x01, 4),
    ("loop_same_level", program_regs([elem(0), elem(4), loop(0, 1), loop(0, 0)]), 0x01, 4),
    ("loop0_count0", [(0x028, 0x000)], 0x01, 4),
    ("loop1_count17", [(0x02C, 0x1100)], 0x01, 4),
    ("bg_variable", [(0x028, 0x0403)] + program_regs([elem(0, bg=7), loop(0, 0)]), 0x01, 4),
    ("pause_zero", [(0x020, 0)] + program_regs([elem(0), pause(0), elem(2)]), 0x01, 5),
    ("pause_end", program_regs([elem(0), elem(2), pause(1)]), 0x01, 5),
    ("pause_loop", program_regs([elem(0), elem(2), pause(1), loop(0, 1)]), 0x01, 5),
    ("pow2", [(0x02C, 0x0104)] + program_regs([elem(0, order=3)]), 0x01, 6),
    ("pow2_loop", [(0x02C, 0x0001)] + program_regs([elem(0, order=3), elem(2, order=3), loop(1, 1)]), 0x01, 6),
    ("mode3", [], 0x31, 7),
    ("transparent_mode", [], 0x51, 7),
    ("rerun_read", program_regs([elem(4), elem(5)]), RERUN, 7),
    ("rerun_mask_element", program_regs([elem(15), elem(2)]), RERUN, 7),
    ("transparent", [], 0x41, 8),
]


@pytest.mark.parametrize("label, registers, start, code", REFUSALS, ids=[item[0] for item in REFUSALS])
def test_start_refusal(label, registers, start, code):
    result = run(make_case(0, registers, [(0, Fault("saf", 1, 1, 1))], start))
    assert result.lines == [f"end 0 0 0 {code}"]


def test_gray_refused_on_24_rows():
    result = run(make_case(3, program_regs([elem(0, order=4)])))
    assert result.lines == ["end 0 0 0 6"]


def test_busy_refusal_and_lowest_code():
    registers = Registers(port_count=1)
    assert check_start(registers, cluster(0), busy=True) == 1
    registers.write(0x010, 0)
    registers.write(0x004, 0x31)
    assert check_start(registers, cluster(0)) == 2


def test_accepted_programs():
    accepted = [
        ([], RERUN),
        ([(0x02C, 0x0000)] + program_regs([elem(0), elem(4, order=3), elem(5, order=3), loop(1, 1)]), 0x01),
        ([(0x028, 0x0400)] + program_regs([elem(0, bg=7), elem(2, bg=7), loop(0, 0)]), 0x01),
        (program_regs([pause(0), elem(0), elem(2)]), 0x01),
        (program_regs([elem(0), elem(2), END, elem(21), 0x00000006]), 0x01),
    ]
    for registers, start in accepted:
        result = run(make_case(0, registers, [], start))
        assert result.lines[0].startswith("end 1"), registers


# ----------------------------------------------------------------------------
# Fail records
# ----------------------------------------------------------------------------
def test_stuck_at_records():
    # saf at address 5 bit 3 = 1 under March C- on 16 words: the three r0 reads
    # of address 5 fail, at op 16 + 2*5, 80 + 2*(15-5) and 144 + 5
    result = run(make_case(0, faults=[(0, Fault("saf", 5, 3, 1))]))
    assert result.lines == [
        "rec 0 5 000000000000000008 1 0 0 0 1a",
        "rec 0 5 000000000000000008 3 0 0 0 64",
        "rec 0 5 000000000000000008 5 0 0 0 95",
        "end 0 0 0 0",
        "cycles 0 165",
    ]


def test_bits_above_width_never_fail():
    result = run(make_case(0, faults=[(0, Fault("saf", 2, 7, 1))]))
    assert all(line.split()[3] == "000000000000000080" for line in result.lines if line.startswith("rec"))
    assert run(make_case(0)).lines[0] == "end 1 0 0 0"


def test_fail_on_final_read():
    result = run(make_case(3, faults=[(0, Fault("cfid", 0x2E, 0, 0, 0x2F, 0, 1))]))
    assert result.lines[0] == f"rec 0 2f 000000000000000001 5 0 0 0 {10 * 48 - 1:x}"


def test_element_boundary_write_then_read():
    # tf fall at the last address: entry 2 ends with w0 there, entry 3 starts by reading it
    result = run(make_case(2, faults=[(0, Fault("tf", 0x3F, 5, 0))]))
    first = result.records[0]
    assert (first.entry, first.op_index, first.address, first.op_number) == (3, 0, 0x3F, 64 + 128 + 128)


def test_background_loop_counter_in_records():
    program = gen_cases.march(gen_cases.MARCH_C_MINUS, bg=7) + [loop(0, 0)]
    result = run(make_case(1, [(0x028, 0x0400)] + program_regs(program), [(0, Fault("tf", 0x30, 9, 0))]))
    assert sorted({record.loop0 for record in result.records}) == [0, 1, 2, 3]


# ----------------------------------------------------------------------------
# Capture modes
# ----------------------------------------------------------------------------
FEW = [(0, Fault("saf", 0x3, 1, 1)), (0, Fault("cfin", 0xA, 4, 0, 0x5, 7)), (0, Fault("tf", 0xC, 0, 1))]
COLUMN = [(0, Fault("saf", address, 3, 1)) for address in range(16)]


def test_stop_union_equals_normal_log():
    normal = run(make_case(0, faults=FEW))
    stop = run(make_case(0, faults=FEW, start=STOP))
    assert len(normal.records) <= 16 and not normal.overflow
    assert stop.records == normal.records
    assert stop.lines.count("stop") >= 2


def test_stop_in_flight_count():
    # latency 1: the stop record of op 16 lets ops up to 16 + 5 issue, and
    # the reads among them are ops 16, 18 and 20
    result = run(make_case(0, faults=COLUMN, start=STOP))
    first_stop = result.lines.index("stop")
    assert [int(line.split()[-1], 16) for line in result.lines[:first_stop]] == [16, 18, 20]


def test_stop_with_full_fifo_resumes_at_dropped_port():
    every_port = []
    for port in cluster(4).ports:
        every_port += [(port.number, Fault("saf", address, 0, 1)) for address in range(port.words)]
    result = run(make_case(4, program_regs([elem(0), elem(2)]), every_port, STOP))
    passes, current = [], []
    for line in result.lines:
        if line == "stop" or line.startswith("end"):
            passes.append(current)
            current = []
        elif line.startswith("rec"):
            current.append(tuple(int(field, 16) for field in (line.split()[1], line.split()[-1])))
    # group 0, latency 3: eight ops of two ports fill the FIFO exactly
    assert passes[0] == [(port, op) for op in range(64, 72) for port in (0, 1)]
    assert passes[1][0] == (0, 72)
    group2 = next(index for index, records in enumerate(passes) if records and records[0][0] == 3)
    # group 2: three ports, 24 records in flight, the 17th (op 53, port 4) is dropped
    assert passes[group2] == [(port, op) for op in range(48, 54) for port in (3, 4, 5)][:16]
    assert passes[group2 + 1][:2] == [(4, 53), (5, 53)]
    assert result.lines[-1] == "end 0 0 1 0"
    assert sorted(result.records, key=lambda r: (r.port, r.op_number)) == sorted(
        all_fails(make_case(4, program_regs([elem(0), elem(2)]), every_port)),
        key=lambda r: (r.port, r.op_number),
    )


@pytest.mark.parametrize(
    "number, faults",
    [
        (0, COLUMN),
        (0, FEW),
        (6, [(0, Fault("saf", a, 0x40, 1)) for a in range(32)] + [(1, Fault("saf", a, 2, 1)) for a in range(0, 32, 3)]),
        (7, [(0, Fault("saf", a, 1, 1)) for a in range(0, 16, 4)] + [(1, Fault("saf", a, 6, 1)) for a in range(0, 32, 2)]),
    ],
)
def test_rerun_yields_every_fail_once(number, faults):
    item = make_case(number, faults=faults, start=RERUN)
    result = run(item)
    expected = all_fails(item)
    assert len(set(result.records)) == len(result.records)
    assert sorted(result.records, key=lambda r: (r.port, r.op_number)) == sorted(
        expected, key=lambda r: (r.port, r.op_number)
    )


def test_normal_mode_overflow_keeps_first_sixteen():
    item = make_case(0, faults=COLUMN)
    result = run(item)
    assert result.records == all_fails(item)[:16]
    assert result.overflow == 1


def test_timeout_leaves_group_untested():
    result = run(make_case(7, grants={1: "never"}))
    assert result.lines == ["end 0 2 0 0", "cycles 0 165", "cycles 2 247", "cycles 3 165"]


# ----------------------------------------------------------------------------
# Orders, data and SRAM
# ----------------------------------------------------------------------------
def test_order_sequences():
    assert list(sequence(2, 4, 2, 0)) == [0, 7, 1, 6, 2, 5, 3, 4]
    assert list(sequence(1, 4, 2, 0)) == [0, 2, 4, 6, 1, 3, 5, 7]
    assert list(sequence(1, 4, 2, 1)) == [7, 5, 3, 1, 6, 4, 2, 0]
    assert list(sequence(3, 3, 2, 0, step_log2=2)) == [0, 4, 1, 5, 2, 3]
    assert list(sequence(4, 4, 2, 0)) == [0, 1, 3, 2, 6, 7, 5, 4]
    for order in (0, 1, 2, 3, 4, 5):
        assert sorted(sequence(order, 8, 4, 0, step_log2=1)) == list(range(32))
    with pytest.raises(ValueError):
        sequence(4, 24, 2, 0)


def test_automaton_order():
    # width 4, rule 0101: seed 0001 steps to 0011, then 0110; cells map to
    # row bit 0, column bit 0, row bit 1, column bit 1 of a 4 x 4 group
    assert ca_rule(4) == 0b0101
    assert ca_step(0b0001, 4) == 0b0011
    assert ca_step(0b0011, 4) == 0b0110
    assert cell_to_address_bit(4, 2) == [2, 0, 3, 1]
    assert cell_to_address_bit(4, 0) == [0, 1, 2, 3]
    assert cell_to_address_bit(6, 1) == [1, 0, 2, 3, 4, 5]
    assert list(sequence(5, 4, 4, 0)[:4]) == [0, 0b0100, 0b0101, 0b1001]
    assert list(sequence(5, 4, 4, 1)[-2:]) == [0b0100, 0]


@pytest.mark.parametrize("width", range(4, 17))
def test_rule_vectors_are_maximal(width):
    states = ca_states(width)
    assert len(set(states)) == (1 << width) - 1
    assert states[-1] == ca_table_last(width)


def test_random_bit_is_quadratic():
    # z = T16(y) with rule vector 0x0050, then the parity of z[m] AND y[(m+5) mod 16]
    assert ca_rule(16) == 0x0050

    def reference(address, seed):
        y = [(address ^ seed) >> m & 1 for m in range(16)]
        z = [(y[m - 1] if m else 0) ^ (y[m + 1] if m < 15 else 0) ^ (y[m] & (0x0050 >> m & 1)) for m in range(16)]
        return sum(z[m] & y[(m + 5) % 16] for m in range(16)) & 1

    assert random_bit(0, 1) == 0
    # y = 0x0021: z = 0x0052, rotr(y, 5) = 0x0801, no common bit
    assert random_bit(0x0020, 1) == 0
    # y = 0x0041: z = 0x00E2 (bit 6 keeps itself), rotr(y, 5) = 0x0802, bit 1 in common
    assert random_bit(0x0040, 1) == 1
    for value in list(range(0, 65536, 97)) + [0xFFFF, 0x8000]:
        for seed in (1, 0x1234):
            assert random_bit(value, seed) == reference(value, seed)

    # an affine function has every second difference zero
    second = [random_bit(0, 1) ^ random_bit(1 << i, 1) ^ random_bit(1 << j, 1) ^ random_bit(1 << i | 1 << j, 1)
              for i in range(16) for j in range(i + 1, 16)]
    assert any(second)


def test_backgrounds():
    # address 6 with column mux 4 is row 1, column 2; bit j sits in column 4j + 2
    assert list(background(1, 6, 4)[:4]) == [1, 1, 1, 1]
    assert list(background(1, 5, 4)[:4]) == [0, 0, 0, 0]
    assert list(background(2, 6, 4)[:2]) == [1, 1]
    assert list(background(3, 5, 1)[:4]) == [0, 1, 0, 1]
    assert list(background(3, 5, 2)[:4]) == [1, 1, 1, 1]
    assert set(background(4, 3, 4, seed=1)) == {random_bit(3, 1)}


def test_mask_class_data():
    mask = np.array([(0xF0F >> j) & 1 for j in range(72)], dtype=np.uint8)
    data, enable = op_data(parse_op("r(m1 u0)"), 0, 0, 0, 4, mask, 1)
    assert list(data[:12]) == [1, 1, 1, 1, 0, 0, 0, 0, 1, 1, 1, 1]
    assert list(enable[:12]) == list(data[:12])


def test_sram_fault_semantics():
    ones = np.ones(72, dtype=np.uint8)
    zeros = np.zeros(72, dtype=np.uint8)
    sram = Sram(4, 8, [Fault("tf", 0, 1, 1), Fault("cfin", 1, 0, 1, 2, 3), Fault("cfid", 1, 2, 0, 3, 4, 1),
                       Fault("cfst", 3, 7, 0, 2, 6, 1), Fault("saf", 0, 5, 1)])
    assert list(sram.read(0)[:8]) == [0, 0, 0, 0, 0, 1, 0, 0]
    assert sram.read(2)[6] == 1
    sram.write(0, ones, ones)
    assert list(sram.read(0)[:8]) == [1, 0, 1, 1, 1, 1, 1, 1]
    sram.write(1, ones, ones)
    assert sram.read(2)[3] == 1 and sram.read(3)[4] == 0
    sram.write(1, zeros, ones)
    assert sram.read(3)[4] == 1 and sram.read(2)[3] == 1
    sram.write(2, zeros, ones)
    assert sram.read(2)[6] == 1
    sram.write(3, ones, ones)
    sram.write(2, zeros, ones)
    assert sram.read(2)[6] == 0
    assert not sram.read(0)[8:].any()


def test_retention_fault():
    ones = np.ones(72, dtype=np.uint8)
    zeros = np.zeros(72, dtype=np.uint8)
    sram = Sram(4, 8, [Fault("ret", 1, 2, 1, cycles=10)])
    sram.write(1, ones, ones, cycle=5)
    assert sram.read(1, cycle=14)[2] == 1
    assert sram.read(1, cycle=15)[2] == 0
    assert sram.read(1, cycle=16)[2] == 0
    sram.write(1, zeros, ones, cycle=20)
    assert sram.read(1, cycle=40)[2] == 0

    # a write that leaves the bit unmasked does not refresh it
    sram.write(1, ones, ones, cycle=50)
    sram.write(1, zeros, np.where(np.arange(72) == 2, 0, 1).astype(np.uint8), cycle=55)
    assert sram.read(1, cycle=59)[2] == 1
    assert sram.read(1, cycle=60)[2] == 0

    # a cell never written since set-up keeps its value
    assert Sram(4, 8, [Fault("ret", 0, 0, 0, cycles=1)]).read(0, cycle=100)[0] == 0

    # across passes only a lower bound of the idle time is known
    sram = Sram(4, 8, [Fault("ret", 1, 2, 1, cycles=10)])
    sram.write(1, ones, ones, cycle=100)
    sram.pass_start()
    with pytest.raises(UndecidedTiming):
        sram.read(1, cycle=3)
    sram = Sram(4, 8, [Fault("ret", 1, 2, 1, cycles=10)])
    sram.write(1, ones, ones, cycle=100)
    sram.write(0, ones, ones, cycle=104)
    sram.pass_start()
    assert sram.read(1, cycle=6)[2] == 0


def test_decoder_open_fault():
    ones = np.ones(72, dtype=np.uint8)
    zeros = np.zeros(72, dtype=np.uint8)
    sram = Sram(8, 4, [Fault("adof", 5, 2)])
    sram.write(1, ones, ones)
    assert list(sram.read(5)[:4]) == [1, 1, 1, 1]
    assert list(sram.read(5)[:4]) == [0, 0, 0, 0]
    sram.write(1, zeros, ones)
    sram.write(5, ones, ones)
    assert list(sram.read(1)[:4]) == [1, 1, 1, 1]
    sram.read(3)
    assert list(sram.read(5)[:4]) == [0, 0, 0, 0]
    # address 1 has no fault of its own
    sram.read(5)
    assert list(sram.read(1)[:4]) == [1, 1, 1, 1]


def test_npsf_fault():
    ones = np.ones(72, dtype=np.uint8)
    bit1 = np.where(np.arange(72) == 1, 1, 0).astype(np.uint8)
    # address 5 with column mux 4 is row 1, column 1, so bit 1 sits in physical
    # column 5 with neighbours 1.1 (north), 6.1 (east), 9.1 (south), 4.1 (west)
    sram = Sram(16, 4, [Fault("npsf", 5, 1, 1, pattern=0b1010)], cmux=4)
    sram.write(1, ones, bit1)
    assert sram.read(5)[1] == 0
    sram.write(9, ones, bit1)
    assert sram.read(5)[1] == 1
    sram.write(5, np.zeros(72, dtype=np.uint8), ones)
    assert sram.read(5)[1] == 1
    sram.write(6, ones, bit1)
    sram.write(5, np.zeros(72, dtype=np.uint8), ones)
    assert sram.read(5)[1] == 0

    # physical column 3 (bit 0, column 3) has bit 1 of column 0 to its east
    sram = Sram(16, 4, [Fault("npsf", 0, 0, 1, pattern=0)], cmux=4)
    assert sram.read(0)[0] == 1
    sram.write(0, ones, bit1)
    assert sram._neighbour(3, 0, "east") == 1
    assert sram._neighbour(3, 1, "east") == 0
    assert sram._neighbour(0, 0, "west") == 0 and sram._neighbour(0, 0, "north") == 0


def test_write_enable_stuck_fault():
    ones = np.ones(72, dtype=np.uint8)
    zeros = np.zeros(72, dtype=np.uint8)
    sram = Sram(4, 8, [Fault("wm", 0, 3, 0), Fault("wm", 0, 6, 1)])
    sram.write(0, ones, ones)
    assert list(sram.read(0)[:8]) == [1, 1, 1, 0, 1, 1, 1, 1]
    sram.write(0, zeros, np.where(np.arange(72) == 0, 1, 0).astype(np.uint8))
    assert list(sram.read(0)[:8]) == [0, 1, 1, 0, 1, 1, 0, 1]


def test_new_fault_lines_round_trip():
    faults = [Fault("ret", 0x3, 2, 1, cycles=35), Fault("adof", 0x2B, 5), Fault("npsf", 0xA, 7, 0, pattern=0xC),
              Fault("wm", 0, 0x46, 1)]
    item = make_case(2, faults=[(0, fault) for fault in faults])
    text = item.text()
    assert "fault 0 ret 3 2 1 35\n" in text and "fault 0 npsf a 7 c 0\n" in text
    assert "fault 0 adof 2b 5\n" in text and "fault 0 wm 46 1\n" in text
    assert parse_case(text).faults[0] == faults


def test_fault_picker_stays_inside_every_port():
    for port in cluster(4).ports:
        picker = FaultPicker(port, port.number)
        for kind in CLASSES:
            faults = [picker.make(kind, retention_cycles=64) for _ in range(20)]
            Sram(port.words, port.width, faults, cmux=port.cmux)
            for fault in faults:
                if fault.kind == "adof":
                    assert fault.address ^ (1 << fault.bit) < port.words


def test_shipped_decoder_open_program_finds_every_fault():
    registers = SHIPPED["decoder_open"]
    assert run(make_case(4, registers)).lines[0] == "end 1 0 0 0"
    for port, address, bit in ((0, 0x25, 3), (2, 0x11, 4), (4, 0x2B, 5), (4, 0x0C, 0), (7, 0x9, 3)):
        item = make_case(4, registers, [(port, Fault("adof", address, bit))])
        assert any(record.port == port for record in run(item).records), (port, address, bit)


# ----------------------------------------------------------------------------
# Generated cases
# ----------------------------------------------------------------------------
def test_committed_cases_match_the_model(tmp_path):
    gen_cases.write_cases(tmp_path)
    committed = gen_cases.CASE_DIR
    for generated in sorted(tmp_path.iterdir()):
        assert (committed / generated.name).read_text() == generated.read_text(), generated.name


def test_every_generated_program_passes_on_a_good_memory():
    for name, item in gen_cases.build_cases().items():
        if "refuse" in name or item.grants:
            continue
        item.faults = {}
        assert run(item).lines[0].startswith("end 1"), name
