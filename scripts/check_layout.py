#!/usr/bin/env python3
# ============================================================================
# check_layout.py : pass criteria of the routed layout
# ============================================================================
"""Read the final layout reports and fail on any routing or timing fault.

A missing report, a missing section or a line that cannot be read fails the
check as well, so a flow that stopped early never passes.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CLOCKS = ("clk", "tck")
CLK_PERIOD_NS = 10.417
CHECKS = ("setup", "hold", "recovery", "removal")
SECTIONS = ("cells", "routing", "timing", "end")

TIMING_LINE = re.compile(
    r"^timing corner (\S+) clock (\S+) check (\S+) endpoints (\d+) "
    r"worst_ns (-?[0-9.]+) tns_ns (-?[0-9.]+)$"
)
VIOLATIONS_LINE = re.compile(r"Number of violations\s*=\s*(\d+)")


class CheckError(Exception):
    """A report or a section of it is missing or unreadable."""


# ----------------------------------------------------------------------------
# Report readers
# ----------------------------------------------------------------------------
def read_text(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text(errors="replace")


def read_layout_report(path):
    figures = {"timing": {}, "periods": {}, "unrouted_names": []}
    sections = []
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        words = line.split()
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            sections.append(words[1])
            continue
        if words[0] == "timing":
            match = TIMING_LINE.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unreadable timing line")
            corner, clock, check, count, worst, total = match.groups()
            figures["timing"][(corner, clock, check)] = (int(count), float(worst), float(total))
        elif words[0] == "clock" and len(words) == 4 and words[2] == "period_ns":
            figures["periods"][words[1]] = float(words[3])
        elif words[0] == "unrouted_net":
            figures["unrouted_names"].append(words[1])
        elif words[0] == "die_um" and len(words) == 3:
            figures["die_um"] = (float(words[1]), float(words[2]))
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            raise CheckError(f"{path}:{number}: unreadable line")
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise CheckError(f"{path} lacks the sections {', '.join(missing)}")
    required = ("cells", "cell_area_um2", "macros", "signal_nets", "unrouted_nets", "die_um",
                "unconstrained_endpoints")
    for key in required:
        if key not in figures:
            raise CheckError(f"{path} lacks the figure {key}")
    return figures


def read_exception_report(path):
    figures = {"exceptions": [], "exception_count": None, "registers": None, "async_pins": None}
    sections = []
    for number, line in enumerate(read_text(path).splitlines(), start=1):
        words = line.split()
        if not words:
            continue
        if words[0] == "section" and len(words) == 2:
            sections.append(words[1])
        elif words[0] == "exception" and len(words) > 1:
            figures["exceptions"].append(line.split(None, 1)[1])
        elif words[0] == "exceptions" and len(words) == 2 and words[1].isdigit():
            figures["exception_count"] = int(words[1])
        elif words[0] in ("registers", "async_pins") and len(words) == 2 and words[1].isdigit():
            figures[words[0]] = int(words[1])
        else:
            raise CheckError(f"{path}:{number}: unreadable line")
    missing = [name for name in ("exceptions", "resets", "end") if name not in sections]
    if missing:
        raise CheckError(f"{path} lacks the sections {', '.join(missing)}")
    for key in ("exception_count", "registers", "async_pins"):
        if figures[key] is None:
            raise CheckError(f"{path} lacks the figure {key}")
    if figures["exception_count"] != len(figures["exceptions"]):
        raise CheckError(f"{path} lists {len(figures['exceptions'])} exceptions "
                         f"but counts {figures['exception_count']}")
    return figures


def read_drc_count(reports, logs):
    drc_report = read_text(reports / "5_route_drc.rpt")
    listed = sum(1 for line in drc_report.splitlines() if line.startswith("violation type"))
    counts = VIOLATIONS_LINE.findall(read_text(logs / "5_2_route.log"))
    if not counts:
        raise CheckError(f"{logs / '5_2_route.log'} holds no violation count")
    return listed, int(counts[-1])


# ----------------------------------------------------------------------------
# Criteria
# ----------------------------------------------------------------------------
def check(arguments):
    reports = Path(arguments.reports)
    logs = Path(arguments.logs)
    layout = read_layout_report(reports / "6_layout_checks.rpt")
    drc_listed, drc_logged = read_drc_count(reports, logs)
    for corner in CORNERS:
        paths = reports / f"6_worst_paths_{corner}.rpt"
        if "slack (" not in read_text(paths):
            raise CheckError(f"{paths} holds no timed path")
    faults = []

    print(f"cells            {int(layout['cells'])} (plus {int(layout['physical_cells'])} fill and tap)")
    print(f"cell area        {layout['cell_area_um2']:.0f} um2")
    print(f"die              {layout['die_um'][0]:.1f} x {layout['die_um'][1]:.1f} um")
    print(f"core area        {layout['core_area_um2']:.0f} um2")
    if arguments.synth:
        synth = read_text(Path(arguments.synth))
        cells = re.search(r"^cells (\d+)$", synth, re.MULTILINE)
        if not cells:
            raise CheckError(f"{arguments.synth} holds no cell count")
        print(f"synthesis cells  {cells.group(1)}")
    if arguments.time:
        seconds = re.search(r"^flow seconds (\d+)$", read_text(Path(arguments.time)), re.MULTILINE)
        if not seconds:
            raise CheckError(f"{arguments.time} holds no run time")
        print(f"flow run time    {int(seconds.group(1)) / 60:.1f} min")

    print(f"signal nets      {int(layout['signal_nets'])}, unrouted {int(layout['unrouted_nets'])}")
    if layout["unrouted_nets"] != 0:
        faults.append(f"{int(layout['unrouted_nets'])} unrouted nets, such as "
                      + " ".join(layout["unrouted_names"][:5]))
    print(f"router DRC       {drc_logged} (report lists {drc_listed})")
    if drc_logged != 0 or drc_listed != 0:
        faults.append(f"{max(drc_logged, drc_listed)} router DRC violations")
    if layout["macros"] != 0:
        faults.append(f"{int(layout['macros'])} macros placed, none expected")

    print(f"unconstrained    {int(layout['unconstrained_endpoints'])} endpoints")
    if layout["unconstrained_endpoints"] != 0:
        faults.append(f"{int(layout['unconstrained_endpoints'])} endpoints without a constraint")

    clocks = arguments.clocks
    for clock in clocks:
        if clock not in layout["periods"]:
            faults.append(f"clock {clock} is not defined")
    for clock in sorted(set(layout["periods"]) - set(clocks)):
        faults.append(f"clock {clock} is defined but not checked")
    clk_period = layout["periods"].get("clk", 0.0)
    periods = ", ".join(f"{clock} {layout['periods'].get(clock, 0.0):.3f} ns" for clock in clocks)
    print(f"clock periods    {periods}")
    if "clk" in layout["periods"] and clk_period > CLK_PERIOD_NS + 1e-6:
        faults.append(f"clk is timed at {clk_period:.3f} ns, slower than {CLK_PERIOD_NS} ns")

    print(f"{'corner':8}{'clock':7}{'check':10}{'endpoints':>10}{'worst ns':>11}{'tns ns':>12}")
    for corner in CORNERS:
        for clock in clocks:
            for kind in CHECKS:
                key = (corner, clock, kind)
                if key not in layout["timing"]:
                    faults.append(f"no {kind} check timed for {clock} at the {corner} corner")
                    continue
                count, worst, total = layout["timing"][key]
                print(f"{corner:8}{clock:7}{kind:10}{count:>10}{worst:>11.3f}{total:>12.3f}")
                if count == 0:
                    faults.append(f"no {kind} endpoint of {clock} at the {corner} corner")
                elif worst < 0:
                    faults.append(f"{kind} of {clock} at the {corner} corner misses by {-worst:.3f} ns")

    # A block that names this report keeps no exception in its final timing,
    # and every clear pin is timed for recovery and removal at both corners.
    if arguments.exceptions:
        extra = read_exception_report(reports / arguments.exceptions)
        print(f"exceptions       {extra['exception_count']}")
        for text in extra["exceptions"]:
            faults.append(f"exception left in the final timing: {text}")
        pins = extra["async_pins"]
        print(f"clear pins       {pins} on {extra['registers']} registers")
        if pins == 0:
            faults.append("no asynchronous clear pin found")
        for corner in CORNERS:
            for kind in ("recovery", "removal"):
                timed = sum(layout["timing"].get((corner, clock, kind), (0, 0.0, 0.0))[0]
                            for clock in clocks)
                if timed != pins:
                    faults.append(f"{kind} at the {corner} corner timed at {timed} of {pins} clear pins")
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--reports", required=True, help="report folder of the flow")
    parser.add_argument("--logs", required=True, help="log folder of the flow")
    parser.add_argument("--synth", help="results report of the synthesis")
    parser.add_argument("--time", help="file holding the flow run time")
    parser.add_argument("--clocks", nargs="+", default=list(CLOCKS),
                        help="clocks of the block (default: clk tck)")
    parser.add_argument("--exceptions",
                        help="report of exceptions and clear pins, in the report folder")
    arguments = parser.parse_args()
    try:
        faults = check(arguments)
    except CheckError as error:
        print(f"FAIL pnr check: {error}")
        return 1
    for fault in faults:
        print(f"  {fault}")
    if faults:
        print(f"FAIL pnr check: {len(faults)} faults")
        return 1
    print("PASS pnr check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
