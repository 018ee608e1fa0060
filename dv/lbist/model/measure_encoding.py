#!/usr/bin/env python3
# ============================================================================
# measure_encoding.py : share of random test cubes that encode
# ============================================================================
"""Encodes random test cubes on one configuration row with every chain as
long as LCHAIN and L = LCHAIN, at the row's reset I and, unless told
otherwise, at I = 0, and prints the share that encode. Every encoded cube is
run through the concrete ring and phase shifter to confirm its care bits.
Exits 1 when a target is given and the reset-I share is below it."""
import argparse
import math
import os
import random
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from lbistmodel import tables  # noqa: E402
from lbistmodel.encode import Encoder, cube_holds  # noqa: E402


def random_cube(rng, lengths, care_bits):
    cells = [(chain, flop) for chain, length in enumerate(lengths) for flop in range(length)]
    return dict((cell, rng.getrandbits(1)) for cell in rng.sample(cells, care_bits))


def measure(row, init_words, lengths, load_len, cubes, care_bits, seed):
    encoder = Encoder(row, init_words, load_len, lengths)
    cube_rng = random.Random(seed)
    fill_rng = random.Random(seed + 1)
    encoded = 0
    for _ in range(cubes):
        cube = random_cube(cube_rng, lengths, care_bits)
        words = encoder.encode(cube, fill_rng)
        if words is None:
            continue
        if not cube_holds(row, init_words, load_len, words, cube):
            raise SystemExit('measure_encoding: encoded words miss a care bit at I = %d'
                             % init_words)
        encoded += 1
    return encoded


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--config', type=int, default=0)
    parser.add_argument('--cubes', type=int, default=2000)
    parser.add_argument('--care', type=float, default=1.0, help='care bits, percent of chain bits')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--target', type=float, default=None,
                        help='percent at the reset I, no limit when absent')
    parser.add_argument('--reset-only', action='store_true', help='leave out I = 0')
    args = parser.parse_args(argv)

    row = tables.row(args.config)
    lengths = [row.lchain] * row.ch
    load_len = row.lchain
    care_bits = math.ceil(sum(lengths) * args.care / 100.0)
    print('row %s: CH %d, E %d, chains of %d flops, L %d, %d care bits per cube '
          '(%.2f %% of %d), %d cubes, seed %d'
          % (row.name, row.ch, row.e, row.lchain, load_len, care_bits, args.care,
             sum(lengths), args.cubes, args.seed))

    shares = {}
    for init_words in (row.i,) if args.reset_only else (row.i, 0):
        start = time.time()
        encoded = measure(row, init_words, lengths, load_len, args.cubes, care_bits, args.seed)
        shares[init_words] = 100.0 * encoded / args.cubes
        label = 'reset I' if init_words == row.i else 'I = 0'
        print('%-8s I %2d: %4d of %d cubes encode, %6.2f %%  (%.1f s)'
              % (label, init_words, encoded, args.cubes, shares[init_words], time.time() - start))

    if args.target is None:
        print('reset I share %.2f %%, no target on this row' % shares[row.i])
        return 0
    if shares[row.i] < args.target:
        print('FAIL encoding at the reset I: %.2f %% is below %.2f %%' % (shares[row.i], args.target))
        return 1
    print('PASS encoding at the reset I: %.2f %% is at least %.2f %%' % (shares[row.i], args.target))
    return 0


if __name__ == '__main__':
    sys.exit(main())
