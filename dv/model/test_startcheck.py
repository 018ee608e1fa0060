# ============================================================================
# test_startcheck.py : start-check scenario file checks
# ============================================================================
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from astmodel import Registers, check_start, cluster  # noqa: E402
import gen_startcheck_cases  # noqa: E402


def test_committed_scenarios_match_the_model(tmp_path):
    for generated in gen_startcheck_cases.write_files(tmp_path):
        committed = gen_startcheck_cases.CASE_DIR / generated.name
        assert committed.read_text() == generated.read_text(), generated.name


def registers_after(number, writes, ctrl):
    registers = Registers(port_count=len(cluster(number).ports))
    for offset, value in writes:
        registers.write(offset, value)
    registers.write(0x004, ctrl)
    return registers


def test_each_flip_changes_the_verdict_of_check_start():
    for number in gen_startcheck_cases.CLUSTERS:
        geometry = cluster(number)
        for name, ctrl, setup, refuse, accept in gen_startcheck_cases.scenarios():
            flips = [refuse] if refuse else []
            assert check_start(registers_after(number, setup + flips + [accept], ctrl), geometry) == 0, name
            if refuse:
                code = check_start(registers_after(number, setup + [refuse], ctrl), geometry)
                assert code not in (0, 1), name
                assert check_start(registers_after(number, setup, ctrl), geometry) == 0, name
