# ============================================================================
# test_events.py : fail event logs of the model
# ============================================================================
import sys
from collections import Counter
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from astmodel import parse_case, run  # noqa: E402
from gen_cases import CASE_DIR  # noqa: E402
import gen_event_cases  # noqa: E402


def result_of(name):
    return run(parse_case((CASE_DIR / f"{name}.case").read_text()))


def test_committed_event_logs_match_the_model(tmp_path):
    for generated in gen_event_cases.write_files(tmp_path):
        committed = CASE_DIR / generated.name
        assert committed.read_text() == generated.read_text(), generated.name


def test_every_stored_record_is_an_event():
    for name in gen_event_cases.CASES:
        result = result_of(name)
        if name.startswith("a6_tr"):
            continue
        events = Counter((item.port, item.address, item.bits, item.op_number) for item in result.events)
        stored = Counter((item.port, item.address, item.bits, item.op_number) for item in result.records)
        assert not stored - events, name


def test_normal_mode_without_overflow_gives_the_fifo_log():
    result = result_of("a4_marchc_saf")
    assert result.events and result.events == result.records


def test_events_are_not_filtered_by_the_fifo():
    normal = result_of("a4_stuckcol_normal")
    assert normal.overflow and len(normal.events) > len(normal.records)
    for name in ("a4_stuckcol_stop", "a4_stuckcol_rerun"):
        result = result_of(name)
        assert result.passes > 1
        assert len(result.events) > len(result.records), name


def test_transparent_run_gives_no_event():
    result = result_of("a6_tr_saf0")
    assert result.records and not result.events
