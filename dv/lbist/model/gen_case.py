#!/usr/bin/env python3
# ============================================================================
# gen_case.py : writes one top-level test case from its scenario
# ============================================================================
"""Write core.txt, stim.txt and expect.txt of a named scenario."""
import argparse
import importlib
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from lbistmodel import tables  # noqa: E402
from lbistmodel.scenario import Scenario  # noqa: E402

SCENARIO_MODULES = ('scenarios_selftest', 'scenarios_faults', 'scenarios_access',
                    'scenarios_control', 'scenarios_compress', 'scenarios_cover',
                    'scenarios_random')


def find(name):
    found = []
    for module_name in SCENARIO_MODULES:
        if not os.path.exists(os.path.join(HERE, module_name + '.py')):
            continue
        module = importlib.import_module(module_name)
        function = getattr(module, name, None)
        if callable(function) and not name.startswith('_'):
            found.append((module_name, function))
    if not found:
        raise SystemExit('gen_case: no scenario named %s' % name)
    if len(found) > 1:
        raise SystemExit('gen_case: scenario %s defined in %s'
                         % (name, ', '.join(m for m, _ in found)))
    return found[0][1]


def config_number(text):
    if text.isdigit():
        return int(text)
    for config in range(16):
        try:
            if tables.row(config).name == text.upper():
                return config
        except tables.TableError:
            break
    raise SystemExit('gen_case: no configuration row %s' % text)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--test', required=True)
    parser.add_argument('--config', required=True, help='row number or name')
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args(argv)

    config = config_number(args.config)
    function = find(args.test)
    scenario = Scenario(config, args.test, args.seed)
    function(scenario)
    scenario.emit(args.out)
    runs = scenario.block.runs
    print('gen_case: %s on row %s, %d cycles, %d runs, %d compactor words'
          % (args.test, scenario.row.name, scenario.end_cycle, len(runs),
             len(scenario.ch_out_log)))
    for cycle, text in scenario.block.events:
        print('gen_case: edge %d %s' % (cycle, text))
    for text in scenario.notes:
        print('gen_case: %s' % text)


if __name__ == '__main__':
    main()
