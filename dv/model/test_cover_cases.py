# ============================================================================
# test_cover_cases.py : cover-point case file checks
# ============================================================================
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from astmodel import cluster, run  # noqa: E402
import cover_cases  # noqa: E402

READS_PER_WORD = 5


def test_committed_cover_cases_match_the_model(tmp_path):
    cover_cases.write_cases(tmp_path)
    for generated in sorted(tmp_path.iterdir()):
        committed = cover_cases.CASE_DIR / generated.name
        assert committed.read_text() == generated.read_text(), generated.name


def test_cover_programs_pass_on_a_good_memory():
    for name, item in cover_cases.build_cases().items():
        item.faults = {}
        assert run(item).lines[0].startswith("end 1"), name


def test_every_read_fails_in_the_pop_case():
    item = cover_cases.build_cases()["a4_allreads_stop"]
    words = cluster(cover_cases.A4).ports[0].words
    assert len(run(item).records) == READS_PER_WORD * words
