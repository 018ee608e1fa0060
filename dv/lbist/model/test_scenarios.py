# ============================================================================
# test_scenarios.py : every top-level test of the list generates its case
# ============================================================================
import os
import re
import subprocess
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
TESTS_MK = os.path.join(HERE, '..', 'tb', 'tests.mk')


def listed_tests():
    names = []
    rows = {}
    with open(TESTS_MK) as handle:
        for line in handle:
            m = re.match(r'^LBIST_TOP_TESTS\s*\+=\s*(\w+)', line)
            if m:
                names.append(m.group(1))
            m = re.match(r'^LBIST_CONFIG_(\w+)\s*:?=\s*(\d+)', line)
            if m:
                rows[m.group(1)] = int(m.group(2))
    return [(name, rows.get(name)) for name in names]


# The golden_ tests wait for the GOLDEN reset values that test_golden checks.
@pytest.mark.parametrize('name,config',
                         [t for t in listed_tests() if not t[0].startswith('golden_')])
def test_case_generates(name, config, tmp_path):
    assert config is not None, 'no LBIST_CONFIG_%s' % name
    result = subprocess.run([sys.executable, os.path.join(HERE, 'gen_case.py'), '--test', name,
                             '--config', str(config), '--out', str(tmp_path)],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr[-2000:]
    stim = (tmp_path / 'stim.txt').read_text().split('\n')[:-1]
    expect = (tmp_path / 'expect.txt').read_text().split('\n')[:-1]
    cycles = [int(line.split()[0]) for line in stim]
    assert cycles == sorted(cycles)
    assert stim[0].split()[:3] == ['1', 'func', '0'] or '1 rst 0' in stim[:5]
    assert stim[-1].split()[1] == 'end'
    end = cycles[-1]
    assert expect[0].split()[0] == '1'
    assert int(expect[-1].split()[0]) <= end
    assert all(len(line.split()) == 11 for line in expect)
    assert any(line.split()[1] in ('apbr', 'apbsave') for line in stim)
    access = [c for c, line in zip(cycles, stim) if line.split()[1].startswith('apb')]
    assert all(b - a >= 2 for a, b in zip(access, access[1:]))
