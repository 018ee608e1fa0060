# ============================================================================
# test_golden.py : GOLDEN reset values of the test rows
# ============================================================================
import pytest

from lbistmodel import runs, tables

TEST_ROWS = (1, 2, 3, 4, 5, 6)


@pytest.mark.parametrize('config', TEST_ROWS)
def test_golden_is_the_reset_run_signature(config):
    """The GOLDEN reset value of a test row is the model's signature of the
    row's power-on run on the row's standard core."""
    row = tables.row(config)
    signature = runs.golden(config)
    print('%s %08x' % (row.name, signature))
    assert row.golden == signature, ('row %s has GOLDEN %08x, the reset run gives %08x'
                                     % (row.name, row.golden, signature))
