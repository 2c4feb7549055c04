#!/usr/bin/env python3
"""Run every task of the SymbiYosys files of both blocks and summarize them."""

import argparse
import concurrent.futures
import glob
import os
import shutil
import sqlite3
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
# The engine's proofs lie beside this script, the beamformer's in its own folder
FOLDERS = [HERE, os.path.join(HERE, "..", "pwb", "formal")]
TIME_LIMIT = 1200
DEFAULT_DEPTH = "20"


def task_config(folder, sby, task):
    """Mode, depth and engine of one task, from the pre-processed configuration."""
    result = subprocess.run(["sby", "--dumpcfg", sby, task], capture_output=True, text=True, cwd=folder)
    if result.returncode != 0:
        return None
    section = ""
    config = {"mode": "", "depth": DEFAULT_DEPTH, "engine": ""}
    for line in result.stdout.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
        elif section == "[options]" and line.startswith("mode "):
            config["mode"] = line.split()[1]
        elif section == "[options]" and line.startswith("depth "):
            config["depth"] = line.split()[1]
        elif section == "[engines]" and line and not config["engine"]:
            config["engine"] = line
    return config


def describe(config):
    if config["mode"] == "prove" and config["engine"].startswith("abc pdr"):
        return "unbounded proof, abc pdr"
    if config["mode"] == "prove":
        return f"unbounded proof by k-induction, depth {config['depth']}, {config['engine']}"
    if config["mode"] == "bmc":
        return f"bounded proof, depth {config['depth']}, {config['engine']}"
    return f"{config['mode']}, depth {config['depth']}, {config['engine']}"


def read_properties(work, mode):
    """Latest status of every assertion, or of every cover statement in cover mode."""
    path = os.path.join(work, "status.sqlite")
    if not os.path.exists(path):
        return []
    kind = "COVER" if mode == "cover" else "ASSERT"
    query = ("SELECT p.hdlname, s.status FROM task_property p LEFT JOIN task_property_status s "
             "ON s.task_property = p.id WHERE p.kind = ? ORDER BY p.hdlname, s.id")
    latest = {}
    try:
        with sqlite3.connect(path) as database:
            for name, status in database.execute(query, (kind,)):
                latest[name.split(".", 1)[-1]] = status or "UNKNOWN"
    except sqlite3.Error as error:
        return [("status database unreadable", str(error))]
    return sorted(latest.items())


def run_task(job, build):
    folder, sby, task, config = job
    work = os.path.join(build, f"{os.path.splitext(sby)[0]}_{task}")
    start = time.time()
    try:
        result = subprocess.run(["sby", "-f", "-d", work, sby, task], capture_output=True, text=True,
                                cwd=folder, timeout=TIME_LIMIT)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        log = "TIME-OUT\n"
    with open(os.path.join(build, f"{os.path.splitext(sby)[0]}_{task}.log"), "w") as handle:
        handle.write(log)
    status = "ERROR"
    status_path = os.path.join(work, "status")
    if "TIME-OUT" in log:
        status = "TIMEOUT"
    elif os.path.exists(status_path):
        with open(status_path) as handle:
            words = handle.read().split()
        status = words[0] if words else "ERROR"
    properties = read_properties(work, config["mode"])
    failures = [line.strip() for line in log.splitlines() if "failed assertion" in line or "unreached cover" in line]
    return sby, task, config, status, time.time() - start, properties, failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    for tool in ("sby", "yosys"):
        if shutil.which(tool) is None:
            print(f"formal: FAIL, {tool} is not installed")
            return 1
    jobs = []
    ok = True
    files = []
    for folder in FOLDERS:
        found = sorted(os.path.basename(path) for path in glob.glob(os.path.join(folder, "*.sby")))
        if not found:
            print(f"formal: FAIL, no .sby file found in {os.path.relpath(folder)}")
            return 1
        files += [(folder, sby) for sby in found]
    for folder, sby in files:
        listing = subprocess.run(["sby", "--dumptasks", sby], capture_output=True, text=True, cwd=folder)
        tasks = listing.stdout.split() or [""]
        for task in tasks:
            config = task_config(folder, sby, task)
            if config is None or not config["mode"]:
                print(f"formal: ERROR {sby} {task}: the configuration does not parse")
                ok = False
                continue
            jobs.append((folder, sby, task, config))
    print(f"formal: running {len(jobs)} tasks from {len(files)} files on {args.jobs} jobs", flush=True)

    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for sby, task, config, status, seconds, properties, failures in pool.map(
                lambda job: run_task(job, build), jobs):
            print(f"formal: {status:7s} {sby} {task} ({describe(config)}) {seconds:.0f} s", flush=True)
            for name, state in properties:
                print(f"  {state:7s} {name}")
            for line in failures[:8]:
                print(f"  {line}")
            if status != "PASS":
                ok = False
                print(f"  log {os.path.join(build, os.path.splitext(sby)[0] + '_' + task + '.log')}")
    print(f"formal: {'PASS' if ok else 'FAIL'}, {len(jobs)} tasks in {time.time() - start:.0f} s")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
