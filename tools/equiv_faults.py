#!/usr/bin/env python3
"""Deliberate netlist faults against the unit proofs"""

import csv
import re
import subprocess
import sys
import time
from pathlib import Path

TOOLS = Path(__file__).resolve().parent
USAGE = "usage: tools/equiv_faults.py TABLE BUILD_DIR WORK_DIR [THREADS [FAULT..]]"


def read_faults(table):
    lines = [line for line in Path(table).read_text().splitlines() if line and not line.startswith("#")]
    faults = list(csv.DictReader(lines, delimiter="\t", quoting=csv.QUOTE_NONE))
    for fault in faults:
        if None in fault.values() or "" in fault.values() or None in fault:
            print(f"faults: FAIL, {table}: the row {fault.get('fault')} does not have the six fields of the header")
            sys.exit(1)
    return faults


def module_span(text, name):
    """Start and end offsets of a module's text in a netlist."""
    start = re.search(rf"^module {re.escape(name)}\s*\(", text, re.M)
    if not start:
        return None
    end = text.find("\nendmodule", start.start())
    return start.start(), end


def apply_fault(fault, netlist, copy):
    """Write the netlist with the fault's edit to copy, or return why it cannot be applied."""
    text = Path(netlist).read_text()
    span = module_span(text, fault["module"])
    if span is None:
        return f"the netlist has no module {fault['module']}"
    body = text[span[0]:span[1]]
    count = body.count(fault["before"])
    if count != 1:
        return f"'{fault['before']}' occurs {count} times in {fault['module']}"
    body = body.replace(fault["before"], fault["after"])
    Path(copy).write_text(text[:span[0]] + body + text[span[1]:])
    return None


def job_verdict(equiv_dir, job):
    """The verdict, seconds and note of a job in the table that equiv_units.py wrote."""
    table = equiv_dir / "results.tsv"
    if not table.is_file():
        return "no table", "-", f"{table} is missing"
    with open(table) as handle:
        rows = [row for row in csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE) if row["job"] == job]
    if len(rows) != 1:
        return "no row", "-", f"{table} holds {len(rows)} rows of {job}"
    return rows[0]["verdict"], rows[0]["seconds"], rows[0]["note"]


def main():
    if len(sys.argv) < 4:
        print(USAGE, file=sys.stderr)
        sys.exit(2)
    table, build_dir, work_dir = sys.argv[1:4]
    threads = sys.argv[4] if len(sys.argv) > 4 else "2"
    wanted = sys.argv[5:]
    faults = read_faults(table)
    unknown = [name for name in wanted if name not in {fault["fault"] for fault in faults}]
    if unknown:
        print(f"faults: FAIL, {table} has no fault {' '.join(unknown)}")
        sys.exit(1)
    work = Path(work_dir)
    work.mkdir(parents=True, exist_ok=True)
    results = []

    for fault in faults:
        if wanted and fault["fault"] not in wanted:
            continue
        name, build, job = fault["fault"], fault["build"], fault["job"]
        top = f"ill_ste_{build}"
        netlist = Path(build_dir) / "synth" / build / f"{top}.v"
        stages = Path(build_dir) / "synth" / build / "stages"
        fault_dir = work / name
        fault_dir.mkdir(parents=True, exist_ok=True)
        copy = fault_dir / f"{top}.v"
        start = time.time()

        # Copy the netlist with the edit
        print(f"faults: {name}: editing {fault['module']} in a copy of {netlist}", flush=True)
        if not netlist.is_file():
            why = f"{netlist} is missing"
        else:
            why = apply_fault(fault, netlist, copy)
        if why:
            print(f"faults: {name}: FAIL, {why}", flush=True)
            results.append((fault, "not applied", "-", why))
            continue

        # Prove only the job that should find it
        print(f"faults: {name}: proving {job}, log in {fault_dir}/equiv.log", flush=True)
        with open(fault_dir / "equiv.log", "w") as log:
            subprocess.run([sys.executable, str(TOOLS / "equiv_units.py"), top, f"rtl/{top}.f", str(copy),
                            str(stages), str(fault_dir / "equiv"), threads, job], stdout=log, stderr=subprocess.STDOUT)
        job_dir = fault_dir / "equiv" / re.sub(r"[^\w.-]", "-", job)
        result, seconds, note = job_verdict(fault_dir / "equiv", job)

        # Check that the job's netlist holds the edit
        job_net = job_dir / "in" / "net.v"
        if result == "unequal" and fault["after"] not in (job_net.read_text() if job_net.is_file() else ""):
            result, note = "edit not in job", f"{job_net} lacks the edit"
        copy.unlink()
        print(f"faults: {name}: {result} in {seconds} s of proof, {int(time.time() - start)} s in all", flush=True)
        results.append((fault, result, seconds, note))

    # Print the table
    rows = [("fault", "build", "job", "module", "edit", "verdict", "seconds", "caught", "note")]
    for fault, verdict, seconds, note in results:
        edit = f"{fault['before']} -> {fault['after']}"
        rows.append((fault["fault"], fault["build"], fault["job"], fault["module"], edit, verdict, seconds,
                     "yes" if verdict == "unequal" else "NO", note))
    with open(work / "results.tsv", "w") as handle:
        handle.writelines("\t".join(row) + "\n" for row in rows)
    subprocess.run(["column", "-t", "-s", "\t", str(work / "results.tsv")])
    missed = [row[0] for row in rows[1:] if row[7] != "yes"]
    if missed or not results:
        print(f"faults: FAIL, not found unequal: {' '.join(missed) or 'no fault ran'}")
        sys.exit(1)
    print(f"faults: PASS, each of {len(results)} faults found unequal by its job")


if __name__ == "__main__":
    main()
