#!/usr/bin/env python3
# ============================================================================
# gen_case.py : writes one top-level test case from its scenario
# ============================================================================
import argparse
import importlib
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from psnmodel.scenario import Scenario  # noqa: E402

SCENARIO_MODULES = ('scenarios_net', 'scenarios_repair', 'scenarios_fuse', 'scenarios_capture',
                    'scenarios_cover', 'scenarios_rows', 'scenarios_gate')


def find(name):
    found = []
    for module_name in SCENARIO_MODULES:
        if not os.path.exists(os.path.join(HERE, module_name + '.py')):
            continue
        module = importlib.import_module(module_name)
        function = getattr(module, name, None)
        if callable(function):
            found.append((module_name, function))
    if not found:
        raise SystemExit('gen_case: no scenario named %s' % name)
    if len(found) > 1:
        raise SystemExit('gen_case: scenario %s defined in %s'
                         % (name, ', '.join(m for m, _ in found)))
    return found[0][1]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--test', required=True)
    parser.add_argument('--config', type=int, required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=1)
    args = parser.parse_args(argv)

    function = find(args.test)
    scenario = Scenario(args.config, args.test, args.seed)
    result = function(scenario)
    if result is not None and result is not scenario:
        scenario = result
    scenario.emit(args.out)
    net = scenario.net
    print('gen_case: %s, configuration %d, %d cycles, %d ingress words, '
          '%d egress words, %d loads'
          % (args.test, args.config, net.cycle, scenario.ingress_index,
             len(net.egress), len(net.loads)))


if __name__ == '__main__':
    main()
