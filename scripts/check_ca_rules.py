#!/usr/bin/env python3
# ============================================================================
# check_ca_rules.py : proves the automaton table primitive with galois
# ============================================================================
"""Read rtl/ast_ca_rules.vh and check every width from 4 to 16.

The characteristic polynomial of each rule vector's step matrix is found by
galois twice, by Berlekamp-Massey on the cell 0 output sequence and by the
tridiagonal determinant recurrence, and must be primitive. The backward XOR network must be the inverse
of the step matrix, and the last state must be one backward step from the
seed. Any line of a table that does not parse, or a missing width, fails.
"""

import argparse
import pathlib
import re
import sys

import galois
import numpy as np

MIN_WIDTH = 4
MAX_WIDTH = 16
DEFAULT_TABLE = pathlib.Path(__file__).resolve().parent.parent / "rtl" / "ast_ca_rules.vh"

CASE_VALUE = re.compile(r"^5'd(\d+):\s+(ast_ca_rule|ast_ca_last) = 16'h([0-9a-fA-F]{4});$")
CASE_OPEN = re.compile(r"^5'd(\d+): begin$")
BACK_ROW = re.compile(r"^ast_ca_back\[(\d+)\] = (state\[\d+\](?: \^ state\[\d+\])*);$")
SKIPPED = {
    "begin",
    "end",
    "endcase",
    "endfunction",
    "input [4:0] width;",
    "input [AST_CA_MAX_W-1:0] state;",
}


# ----------------------------------------------------------------------------
# Parse
# ----------------------------------------------------------------------------
def parse(path):
    rules, lasts, backs = {}, {}, {}
    function = None
    width = None
    problems = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if line.startswith("function"):
            function = line.split()[-1].rstrip(";")
            continue
        if function is None or not line or line.startswith("//"):
            continue
        if line in SKIPPED or line.startswith("case (") or line.startswith("default:"):
            if line == "endfunction":
                function = None
            continue
        if line == "ast_ca_back = {AST_CA_MAX_W{1'b0}};":
            continue
        match = CASE_VALUE.match(line)
        if match and match.group(2) == function:
            target = rules if function == "ast_ca_rule" else lasts
            target[int(match.group(1))] = int(match.group(3), 16)
            continue
        match = CASE_OPEN.match(line)
        if match and function == "ast_ca_back":
            width = int(match.group(1))
            backs[width] = {}
            continue
        match = BACK_ROW.match(line)
        if match and function == "ast_ca_back" and width is not None:
            bits = [int(b) for b in re.findall(r"state\[(\d+)\]", match.group(2))]
            backs[width][int(match.group(1))] = sum(1 << b for b in bits)
            continue
        problems.append(f"line {number} not understood: {line}")
    return rules, lasts, backs, problems


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def step_matrix(gf2, rule, width):
    matrix = np.zeros((width, width), dtype=int)
    for cell in range(width):
        if cell > 0:
            matrix[cell, cell - 1] = 1
        if cell < width - 1:
            matrix[cell, cell + 1] = 1
        matrix[cell, cell] = rule >> cell & 1
    return gf2(matrix)


def sequence_poly(gf2, step, width):
    # galois' own characteristic_poly is exponential in the width
    state = gf2(np.array([1] + [0] * (width - 1)))
    outputs = []
    for _ in range(2 * width):
        outputs.append(int(state[0]))
        state = step @ state
    return galois.berlekamp_massey(gf2(outputs))


def determinant_poly(gf2, rule, width):
    previous = galois.Poly([1], field=gf2)
    current = galois.Poly([1, rule & 1], field=gf2)
    for cell in range(1, width):
        diagonal = galois.Poly([1, rule >> cell & 1], field=gf2)
        previous, current = current, diagonal * current + previous
    return current


def check_width(gf2, width, rule, last, back_rows):
    problems = []
    if rule >> width:
        problems.append(f"width {width}: rule vector has bits above the width")
    step = step_matrix(gf2, rule, width)
    poly = sequence_poly(gf2, step, width)
    if poly != determinant_poly(gf2, rule, width):
        problems.append(f"width {width}: the two characteristic polynomials differ")
    if poly.degree != width or not poly.is_primitive():
        problems.append(f"width {width}: characteristic polynomial {poly} is not primitive")

    if sorted(back_rows) != list(range(width)):
        problems.append(f"width {width}: backward network rows {sorted(back_rows)}")
        return problems, poly
    back = gf2(np.array([[back_rows[c] >> b & 1 for b in range(width)] for c in range(width)]))
    if not np.array_equal(step @ back, gf2(np.eye(width, dtype=int))):
        problems.append(f"width {width}: backward network is not the inverse step")

    seed = gf2(np.array([1] + [0] * (width - 1)))
    expected_last = back @ seed
    last_bits = gf2(np.array([last >> b & 1 for b in range(width)]))
    if last >> width or not np.array_equal(expected_last, last_bits):
        problems.append(f"width {width}: last state {last:#06x} is not one step back from the seed")
    return problems, poly


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("table", nargs="?", type=pathlib.Path, default=DEFAULT_TABLE)
    args = parser.parse_args()

    if not args.table.exists():
        print(f"FAIL: {args.table} not found", file=sys.stderr)
        return 1
    rules, lasts, backs, problems = parse(args.table)
    gf2 = galois.GF(2)
    checked = 0
    for width in range(MIN_WIDTH, MAX_WIDTH + 1):
        if width not in rules or width not in lasts or width not in backs:
            problems.append(f"width {width}: missing from the table")
            continue
        found, poly = check_width(gf2, width, rules[width], lasts[width], backs[width])
        problems += found
        if not found:
            checked += 1
            print(f"width {width:2d}: rule {rules[width]:#06x}, {poly} primitive")
    extra = sorted(set(rules) - set(range(MIN_WIDTH, MAX_WIDTH + 1)))
    if extra:
        problems.append(f"widths outside {MIN_WIDTH} to {MAX_WIDTH}: {extra}")

    for problem in problems:
        print(f"FAIL: {problem}", file=sys.stderr)
    total = MAX_WIDTH - MIN_WIDTH + 1
    print(f"{checked} passed, {total - checked} failed")
    return 0 if not problems and checked == total else 1


if __name__ == "__main__":
    sys.exit(main())
