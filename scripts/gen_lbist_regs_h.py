#!/usr/bin/env python3
# ============================================================================
# gen_lbist_regs_h.py : logic BIST C header from its register map
# ============================================================================
"""Write the C header of the logic BIST's register addresses, fields and
codes from the localparams of rtl/lbist/ast_lbist_defs.vh. The header keeps
the include file's sections and order. A localparam whose value cannot be
read stops the script before anything is written."""

import argparse
import pathlib
import sys

import regs_header

ROOT = pathlib.Path(__file__).resolve().parent.parent
DEFS = ROOT / "rtl" / "lbist" / "ast_lbist_defs.vh"
SCRIPT = "scripts/gen_lbist_regs_h.py"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    sections = regs_header.read_sections(DEFS, "AST_LBIST_", SCRIPT)
    text = regs_header.header(sections, "ast_lbist_regs.h",
                              "logic BIST register map, fields and codes",
                              "AST_LBIST_REGS_H", SCRIPT)
    pathlib.Path(args.output).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
