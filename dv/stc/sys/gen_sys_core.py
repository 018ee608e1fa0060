#!/usr/bin/env python3
# ============================================================================
# gen_sys_core.py : scan core of the system test's logic BIST
# ============================================================================
"""Write core.txt of a logic BIST row's standard testbench core, the core on
which the row's reset GOLDEN was computed."""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', '..', 'lbist', 'model'))

from lbistmodel import core, tables  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--config', type=int, required=True, help='logic BIST row')
    parser.add_argument('--out', required=True, help='folder for core.txt')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    core.standard_core(tables.row(args.config)).write(os.path.join(args.out, 'core.txt'))


if __name__ == '__main__':
    main()
