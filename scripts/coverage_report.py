#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : line, branch and cover point figures
# ============================================================================
"""Report line and branch coverage of the shipped RTL and check cover points.

The input is a coverage file written by Verilator with per-instance points
and merged over every test by verilator_coverage. Each record names its file,
line, column, type, comment, the source lines it counts (linescov) and its
instance.

Line and branch figures are taken per source point, with the counts of every
instance added, so a line is hit when any instance ran it.

Lines. A line is executable when a line or branch point lists it in its
linescov key, and hit when at least one such point has a nonzero count.

Branches. Verilator 5.052 marks the two arms of an if (comments if and else,
the else also where the source has none) and of a ?: (cond_then and
cond_else) as branch points. The earlier arms of an if/else-if chain and the
items of a case are marked as line points with the comments elsif and case.
A branch here is each of these arms. A case without a default has no point
for the values that no item matches, so that arm is not counted. Continuous
assignments get no line point, so a file without a procedural block can have
no point at all. It is reported as not measured, where any other file without
a point fails.

Cover points. A label from the cover-point column of the test plan is hit
when at least one user point carries it as its comment and every such point,
in every generate and bound instance, has a nonzero count.

Exclusions name a file and a line range with a reason. Every point whose line
lies in the range leaves both figures, and each exclusion must match a point.
The script exits with status 1 on any failure.
"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

KNOWN_KEYS = {"f", "l", "n", "t", "page", "o", "S", "h"}
REQUIRED_KEYS = {"f", "l", "t", "page", "h"}
KNOWN_TYPES = {"line", "branch", "user"}
ARM_COMMENTS = {"case", "elsif"}

# name of the figures' total line, and whether bound instances are pooled
BLOCKS = {
    "mbist": ("shipped RTL", False),
    "psn": ("scan network RTL", True),
    "lbist": ("logic BIST RTL", True),
    "stc": ("self-test controller RTL", True),
}

LABEL = re.compile(r"\bcov_[a-z0-9_]+\b")


class Failure(Exception):
    pass


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def shipped_files(rtl_list):
    files = []
    for raw in Path(rtl_list).read_text().splitlines():
        entry = raw.split("//")[0].strip()
        if entry.endswith(".v") and not entry.startswith(("+", "-")):
            files.append(entry)
    if not files:
        raise Failure(f"{rtl_list} names no RTL file")
    return files


def parse_ranges(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise Failure(f"{where}: bad line range '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            raise Failure(f"{where}: bad line range '{text}'")
        lines.update(range(first, last + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        fields = text.split(None, 1)
        match = re.fullmatch(r"([^:\s]+):([\d,-]+)", fields[0])
        if not match:
            raise Failure(f"{where}: expected FILE:LINES REASON, got '{text}'")
        if len(fields) < 2 or len(fields[1].split()) < 3:
            raise Failure(f"{where}: exclusion without a reason")
        exclusions.append({
            "where": where,
            "file": match.group(1),
            "lines": parse_ranges(match.group(2), where),
            "reason": fields[1],
            "used": 0,
        })
    return exclusions


def read_points(path):
    text = Path(path).read_text(errors="strict")
    records = text.splitlines()
    if not records or not records[0].startswith("# SystemC::Coverage-3"):
        raise Failure(f"{path}: not a Verilator coverage file")
    points = []
    for number, raw in enumerate(records[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line '{raw[:80]}'")
        keys = {}
        for item in match.group(1).split("\x01")[1:]:
            if "\x02" not in item:
                raise Failure(f"{path}:{number}: key without a value")
            key, value = item.split("\x02", 1)
            if key not in KNOWN_KEYS:
                raise Failure(f"{path}:{number}: unknown key '{key}'")
            keys[key] = value
        missing = REQUIRED_KEYS - keys.keys()
        if missing:
            raise Failure(f"{path}:{number}: missing keys {sorted(missing)}")
        if keys["t"] not in KNOWN_TYPES:
            raise Failure(f"{path}:{number}: unknown point type '{keys['t']}'")
        keys["count"] = int(match.group(2))
        keys["line"] = int(keys["l"])
        keys["covers"] = parse_ranges(keys["S"], f"{path}:{number}") if "S" in keys else set()
        points.append(keys)
    if not points:
        raise Failure(f"{path}: no coverage points")
    return points


def plan_tables(path):
    """Rows of every list-table, each row a list of cell texts."""
    tables = []
    row = None
    indent = 0
    for raw in Path(path).read_text().splitlines():
        stripped = raw.strip()
        if stripped.startswith(".. list-table::"):
            tables.append([])
            row = None
            continue
        if not tables:
            continue
        depth = len(raw) - len(raw.lstrip())
        start = re.match(r"^(\s*)\* - ?(.*)$", raw)
        cell = re.match(r"^(\s*)- ?(.*)$", raw)
        if start:
            row = [start.group(2).strip()]
            indent = len(start.group(1)) + 2
            tables[-1].append(row)
        elif row is not None and cell and depth == indent:
            row.append(cell.group(2).strip())
        elif row is not None and stripped and depth > indent:
            row[-1] += " " + stripped
        elif stripped and not stripped.startswith(":"):
            row = None
    return tables


def plan_labels(path):
    """Labels in the cover-point column of every list-table that has one."""
    labels = []
    columns = 0
    for rows in plan_tables(path):
        if not rows or "Cover point" not in rows[0]:
            continue
        columns += 1
        column = rows[0].index("Cover point")
        for row in rows[1:]:
            if len(row) <= column:
                raise Failure(f"{path}: a table row has no cover-point cell")
            for label in LABEL.findall(row[column]):
                if label not in labels:
                    labels.append(label)
    if columns == 0:
        raise Failure(f"{path}: no list-table with a 'Cover point' column")
    if not labels:
        raise Failure(f"{path}: no cov_ label in the cover-point column")
    return labels


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def is_arm(point):
    return point["t"] == "branch" or (point["t"] == "line" and point.get("o") in ARM_COMMENTS)


def rtl_figures(points, files, exclusions):
    merged = defaultdict(int)
    for point in points:
        if point["t"] == "user" or point["f"] not in files:
            continue
        key = (point["f"], point["line"], point.get("n", ""), point["t"], point.get("o", ""),
               tuple(sorted(point["covers"])))
        merged[key] += point["count"]

    figures = {name: {"lines": {}, "arms": [0, 0], "excluded": 0} for name in files}
    for (name, line, _, kind, comment, covers), count in merged.items():
        hit_rule = [e for e in exclusions if e["file"] == name and line in e["lines"]]
        if hit_rule:
            for rule in hit_rule:
                rule["used"] += 1
            figures[name]["excluded"] += 1
            continue
        entry = figures[name]
        for covered in covers:
            if any(e["file"] == name and covered in e["lines"] for e in exclusions):
                continue
            entry["lines"][covered] = entry["lines"].get(covered, False) or count > 0
        if kind == "branch" or comment in ARM_COMMENTS:
            entry["arms"][0] += 1
            entry["arms"][1] += count > 0
    return figures


def has_points(name):
    """Whether the file has a procedural block, which always gets points.

    Continuous assignments get no line point, and a ?: in one gets branch
    points only where Verilator keeps it (not where both arms are constant),
    so a file without a procedural block may have none and is shown as not
    measured.
    """
    text = Path(name).read_text()
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", text, flags=re.S)
    return re.search(r"\balways\b|\binitial\b", text) is not None


def readable(hier):
    return hier.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def pooled(carrying):
    """The points of one label with their bound instances added."""
    counts = defaultdict(int)
    for point in carrying:
        counts[point["h"].rsplit(".", 1)[-1]] += point["count"]
    return [{"h": name, "count": count} for name, count in counts.items()]


def cover_labels(points, labels, pool):
    unhit = {}
    missing = []
    for label in labels:
        carrying = [p for p in points if p["t"] == "user" and p.get("o") == label]
        if not carrying:
            missing.append(label)
            continue
        if pool:
            carrying = pooled(carrying)
        zero = sorted(p["h"] for p in carrying if p["count"] == 0)
        if zero:
            unhit[label] = (zero, len(carrying))
    return missing, unhit


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", help="merged coverage file")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="mbist")
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--min-line", type=float, required=True)
    parser.add_argument("--min-branch", type=float, required=True)
    args = parser.parse_args()

    try:
        files = shipped_files(args.rtl_list)
        exclusions = read_exclusions(args.exclusions)
        points = read_points(args.data)
        labels = plan_labels(args.plan)
    except (OSError, UnicodeDecodeError, Failure) as error:
        print(f"FAIL coverage: {error}")
        return 1

    problems = []
    for rule in exclusions:
        if rule["file"] not in files:
            problems.append(f"{rule['where']}: {rule['file']} is not shipped RTL")
    figures = rtl_figures(points, set(files), exclusions)
    for rule in exclusions:
        if rule["file"] in files and rule["used"] == 0:
            problems.append(f"{rule['where']}: exclusion matches no coverage point")

    total_name, pool = BLOCKS[args.block]
    width = max(28, max(len(name) for name in files))
    print(f"{'file':<{width}} {'lines':>15} {'%':>7} {'branches':>15} {'%':>7} {'excluded':>9}")
    total_lines = [0, 0]
    total_arms = [0, 0]
    for name in files:
        entry = figures[name]
        lines = [sum(entry["lines"].values()), len(entry["lines"])]
        arms = [entry["arms"][1], entry["arms"][0]]
        if lines[1] == 0 and arms[1] == 0:
            if has_points(name):
                problems.append(f"{name}: no coverage point in the data")
            else:
                print(f"{name:<{width}} {'none':>15} {'':>7} {'none':>15} {'':>7} {entry['excluded']:>9}"
                      "  (not measured, no procedural block)")
                continue
        total_lines = [total_lines[0] + lines[0], total_lines[1] + lines[1]]
        total_arms = [total_arms[0] + arms[0], total_arms[1] + arms[1]]
        print(f"{name:<{width}} {lines[0]:>7}/{lines[1]:<7} {percent(*lines):>6.1f}% "
              f"{arms[0]:>7}/{arms[1]:<7} {percent(*arms):>6.1f}% {entry['excluded']:>9}")
    line_figure = percent(*total_lines)
    arm_figure = percent(*total_arms)
    print(f"{total_name:<{width}} {total_lines[0]:>7}/{total_lines[1]:<7} {line_figure:>6.1f}% "
          f"{total_arms[0]:>7}/{total_arms[1]:<7} {arm_figure:>6.1f}%")

    if line_figure < args.min_line:
        problems.append(f"line coverage {line_figure:.1f}% is below {args.min_line:g}%")
    if arm_figure < args.min_branch:
        problems.append(f"branch coverage {arm_figure:.1f}% is below {args.min_branch:g}%")

    missing, unhit = cover_labels(points, labels, pool)
    print(f"cover labels in the plan: {len(labels)}, hit: {len(labels) - len(missing) - len(unhit)}")
    for label in missing:
        problems.append(f"{label}: no coverage point carries this label")
    for label, (zero, count) in sorted(unhit.items()):
        problems.append(f"{label}: {len(zero)} of {count} points unhit")
        for hier in zero:
            print(f"  unhit {label} {readable(hier)}")

    for problem in problems:
        print(f"FAIL coverage: {problem}")
    if problems:
        return 1
    print("PASS coverage figures and cover points")
    return 0


if __name__ == "__main__":
    sys.exit(main())
