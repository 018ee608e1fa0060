#!/usr/bin/env python3
# ============================================================================
# gen_stc_regs_h.py : self-test controller C header from its register map
# ============================================================================
"""Write the C header of the self-test controller's register addresses,
fields and codes from the localparams of rtl/stc/ast_stc_defs.vh. The header
keeps the include file's sections and order. A value may be a literal or an
integer expression of earlier localparams. A localparam whose value cannot
be read stops the script before anything is written."""

import argparse
import pathlib
import sys

import regs_header

ROOT = pathlib.Path(__file__).resolve().parent.parent
DEFS = ROOT / "rtl" / "stc" / "ast_stc_defs.vh"
SCRIPT = "scripts/gen_stc_regs_h.py"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    sections = regs_header.read_sections(DEFS, "AST_STC_", SCRIPT)
    text = regs_header.header(sections, "ast_stc_regs.h",
                              "self-test controller register map, fields and codes",
                              "AST_STC_REGS_H", SCRIPT)
    pathlib.Path(args.output).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
