#!/usr/bin/env python3
# Unit by unit equivalence

import json
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

CORE = "ill_ste_top"
TOOLS = Path(__file__).resolve().parent
INSTANCE_RE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
NOT_TYPES = {"input", "output", "inout", "wire", "reg", "assign", "module", "supply0", "supply1", "tri"}
BOX_COMMENT_RE = re.compile(r"^// (\S+): (\S+) #\((.*)\)\s*$")
PARAMETER_RE = re.compile(r"\.(\w+)\(([^()]*)\)")


USAGE = "usage: tools/equiv_units.py TOP FILE_LIST NETLIST STAGES WORK_DIR [THREADS [NAME..]]"
VERDICTS = {0: "equal", 1: "unequal", 2: "undecided"}


def fail(message):
    print(f"equiv: FAIL, {message}")
    sys.exit(1)


def bare(name):
    return name[1:] if name.startswith("\\") else name


def shell_job(function, *words):
    """Run a function of equiv_job.sh and return what it prints."""
    script = f'source "{TOOLS}/equiv_job.sh" && {function} "$@"'
    return subprocess.run(["bash", "-c", script, "_", *words], check=True,
                          capture_output=True, text=True).stdout


class Netlist:
    """Modules of a netlist: header, body lines, kept instances and cell count."""

    def __init__(self, path):
        self.lines = Path(path).read_text().splitlines(keepends=True)
        self.modules = {}
        name = None
        for index, line in enumerate(self.lines):
            if name is None:
                if line.startswith("module "):
                    name = bare(re.match(r"module\s+(\S+?)\s*[(;]", line).group(1))
                    header = line
                    start = index
                    while ";" not in header.split(")")[-1] and ");" not in header:
                        index += 1
                        header += self.lines[index]
                    self.modules[name] = {"start": start, "ports": set(re.findall(r"[\w$]+", header.split("(", 1)[1])),
                                          "instances": [], "cells": 0}
                continue
            if line.startswith("endmodule"):
                self.modules[name]["end"] = index
                name = None
                continue
            match = INSTANCE_RE.match(line)
            if match and match.group(1) not in NOT_TYPES:
                self.modules[name]["instances"].append((bare(match.group(1)), bare(match.group(2)), index))
        for module in self.modules.values():
            kept = [entry for entry in module["instances"] if entry[0] in self.modules]
            module["cells"] = len(module["instances"]) - len(kept)
            module["instances"] = kept

    def text(self, name, renames):
        """The module's text with the types of some instances renamed by line."""
        module = self.modules[name]
        out = []
        for index in range(module["start"], module["end"] + 1):
            line = self.lines[index]
            if index in renames:
                line = INSTANCE_RE.sub(lambda m: m.group(0).replace(m.group(1), renames[index], 1), line, count=1)
            out.append(line)
        return "".join(out)


def read_boxes(ref_path):
    """Box instances of a reference by name, and each box type's parameters."""
    boxes = {}
    for line in Path(ref_path).read_text().splitlines():
        match = INSTANCE_RE.match(line)
        if match and match.group(1) not in NOT_TYPES and line.startswith("  ") and not line.startswith("   "):
            boxes[bare(match.group(2))] = bare(match.group(1))
    parameters = {}
    for line in Path(str(ref_path) + ".boxes").read_text().splitlines():
        match = BOX_COMMENT_RE.match(line)
        if match:
            parameters[match.group(1)] = PARAMETER_RE.findall(match.group(3))
    box_types = set(re.findall(r"^module\s+(\S+?)\s*\(", Path(str(ref_path) + ".boxes").read_text(), re.M))
    return {name: kind for name, kind in boxes.items() if kind in box_types}, parameters


def main():
    began = time.time()
    if len(sys.argv) < 6:
        print(USAGE, file=sys.stderr)
        sys.exit(2)
    top, file_list, netlist_path, stages, work_dir = sys.argv[1:6]
    threads = sys.argv[6] if len(sys.argv) > 6 else "2"
    wanted = sys.argv[7:]
    budget_s = os.environ.get("EQUIV_BUDGET_S", "3600")
    budget_gb = os.environ.get("EQUIV_RSS_GB", "8")
    work = Path(work_dir)
    shutil.rmtree(work, ignore_errors=True)
    for path in (file_list, netlist_path):
        if not Path(path).is_file():
            fail(f"{path} is missing")
    if not Path(stages).is_dir():
        fail(f"the synthesis stages {stages} are missing")
    lib_args = []
    libs = subprocess.run(["bash", "-c", f'source "{TOOLS}/equiv_job.sh" && printf "%s\\n" "${{equiv_libs[@]}}"'],
                          check=True, capture_output=True, text=True).stdout.split()
    for lib in libs:
        lib_args += ["--lib", lib]

    work.mkdir(parents=True)
    work = work.resolve()
    stages = Path(stages).resolve()

    # Read the netlist and the ports of the RTL
    print(f"equiv: reading {netlist_path}", flush=True)
    netlist = Netlist(netlist_path)
    if top not in netlist.modules or CORE not in netlist.modules:
        fail(f"the netlist keeps no module {CORE} under {top}")
    ports_log = work / "ports.log"
    with open(ports_log, "w") as log:
        status = subprocess.run(["gatesyn", "ports", "-I", "rtl", "-f", file_list, "-o", str(work / "rtl_ports.json")],
                                stdout=log, stderr=subprocess.STDOUT).returncode
    if status:
        print(ports_log.read_text()[-2000:])
        fail("the ports of the RTL could not be read")
    rtl_ports = json.loads((work / "rtl_ports.json").read_text())["modules"]

    def base_of(name):
        """The RTL module of a netlist module, whose name it starts with."""
        found = [rtl for rtl in rtl_ports if name == rtl or (name.startswith(rtl) and name[len(rtl)] in "_$")]
        return max(found, key=len) if found else None

    # Walk the kept modules from the top: units under the core, parts below
    places = []  # (path, module, parent index, instance line, depth)
    queue = [("", top, None, None, 0)]
    while queue:
        path, module, parent, line, depth = queue.pop(0)
        places.append((path, module, parent, line, depth))
        own = len(places) - 1
        for kind, name, index in netlist.modules[module]["instances"]:
            queue.append((f"{path}.{name}" if path else name, kind, own, index, depth + 1))
    core_places = [place for place in places if place[1] == CORE]
    if len(core_places) != 1:
        fail(f"the netlist holds {len(core_places)} instances of {CORE}")
    core_depth = core_places[0][4]
    above = {place[1] for place in places if place[4] <= core_depth}
    status = 0
    for module in {place[1] for place in places if place[4] > core_depth}:
        base = base_of(module)
        if base is None:
            print(f"equiv: FAIL, the netlist's module {module} has no module in the RTL")
            status = 1
            continue
        missing = [port for port in rtl_ports[base]["ports"] if port not in netlist.modules[module]["ports"]]
        if missing:
            print(f"equiv: FAIL, {module} lacks the ports {' '.join(missing[:8])} of its text")
            status = 1
    if status:
        fail("keep the units and parts with the ports of their text (set_keep_hierarchy -in_place)")

    # One job for each unit, and one for each module of a part
    jobs = []
    first_place = {}
    for index, place in enumerate(places):
        path, module, parent, line, depth = place
        if depth <= core_depth:
            continue
        if depth == core_depth + 1:
            jobs.append({"name": module, "place": index, "unit": True})
        elif module not in first_place:
            jobs.append({"name": module, "place": index, "unit": False})
        first_place.setdefault(module, index)
    job_of_module = {}
    for job in jobs:
        job_of_module.setdefault(places[job["place"]][1], job)
    if wanted:
        known = {job["name"] for job in jobs} | {base_of(job["name"]) for job in jobs}
        for name in wanted:
            if name not in known:
                fail(f"the netlist keeps no unit or part {name}")
    print(f"equiv: {sum(job['unit'] for job in jobs)} units and {sum(not job['unit'] for job in jobs)} parts "
          f"in {netlist_path}", flush=True)

    results = work / "results.tsv"
    results.write_text("job\tmodule\tplace\tcells\tverdict\tseconds\tgolden_x\tnote\n")
    failed = False

    def record(job, cells, verdict, seconds, golden_x, note):
        path, module = places[job["place"]][:2]
        with open(results, "a") as handle:
            handle.write(f"{job['name']}\t{base_of(module)}\t{path}\t{cells}\t{verdict}\t{seconds}\t{golden_x}\t{note}\n")

    for job in jobs:
        path, module, parent, line, depth = places[job["place"]]
        base = base_of(module)
        job_dir = work / re.sub(r"[^\w.-]", "-", job["name"])
        (job_dir / "in").mkdir(parents=True)
        job["dir"] = job_dir
        # The open modules, their instances, and the boxes among these
        if job["unit"]:
            open_places = [i for i, place in enumerate(places) if place[4] <= core_depth] + [job["place"]]
            ref_top, ref_parameters, net_top, prefix = top, [], top, ""
        else:
            # The parameters of the place, from the reference of the job above
            parent_job = job["parent_job"] = job_of_module[places[parent][1]]
            parent_path = places[parent_job["place"]][0] if not parent_job["unit"] else ""
            relative = path[len(parent_path) + 1:] if parent_path else path
            box_type = parent_job.get("boxes", {}).get(relative)
            if "parameters" not in parent_job:
                box_type = None
            if box_type is None:
                print(f"equiv: FAIL, the reference of {parent_job['name']} has no box {relative}")
                record(job, "-", "refused", 0, "-", "no reference")
                failed = True
                job["boxes"] = {}
                continue
            ref_parameters = parent_job["parameters"].get(box_type, [])
            open_places = [job["place"]]
            ref_top, net_top, prefix = base, module, path + "."
        open_set = set(open_places)
        box_places = [i for i, place in enumerate(places) if place[2] in open_set and i not in open_set]
        box_modules = sorted({base_of(places[i][1]) for i in box_places})
        cells = sum(netlist.modules[places[i][1]]["cells"] for i in open_places)

        # Write the reference with the same boxes
        command = ["gatesyn", "ref", "--top", ref_top, "--boxes-by-parameters", *lib_args]
        for name, value in ref_parameters:
            command += ["-G", f"{name}={value}"]
        for name in box_modules:
            command += ["--blackbox", name]
        command += ["-I", "rtl", "-f", file_list, "-o", str(job_dir / "in/ref.v"),
                    "--findings", str(job_dir / "in/findings.txt")]
        with open(job_dir / "ref.log", "w") as log:
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode
        if status:
            print((job_dir / "ref.log").read_text()[-2000:])
            print(f"equiv: FAIL, the reference of {job['name']} was not written")
            record(job, cells, "refused", 0, "-", "no reference")
            failed = True
            job["boxes"] = {}
            continue
        job["boxes"], job["parameters"] = read_boxes(job_dir / "in/ref.v")

        # Cut the netlist to the open modules, with the boxes named as in the reference
        renames = {}
        for module_name in {places[i][1] for i in open_places}:
            renames[module_name] = {}
        unmatched = []
        for i in box_places:
            box_path = places[i][0][len(prefix):] if prefix else places[i][0]
            kind = job["boxes"].get(box_path)
            if kind is None:
                unmatched.append(box_path)
            else:
                renames[places[places[i][2]][1]][places[i][3]] = kind
        if unmatched or len(job["boxes"]) != len(box_places):
            extra = sorted(set(job["boxes"]) - {places[i][0][len(prefix):] for i in box_places})
            print(f"equiv: FAIL, the boxes of {job['name']} differ: netlist only {unmatched[:4]}, reference only {extra[:4]}")
            record(job, cells, "refused", 0, "-", "boxes differ")
            failed = True
            continue
        with open(job_dir / "in/net.v", "w") as handle:
            for module_name in renames:
                handle.write(netlist.text(module_name, renames[module_name]))
        try:
            shutil.copytree(stages, job_dir / "in/stages", copy_function=os.link)
        except OSError:
            shutil.rmtree(job_dir / "in/stages", ignore_errors=True)
            shutil.copytree(stages, job_dir / "in/stages")
        rtl_clock = [port for port in ("aclk", "clk") if port in rtl_ports[base if not job["unit"] else CORE]["ports"]]
        clock = rtl_clock[0] if rtl_clock else "-"
        golden_x = shell_job("equiv_golden_x", str(job_dir / "in/findings.txt")).strip()
        shell_job("equiv_write_job", str(job_dir), ref_top, golden_x, threads, budget_s, budget_gb, clock, net_top)
        job["ready"] = (cells, golden_x)

    # Prove each job
    for job in jobs:
        if "ready" not in job:
            continue
        if wanted and job["name"] not in wanted and base_of(job["name"]) not in wanted:
            continue
        cells, golden_x = job["ready"]
        job_dir = job["dir"]
        print(f"equiv: proving {job['name']} at {places[job['place']][0]} ({cells} cells, golden_x {golden_x}, "
              f"budget {budget_s} s)", flush=True)
        start = time.time()
        with open(job_dir / "run.log", "w") as log:
            status = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=job_dir,
                                    stdout=log, stderr=subprocess.STDOUT).returncode
        seconds = int(time.time() - start)
        verdict = VERDICTS.get(status, "refused")
        for text in (job_dir / "run.log").read_text().splitlines():
            if "Verdict" in text:
                print(f"equiv: {job['name']}: {text[:400]}")
                break
        note = "-" if status in VERDICTS else f"eqcheck exit {status}"
        if status and (job_dir / "report.json").is_file():
            try:
                report = json.loads((job_dir / "report.json").read_text())
                reasons = report.get("reasons") or [{"code": "", "detail": report.get("why", "")}]
                detail = reasons[0]["detail"].split(": ", 1)[-1]
                note = " ".join(f"{reasons[0].get('code', '')} {detail}".split())[:160] or "-"
            except (ValueError, KeyError, IndexError):
                note = "report unreadable"
        print(f"equiv: {job['name']} {verdict} in {seconds} s", flush=True)
        record(job, cells, verdict, seconds, golden_x, note)
        failed |= status != 0

    # Print the table
    print(f"equiv: results of {top}, {len(jobs)} jobs in {int(time.time() - began)} s")
    subprocess.run(["column", "-t", "-s", "\t", str(results)])
    if failed:
        fail(f"not every unit and part of {top} was proved")
    if wanted:
        print(f"equiv: PASS, {' '.join(wanted)} of {top} equivalent to the RTL, the others not checked")
    else:
        print(f"equiv: PASS, every unit and part of {top} and the wiring between them are equivalent to the RTL")


if __name__ == "__main__":
    main()
