#!/usr/bin/env python3
# ============================================================================
# gen_regs_h.py : register header from the interface specification
# ============================================================================
"""Write the C register header from the register map and field tables of
the interface specification. Any table line that cannot be read stops the
script, and no header is written."""

import argparse
import re
import sys

PREFIX = "AST_MBIST"
SCRIPT = "scripts/gen_regs_h.py"


class SpecError(Exception):
    pass


# ----------------------------------------------------------------------------
# Reading the specification
# ----------------------------------------------------------------------------
def heading_level(lines, number):
    """Underline character of a heading at this line, or None."""
    if number + 1 >= len(lines):
        return None
    title = lines[number].strip()
    below = lines[number + 1].strip()
    if not title or is_border(lines[number]) or re.fullmatch("[=-]+", title):
        return None
    if re.fullmatch("=+|-+", below) and len(below) >= len(title):
        return below[0]
    return None


def find_section(lines, title, underline):
    """Line range of a section body, up to the next heading of its level or above."""
    stops = "=" if underline == "=" else "=-"
    for number in range(len(lines)):
        if lines[number].strip() == title and heading_level(lines, number) == underline:
            for other in range(number + 2, len(lines)):
                if heading_level(lines, other) in tuple(stops):
                    return number + 2, other
            return number + 2, len(lines)
    raise SpecError(f"section '{title}' not found")


def is_border(line):
    return re.fullmatch(r"=+( +=+)+", line.rstrip()) is not None


def read_table(lines, start, end, what, with_header=False):
    """First simple table in a line range, as a list of rows of cells.

    A row whose first cell is empty continues the row above."""
    number = start
    while number < end and not is_border(lines[number]):
        number += 1
    if number >= end:
        raise SpecError(f"no table in {what}")
    border = lines[number].rstrip()
    spans = [(match.start(), match.end()) for match in re.finditer("=+", border)]
    if not (is_border(lines[number + 2]) and lines[number + 2].rstrip() == border):
        raise SpecError(f"{what}: table header is not closed at line {number + 3}")

    header = [lines[number + 1][left:right if index < len(spans) - 1 else None].strip()
              for index, (left, right) in enumerate(spans)]
    rows = []
    for line_number in range(number + 3, end):
        line = lines[line_number].rstrip()
        if line == border:
            return (header, rows) if with_header else rows
        if not line.strip():
            raise SpecError(f"{what}: blank line inside table at line {line_number + 1}")
        cells = []
        for index, (left, right) in enumerate(spans):
            last = index == len(spans) - 1
            cell = line[left:] if last else line[left:right]
            cells.append(cell.strip())
            if not last and line[right:spans[index + 1][0]].strip():
                raise SpecError(
                    f"{what}: text between columns at line {line_number + 1}: {line!r}"
                )
        if line[: spans[0][0]].strip():
            raise SpecError(f"{what}: text left of the table at line {line_number + 1}")
        if cells[0]:
            rows.append(cells)
        elif rows:
            for index in range(1, len(cells)):
                if cells[index]:
                    rows[-1][index] = (rows[-1][index] + " " + cells[index]).strip()
        else:
            raise SpecError(f"{what}: continuation without a row at line {line_number + 1}")
    raise SpecError(f"{what}: table is not closed")


def parse_bits(text, where):
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text)
    if not match:
        raise SpecError(f"{where}: bit range {text!r} not understood")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    if high < low or high > 31:
        raise SpecError(f"{where}: bit range {text!r} out of order or range")
    return high, low


def macro_name(text, where):
    name = re.sub(r"[^A-Za-z0-9]+", "_", text).strip("_").upper()
    if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
        raise SpecError(f"{where}: cannot name {text!r}")
    return name


# ----------------------------------------------------------------------------
# Tables of the header
# ----------------------------------------------------------------------------
def register_map(lines):
    start, end = find_section(lines, "Register map", "=")
    rows = read_table(lines, start, end, "register map")
    registers = []
    for offset, name, access, reset, description in rows:
        where = f"register map row {name!r}"
        if not re.fullmatch(r"0x[0-9A-Fa-f]{3}", offset):
            raise SpecError(f"{where}: offset {offset!r} not understood")
        if access not in ("RO", "RW", "WO", "W1C", "W1"):
            raise SpecError(f"{where}: access {access!r} not understood")
        single = re.fullmatch(r"([A-Z][A-Z0-9_]*)", name)
        array = re.fullmatch(r"([A-Z][A-Z_]*?)(\d+)\.\.(\d+)", name)
        if single:
            registers.append((single.group(1), int(offset, 16), None, None, access))
        elif array:
            first, last = int(array.group(2)), int(array.group(3))
            if first != 0 or last < 1:
                raise SpecError(f"{where}: array range {name!r} not understood")
            stride = re.search(r"at (0x[0-9A-Fa-f]+) \+ (\d+)n", description)
            if stride and int(stride.group(1), 16) != int(offset, 16):
                raise SpecError(f"{where}: description disagrees with the offset")
            step = int(stride.group(2)) if stride else 4
            registers.append((array.group(1), int(offset, 16), last + 1, step, access))
        else:
            raise SpecError(f"{where}: name not understood")
    return registers


def field_table(lines, title, prefix):
    """Rows of a 'Bits Field ...' table as (name, high, low)."""
    start, end = find_section(lines, title, "-")
    rows = read_table(lines, start, end, f"{title} fields")
    fields = []
    for row in rows:
        where = f"{title} field {row[1]!r}"
        high, low = parse_bits(row[0], where)
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", row[1]):
            raise SpecError(f"{where}: field name is not an identifier")
        fields.append((f"{prefix}_{row[1]}", high, low))
    return fields


FAIL_INFO_NAMES = {
    "port": "PORT",
    "order-file entry": "ENTRY",
    "op index within the element": "OP_INDEX",
    "background loop counter": "LOOP0",
    "order loop counter": "LOOP1",
    "VALID": "VALID",
}


def fail_info_fields(lines):
    """FAIL_INFO is described in a sentence of Other registers."""
    start, end = find_section(lines, "Other registers", "-")
    text = " ".join(line.strip() for line in lines[start:end])
    match = re.search(r"FAIL_INFO holds the head record's (.*?)\.", text)
    if not match:
        raise SpecError("FAIL_INFO sentence not found under Other registers")
    fields = []
    for part in re.split(r", | and ", match.group(1)):
        item = re.fullmatch(r"(.+?) in bits? (\d+(?::\d+)?)", part.strip())
        if not item or item.group(1) not in FAIL_INFO_NAMES:
            raise SpecError(f"FAIL_INFO field {part!r} not understood")
        high, low = parse_bits(item.group(2), "FAIL_INFO")
        fields.append((f"FAIL_INFO_{FAIL_INFO_NAMES[item.group(1)]}", high, low))
    return fields


def order_entry_fields(lines):
    start, end = find_section(lines, "Order file", "-")
    header, rows = read_table(lines, start, end, "order file kinds", with_header=True)
    kind_bits = re.fullmatch(r"Bits (\d+:\d+)", header[1])
    if not kind_bits:
        raise SpecError(f"order file kinds: column {header[1]!r} not understood")
    kinds = []
    fields = []
    for kind, code, text in rows:
        where = f"order file kind {kind!r}"
        if not re.fullmatch(r"[A-Z]+", kind) or not re.fullmatch(r"[0-3]", code):
            raise SpecError(f"{where}: kind or code not understood")
        kinds.append((kind, int(code)))
        if text == "none":
            continue
        # commas inside parentheses belong to the explanation
        for part in re.split(r",\s*(?![^()]*\))", text):
            item = re.fullmatch(r"(\d+(?::\d+)?) ([A-Za-z][A-Za-z ]*?)(?: \(.*\))?", part.strip())
            if not item:
                raise SpecError(f"{where}: field {part!r} not understood")
            high, low = parse_bits(item.group(1), where)
            name = macro_name(item.group(2), where)
            fields.append((f"ENTRY_{kind}_{name}", high, low))
    return parse_bits(kind_bits.group(1), "order file kind"), kinds, fields


def error_codes(lines):
    start, end = find_section(lines, "Program check", "-")
    rows = read_table(lines, start, end, "program check codes")
    codes = []
    for code, name, _ in rows:
        if not re.fullmatch(r"\d+", code) or not re.fullmatch(r"[A-Z]+", name):
            raise SpecError(f"program check row {code!r} {name!r} not understood")
        codes.append((name, int(code)))
    return codes


# ----------------------------------------------------------------------------
# Writing the header
# ----------------------------------------------------------------------------
def define(name, value):
    return f"#define {PREFIX}_{name:<34} {value}"


def field_lines(fields):
    out = []
    for name, high, low in fields:
        mask = ((1 << (high - low + 1)) - 1) << low
        out.append(define(f"{name}_SHIFT", f"{low}u"))
        out.append(define(f"{name}_MASK", f"0x{mask:08X}u"))
    return out


def section(title):
    rule = "// " + "-" * 76
    return ["", rule, f"// {title}", rule]


def build_header(lines):
    registers = register_map(lines)
    groups = [
        ("ID fields", field_table(lines, "ID", "ID")),
        ("CTRL fields", field_table(lines, "CTRL", "CTRL")),
        ("STATUS fields", field_table(lines, "STATUS", "STATUS")),
        ("FAIL_INFO fields", fail_info_fields(lines)),
    ]
    kind_bits, kinds, entry_fields = order_entry_fields(lines)
    codes = error_codes(lines)

    out = [
        "// " + "=" * 76,
        "// ast_mbist_regs.h : MBIST register offsets and fields",
        "// " + "=" * 76,
        f"// Generated by {SCRIPT} from the register map of the interface",
        "// specification. Edit the specification and rerun the script.",
        "",
        "#ifndef AST_MBIST_REGS_H",
        "#define AST_MBIST_REGS_H",
    ]

    out += section("Register offsets")
    for name, offset, count, step, _ in registers:
        if count is None:
            out.append(define(f"{name}_OFFSET", f"0x{offset:03X}u"))
        else:
            out.append(define(f"{name}_OFFSET(n)", f"(0x{offset:03X}u + {step}u * (n))"))
            out.append(define(f"{name}_COUNT", f"{count}u"))

    for title, fields in groups:
        out += section(title)
        out += field_lines(fields)

    out += section("Order file entries")
    out += field_lines([("ENTRY_KIND", *kind_bits)])
    for kind, code in kinds:
        out.append(define(f"ENTRY_KIND_{kind}", f"{code}u"))
    out += field_lines(entry_fields)

    out += section("Start refusal codes")
    for name, code in codes:
        out.append(define(f"ERR_{name}", f"{code}u"))

    out += ["", "#endif", ""]
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", default="doc/interface.rst")
    parser.add_argument("-o", "--output", default="sw/ast_mbist_regs.h")
    args = parser.parse_args()
    with open(args.spec, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    try:
        text = build_header(lines)
    except SpecError as error:
        sys.exit(f"gen_regs_h: {error}")
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
