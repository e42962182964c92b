#!/usr/bin/env python3
# =============================================================================
# report.py : routed timing, DRC and area of the layout
# =============================================================================
"""Print the sign-off figures of a routed layout from the flow's reports.

Any report or section that is missing, and any line of a table that does not
parse, ends the script with an error.
"""

import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
END_ROW = re.compile(rf"^(\S+)(?: \(\S+\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s*(?:\((?:VIOLATED|MET)\))?$")
GROUP = re.compile(r"^(?:max|min)_delay/\w+ group \S+$")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def endpoint_slacks(lines, name):
    """Slacks of the endpoint tables of report_checks -format end."""
    slacks = []
    state = "top"
    for line in lines:
        text = line.strip()
        if not text:
            if state == "rows":
                state = "top"
            continue
        if state == "top":
            if text == "No paths found.":
                continue
            if not GROUP.match(text):
                raise ReportError(f"{name}: unexpected line: {line}")
            state = "header"
        elif state == "header":
            if set(text) == {"-"}:
                state = "rows"
        else:
            match = END_ROW.match(text)
            if not match:
                raise ReportError(f"{name}: unparsed line: {line}")
            slacks.append(float(match.group(4)))
    if state == "header":
        raise ReportError(f"{name}: table without rows")
    return slacks


def worst_slack(lines, name):
    slacks = endpoint_slacks(lines, name)
    if not slacks:
        raise ReportError(f"{name}: no endpoint")
    return min(slacks)


def summary_values(lines, name):
    values = {}
    for line in lines:
        if not line.strip():
            continue
        match = re.match(rf"^(\w+)\s+({NUMBER})$", line.strip())
        if not match:
            raise ReportError(f"{name}: unparsed line: {line}")
        values[match.group(1)] = float(match.group(2))
    return values


def drc_count(lines, name):
    count = 0
    for line in lines:
        text = line.strip()
        if text.startswith("violation type:"):
            count += 1
        elif text and not text.startswith(("srcs:", "bbox", "comment:")):
            raise ReportError(f"{name}: unparsed line: {line}")
    return count


def worst_paths(lines, name):
    """Start, end and slack of each path of report_checks -format full."""
    paths = []
    start = end = None
    for line in lines:
        text = line.strip()
        if text.startswith("Startpoint:"):
            start = text.split()[1]
        elif text.startswith("Endpoint:"):
            end = text.split()[1]
        elif text.endswith(("slack (VIOLATED)", "slack (MET)")):
            if start is None or end is None:
                raise ReportError(f"{name}: slack without start or end: {line}")
            paths.append((float(text.split()[0]), start, end))
            start = end = None
    if not paths:
        raise ReportError(f"{name}: no path")
    return paths


def unit_of(instance):
    """First level of the instance name, with the bank unit below g_bank."""
    name = instance.replace("\\", "")
    match = re.match(r"^(g_bank)\[\d+\]\.(u_\w+)", name)
    if match:
        return f"{match.group(1)}/{match.group(2)}"
    match = re.match(r"^(g_\w+|u_\w+)", name)
    return match.group(1) if match else "(top)"


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def figures(folder):
    setup_worst = worst_slack(read(folder, "signoff_setup_worst.rpt"), "setup worst")
    setup_violators = endpoint_slacks(read(folder, "signoff_setup_violators.rpt"), "setup violators")
    hold_worst = worst_slack(read(folder, "signoff_hold_worst.rpt"), "hold worst")
    hold_violators = endpoint_slacks(read(folder, "signoff_hold_violators.rpt"), "hold violators")
    summary = summary_values(read(folder, "signoff_summary.rpt"), "summary")
    drc = drc_count(read(folder, "5_route_drc.rpt"), "DRC")

    needed = ["clock_period_ps", "core_area_um2", "utilization_percent", "standard_cells", "macros",
              "antenna_violating_nets", "unrouted_nets", "ports_without_delay"]
    for key in needed:
        if key not in summary:
            raise ReportError(f"summary: no {key}")

    period = summary["clock_period_ps"]
    return [
        ("Setup WNS, WC (ps)", f"{min(setup_worst, 0.0):.1f}"),
        ("Setup worst slack, WC (ps)", f"{setup_worst:.1f}"),
        ("Setup TNS, WC (ps)", f"{sum(setup_violators):.1f}"),
        ("Setup failing endpoints, WC", f"{len(setup_violators)}"),
        ("Hold worst slack, BC (ps)", f"{hold_worst:.1f}"),
        ("Hold failing endpoints, BC", f"{len(hold_violators)}"),
        ("Clock period (ps)", f"{period:.0f}"),
        ("Frequency (MHz)", f"{1e6 / period:.1f}"),
        ("Frequency at worst slack (MHz)", f"{1e6 / (period - min(setup_worst, 0.0)):.1f}"),
        ("DRC violations, detailed route", f"{drc}"),
        ("Antenna violating nets", f"{summary['antenna_violating_nets']:.0f}"),
        ("Unrouted signal nets", f"{summary['unrouted_nets']:.0f}"),
        ("Ports without min or max delay", f"{summary['ports_without_delay']:.0f}"),
        ("Core area (um2)", f"{summary['core_area_um2']:.0f}"),
        ("Utilization (%)", f"{summary['utilization_percent']:.1f}"),
        ("Standard cells", f"{summary['standard_cells']:.0f}"),
        ("Macros", f"{summary['macros']:.0f}"),
    ]


def main():
    arguments = [word for word in sys.argv[1:] if word != "--paths"]
    if len(arguments) != 1:
        print("usage: report.py [--paths] REPORT_FOLDER", file=sys.stderr)
        return 2
    folder = Path(arguments[0])
    try:
        rows = figures(folder)
        paths = worst_paths(read(folder, "signoff_setup_paths.rpt"), "setup paths")
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 1
    for label, value in rows:
        print(f"{label:34} {value:>12}")

    # Worst setup paths at WC, grouped by the unit of their endpoint
    if "--paths" in sys.argv:
        by_unit = {}
        for slack, start, end in paths:
            by_unit.setdefault(unit_of(end), []).append((slack, start, end))
        for unit in sorted(by_unit, key=lambda key: min(by_unit[key])[0]):
            print(f"\n{unit}")
            for slack, start, end in sorted(by_unit[unit]):
                print(f"  {slack:9.1f}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
