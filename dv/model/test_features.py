# ============================================================================
# test_features.py : counters, MISR and transparent-mode model checks
# ============================================================================
import random
import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from astmodel import Case, Fault, Registers, Sram, check_start, cluster, run  # noqa: E402
from astmodel.capture import DROPPED, STORED, Record  # noqa: E402
from astmodel.config import Cluster, Port  # noqa: E402
from astmodel.counters import IO_MAX, TOTAL_MAX, Counters  # noqa: E402
from astmodel.misr import MISR_FULL, MISR_POLY, compact, forward, inverse, uncompact  # noqa: E402
from astmodel.program import MODE_NORMAL, MODE_RERUN, MODE_STOP  # noqa: E402
from astmodel.transparent import element_schedule, next_base, run_transparent, slice_base  # noqa: E402
from gen_cases import CASE_DIR, elem, loop, pause, program_regs  # noqa: E402
import gen_feature_cases  # noqa: E402

TRANSPARENT = 0x41


def big_cluster(latency=1, words=256, width=19):
    return Cluster(number=99, name="big", ports=[Port(0, words, 4, width, latency, 0)])


def registers_for(entries, tr_ctrl, tr_base=0, port_count=1):
    registers = Registers(port_count=port_count)
    for offset, value in program_regs(entries):
        registers.write(offset, value)
    registers.write(0x180, tr_ctrl)
    registers.write(0x184, tr_base)
    registers.write(0x004, TRANSPARENT)
    return registers


def random_sram(words, width, seed, faults=()):
    sram = Sram(words, width, faults)
    rng = np.random.default_rng(seed)
    sram.cells[:, :width] = rng.integers(0, 2, size=(words, width), dtype=np.uint8)
    sram._apply_static()
    return sram


MARCH_C_TRANSPARENT = [(4, 0), (5, 0), (4, 1), (5, 1), (2, 0)]


def march_c(order):
    return [elem(rom, down=down, order=order) for rom, down in MARCH_C_TRANSPARENT]


# ----------------------------------------------------------------------------
# MISR
# ----------------------------------------------------------------------------
def test_misr_forward_steps():
    assert forward(0, 0) == 0
    assert forward(1, 0) == 2
    assert forward(1 << 71, 0) == MISR_POLY
    assert forward(1 << 71, 1) == MISR_POLY ^ 1
    assert forward(0, 0x5A) == 0x5A


def test_misr_inverse_undoes_forward():
    rng = random.Random(7)
    for _ in range(2000):
        state = rng.getrandbits(72)
        word = rng.getrandbits(72)
        assert inverse(forward(state, word), word) == state
        assert forward(inverse(state, word), word) == state
        assert 0 <= forward(state, word) <= MISR_FULL


def test_misr_reverse_compaction_returns_to_zero():
    rng = random.Random(3)
    words = [rng.getrandbits(40) for _ in range(256)]
    assert uncompact(words[::-1], compact(words)) == 0


def test_misr_sees_single_bit_error():
    rng = random.Random(5)
    words = [rng.getrandbits(72) for _ in range(64)]
    good = compact(words)
    for index in range(64):
        for bit in (0, 19, 71):
            bad = list(words)
            bad[index] ^= 1 << bit
            assert compact(bad) != good


# ----------------------------------------------------------------------------
# Counters
# ----------------------------------------------------------------------------
def _record(port, address, bits, number=0):
    return Record(port, address, bits, 0, 0, 0, 0, number)


def test_counters_rows_and_bits():
    counters = Counters(io_select=1)
    counters.pass_start()
    for address in (0, 1, 4, 5, 4):
        counters.observe(_record(1, address, 0b101), STORED, MODE_NORMAL, 0, 2)
    assert counters.total[1] == 5
    # rows 0 0 1 1 1: a new row at the first read and at address 4
    assert counters.rows[1] == 2
    assert counters.io[0] == 5 and counters.io[2] == 5 and counters.io[1] == 0
    # an element start forgets the previous row
    counters.observe(_record(1, 4, 1), STORED, MODE_NORMAL, 1, 2)
    assert counters.rows[1] == 3
    counters.pass_start()
    counters.observe(_record(1, 4, 1), STORED, MODE_NORMAL, 1, 2)
    assert counters.rows[1] == 4


def test_counters_stored_only_outside_normal_mode():
    for mode in (MODE_STOP, MODE_RERUN):
        counters = Counters()
        counters.observe(_record(0, 0, 1), STORED, mode, 0, 0)
        counters.observe(_record(0, 1, 1), DROPPED, mode, 0, 0)
        assert counters.total[0] == 1
    counters = Counters()
    counters.observe(_record(0, 0, 1), DROPPED, MODE_NORMAL, 0, 0)
    assert counters.total[0] == 1


def test_counters_saturate():
    counters = Counters()
    counters.total[0] = TOTAL_MAX
    counters.rows[0] = TOTAL_MAX
    counters.io[3] = IO_MAX
    counters.observe(_record(0, 9, 1 << 3), STORED, MODE_NORMAL, 0, 0)
    assert counters.total[0] == TOTAL_MAX and counters.rows[0] == TOTAL_MAX and counters.io[3] == IO_MAX


def _saf_case(start, words):
    item = Case(cluster=1, start=start, checks=["counters"])
    for index, address in enumerate(words):
        item.add_fault(0, Fault("saf", address, index % 16, 0))
    return item


def test_r5_rerun_counts_each_fail_once():
    # 20 stuck-at-0 cells in separate words, each failing the two r1 elements of March C-
    addresses = list(range(1, 61, 3))[:20]
    result = run(_saf_case(0x21, addresses))
    assert result.passes >= 3
    assert "counters 0 40 " in "\n".join(result.lines)
    assert len(result.records) == 40
    normal = run(_saf_case(0x01, addresses))
    assert any(line.startswith("counters 0 40 ") for line in normal.lines)
    stop = run(_saf_case(0x11, addresses))
    assert any(line.startswith("counters 0 40 ") for line in stop.lines)


def test_normal_mode_counts_after_overflow():
    addresses = list(range(1, 61, 3))[:20]
    result = run(_saf_case(0x01, addresses))
    assert result.overflow == 1
    assert len(result.records) == 16
    assert any(line.startswith("counters 0 40 ") for line in result.lines)
    # every mode sees the same failing rows in the end
    rows = {next(line for line in run(_saf_case(start, addresses)).lines if line.startswith("counters"))
            for start in (0x01, 0x11, 0x21)}
    assert len(rows) == 1


# ----------------------------------------------------------------------------
# Transparent mode
# ----------------------------------------------------------------------------
def test_schedule_defers_writes_by_eight():
    ops = element_schedule(16, True)
    assert len(ops) == 32
    assert ops[:8] == [(True, index) for index in range(8)]
    assert ops[8:10] == [(False, 0), (True, 8)]
    assert ops[-8:] == [(False, index) for index in range(8, 16)]
    reads = [index for is_read, index in ops if is_read]
    writes = [index for is_read, index in ops if not is_read]
    assert reads == list(range(16)) and writes == list(range(16))
    assert len(element_schedule(64, False)) == 64


def test_slice_base_drops_low_bits():
    assert slice_base(0x0123, 16) == 0x0120
    assert slice_base(0x01FF, 256) == 0x0100


@pytest.mark.parametrize("order", [0, 2, 4, 5])
@pytest.mark.parametrize("code", [0, 2, 4])
@pytest.mark.parametrize("latency", [1, 2, 3])
def test_transparent_keeps_content(order, code, latency):
    geometry = big_cluster(latency)
    size = 16 << code
    base = size if 2 * size <= 256 else 0
    registers = registers_for(march_c(order), code << 4, tr_base=base)
    assert check_start(registers, geometry) == 0
    sram = random_sram(256, 19, seed=order * 10 + code)
    before = sram.cells.copy()
    result = run_transparent(registers, geometry, sram, latency)
    assert not result.mismatch and not result.records
    assert np.array_equal(sram.cells, before)
    # k = 9 ops per address
    assert result.window == size + 9 * size + latency + 4
    assert result.window <= 10 * size + 16
    assert result.misr == result.predicted[0]
    assert result.next_base == (base + size if base + 2 * size <= 256 else 0)
    touched = {address for _, address, _ in result.trace}
    assert touched == set(range(base, base + size))
    assert len(result.trace) == 10 * size


def test_transparent_stuck_at_gives_one_record_per_failing_element():
    geometry = big_cluster()
    registers = registers_for(march_c(0), 0x10, tr_base=0x20)
    sram = random_sram(256, 19, seed=1, faults=[Fault("saf", 0x25, 3, 0)])
    sram.cells[0x25, 3] = 0
    before = sram.cells.copy()
    result = run_transparent(registers, geometry, sram, 1)
    # content bit 0: r1 of elements 1 and 3 read the stuck 0 instead of 1
    assert result.mismatch
    assert [record.entry for record in result.records] == [1, 3]
    size = 32
    for record in result.records:
        assert record.address == 0x20 and record.op_index == 0 and record.bits != 0
    # last read of element e (read and write) at S + 2S*e + 2S - 8 - 1
    assert [record.op_number for record in result.records] == [size + 2 * size * entry + 2 * size - 9
                                                                for entry in (1, 3)]
    assert np.array_equal(sram.cells, before)


def test_transparent_case_lines():
    item = Case(cluster=1, start=TRANSPARENT)
    item.registers = program_regs(march_c(0)) + [(0x180, 0x10), (0x184, 0x20)]
    result = run(item)
    assert result.lines[0] == "end 1 0 0 0"
    assert result.lines[1] == "cycles 0 325"
    assert result.lines[2] == "tr 0 325 0"


def _error(entries, tr_ctrl=0x00, start=TRANSPARENT, extra=()):
    item = Case(cluster=1, start=start)
    item.registers = list(extra) + program_regs(entries) + [(0x180, tr_ctrl)]
    return run(item).error


def test_transparent_refusals():
    assert _error(march_c(0)) == 0
    assert _error([elem(4, order=0), elem(5, order=2)]) == 8          # orders mixed
    assert _error([elem(4, order=1), elem(5, order=1)]) == 8          # row-fast
    assert _error([elem(4, order=3), elem(5, order=3)]) == 8          # 2^i
    assert _error([elem(5), elem(4)]) == 8                             # up (r1, w0) first
    assert _error([elem(16)]) == 8                                     # masked write
    assert _error([elem(4), pause(0), elem(5)]) == 8                   # PAUSE
    assert _error([elem(4), elem(5), loop(0, 0)]) == 8                 # LOOP
    assert _error([elem(4)]) == 8                                      # content left inverted
    assert _error([elem(0)]) == 8                                      # write only
    assert _error([elem(4, invert=1), elem(5)]) == 8                   # INV
    assert _error(march_c(0), tr_ctrl=0x20) == 0                       # S = 64 on 64 words
    assert _error(march_c(0), tr_ctrl=0x30) == 8                       # S = 128 above WORDS
    assert _error(march_c(0), start=0x51) == 7                         # stop-on-fail


# ----------------------------------------------------------------------------
# Transparent start check and TR_BASE
# ----------------------------------------------------------------------------
def _code(number, entries, tr_ctrl=0x00, tr_base=0, start=TRANSPARENT, extra=()):
    registers = Registers(port_count=len(cluster(number).ports))
    for offset, value in list(extra) + program_regs(entries) + [(0x180, tr_ctrl), (0x184, tr_base)]:
        registers.write(offset, value)
    registers.write(0x004, start)
    return check_start(registers, cluster(number))


def test_transparent_start_ignores_port_enable():
    assert _code(1, march_c(0), extra=[(0x010, 0)]) == 0
    assert _code(4, march_c(0), tr_ctrl=0x05, extra=[(0x010, 0)]) == 0
    # a march start still needs a port
    assert _code(1, march_c(0), start=0x01, extra=[(0x010, 0)]) == 2
    item = Case(cluster=1, start=TRANSPARENT, registers=[(0x010, 0)] + program_regs(march_c(0)))
    assert run(item).lines[:3] == ["end 1 0 0 0", "cycles 0 165", "tr 0 165 10"]


def test_transparent_gray_on_rows_that_are_not_a_power_of_two():
    # cluster 3 has 48 words in 24 rows: Gray is refused for a march, not for a 16-word slice
    assert _code(3, march_c(4), start=0x01) == 6
    assert _code(3, march_c(4)) == 0
    assert _code(3, march_c(5)) == 0
    assert _code(3, march_c(4), tr_ctrl=0x10) == 0
    # 2^i stays refused under the transparent rules
    assert _code(3, march_c(3)) == 8


def test_transparent_start_keeps_the_other_program_rules():
    assert _code(1, [elem(4, order=6), elem(5, order=6)]) == 3                   # ENTRY
    assert _code(1, [elem(21), elem(5)]) == 3
    assert _code(1, march_c(0), extra=[(0x028, 0x0000)]) == 4                    # LOOP0 COUNT 0
    assert _code(1, [elem(4), elem(5), loop(0, 2)]) == 4                         # LOOP target
    assert _code(1, [elem(4), pause(0), elem(5)], extra=[(0x020, 0)]) == 5       # PAUSE 0
    assert _code(1, [elem(4), pause(0), elem(5)]) == 8
    assert _code(1, march_c(0), start=0x61) == 7                                 # MODE 2
    assert _code(1, march_c(0), start=0x71) == 7                                 # MODE 3


def test_loop_variable_outside_the_defined_codes_is_a_loop_error():
    # BG 7 takes LOOP0 FIRST outside a loop body, ORDER 7 takes LOOP1 FIRST
    assert _code(0, [elem(0, bg=7), elem(2, bg=7)], start=0x01, extra=[(0x028, 0x0104)]) == 0
    assert _code(0, [elem(0, bg=7), elem(2, bg=7)], start=0x01, extra=[(0x028, 0x0105)]) == 4
    assert _code(0, [elem(0, order=7), elem(2, order=7)], start=0x01, extra=[(0x02C, 0x0105)]) == 0
    assert _code(0, [elem(0, order=7), elem(2, order=7)], start=0x01, extra=[(0x02C, 0x0106)]) == 4
    assert _code(0, [elem(0, order=7), elem(2, order=7)], start=0x01, extra=[(0x02C, 0x0107)]) == 4
    # inside a body of COUNT 4 the order variable runs FIRST to FIRST + 3
    body = [elem(0, order=7), elem(2, order=7), loop(1, 0)]
    assert _code(0, body, start=0x01, extra=[(0x02C, 0x0402)]) == 0
    assert _code(0, body, start=0x01, extra=[(0x02C, 0x0403)]) == 4
    # the same rule holds for a transparent start, ahead of the transparent form
    assert _code(1, [elem(4, order=7), elem(5, order=7)], extra=[(0x02C, 0x0106)]) == 4
    assert _code(1, [elem(4, order=7), elem(5, order=7)], extra=[(0x02C, 0x0100)]) == 8


def test_slice_must_end_at_or_below_words():
    # 48 words: S 32 fits only at base 0; the low bits of TR_BASE are cleared first
    assert _code(3, march_c(0), tr_ctrl=0x10, tr_base=0) == 0
    assert _code(3, march_c(0), tr_ctrl=0x10, tr_base=16) == 0
    assert _code(3, march_c(0), tr_ctrl=0x10, tr_base=32) == 8
    assert _code(3, march_c(0), tr_ctrl=0x10, tr_base=0x3F) == 8
    assert _code(3, march_c(0), tr_ctrl=0x00, tr_base=32) == 0
    assert _code(3, march_c(0), tr_ctrl=0x00, tr_base=48) == 8
    assert _code(3, march_c(0), tr_ctrl=0x20) == 8


@pytest.mark.parametrize("code, bases", [(0, [0, 16, 32, 0, 16]), (1, [0, 0, 0])])
def test_tr_base_advances_and_wraps_over_successive_runs(code, bases):
    geometry = cluster(3)
    port = geometry.ports[0]
    sram = random_sram(port.words, port.width, seed=code)
    before = sram.cells.copy()
    registers = registers_for(march_c(0), code << 4, tr_base=bases[0], port_count=1)
    seen = []
    for _ in bases:
        seen.append(slice_base(registers.tr_base, 16 << code))
        assert check_start(registers, geometry) == 0
        result = run_transparent(registers, geometry, sram, port.latency)
        assert not result.mismatch
        registers.write(0x184, result.next_base)
    assert seen == bases
    assert np.array_equal(sram.cells, before)


def test_next_base_rule():
    assert [next_base(base, 16, 48) for base in (0, 16, 32)] == [16, 32, 0]
    assert next_base(0, 32, 48) == 0
    assert next_base(0, 32, 64) == 32 and next_base(32, 32, 64) == 0
    assert next_base(0, 64, 64) == 0


def test_committed_feature_cases_match_the_model(tmp_path):
    gen_feature_cases.write_cases(tmp_path)
    for generated in sorted(tmp_path.iterdir()):
        assert (CASE_DIR / generated.name).read_text() == generated.read_text(), generated.name
