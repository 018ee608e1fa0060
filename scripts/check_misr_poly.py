#!/usr/bin/env python3
# ============================================================================
# check_misr_poly.py : confirm the MISR polynomial is primitive
# ============================================================================
"""Check that the MISR feedback polynomial is primitive over GF(2).

The polynomial is read from the specification (section Counters and MISR)
and from the RTL constant in rtl/ast_misr.v. Both must name the same terms
and the polynomial must be primitive, or the script exits with status 1.
"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SPEC = ROOT / "doc" / "interface.rst"
RTL = ROOT / "rtl" / "ast_misr.v"
DEGREE = 72


def fail(message):
    print(f"FAIL: {message}")
    sys.exit(1)


def spec_terms(text):
    """Exponents of the polynomial written as ``x^72 + ... + 1``."""
    match = re.search(r"``(x\^72(?:\s*\+\s*(?:x\^\d+|x|1))+)``", text)
    if not match:
        fail("no x^72 polynomial found in the specification")
    terms = set()
    for term in match.group(1).split("+"):
        term = term.strip()
        if term == "1":
            terms.add(0)
        elif term == "x":
            terms.add(1)
        else:
            terms.add(int(term.split("^")[1]))
    return terms


def rtl_terms(text):
    """Exponents of the RTL constant POLY plus the implied x^72."""
    match = re.search(r"localparam\s+\[[^\]]+\]\s+POLY\s*=\s*([^;]+);", text)
    if not match:
        fail("no POLY constant found in the RTL")
    terms = {DEGREE}
    for part in match.group(1).split("|"):
        part = part.strip().strip("()")
        shift = re.fullmatch(r"72'd1\s*<<\s*(\d+)", part)
        if shift:
            terms.add(int(shift.group(1)))
        elif re.fullmatch(r"72'd1", part):
            terms.add(0)
        else:
            fail(f"cannot read POLY term '{part}'")
    return terms


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.parse_args()

    try:
        import galois
    except ImportError:
        fail("the Python package galois is not installed")

    from_spec = spec_terms(SPEC.read_text())
    from_rtl = rtl_terms(RTL.read_text())
    if from_spec != from_rtl:
        fail(f"specification terms {sorted(from_spec)} differ from RTL terms {sorted(from_rtl)}")
    if max(from_spec) != DEGREE:
        fail(f"degree {max(from_spec)} is not {DEGREE}")

    field = galois.GF(2)
    poly = galois.Poly.Degrees(sorted(from_spec, reverse=True), field=field)
    if not poly.is_irreducible():
        fail(f"{poly} is not irreducible")
    if not poly.is_primitive():
        fail(f"{poly} is irreducible but not primitive")
    print(f"PASS: {poly} is primitive")


if __name__ == "__main__":
    main()
