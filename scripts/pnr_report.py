#!/usr/bin/env python3
"""Layout figures of the engine builds."""

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
FLOW_VARIANT = "base"
CORNERS = ["WC", "BC"]
TOP_INSTANCE = "u_top"
FAILING_SHOWN = 5

SECTION_RE = re.compile(r"^### report (.+)$")
SLACK_RE = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
STARTPOINT_RE = re.compile(r"^Startpoint: (\S+)")
ENDPOINT_RE = re.compile(r"^Endpoint: (\S+)")
CORNER_RE = re.compile(r"^Corner: (\S+)")
NO_PATHS_RE = re.compile(r"^No paths found\.")
FAILING_RE = re.compile(
    r"^(\S+) \(\S+\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \(VIOLATED\)$"
)
AREA_RE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
COUNT_RE = re.compile(r"^(logic cells|macros|physical cells|unrouted nets) (\d+)$")
DRC_RE = re.compile(r"^\s*violation type:")


class ReportError(Exception):
    pass


def read_sections(path):
    """Split the sign-off report into its named sections."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = SECTION_RE.match(line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    needed = [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    needed += ["failing setup", "failing hold", "area", "cells", "unrouted", "end"]
    for section in needed:
        if section not in sections:
            raise ReportError(f"{path}: no section '{section}'")
    return sections


def unit_of(name):
    """Name the unit under the engine top that holds a pin, or the port."""
    parts = name.split("/")
    if len(parts) >= 3 and parts[0] == TOP_INSTANCE:
        return parts[1]
    if len(parts) == 1:
        return "port"
    return parts[0]


def parse_path(lines, corner, where):
    """Read the worst path of one corner: slack, start and end."""
    if any(NO_PATHS_RE.match(line) for line in lines):
        raise ReportError(f"{where}: no timed path")
    found = {}
    for line in lines:
        for key, pattern in (
            ("start", STARTPOINT_RE),
            ("end", ENDPOINT_RE),
            ("corner", CORNER_RE),
            ("slack", SLACK_RE),
        ):
            match = pattern.match(line)
            if match and key not in found:
                found[key] = match.group(1)
    for key in ("start", "end", "corner", "slack"):
        if key not in found:
            raise ReportError(f"{where}: no {key} in the worst path")
    if found["corner"] != corner:
        raise ReportError(f"{where}: path is of corner {found['corner']}")
    found["slack"] = float(found["slack"])
    return found


def parse_failing(lines, where):
    """List the failing endpoints with their slack."""
    failing = []
    for line in lines:
        if "VIOLATED" not in line:
            continue
        match = FAILING_RE.match(line.strip())
        if not match:
            raise ReportError(f"{where}: cannot read '{line.strip()}'")
        failing.append((match.group(1), float(match.group(4))))
    return failing


def parse_counts(lines, where):
    counts = {}
    for line in lines:
        match = COUNT_RE.match(line.strip())
        if match:
            counts[match.group(1)] = int(match.group(2))
    return counts


def count_drc(path):
    """Count the router's violations in its last DRC report."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return sum(1 for line in path.read_text().splitlines() if DRC_RE.match(line))


def summarize(work_dir):
    """Read one build's reports and return its figures and faults."""
    builds = sorted((work_dir / "reports" / PLATFORM).glob("ill_ste_*"))
    if len(builds) != 1:
        raise ReportError(f"{work_dir}: expected one build under reports/{PLATFORM}")
    design = builds[0].name
    reports = builds[0] / FLOW_VARIANT
    results = work_dir / "results" / PLATFORM / design / FLOW_VARIANT
    signoff = reports / "6_signoff.rpt"
    if not signoff.is_file():
        drc = reports / "5_route_drc.rpt"
        routed = f", router DRC violations {count_drc(drc)}" if drc.is_file() else ""
        raise ReportError(f"{signoff}: missing, the flow stopped before its end{routed}")
    sections = read_sections(signoff)

    figures = {"design": design, "paths": {}}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            where = f"{signoff}: {check} {corner}"
            figures["paths"][(check, corner)] = parse_path(
                sections[f"{check} {corner}"], corner, where
            )
    figures["failing"] = {
        check: parse_failing(sections[f"failing {check}"], f"{signoff}: failing {check}")
        for check in ("setup", "hold")
    }

    area = [AREA_RE.match(line.strip()) for line in sections["area"]]
    area = [match for match in area if match]
    if len(area) != 1:
        raise ReportError(f"{signoff}: cannot read the design area")
    figures["area"] = float(area[0].group(1))
    figures["utilization"] = float(area[0].group(2))

    counts = parse_counts(sections["cells"] + sections["unrouted"], str(signoff))
    for key in ("logic cells", "macros", "physical cells", "unrouted nets"):
        if key not in counts:
            raise ReportError(f"{signoff}: no count of {key}")
    figures.update(counts)
    figures["unrouted names"] = [
        line.split()[-1] for line in sections["unrouted"] if line.startswith("unrouted net ")
    ]

    figures["drc"] = count_drc(reports / "5_route_drc.rpt")
    gds = results / "6_final.gds"
    if not gds.is_file() or gds.stat().st_size == 0:
        raise ReportError(f"{gds}: missing or empty")
    netlist = results / "6_final.v"
    if not netlist.is_file():
        raise ReportError(f"{netlist}: missing")
    return figures


def judge(figures):
    """List the pass conditions that failed."""
    faults = []
    for (check, corner), path in figures["paths"].items():
        if path["slack"] < 0:
            faults.append(f"{check} slack {path['slack']:.1f} ps at {corner}")
    if figures["drc"]:
        faults.append(f"{figures['drc']} router DRC violations")
    if figures["unrouted nets"]:
        faults.append(f"{figures['unrouted nets']} unrouted nets")
    return faults


def print_figures(figures, faults):
    print(f"pnr: {figures['design']}")
    for corner in CORNERS:
        setup = figures["paths"][("setup", corner)]
        hold = figures["paths"][("hold", corner)]
        print(
            f"  {corner}: worst setup slack {setup['slack']:.1f} ps, "
            f"worst hold slack {hold['slack']:.1f} ps"
        )
    for check in ("setup", "hold"):
        for corner in CORNERS:
            path = figures["paths"][(check, corner)]
            if path["slack"] < 0:
                print(
                    f"  worst {check} path at {corner} ({unit_of(path['end'])}): "
                    f"{path['start']} -> {path['end']}"
                )
        failing = figures["failing"][check]
        if failing:
            by_unit = {}
            for endpoint, slack in failing:
                unit = unit_of(endpoint)
                by_unit.setdefault(unit, []).append(slack)
            units = ", ".join(
                f"{unit} {len(slacks)} (worst {min(slacks):.1f} ps)"
                for unit, slacks in sorted(by_unit.items(), key=lambda item: min(item[1]))
            )
            print(f"  failing {check} endpoints listed: {len(failing)}, by unit: {units}")
            for endpoint, slack in failing[:FAILING_SHOWN]:
                print(f"    {slack:8.1f}  {endpoint}")
    print(
        f"  area {figures['area']:.0f} um2, utilization {figures['utilization']:.0f}%, "
        f"{figures['logic cells']} cells and {figures['macros']} macros "
        f"(fill, decap and tap cells {figures['physical cells']})"
    )
    print(f"  router DRC violations {figures['drc']}, unrouted nets {figures['unrouted nets']}")
    for name in figures["unrouted names"]:
        print(f"    unrouted: {name}")
    if faults:
        print(f"  FAIL: {'; '.join(faults)}")
    else:
        print("  PASS: routed, no DRC violation, setup and hold met at both corners")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work_dirs", nargs="+", type=Path, help="layout folder of each build")
    args = parser.parse_args()

    failed = False
    for work_dir in args.work_dirs:
        try:
            figures = summarize(work_dir)
        except (ReportError, OSError, ValueError) as error:
            print(f"pnr: FAIL, {error}")
            failed = True
            continue
        faults = judge(figures)
        print_figures(figures, faults)
        failed = failed or bool(faults)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
