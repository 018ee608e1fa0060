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
import ast
import operator
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
DEFS = ROOT / "rtl" / "stc" / "ast_stc_defs.vh"
SCRIPT = "scripts/gen_stc_regs_h.py"
PREFIX = "AST_STC_"
RULE = "// " + "-" * 76
NAME_COLUMN = 36

# a ruled section title in the include file
SECTION = re.compile(r"^//\s+-{20,}\s*$")
COMMENT = re.compile(r"^//\s*(.*)$")
LOCALPARAM = re.compile(
    r"^localparam\s+(integer|\[\s*(\d+)\s*:\s*0\s*\])\s+(" + PREFIX + r"\w+)\s*=\s*([^;]+);"
)
SIZED = re.compile(r"^(\d+)'([hdb])([0-9a-fA-F_]+)$")
DECIMAL = re.compile(r"^\d+$")
NAME = re.compile(r"\b" + PREFIX + r"\w+\b")
BASES = {"h": 16, "d": 10, "b": 2}

# integer operators allowed in an expression value
OPERATORS = {
    ast.Add: operator.add,
    ast.Sub: operator.sub,
    ast.Mult: operator.mul,
    ast.LShift: operator.lshift,
}


def literal(text):
    """Value of a plain or sized literal, and its width (0 when unsized)."""
    text = text.strip()
    match = SIZED.match(text)
    if match:
        width = int(match.group(1))
        value = int(match.group(3).replace("_", ""), BASES[match.group(2)])
        if value >= 1 << width:
            return None, width
        return value, width
    if DECIMAL.match(text):
        return int(text), 0
    return None, 0


def evaluate(text, known):
    """Value of an integer expression of literals and known names, or None."""
    try:
        tree = ast.parse(text.strip(), mode="eval")
    except SyntaxError:
        return None

    def walk(node):
        if isinstance(node, ast.Expression):
            return walk(node.body)
        if isinstance(node, ast.Constant) and isinstance(node.value, int):
            return node.value
        if isinstance(node, ast.Name) and node.id in known:
            return known[node.id]
        if isinstance(node, ast.BinOp) and type(node.op) in OPERATORS:
            left, right = walk(node.left), walk(node.right)
            if left is None or right is None:
                return None
            return OPERATORS[type(node.op)](left, right)
        return None

    return walk(tree)


def value_of(text, known):
    """Value and width of a localparam's right-hand side."""
    value, width = literal(text)
    if value is None and width == 0 and NAME.search(text):
        value = evaluate(text, known)
    return value, width


def read_sections(path):
    """List of (title, [(name, value, width)]) in file order."""
    lines = path.read_text().splitlines()
    sections = []
    known = {}
    title = None
    index = 0
    while index < len(lines):
        line = lines[index].strip()
        # a title sits between two rules
        if SECTION.match(line) and index + 2 < len(lines) and SECTION.match(lines[index + 2].strip()):
            title = COMMENT.match(lines[index + 1].strip()).group(1).strip()
            sections.append((title, []))
            index += 3
            continue
        match = LOCALPARAM.match(line)
        if match:
            name = match.group(3)
            if title is None:
                raise SystemExit(f"{SCRIPT}: {name} stands before the first section")
            value, width = value_of(match.group(4), known)
            if value is None or value < 0:
                raise SystemExit(f"{SCRIPT}: the value of {name} cannot be read")
            if match.group(2) is not None:
                declared = int(match.group(2)) + 1
                if value >= 1 << declared:
                    raise SystemExit(f"{SCRIPT}: the value of {name} does not fit its range")
                width = max(width, declared)
            known[name] = value
            sections[-1][1].append((name, value, width))
        elif line.startswith("localparam"):
            raise SystemExit(f"{SCRIPT}: cannot parse line {index + 1}: {line}")
        index += 1
    if not any(entries for _, entries in sections):
        raise SystemExit(f"{SCRIPT}: no localparam found in {path.name}")
    return sections


def define(name, value, width):
    # byte-wide and wider vectors are addresses, masks and keys, shown in hex
    text = f"0x{value:02X}u" if width >= 8 else f"{value}u"
    return f"#define {name:<{NAME_COLUMN}} {text}"


def header(sections):
    out = [
        "// " + "=" * 76,
        "// ast_stc_regs.h : self-test controller register map, fields and codes",
        "// " + "=" * 76,
        f"// Generated by {SCRIPT} from the register map include.",
        "// Edit the include and rerun the script.",
        "",
        "#ifndef AST_STC_REGS_H",
        "#define AST_STC_REGS_H",
        "",
    ]
    for title, entries in sections:
        if not entries:
            continue
        out += [RULE, "// " + title, RULE]
        out += [define(name, value, width) for name, value, width in entries]
        out.append("")
    out.append("#endif")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    text = header(read_sections(DEFS))
    pathlib.Path(args.output).write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
