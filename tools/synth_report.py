#!/usr/bin/env python3
"""Synthesis summary of the engine builds and the beamformer."""

import argparse
import re
import sys
from pathlib import Path

MACRO_PATTERN = re.compile(r"^(fakeram\w+|fakeregfile\w+)$")
PATHS_SHOWN = 2

SECTION_RE = re.compile(r"^### report (.+)$")
SLACK_RE = re.compile(r"^worst slack (-?[\d.]+)$")
ESTIMATE_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of ([\d.]+) ps is (met|missed) (?:with|by) ([\d.]+) ps"
)
DERATE_RE = re.compile(r"^Figures \(ps, fF\):.* derate ([\d.]+)")
ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?$")
STARTPOINT_RE = re.compile(r"^Startpoint (\S+),")
MODULE_RE = re.compile(r"^=== (.+) ===$")
UNIT_MODULE_RE = re.compile(r"^ill_[a-z]+_([a-z]+)$")
TOTAL_RE = re.compile(r"^\s*(\d+)\s+([\d.]+) cells$")
CELL_RE = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)$")


class ReportError(Exception):
    pass


def read_sections(path):
    """Split the report into its named sections, and name the units it covers."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        match = SECTION_RE.match(line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    for needed in ["results", "worst_slack", "failing", "estimate", "cells", "end"]:
        if needed not in sections:
            raise ReportError(f"{path}: no section '{needed}'")
    units = [name.split()[1] for name in sections if name.startswith("unit_paths ")]
    if "ports" not in units:
        raise ReportError(f"{path}: no section 'unit_paths ports'")
    units.remove("ports")
    if not units:
        raise ReportError(f"{path}: no unit sections")
    return sections, units


def unit_of(name, units):
    """Name the unit that holds a pin, under the engine's u_top or the top itself, or None."""
    parts = name.split("/")
    for index, part in enumerate(parts[:2]):
        if part in units and len(parts) >= index + 2:
            return part
    return None


def short(name):
    """Drop the bit indexes and cell tags of a register pin."""
    name = re.sub(r"\$_\w+", "", name)
    name = re.sub(r"/(D|CLK|QN|Q)$", "", name)
    return re.sub(r"\[\d+\]", "[]", name)


def parse_worst_slack(lines, path):
    for line in lines:
        match = SLACK_RE.match(line.strip())
        if match:
            return float(match.group(1))
    raise ReportError(f"{path}: worst slack not found")


def parse_estimate(log_path):
    if not log_path.exists():
        raise ReportError(f"{log_path}: missing")
    for line in log_path.read_text().splitlines():
        match = ESTIMATE_RE.search(line)
        if match:
            slack = float(match.group(6))
            return {
                "period": float(match.group(4)),
                "slack": slack if match.group(5) == "met" else -slack,
            }
    raise ReportError(f"{log_path}: no result note with the estimated slack")


def parse_margin(lines, path):
    """The share of the period that synthesis kept in hand."""
    for line in lines:
        match = DERATE_RE.match(line.strip())
        if match:
            return float(match.group(1))
    raise ReportError(f"{path}: no figures in the estimate")


def parse_failing(lines, path, units):
    """Count failing endpoints by unit from the one-line-per-endpoint list."""
    counts = {}
    for line in lines:
        line = line.strip()
        if not line or line == "no path is found":
            continue
        match = ENDPOINT_RE.match(line)
        if not match:
            raise ReportError(f"{path}: unread line in failing endpoints: {line}")
        end, start = match.group(1), match.group(3) or ""
        unit = unit_of(end, units) or unit_of(start, units) or "ports"
        counts[unit] = counts.get(unit, 0) + 1
    return counts


def parse_paths(lines, path, section):
    """Read full path reports: endpoint, startpoint and slack of each."""
    paths = []
    current = None
    for line in lines:
        match = ENDPOINT_RE.match(line.strip())
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None}
            paths.append(current)
            continue
        match = STARTPOINT_RE.match(line.strip())
        if match and current is not None:
            current["start"] = match.group(1)
    for item in paths:
        if item["start"] is None:
            raise ReportError(f"{path}: path without a startpoint in '{section}'")
    if not paths and not any(line.strip() == "no path is found" for line in lines):
        raise ReportError(f"{path}: no path in '{section}'")
    return paths


def parse_cells(lines, path):
    """Cells and area of each kept module, and the macros in it."""
    modules = {}
    current = None
    for line in lines:
        match = MODULE_RE.match(line.strip())
        if match:
            current = {"cells": None, "area": None, "macros": {}}
            modules[match.group(1)] = current
            continue
        if current is None:
            continue
        match = TOTAL_RE.match(line)
        if match:
            current["cells"] = int(match.group(1))
            current["area"] = float(match.group(2))
            continue
        match = CELL_RE.match(line)
        if match and MACRO_PATTERN.match(match.group(3)):
            current["macros"][match.group(3)] = (int(match.group(1)), float(match.group(2)))
    for name, module in modules.items():
        if module["cells"] is None:
            raise ReportError(f"{path}: no cell total for module {name}")
    return modules


def module_places(build_dir):
    """The module that holds each kept module, and its number of instances, from the netlist."""
    netlists = sorted(build_dir.glob("*.v"))
    if len(netlists) != 1:
        raise ReportError(f"{build_dir}: {len(netlists)} netlists, not one")
    text = netlists[0].read_text()
    bodies = re.findall(r"^module\s+\\?(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S)
    names = {name for name, _ in bodies}
    places = {}
    for name, body in bodies:
        for kind in re.findall(r"^\s*\\?([\w$]+)\s+\S+\s*\(", body, re.M):
            if kind in names:
                parent, count = places.get(kind, (name, 0))
                places[kind] = (parent, count + 1)
    return places


def unit_totals(modules, path, unit_names, places):
    units = {}
    for name, module in modules.items():
        # A part kept inside a unit counts in that unit, once for each instance
        count = places[name][1] if name in places else 1
        holder = name
        while True:
            base = holder.split("__")[0].split("$")[0]
            match = UNIT_MODULE_RE.match(base)
            unit = f"u_{match.group(1)}" if match else None
            if unit in unit_names or holder not in places:
                break
            holder = places[holder][0]
        if unit not in unit_names:
            continue
        total = units.setdefault(unit, {"cells": 0, "area": 0.0, "macros": {}})
        total["cells"] += module["cells"] * count
        total["area"] += module["area"] * count
        for macro, (number, area) in module["macros"].items():
            seen = total["macros"].get(macro, (0, 0.0))
            total["macros"][macro] = (seen[0] + number * count, seen[1] + area * count)
    for unit in unit_names:
        if unit not in units:
            raise ReportError(f"{path}: no cell usage for {unit}")
    whole = modules.get("design hierarchy")
    if whole is None:
        raise ReportError(f"{path}: no design totals in the cell usage")
    return units, whole


def summarize(build_dir):
    report = build_dir / "synth.rpt"
    if not report.exists():
        raise ReportError(f"{report}: missing")
    sections, unit_names = read_sections(report)
    worst = parse_worst_slack(sections["worst_slack"], report)
    estimate = parse_estimate(build_dir / "synth.log")
    margin = parse_margin(sections["estimate"], report)
    failing = parse_failing(sections["failing"], report, unit_names)
    unit_paths = {}
    for unit in unit_names + ["ports"]:
        name = f"unit_paths {unit}"
        unit_paths[unit] = parse_paths(sections[name], report, name)
    modules = parse_cells(sections["cells"], report)
    units, whole = unit_totals(modules, report, unit_names, module_places(build_dir))

    print(f"synth: {build_dir.name}")
    verdict = "met" if worst >= 0 else "MISSED"
    print(f"  worst setup slack {worst:.1f} ps, {verdict} (ideal clock, before repair)")
    print(
        f"  estimated slack after layout {estimate['slack']:.1f} ps "
        f"at {estimate['period']:.0f} ps, aiming {margin * 100:.0f}% short"
    )
    print(f"  failing endpoints {sum(failing.values())}")
    print("  worst paths by unit (slack ps, failing endpoints, start -> end)")
    for unit in unit_names + ["ports"]:
        paths = unit_paths[unit]
        if not paths:
            print(f"    {unit:10s} no timed path")
            continue
        shown = []
        for item in paths:
            key = (short(item["start"]), short(item["end"]))
            if key not in [entry[0] for entry in shown]:
                shown.append((key, item["slack"]))
        for index, ((start, end), slack) in enumerate(shown[:PATHS_SHOWN]):
            label = f"{unit:10s} {failing.get(unit, 0):5d}" if index == 0 else " " * 16
            print(f"    {label} {slack:8.1f}  {start} -> {end}")
    print("  cells and area by unit (area in um2, macros included)")
    for unit in unit_names:
        total = units[unit]
        macros = ", ".join(f"{count} {name}" for name, (count, _) in sorted(total["macros"].items()))
        suffix = f"  ({macros})" if macros else ""
        print(f"    {unit:10s} {total['cells']:8d} {total['area']:11.1f}{suffix}")
    print(f"    {'total':10s} {whole['cells']:8d} {whole['area']:11.1f}")
    print("  macros")
    if not whole["macros"]:
        print("    none")
    for name, (count, area) in sorted(whole["macros"].items()):
        print(f"    {name:20s} {count:3d}  {area:10.1f} um2")
    return worst, estimate["slack"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+", type=Path, help="synthesis output folders")
    args = parser.parse_args()
    status = 0
    for build_dir in args.builds:
        try:
            summarize(build_dir)
        except (ReportError, OSError, ValueError) as error:
            print(f"synth: FAIL, {error}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
