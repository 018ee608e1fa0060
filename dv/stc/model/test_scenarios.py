# ============================================================================
# test_scenarios.py : every top-level test of the list writes its case
# ============================================================================
import os
import re
import subprocess
import sys

import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
TEST_LISTS = [os.path.join(HERE, '..', 'tb', name) for name in ('tests.mk', 'tests_random.mk')]


def listed_tests():
    names = []
    rows = {}
    for path in TEST_LISTS:
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                m = re.match(r'^STC_TOP_TESTS\s*\+=\s*(\w+)', line)
                if m:
                    names.append(m.group(1))
                m = re.match(r'^STC_CONFIG_(\w+)\s*:?=\s*(\d+)', line)
                if m:
                    rows[m.group(1)] = int(m.group(2))
    return [(name, rows.get(name)) for name in names]


@pytest.mark.parametrize('name,config', listed_tests())
def test_case_generates(name, config, tmp_path):
    assert config is not None, 'no STC_CONFIG_%s' % name
    result = subprocess.run([sys.executable, os.path.join(HERE, 'gen_case.py'), '--test', name,
                             '--config', str(config), '--out', str(tmp_path)],
                            capture_output=True, text=True)
    assert result.returncode == 0, result.stderr[-2000:]
    stim = (tmp_path / 'stim.txt').read_text().split('\n')[:-1]
    expect = (tmp_path / 'expect.txt').read_text().split('\n')[:-1]
    cycles = [int(line.split()[0]) for line in stim]
    assert cycles == sorted(cycles)
    assert '1 rst 0' in stim[:6]
    assert stim[-1].split()[1] == 'end'
    assert expect[0].split()[0] == '1'
    assert int(expect[-1].split()[0]) <= cycles[-1]
    assert all(len(line.split()) == 12 for line in expect)
    access = [c for c, line in zip(cycles, stim) if line.split()[1].startswith('apb')]
    assert access, 'no register access'
    assert all(b - a >= 2 for a, b in zip(access, access[1:]))
    # a schedule that ran all its steps had its length checked
    assert 'checked against the schedule-length formula' in result.stdout
