#!/usr/bin/env python3
# ============================================================================
# mutants.py : draws, applies and runs one-line RTL mutants
# ============================================================================
"""Mutation runs of the RTL against the tests of the Makefile.

draw   picks lines with shuf and writes the mutant table, adding rows only
run    applies every mutant to a copy of rtl/ and runs its test
check  runs the rows of the units given with --units and fails on a survivor

The added test column of the table replaces the drawn test of a survivor.
It may also say "equivalent" (a formal equivalence check of the mutated
module), "equivalent NAME=VALUE ..." (the same check with those top
parameters) or "waived: <reason>" (at most two rows).

A line is control logic when it holds a condition, a comparison or a logical
operator, or when it assigns a state, counter, pointer or flag register (the
name holds state, count, cnt, ptr, valid, req, ack, busy, done or grant, or
starts with st_ or ends in _q or _en). Every other line that an operator
applies to is datapath, except reset values of datapath registers, which no
logic relies on. Lines that test the reset itself are not drawn.
"""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
RTL_LIST = "rtl/ast_mbist.f"
TABLE = ROOT / "dv" / "mutants" / "table.rst"
RESULTS = ROOT / "dv" / "mutants" / "results.rst"
BUILD = ROOT / "build" / "mutants"
RANDOM_SEED = b"ast_mutants_1"
UNIT_PREFIX = "ast_"
RTL_FOLDER = "rtl"
EQUIV_OPTIONS = ""
MAX_JOBS = 6
# Rows first drawn per unit and class before the rest, and whether lines
# outside RTL_FOLDER (shared wrappers) are drawn
UNIT_FLOOR = 0
OWN_FOLDER_ONLY = False

# Files and folders the test recipes read besides rtl/
LINKED = ["Makefile", "tools", "dv", "scripts", "sw"]

# ----------------------------------------------------------------------------
# Test of each unit
# ----------------------------------------------------------------------------
UNIT_TEST = {
    "access": "unit.regs",
    "apb_regs": "unit.regs",
    "order_file": "unit.regs",
    "reg_config": "unit.regs",
    "reg_command": "unit.regs",
    "reg_readout": "unit.regs",
    "prog_check": "unit.prog_check",
    "element_rom": "unit.prog_check",
    "tdr": "unit.tdr",
    "tdr_link": "unit.tdr",
    "sync": "unit.tdr",
    "reset_sync": "unit.tdr",
    "addr_gen": "unit.addr_gen",
    "data_fn": "unit.data_fn",
    "rnd_fn": "unit.data_fn",
    "data_gen": "unit.data_fn",
    "collar": "unit.collar",
    "fifo_store": "unit.fail_fifo",
    "fail_fifo": "unit.fail_fifo",
    "fail_count": "unit.fail_count",
    "misr": "unit.misr",
    "tr_window": "unit.transparent",
    "tr_order": "unit.transparent",
    "down_count": "unit.down_count",
    "transparent": "unit.transparent",
    "sequencer": "case.a4_marchc_saf",
    "lookahead": "top.cycles_0_1",
    "compare": "case.a4_marchc_saf",
    "mbist": "top.por_1",
}

# Units without a unit test take a top-level test by the first keyword found
TOP_UNITS = {"sequencer", "lookahead", "compare", "mbist"}
KEYWORD_TEST = [
    (r"pause", "top.pause_1"),
    (r"abort", "top.abort_mid"),
    (r"timeout", "top.pass_timeout"),
    (r"rerun", "case.a4_marchc_rerun"),
    (r"(^|[^a-z])skip", "case.a4_marchc_rerun"),
    (r"(^|[^a-z])stop", "case.a4_marchc_stop"),
    (r"(^|[^a-z])halt", "case.a4_marchc_stop"),
    (r"grant", "top.stale_ack"),
    (r"(^|[^a-z])hold", "top.stale_ack"),
    (r"(^|[^a-z])func_", "top.func_mid"),
    (r"(^|[^a-z])por_", "top.por_1"),
    (r"(^|[^a-z])tr_", "top.tr_saf"),
    (r"transparent", "top.tr_saf"),
]

# ----------------------------------------------------------------------------
# Line classes
# ----------------------------------------------------------------------------
SKIP_LINE = re.compile(
    r"^\s*($|//|`|module\b|endmodule|input\b|output\b|inout\b|localparam\b|parameter\b|"
    r"integer\b|genvar\b|function\b|endfunction|for\s*\(|end\b|begin\b|default\b|"
    r"case[xz]?\s*\(|endcase|always\b|generate\b|endgenerate|initial\b|\.\w+\s*\()"
)
DECL_ONLY = re.compile(r"^\s*(reg|wire)\b[^=]*;\s*(//.*)?$")
ASSIGN = re.compile(
    r"^(\s*(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?"
    r"[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)\s*)(.*)$"
)
CASE_LABEL = re.compile(r"^\s*[\w']+(?:\s*,\s*[\w']+)*\s*:\s*(?!=)")
COND_START = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\(")
CONTROL_NAME = re.compile(
    r"(state|count|cnt|ptr|valid|req|ack|busy|done|grant|^st_|_q$|_en$)"
)
COMPARE = re.compile(r"==|!=|&&|\|\||(?<![<=!])<(?![<=])|(?<![->])>(?![>=])|>=|\?|(?<![!=])!(?!=)")


def split_line(text):
    """Return (head, expression) where only the expression may be mutated."""
    match = COND_START.match(text)
    if match:
        return "", text
    match = CASE_LABEL.match(text)
    if match:
        head, rest = split_line(text[match.end():])
        return match.group(0) + head, rest
    match = ASSIGN.match(text)
    if match:
        return match.group(1), match.group(2)
    return "", text


def target_name(text):
    match = re.match(r"^\s*(?:assign\s+|(?:wire|reg)\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)", text)
    return match.group(1) if match else ""


def in_reset_branch(lines, index):
    for back in range(index - 1, max(-1, index - 60), -1):
        previous = lines[back]
        if re.search(r"if\s*\(\s*!\s*\w*rst\w*_n\s*\)", previous):
            return True
        if re.search(r"\belse\b|\balways\b|\bend\b\s*$", previous):
            return False
    return False


def is_control(text):
    head, expression = split_line(text)
    if COND_START.match(text) or COMPARE.search(expression):
        return True
    name = target_name(text) if head else ""
    return bool(name and CONTROL_NAME.search(name))


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
def matching_paren(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def op_cond_invert(text, reset):
    match = COND_START.match(text)
    if not match or re.search(r"rst\w*_n", text):
        return None
    open_at = match.end() - 1
    close_at = matching_paren(text, open_at)
    if close_at < 0:
        return None
    inner = text[open_at + 1:close_at]
    return text[:open_at + 1] + "!(" + inner + ")" + text[close_at:]


def substitute(pattern, replace):
    def operator(text, reset):
        head, expression = split_line(text)
        match = re.search(pattern, expression)
        if not match:
            return None
        value = replace(match) if callable(replace) else replace
        return head + expression[:match.start()] + value + expression[match.end():]
    return operator


def flip_constant(match):
    width, base, digits = match.group(1), match.group(2).lower(), match.group(3)
    digits = digits.replace("_", "")
    value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
    text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{base}{text}"


def op_reset_flip(text, reset):
    if not reset:
        return None
    return substitute(r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)", flip_constant)(text, reset)


def op_const_flip(text, reset):
    if reset:
        return None
    return substitute(r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)", flip_constant)(text, reset)


def swap(first, second):
    def replace(match):
        return second if match.group(0) == first else first
    return replace


OPERATORS = [
    ("cond_invert", op_cond_invert),
    ("eq_ne", substitute(r"==|!=", swap("==", "!="))),
    ("rel_bound", substitute(r"(?<![<=!])<(?![<=])|>=|(?<![->])>(?![>=])",
                             lambda m: {"<": "<=", ">=": ">", ">": ">="}[m.group(0)])),
    ("and_or", substitute(r"&&|\|\|", swap("&&", "||"))),
    ("not_drop", substitute(r"(?<![!=])!(?=[\w(])", "")),
    ("reset_flip", op_reset_flip),
    ("const_flip", op_const_flip),
    ("plus_minus", substitute(r" \+ | - ", swap(" + ", " - "))),
    ("bit_and_or", substitute(r" & | \| ", swap(" & ", " | "))),
    ("xor_or", substitute(r" \^ ", " | ")),
    ("shift_dir", substitute(r"<<|>>", swap("<<", ">>"))),
]
CONTROL_OPERATORS = ["cond_invert", "eq_ne", "rel_bound", "and_or", "not_drop", "reset_flip", "const_flip"]
DATA_OPERATORS = ["plus_minus", "bit_and_or", "xor_or", "shift_dir", "const_flip", "reset_flip", "not_drop"]


def applicable(text, reset, names):
    table = dict(OPERATORS)
    found = []
    for name in names:
        mutated = table[name](text, reset)
        if mutated is not None and mutated != text:
            found.append((name, mutated))
    return found


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
COLUMNS = ["Id", "Unit", "File", "Line", "Class", "Operator", "Old text", "New text", "Test", "Added test"]
OLD_COLUMNS = COLUMNS[:-1]


def rtl_files(root):
    files = []
    for entry in (root / RTL_LIST).read_text().split():
        if entry.startswith("+") or entry.startswith("-"):
            continue
        if OWN_FOLDER_ONLY and pathlib.PurePath(entry).parent != pathlib.PurePath(RTL_FOLDER):
            continue
        if entry.endswith(".v"):
            files.append(entry)
    return files


def literal(text):
    return "``" + text.strip() + "``"


def unliteral(text):
    text = text.strip()
    if not (text.startswith("``") and text.endswith("``")):
        raise ValueError(f"not a literal: {text}")
    return text[2:-2]


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    current = None
    for line in TABLE.read_text().splitlines():
        if line.startswith("   * -"):
            current = [line[6:].strip()]
            rows.append(current)
        elif line.startswith("     -") and current is not None:
            current.append(line[6:].strip())
    rows = rows[1:]
    parsed = []
    for cells in rows:
        if len(cells) == len(OLD_COLUMNS):
            cells = cells + [""]
        if len(cells) != len(COLUMNS):
            raise ValueError(f"table row with {len(cells)} cells: {cells}")
        row = dict(zip(COLUMNS, cells))
        row["Old text"] = unliteral(row["Old text"])
        row["New text"] = unliteral(row["New text"])
        row["Line"] = int(row["Line"])
        parsed.append(row)
    return parsed


def write_table(rows):
    out = [
        ".. " + "=" * 75,
        ".. table.rst : deliberate RTL faults for the mutation runs",
        ".. " + "=" * 75,
        "",
        "##############",
        "Mutant table",
        "##############",
        "",
        ".. sectnum::",
        "",
        "Mutants",
        "=======",
        "",
        "Every row is a deliberate one-line fault in the RTL, applied only to a copy",
        f"of ``rtl/`` under ``{BUILD.relative_to(ROOT)}/`` and never to the product. The table is",
        "generated by ``scripts/mutants.py draw``, which draws the lines with",
        "``shuf`` and a fixed random source. A later draw only adds rows, and a row",
        "is removed only when its mutant does not build or its line is gone.",
        "",
        "A line is control logic when it holds a condition, a comparison or a",
        "logical operator, or when it assigns a state, counter, pointer or flag",
        "register. Every other line is datapath. Half of the rows are drawn from",
        "each class. The test column names the test that must fail with the",
        "mutant applied.",
        "",
    ]
    if UNIT_FLOOR:
        out += [
            f"Each unit without a row of a class is first given {UNIT_FLOOR} row of that class,",
            "drawn from its own lines, and the other rows are drawn over the lines of",
            "every unit.",
            "",
        ]
    out += [
        "A mutant that survives its test is given a new or stronger test instead",
        "of a new draw. The added test column then names the test that must fail,",
        "and the runs use it in place of the test column, which keeps the drawn",
        "value. The column is edited by hand and kept by later draws. It can also",
        "hold one of two other entries:",
        "",
        "* ``equivalent``, where the run proves the mutated module equivalent to",
        "  the unchanged one by a formal equivalence check instead of a test. The",
        "  proof uses the block's own top parameters unless the entry names",
        "  others, as in ``equivalent CONFIG=1``. A line that only some",
        "  configurations elaborate is proved on one that holds every node kind",
        "  the line serves, because a proof where the line is absent shows nothing.",
        "* ``waived:`` and a reason, where a surviving test is accepted. At most",
        "  two rows may be waived.",
        "",
        "The following table lists the mutants.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
    ]
    out.append("   * - " + COLUMNS[0])
    for column in COLUMNS[1:]:
        out.append("     - " + column)
    for row in rows:
        cells = [row["Id"], row["Unit"], row["File"], str(row["Line"]), row["Class"],
                 row["Operator"], literal(row["Old text"]), literal(row["New text"]), row["Test"],
                 row.get("Added test", "")]
        out.append("   * - " + cells[0])
        for cell in cells[1:]:
            out.append(("     - " + cell).rstrip())
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(out) + "\n")


def random_source(size=1 << 20):
    path = BUILD / "shuf_random_source.bin"
    BUILD.mkdir(parents=True, exist_ok=True)
    blocks = []
    counter = 0
    while sum(len(block) for block in blocks) < size:
        blocks.append(hashlib.sha256(RANDOM_SEED + counter.to_bytes(8, "big")).digest())
        counter += 1
    path.write_bytes(b"".join(blocks)[:size])
    return path


def shuf(items, count, source):
    result = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def unit_of(path):
    return pathlib.Path(path).stem.removeprefix(UNIT_PREFIX)


def test_for(unit, text):
    """A keyword entry may name the units it serves as a third item."""
    if unit in TOP_UNITS:
        lowered = text.lower()
        for keyword, test, *units in KEYWORD_TEST:
            if units and unit not in units[0]:
                continue
            if re.search(keyword, lowered):
                return test
    return UNIT_TEST[unit]


def prune(rows):
    """Drop the rows whose line is gone, the only reason a row may leave."""
    kept = []
    for row in rows:
        path = ROOT / row["File"]
        lines = path.read_text().splitlines() if path.exists() else []
        index, where = locate(lines, row)
        if index is None:
            print(f"{row['Id']} leaves the table: {where} in {row['File']}")
            continue
        kept.append(row)
    return kept


def draw(args):
    rows = read_table()
    if args.prune:
        rows = prune(rows)
    if len(rows) >= args.count:
        if args.prune:
            write_table(rows)
        print(f"table holds {len(rows)} rows, nothing drawn")
        return 0
    used = {(row["File"], row["Old text"]) for row in rows}
    candidates = {"control": {}, "datapath": {}}
    for path in rtl_files(ROOT):
        lines = (ROOT / path).read_text().splitlines()
        stripped = [line.strip() for line in lines]
        for index, line in enumerate(lines):
            code = line.split("//")[0].rstrip()
            if SKIP_LINE.match(code) or DECL_ONLY.match(code) or not code.strip():
                continue
            if stripped.count(line.strip()) != 1 or (path, line.strip()) in used:
                continue
            if re.search(r"rst\w*_n", code):
                continue
            reset = in_reset_branch(lines, index)
            kind = "control" if is_control(code) else "datapath"
            if kind == "datapath" and reset:
                continue
            names = CONTROL_OPERATORS if kind == "control" else DATA_OPERATORS
            options = applicable(code, reset, names)
            if code != line.rstrip() or not options:
                continue
            candidates[kind][f"{path}:{index + 1}"] = (line, options)
    source = random_source()
    missing = args.count - len(rows)
    # Rows replaced after a prune keep the table half control, half datapath.
    control = sum(1 for row in rows if row["Class"] == "control")
    want_control = min(missing, max(0, args.count // 2 - control))
    want = {"control": want_control, "datapath": missing - want_control}
    drawn = []
    for kind in ("control", "datapath"):
        keys = sorted(candidates[kind])
        # A unit without a row of this class gets UNIT_FLOOR rows first, so
        # that a small unit is not left out by a draw over all lines.
        have = {unit_of(row["File"]) for row in rows if row["Class"] == kind}
        units = sorted({unit_of(key.rsplit(":", 1)[0]) for key in keys} - have)
        for unit in units if UNIT_FLOOR else []:
            own = [key for key in keys if unit_of(key.rsplit(":", 1)[0]) == unit]
            count = min(UNIT_FLOOR, want[kind] - sum(1 for entry in drawn if entry[0] == kind))
            for key in shuf(own, count, source) if count > 0 else []:
                drawn.append((kind, key))
        taken = {key for entry_kind, key in drawn if entry_kind == kind}
        rest = [key for key in keys if key not in taken]
        count = want[kind] - len(taken)
        for key in shuf(rest, count, source) if count > 0 else []:
            drawn.append((kind, key))
    next_id = max((int(row["Id"][1:]) for row in rows), default=0) + 1
    for number, (kind, key) in enumerate(drawn):
        path, line_number = key.rsplit(":", 1)
        line, options = candidates[kind][key]
        name, mutated = options[number % len(options)]
        unit = unit_of(path)
        rows.append({
            "Id": f"m{next_id:02d}", "Unit": unit, "File": path, "Line": int(line_number),
            "Class": kind, "Operator": name, "Old text": line.strip(),
            "New text": mutated.strip(), "Test": test_for(unit, line), "Added test": "",
        })
        next_id += 1
    write_table(rows)
    print(f"{len(drawn)} rows drawn, table holds {len(rows)}")
    return 0


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def make_copy(folder, snapshot):
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(snapshot, folder / "rtl")
    for name in LINKED:
        os.symlink(os.path.relpath(ROOT / name, folder), folder / name)


def locate(lines, row):
    old = row["Old text"]
    index = row["Line"] - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index, "at line"
    matches = [number for number, line in enumerate(lines) if line.strip() == old]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0] + 1}"
    return None, "line gone" if not matches else f"line gone ({len(matches)} matches)"


BUILD_ERROR = re.compile(r"^\S+:\d+: error:", re.M)
RUN_FAILURE = re.compile(r"^(ERROR|FATAL):|TEST FAILED|watchdog", re.M)


def run_test(folder, test, timeout):
    result = folder / "build" / "test" / f"{test}.result"
    log = folder / "build" / "test" / f"{test}.log"
    for stale in (result, log):
        if stale.exists():
            stale.unlink()
    # The copy's make must not inherit the caller's variables (BUILD among them).
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL")}
    start = time.monotonic()
    subprocess.run(["make", "--no-print-directory", "-C", str(folder), f"TEST_TIMEOUT={timeout}",
                    f"build/test/{test}.result"], capture_output=True, text=True, env=environment)
    seconds = time.monotonic() - start
    line = result.read_text().strip() if result.exists() else "FAIL: no result file"
    text = log.read_text(errors="replace") if log.exists() else ""
    return line, text, seconds


def classify(line, text):
    if line.startswith("PASS"):
        return "survived", "test passed"
    if "time-out" in line:
        return "no-kill", line.split(": ", 1)[-1]
    if BUILD_ERROR.search(text) and not RUN_FAILURE.search(text):
        first = BUILD_ERROR.search(text)
        detail = text[first.start():].splitlines()[0]
        return "no-kill", "build error: " + detail
    if "watchdog" in text:
        return "killed", "cycle watchdog"
    failure = RUN_FAILURE.search(text)
    if failure:
        detail = text[failure.start():].splitlines()[0]
        return "killed", detail[:100]
    return "killed", line.split(": ", 1)[-1]


def snapshot_rtl():
    snapshot = BUILD / "snapshot" / "rtl"
    if snapshot.parent.exists():
        shutil.rmtree(snapshot.parent)
    shutil.copytree(ROOT / "rtl", snapshot)
    return snapshot


EQUIVALENT = "equivalent"
WAIVED = "waived:"
MAX_WAIVED = 2
YOSYS = os.environ.get("YOSYS", "yosys")


def proof_of(row):
    """Top parameters of an equivalence row (empty for the block's own), or None."""
    added = row.get("Added test", "")
    if added != EQUIVALENT and not added.startswith(EQUIVALENT + " "):
        return None
    return added[len(EQUIVALENT):].split()


def test_of(row):
    added = row.get("Added test", "")
    if proof_of(row) is not None:
        return added
    if not added or added.startswith(WAIVED):
        return row["Test"]
    return added


def waiver_of(row):
    added = row.get("Added test", "")
    return added[len(WAIVED):].strip() if added.startswith(WAIVED) else ""


# ----------------------------------------------------------------------------
# Equivalence proof
# ----------------------------------------------------------------------------
PARAMETER = re.compile(r"^[A-Za-z_]\w*=\d+$")
INSTANCE = re.compile(r"^\s*(ast_\w+)\s*(?:#|\w+\s*\()", re.M)


def module_files(folder, top):
    """The files of a module and of every module below it."""
    files, pending = [], [top]
    while pending:
        name = pending.pop()
        # a block may use a wrapper of the shared rtl/ folder
        found = [f"{base}/{name}.v" for base in dict.fromkeys((RTL_FOLDER, "rtl"))
                 if (folder / base / f"{name}.v").exists()]
        if not found or found[0] in files:
            continue
        path = folder / found[0]
        files.append(found[0])
        pending += INSTANCE.findall(path.read_text())
    return files


def prove_equivalent(folder, snapshot, row, timeout):
    """Proves the mutated module equivalent to the unchanged one, register by register."""
    top = pathlib.Path(row["File"]).stem
    golden = folder / "golden"
    shutil.copytree(snapshot, golden / "rtl")
    files = module_files(golden, top)

    # The reader ignores a setting that names no parameter of the top, so a
    # row's own setting must name one, and the block's are kept only where
    # they do. Otherwise a proof on the defaults would pass for that row.
    named = proof_of(row)
    settings = named or re.findall(r"-G\s+(\S+)", EQUIV_OPTIONS)
    bad = [setting for setting in settings if not PARAMETER.match(setting)]
    if bad:
        return "survived", f"equivalence not run: parameter setting {bad[0]} is not NAME=VALUE", 0.0
    text = (golden / files[0]).read_text()
    absent = [setting for setting in settings
              if not re.search(r"\bparameter\b[^;]*\b" + setting.split("=")[0] + r"\s*=", text)]
    if named and absent:
        return "survived", f"equivalence not run: {top} has no parameter {absent[0].split('=')[0]}", 0.0
    settings = [setting for setting in settings if setting not in absent]
    options = "".join(f" -G {setting}" for setting in settings) + re.sub(r"\s*-G\s+\S+", "", EQUIV_OPTIONS)
    where = f" on {' '.join(settings)}" if settings else " on the module's own parameters"
    # Wires that drive nothing are purged before the match, so a changed bit
    # that no register or output reads does not count against equivalence.
    steps = []
    for name, base in (("gold", golden), ("gate", folder)):
        paths = " ".join(str(base / file) for file in files)
        steps += [f"read_slang -I {base / RTL_FOLDER} -I {base / RTL_FOLDER / 'cfg'} {paths} --top {top}"
                  f"{options}",
                  "proc", "memory", "opt_clean -purge",
                  "async2sync", "flatten", f"rename {top} {name}", f"design -stash {name}"]
    steps += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_simple", "equiv_induct",
              "equiv_status -assert"]
    script = folder / "equivalence.ys"
    script.write_text("\n".join(steps) + "\n")
    log = folder / "equivalence.log"
    start = time.monotonic()
    try:
        with log.open("w") as handle:
            code = subprocess.run([YOSYS, "-s", str(script)], stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return "survived", f"equivalence proof time-out after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    proven = re.search(r"Of those cells (\d+) are proven and 0 are unproven", text)
    if code == 0 and proven and "Equivalence successfully proven" in text:
        return EQUIVALENT, f"{proven.group(1)} equivalence points proven{where} ({', '.join(files)})", seconds
    error = re.search(r"^ERROR:.*$", text, re.M)
    return "survived", "equivalence not proven: " + (error.group(0)[:80] if error else "see log"), seconds


def file_hash(path):
    return hashlib.sha256(path.read_bytes()).hexdigest()[:12] if path.exists() else "none"


def run_rows(rows, jobs, timeout):
    snapshot = snapshot_rtl()
    tests = sorted({test_of(row) for row in rows if proof_of(row) is None})
    baseline = {}

    def base(test):
        folder = BUILD / "base" / test
        make_copy(folder, snapshot)
        line, text, seconds = run_test(folder, test, timeout)
        return test, line, seconds

    def mutant(row):
        folder = BUILD / row["Id"]
        make_copy(folder, snapshot)
        path = folder / row["File"]
        test = test_of(row)
        result = {"test": test, "hash": file_hash(path), "line": "-", "seconds": 0.0}
        if not path.exists():
            return row["Id"], dict(result, outcome="line gone", detail="file gone")
        lines = path.read_text().splitlines(keepends=True)
        index, where = locate([line.rstrip("\n") for line in lines], row)
        if index is None:
            return row["Id"], dict(result, outcome="line gone", detail=where)
        result["line"] = str(index + 1)
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        if proof_of(row) is not None:
            lines[index] = indent + row["New text"] + "\n"
            path.write_text("".join(lines))
            outcome, detail, seconds = prove_equivalent(folder, snapshot, row, timeout)
            return row["Id"], dict(result, outcome=outcome, detail=detail, seconds=seconds)
        if not baseline[test][0].startswith("PASS"):
            return row["Id"], dict(result, outcome="not run",
                                   detail="test fails without the mutant: " + baseline[test][0])
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["New text"] + "\n"
        path.write_text("".join(lines))
        line, text, seconds = run_test(folder, test, timeout)
        outcome, detail = classify(line, text)
        if outcome == "survived" and waiver_of(row):
            outcome, detail = "waived", waiver_of(row)
        return row["Id"], dict(result, outcome=outcome, detail=detail, seconds=seconds)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, line, seconds in pool.map(base, tests):
            baseline[test] = (line, seconds)
            print(f"baseline {test}: {line} ({seconds:.0f} s)", flush=True)
        results = {}
        for identifier, result in pool.map(mutant, rows):
            results[identifier] = result
            print(f"{identifier}: {result['outcome']}, {result['detail']} "
                  f"({result['test']}, line {result['line']}, {result['seconds']:.0f} s)", flush=True)
    return baseline, results


# ----------------------------------------------------------------------------
# Results file
# ----------------------------------------------------------------------------
RESULT_COLUMNS = ["Id", "Test run", "Line", "File hash", "Outcome", "Detail", "Seconds"]
BASE_COLUMNS = ["Test", "Result", "Seconds"]
OUTCOMES = ("killed", EQUIVALENT, "waived", "survived", "no-kill", "not run", "line gone")
PASSING = ("killed", EQUIVALENT, "waived")


def list_tables(path):
    """Rows of every list-table of an RST file, as lists of cells."""
    tables = []
    current = None
    for line in path.read_text().splitlines() if path.exists() else []:
        if line.startswith(".. list-table::"):
            current = []
            tables.append(current)
        elif line.startswith("   * -") and current is not None:
            current.append([line[6:].strip()])
        elif line.startswith("     -") and current:
            current[-1].append(line[6:].strip())
    return tables


def read_results():
    tables = list_tables(RESULTS)
    results, baseline = {}, {}
    if len(tables) >= 2 and tables[0] and tables[0][0] == RESULT_COLUMNS:
        for cells in tables[0][1:]:
            row = dict(zip(RESULT_COLUMNS, cells))
            results[row["Id"]] = {"test": row["Test run"], "line": row["Line"], "hash": row["File hash"],
                                  "outcome": row["Outcome"], "detail": row["Detail"],
                                  "seconds": float(row["Seconds"])}
        for cells in tables[1][1:]:
            row = dict(zip(BASE_COLUMNS, cells))
            baseline[row["Test"]] = (row["Result"], float(row["Seconds"]))
    return baseline, results


def rst_text(text):
    return text.replace("`", "'").replace("*", "\\*")


def write_results(rows, baseline, results, timeout):
    counts = {}
    for row in rows:
        outcome = results[row["Id"]]["outcome"]
        counts[outcome] = counts.get(outcome, 0) + 1
    out = [
        ".. " + "=" * 75,
        ".. results.rst : outcome of the mutation runs",
        ".. " + "=" * 75,
        "",
        "###################",
        "Mutant run results",
        "###################",
        "",
        ".. sectnum::",
        "",
        "Results",
        "=======",
        "",
        "This file is written by ``scripts/mutants.py run`` from the mutant table.",
        "A mutant is killed when its test fails by an assertion, a check or the",
        "cycle watchdog of the testbench. A build error or a wall-clock time-out is",
        "no kill. A mutant whose test already fails on the unchanged RTL is not run.",
        "The test run is the added test of the table where one is given. A row",
        "marked equivalent is proved by a formal equivalence check of its module,",
        "register by register, and a waived row that survives is listed as waived.",
        f"Every test ran with a wall-clock limit of {timeout} s.",
        "",
        "The line is where the mutant was applied, after moved lines were found",
        "again by their text. The file hash is the start of the SHA-256 of the",
        "unchanged RTL file, so ``scripts/mutants.py run --changed`` can rerun the",
        "rows whose file changed since.",
        "",
        "The following table counts the outcomes.",
        "",
        "=============  =====",
        "Outcome        Rows",
        "=============  =====",
    ]
    for outcome in OUTCOMES:
        out.append(f"{outcome:<13}  {counts.get(outcome, 0):>5}")
    out += ["=============  =====", "", "The following table gives each mutant's outcome.", "",
            ".. list-table::", "   :header-rows: 1", ""]
    out.append("   * - " + RESULT_COLUMNS[0])
    out += ["     - " + column for column in RESULT_COLUMNS[1:]]
    for row in rows:
        result = results[row["Id"]]
        cells = [row["Id"], result["test"], result["line"], result["hash"], result["outcome"],
                 rst_text(result["detail"])[:110], f"{result['seconds']:.0f}"]
        out.append("   * - " + cells[0])
        out += ["     - " + cell for cell in cells[1:]]
    out += ["", "Tests without mutants", "=====================", "",
            "The following table gives each test's result on the unchanged RTL.", "",
            ".. list-table::", "   :header-rows: 1", "",
            "   * - " + BASE_COLUMNS[0]] + ["     - " + column for column in BASE_COLUMNS[1:]]
    for test, (line, seconds) in sorted(baseline.items()):
        out += [f"   * - {test}", f"     - {rst_text(line)}", f"     - {seconds:.0f}"]
    RESULTS.write_text("\n".join(out) + "\n")


def changed_rows(rows, results):
    changed = []
    for row in rows:
        previous = results.get(row["Id"])
        if (previous is None or previous["hash"] != file_hash(ROOT / row["File"])
                or previous["test"] != test_of(row)):
            changed.append(row)
    return changed


def run(args):
    table = read_table()
    if not table:
        print("FAIL mutants: the table is empty or missing")
        return 1
    old_baseline, old_results = read_results()
    rows = table
    if args.ids:
        rows = [row for row in table if row["Id"] in args.ids.split(",")]
    elif args.changed:
        rows = changed_rows(table, old_results)
        print(f"{len(rows)} rows with a changed file or test: {' '.join(row['Id'] for row in rows)}")
    if not rows:
        return 0
    baseline, results = run_rows(rows, min(args.jobs, MAX_JOBS), args.timeout)
    merged = dict(old_results)
    merged.update(results)
    merged_baseline = dict(old_baseline)
    merged_baseline.update(baseline)
    if all(row["Id"] in merged for row in table):
        used = {test_of(row) for row in table}
        write_results(table, {test: value for test, value in merged_baseline.items() if test in used},
                      merged, args.timeout)
    else:
        print("results.rst not written: some rows have never run")
    counts = {}
    for result in results.values():
        counts[result["outcome"]] = counts.get(result["outcome"], 0) + 1
    print(f"{len(rows)} mutants run: " + ", ".join(f"{counts.get(name, 0)} {name}" for name in OUTCOMES))
    return 0


def check(args):
    units = set(args.units.split())
    table = read_table()
    rows = [row for row in table if row["Unit"] in units]
    if not units or not rows:
        print("FAIL mutants-ci: no unit marked as in CI, or no row of those units")
        return 1
    waived = [row["Id"] for row in table if waiver_of(row)]
    if len(waived) > MAX_WAIVED:
        print(f"FAIL mutants-ci: {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
        return 1
    baseline, results = run_rows(rows, min(args.jobs, MAX_JOBS), args.timeout)
    failed = 0
    for row in rows:
        result = results[row["Id"]]
        status = "PASS" if result["outcome"] in PASSING else "FAIL"
        failed += status == "FAIL"
        print(f"{status} mutant {row['Id']} {row['Unit']} {result['test']}: "
              f"{result['outcome']}, {result['detail']}")
    print(f"{len(rows) - failed} killed, proven equivalent or waived, {failed} failed")
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
# Each block has its own file list, table, results and random source. The
# scan network's units are mapped to its tests here.
PSN_UNIT_TEST = {
    "psn_node": "psn.unit.node",
    "psn_field": "psn.unit.node",
    "psn_scan_host": "psn.unit.scan_host",
    "psn_ingress": "psn.top.err_crc_resync",
    "psn_root_regs": "psn.top.pr1_status_clear_b2b",
    "psn_egress": "psn.top.regs_small16",
    "psn_repair_host": "psn.top.rep_flow_small8",
    "psn_bira": "psn.top.rep_random_maps",
    "psn_bira_sub": "psn.top.rep_random_maps",
    "psn_fuse": "psn.top.rep_flow_small8",
    "psn_fuse_unpack": "psn.top.rep_flow_small8",
    "psn_fuse_inject": "psn.top.rep_flow_small8",
    "psn_fuse_pgm": "psn.top.rep_flow_small8",
    "psn": "psn.top.regs_small16",
    "reset_sync": "psn.top.reset_mid_packet",
}
PSN_KEYWORD_TEST = [
    (r"frame|fword|fend|lshift|capt", "psn.top.scan_unload"),
    (r"crc|sync|search", "psn.top.err_crc_resync"),
    (r"drop|load", "psn.top.pr4_stream_in_load"),
    (r"length", "psn.top.err_length"),
    (r"opcode", "psn.top.err_opcode"),
    (r"pgm|program|pulse|verify", "psn.top.rep_verify_fail_data"),
    (r"slot|parity|record", "psn.top.rep_reload_appended"),
]

# The logic BIST's units are mapped to their unit benches and top-level tests.
LBIST_UNIT_TEST = {
    "lbist_regs": "lbist.top.regs_small",
    "lbist_ctrl": "lbist.unit.ctrl",
    "lbist_prpg": "lbist.unit.datapath",
    "lbist_phase_shift": "lbist.unit.datapath",
    "lbist_compactor": "lbist.unit.datapath",
    "lbist_misr": "lbist.unit.datapath",
    "lbist_clock_gate": "lbist.unit.datapath",
    "lbist_occ": "lbist.unit.datapath",
    "lbist": "lbist.top.good_small",
    "reset_sync": "lbist.top.reset_load",
    "sync": "lbist.top.por_release",
}
LBIST_KEYWORD_TEST = [
    (r"por|collision", "lbist.top.por_collision"),
    (r"abort", "lbist.top.abort_capture"),
    (r"refus|cause|check", "lbist.top.refuse_causes"),
    (r"lock|busy|ignored|sticky|clear", "lbist.top.busy_writes"),
    (r"overrun", "lbist.top.compress_overrun"),
]

# The self-test controller's units are mapped to its top-level tests, each
# line by the first keyword found for its unit. The top's only drawable line
# is its row check, which the refused row tests. The engine port's own bench
# is not used, so that every drawn test compares every pin with the model.
STC_UNIT_TEST = {
    "stc_regs": "stc.top.access_map",
    "stc_seq": "stc.top.reads_during_schedule",
    "stc_engine": "stc.top.wide_outcomes",
    "stc_timer": "stc.top.timer_period_large",
    "stc": "stc.elab.refused",
}
STC_REGS = {"stc_regs"}
STC_SEQ = {"stc_seq"}
STC_ENGINE = {"stc_engine"}
STC_TIMER = {"stc_timer"}
STC_KEYWORD_TEST = [
    (r"lock", "stc.top.lock_writes", STC_REGS),
    (r"key", "stc.top.start_keyed", STC_REGS),
    (r"clear|sticky", "stc.top.clear_meets_fault", STC_REGS),
    (r"timer", "stc.top.timer_meets_write", STC_REGS),
    (r"count|missed", "stc.top.timer_while_busy", STC_REGS),
    (r"abort", "stc.top.abort_running", STC_SEQ),
    (r"irq|_ie\b", "stc.top.irq_enables", STC_SEQ),
    (r"refus|cause|range|long_enough|has_engine", "stc.top.refusal_causes", STC_SEQ),
    (r"ack|grant|hold", "stc.top.hold_stale_ack", STC_SEQ),
    (r"miss", "stc.top.timer_while_busy", STC_SEQ),
    (r"sof|stop|crit|left_out", "stc.top.sof_stop", STC_SEQ),
    (r"clear|fault", "stc.top.clear_meets_fault", STC_SEQ),
    (r"(^|[^a-z])por|release", "stc.top.por_go_timing", STC_SEQ),
    (r"hung", "stc.top.hung_later_step", STC_ENGINE),
    (r"accept|window", "stc.top.sr1_accept_window", STC_ENGINE),
    (r"busy|seen", "stc.top.sr1_busy_own_run", STC_ENGINE),
    (r"expire|timeout", "stc.top.timeout_edge", STC_ENGINE),
    (r"pass", "stc.top.outcome_pass_late", STC_ENGINE),
    (r"hold", "stc.top.hold_not_granted", STC_TIMER),
    (r"wd_|expire|prescale|tick|shift|mask", "stc.top.timeout_edge", STC_TIMER),
]

BLOCKS = {
    "mbist": {},
    "lbist": {
        "RTL_LIST": "rtl/lbist/ast_lbist.f",
        "TABLE": ROOT / "dv" / "lbist" / "mutants" / "table.rst",
        "RESULTS": ROOT / "dv" / "lbist" / "mutants" / "results.rst",
        "BUILD": ROOT / "build" / "mutants_lbist",
        "RANDOM_SEED": b"ast_lbist_mutants_1",
        "UNIT_PREFIX": "ast_",
        "RTL_FOLDER": "rtl/lbist",
        "EQUIV_OPTIONS": " -G CONFIG=1",
        "UNIT_TEST": LBIST_UNIT_TEST,
        "TOP_UNITS": {"lbist_regs", "lbist"},
        "KEYWORD_TEST": LBIST_KEYWORD_TEST,
    },
    "psn": {
        "RTL_LIST": "rtl/psn/ast_psn.f",
        "TABLE": ROOT / "dv" / "psn" / "mutants" / "table.rst",
        "RESULTS": ROOT / "dv" / "psn" / "mutants" / "results.rst",
        "BUILD": ROOT / "build" / "mutants_psn",
        "RANDOM_SEED": b"ast_psn_mutants_1",
        "UNIT_PREFIX": "ast_",
        "RTL_FOLDER": "rtl/psn",
        # the top is proved on the three-node row, small enough to finish,
        # unless a row names its own
        "EQUIV_OPTIONS": " -G CONFIG=5",
        "UNIT_TEST": PSN_UNIT_TEST,
        "TOP_UNITS": {"psn_ingress", "psn_fuse", "psn"},
        "KEYWORD_TEST": PSN_KEYWORD_TEST,
    },
    "stc": {
        "RTL_LIST": "rtl/stc/ast_stc.f",
        "TABLE": ROOT / "dv" / "stc" / "mutants" / "table.rst",
        "RESULTS": ROOT / "dv" / "stc" / "mutants" / "results.rst",
        "BUILD": ROOT / "build" / "mutants_stc",
        "RANDOM_SEED": b"ast_stc_mutants_1",
        "UNIT_PREFIX": "ast_",
        "RTL_FOLDER": "rtl/stc",
        "EQUIV_OPTIONS": " -G CONFIG=3",
        "UNIT_TEST": STC_UNIT_TEST,
        "TOP_UNITS": {"stc_regs", "stc_seq", "stc_engine", "stc_timer", "stc"},
        "KEYWORD_TEST": STC_KEYWORD_TEST,
        # only the block's own five units; the shared wrappers of rtl/ are left out
        "OWN_FOLDER_ONLY": True,
        "UNIT_FLOOR": 1,
    },
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--block", choices=sorted(BLOCKS), default="mbist")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("draw")
    command.add_argument("--count", type=int, default=30)
    command.add_argument("--prune", action="store_true", help="drop rows whose line is gone first")
    for name in ("run", "check"):
        command = commands.add_parser(name)
        command.add_argument("--jobs", type=int, default=MAX_JOBS)
        command.add_argument("--timeout", type=int, default=120)
        if name == "run":
            command.add_argument("--ids", default="", help="comma-separated ids to rerun")
            command.add_argument("--changed", action="store_true",
                                 help="rerun the rows whose file or test changed since results.rst")
        else:
            command.add_argument("--units", default="")
    args = parser.parse_args()
    globals().update(BLOCKS[args.block])
    return {"draw": draw, "run": run, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
