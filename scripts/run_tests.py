#!/usr/bin/env python3
"""Run the simulation tests of dv/tb/tests.list and the model's target checks, and summarize."""

import argparse
import collections
import concurrent.futures
import hashlib
import heapq
import math
import os
import re
import shlex
import subprocess
import sys
import threading
import time

TESTS = ["dv/unit/tests.list", "dv/tb/tests.list", "dv/pwb/tb/tests.list"]
DEFAULT_FILES = "dv/tb/tb.f"
DEFAULT_TOP = "tb"
DEFAULT_DUT = "ill_ste_top"
TIME_LIMIT = 1800
# A failing run can print one checker message a cycle for millions of cycles. Its log keeps the first
# LOG_HEAD_BYTES and the last LOG_TAIL_LINES lines, and the run is stopped once ERROR_LIMIT messages have been
# printed: the test has failed at its first one. Only messages of a running simulation count (they carry its
# time), so a build that fails with many messages stays a build error.
LOG_HEAD_BYTES = 2 << 20
LOG_TAIL_LINES = 400
ERROR_LIMIT = 200
ERROR_LINE = re.compile(r"^\s*Time: \d+\s+Scope:|^\[\d+\] %Error")
BMODE_DEFINE = "ILL_TB_BMODE"
DPI_BUILDS = {}
DPI_LOCK = threading.Lock()

# Target figures by group, in the order of the summary table
KNOWN_TARGETS = "dv/tb/known_targets.list"
GROUPS = [("throughput", ["job_cycles", "array_busy_percent"]),
          ("accuracy", ["axial_rms", "lateral_rms", "ncc_error"]),
          ("tracking", ["hit_fraction"]),
          ("strain", ["strain_error_points"]),
          ("beamformer throughput", ["pwb_job_cycles", "pwb_busy_percent"]),
          ("beamformer accuracy", ["pwb_accuracy_db"]),
          ("beamformer point targets", ["pwb_point_pixel", "pwb_point_db"])]
FIGURES = [figure for _, figures in GROUPS for figure in figures]
SUFFIXES = ["", "_inset", "_full", "_sized"]
BUILD_NAMES = ["rf", "bmode", "pwb"]
BEAMFORMER_TOP = "tb_pwb"
# Beamformer figures carry their case after the name, as in pwb_accuracy_db_1angle_p4
CASE_FIGURES = ["pwb_accuracy_db", "pwb_point_pixel", "pwb_point_db"]
TARGET_LINE = re.compile(r"^target: (?P<figure>\S+) (?P<build>\S+) (?P<value>\S+) (?P<op>\S+) (?P<limit>\S+) "
                         r"(?P<verdict>\S+)(?P<note> .*)?$")

# Figures every run of a target test must print, and those the model check must print for each build
ACCURACY_FIGURES = [figure + suffix for suffix in ("_inset", "_full")
                    for figure in ("axial_rms", "lateral_rms", "ncc_error")]
TEST_FIGURES = {"reference_job": ["job_cycles", "array_busy_percent"],
                "accuracy_rtl": ACCURACY_FIGURES,
                "tracking_rtl": ["hit_fraction", "strain_error_points"],
                "tracking_rtl_sized": ["hit_fraction_sized", "strain_error_points_sized"],
                "pwb_reference_job": ["pwb_job_cycles", "pwb_busy_percent"]}
MODEL_FIGURES = ACCURACY_FIGURES + ["hit_fraction", "strain_error_points"]
# Tracking with kernels sized to the envelope's speckle, measured on the bmode build only
MODEL_SIZED_FIGURES = ["hit_fraction_sized", "strain_error_points_sized"]
POINT_CASES = [f"{name}_{index}" for name in ("unsteered", "steered") for index in range(12)]
PWB_MODEL_FIGURES = ([f"pwb_accuracy_db_{angles}angle_p{period}" for angles in (1, 5) for period in (4, 8)] +
                     [f"{figure}_{case}" for case in POINT_CASES for figure in ("pwb_point_pixel", "pwb_point_db")])


def parse_list(path):
    """Each line: name seed [top=T] [files=F] [c=C,..] [define=D] [init=random] [+plusarg..] [# known: reason].

    A line 'defaults: top=T files=F c=C,.. dut=D prefix=P' sets those options for the lines after it, and a test
    of such a list gets +TEST=name like the engine's own tests. D is the design that a random start fills, and
    P goes in front of each name in reports, folders and --only, so two blocks can share a test name.
    """
    tests = []
    defaults = {"top": DEFAULT_TOP, "files": DEFAULT_FILES, "dut": DEFAULT_DUT, "prefix": ""}
    with open(path) as handle:
        for text in handle:
            body, _, comment = text.partition("#")
            words = body.split()
            if not words:
                continue
            if words[0] == "defaults:":
                for word in words[1:]:
                    key, _, value = word.partition("=")
                    defaults[key] = [name for name in value.split(",") if name] if key == "c" else value
                continue
            test = {"name": defaults["prefix"] + words[0], "test": words[0], "seed": words[1] if len(words) > 1 else "1",
                    "top": defaults["top"], "files": defaults["files"], "defines": [], "init": "", "plusargs": [],
                    "known": comment.strip()[len("known:"):].strip() if comment.strip().startswith("known:") else "",
                    "tags": comment.strip(), "dut": defaults["dut"]}
            if "c" in defaults:
                test["c"] = list(defaults["c"])
            for word in words[2:]:
                if word.startswith("top="):
                    test["top"] = word[4:]
                elif word.startswith("files="):
                    test["files"] = word[6:]
                elif word.startswith("define="):
                    test["defines"].append(word[7:])
                elif word.startswith("c="):
                    test["c"] = [name for name in word[2:].split(",") if name]
                elif word.startswith("init="):
                    test["init"] = word[5:]
                else:
                    test["plusargs"].append(word)
            # A test on its list's top-level testbench is chosen there by name
            if test["files"] == defaults["files"] and not any(arg.startswith("+TEST=") for arg in test["plusargs"]):
                test["plusargs"].append(f"+TEST={test['test']}")
            tests.append(test)
    return tests


def flatten(list_path, rtl_root, out):
    """Expand nested file lists, pointing rtl/ paths at rtl_root when a copy is under test."""
    base = os.path.dirname(list_path)
    with open(list_path) as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if not text:
                continue
            words = shlex.split(text)
            index = 0
            while index < len(words):
                word = words[index]
                if word in ("-f", "-F"):
                    nested = words[index + 1] if word == "-f" else os.path.join(base, words[index + 1])
                    flatten(nested, rtl_root, out)
                    index += 2
                    continue
                if rtl_root:
                    word = re.sub(r"(^|(?<=[+=I]))rtl/", os.path.join(rtl_root, "rtl") + "/", word)
                    if word in ("-Irtl", "+incdir+rtl"):
                        word = "-I" + os.path.join(rtl_root, "rtl")
                out.append(word)
                index += 1


def run_logged(command, log_path, time_limit, cwd=None):
    """Run a simulation, write its log with the command on the first line, and return (kept text, exit code).

    Returns 124 for a wall-clock time-out and 125 when the run was stopped after ERROR_LIMIT error messages;
    both are failures, and the log says which it was.
    """
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", cwd=cwd)
    timed_out = threading.Event()

    def expire():
        timed_out.set()
        process.kill()

    timer = threading.Timer(time_limit, expire)
    timer.start()
    head, head_bytes, tail, dropped, errors, stopped = [], 0, collections.deque(maxlen=LOG_TAIL_LINES), 0, 0, False
    try:
        for line in process.stdout:
            if ERROR_LINE.match(line):
                errors += 1
            if head_bytes < LOG_HEAD_BYTES:
                head.append(line)
                head_bytes += len(line)
            else:
                if len(tail) == tail.maxlen:
                    dropped += 1
                tail.append(line)
            if errors > ERROR_LIMIT and not stopped:
                stopped = True
                process.kill()
        code = process.wait()
    finally:
        timer.cancel()
    text = "".join(head)
    if dropped:
        text += f"... {dropped} lines of this run's output are not kept ...\n"
    text += "".join(tail)
    if timed_out.is_set():
        text, code = text + f"\nTIME-OUT after {time_limit} s\n", 124
    elif stopped:
        text, code = text + f"\nFAIL: stopped after {ERROR_LIMIT} error messages\n", 125
    with open(log_path, "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n" + text)
    return text, code


def test_tag(test):
    return f"{test['name']}_{test['seed']}" + ("_bmode" if BMODE_DEFINE in test["defines"] else "")


def test_sources(test, args):
    return test["c"] if "c" in test else shlex.split(args.model)


def build_key(test, args):
    """What the simulator builds a run from. Runs that differ only in seed and plusargs share one build."""
    start = test["seed"] if test["init"] == "random" else ""
    return (args.rtl_root, test["files"], test["top"], tuple(test_sources(test, args)), tuple(test["defines"]),
            test["init"], start)


def shared_listing(test, args):
    """Write the flattened file list once for each content, under a name that every run of that content shares.

    The simulator keys its build cache on the list's path, so a list in each run's own folder is never reused.
    """
    words = []
    flatten(test["files"], args.rtl_root, words)
    text = "\n".join(words) + "\n"
    folder = os.path.join(args.build, "lists")
    path = os.path.join(folder, hashlib.sha1(text.encode()).hexdigest()[:16] + ".f")
    if not os.path.exists(path):
        os.makedirs(folder, exist_ok=True)
        partial = f"{path}.{os.getpid()}.{threading.get_ident()}"
        with open(partial, "w") as handle:
            handle.write(text)
        os.replace(partial, path)
    return path


def dpi_library(sources, args):
    """Build C sources once into a library for every run that loads them. Returns its path and the messages.

    The first run that needs a library builds it, and the runs that need it meanwhile wait for that build.
    The path is None when the build failed. Each pass builds its libraries again, since their names do not
    follow the contents of the headers that the sources include.
    """
    with DPI_LOCK:
        entry = DPI_BUILDS.setdefault(tuple(sources), {"lock": threading.Lock()})
    with entry["lock"]:
        if "messages" not in entry:
            folder = os.path.join(args.build, "dpi")
            os.makedirs(folder, exist_ok=True)
            library = os.path.join(folder, hashlib.sha1(" ".join(sources).encode()).hexdigest()[:16] + ".so")
            command = shlex.split(args.dpi_build) + ["-o", library] + list(sources)
            print(f"test: building {' '.join(sources)} into {library}", flush=True)
            result = subprocess.run(command, capture_output=True, text=True)
            entry["path"] = library if result.returncode == 0 else None
            entry["messages"] = " ".join(shlex.quote(word) for word in command) + "\n" + result.stdout + result.stderr
    return entry["path"], entry["messages"]


def run_test(test, args):
    work = os.path.join(args.build, "tests", test_tag(test))
    os.makedirs(work, exist_ok=True)
    listing = shared_listing(test, args)
    sources = test_sources(test, args)
    if sources and args.dpi_build:
        library, messages = dpi_library(sources, args)
        if library is None:
            with open(os.path.join(work, "sim.log"), "w") as handle:
                handle.write(messages + "error: the C sources do not build\n")
            return test, False, True, 0.0, os.path.join(work, "sim.log")
        sources = shlex.split(args.dpi_load.replace("LIB", library[: -len(".so")]))
    command = shlex.split(args.sim) + ["-f", listing] + sources
    command += ["--top", test["top"], "--seed", test["seed"]]
    command += [f"-D{define}" for define in test["defines"]]
    if test["init"] == "random":
        command += shlex.split(args.random_start.replace("SEED", test["seed"]).replace("DUT", test["dut"]))
    command += test["plusargs"]
    if test["init"] == "random" and "SEED" not in args.random_start:
        # A random start that cannot be asked for would run from reset values and pass unchecked
        with open(os.path.join(work, "sim.log"), "w") as handle:
            handle.write("FAIL: init=random needs --random-start with SEED in it\n")
        return test, False, False, 0.0, os.path.join(work, "sim.log")
    start = time.time()
    log, code = run_logged(command, os.path.join(work, "sim.log"), TIME_LIMIT)
    seconds = time.time() - start
    build_error = code != 0 and not re.search(r"^\s*(TEST|PASS|FAIL|\d+ passed)", log, re.M) and \
        re.search(r"error", log, re.I) and not re.search(r"\$error|Assertion|ASSERT|FAIL", log)
    passed = code == 0 and re.search(r"^\s*\d+ passed, 0 failed", log, re.M) is not None
    return test, passed, bool(build_error), seconds, os.path.join(work, "sim.log")


def read_durations(path):
    """Seconds of each run in an earlier pass, by tag, or nothing when there was none."""
    durations = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                words = text.split()
                if len(words) == 2:
                    try:
                        durations[words[0]] = float(words[1])
                    except ValueError:
                        pass
    return durations


def write_durations(path, durations):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path + ".partial", "w") as handle:
        handle.writelines(f"{tag} {seconds:.1f}\n" for tag, seconds in sorted(durations.items()))
    os.replace(path + ".partial", path)


def run_order(tests, durations):
    """Longest run first, by the seconds of an earlier pass. Runs that never ran go first, target tests ahead."""
    def rank(test):
        seconds = durations.get(test_tag(test))
        return (seconds is not None, test["name"] not in TEST_FIGURES, -(seconds or 0.0))
    return sorted(tests, key=rank)


def run_all(tests, args):
    """Run the simulations on args.jobs workers in the given order and yield each result as it finishes.

    The simulator caches a build only when no C source goes into it. The other runs of such a build wait
    for its first run, so that it is built once and not by several runs at the same time.
    """
    ready, held, builders = [], collections.defaultdict(list), set()
    for index, test in enumerate(tests):
        key = build_key(test, args)
        if not test_sources(test, args) and key in builders:
            held[key].append((index, test))
        else:
            builders.add(key)
            heapq.heappush(ready, (index, test))
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while ready or running:
            while ready and len(running) < args.jobs:
                _, test = heapq.heappop(ready)
                running[pool.submit(run_test, test, args)] = test
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                test = running.pop(future)
                for index, sibling in held.pop(build_key(test, args), []):
                    heapq.heappush(ready, (index, sibling))
                yield future.result()


def run_targets(args):
    """Run the model's accuracy and tracking measurement and the double-path cross-check.

    Returns the verdict, the report to print and the model check's own output. The report is kept, not printed,
    because this runs beside the simulations.
    """
    ok = True
    output = ""
    report = []
    if not os.path.exists(args.model_check):
        return False, f"targets: FAIL, {args.model_check} is missing\n", output, ""
    report.append("targets: model accuracy and tracking\n")
    for mode in (["all"], ["selftest", "300", "1"]):
        result = subprocess.run([args.model_check] + mode, capture_output=True, text=True)
        report.append(result.stdout + result.stderr)
        output += result.stdout
        if result.returncode != 0 or not result.stdout.strip():
            report.append(f"targets: FAIL, model_check {mode[0]} did not complete\n")
            ok = False
    report.append("targets: double path against scipy.signal.correlate\n")
    result = subprocess.run([sys.executable, "scripts/ncc_crosscheck.py", "--model-check", args.model_check],
                            capture_output=True, text=True)
    report.append(result.stdout + result.stderr)
    if result.returncode != 0:
        report.append("targets: FAIL, cross-check\n")
        ok = False

    # Beamformer accuracy and point targets, and its double path against a numpy delay-and-sum
    pwb_output = ""
    if not os.path.exists(args.pwb_model_check):
        report.append(f"targets: FAIL, {args.pwb_model_check} is missing\n")
        return False, "".join(report), output, pwb_output
    report.append("targets: beamformer accuracy and point targets\n")
    dump = os.path.join(args.build, "pwb_crosscheck")
    os.makedirs(dump, exist_ok=True)
    result = subprocess.run([args.pwb_model_check, "--dump", dump], capture_output=True, text=True)
    report.append(result.stdout + result.stderr)
    pwb_output = result.stdout
    if result.returncode != 0 or not result.stdout.strip():
        report.append("targets: FAIL, pwb_model_check did not complete\n")
        ok = False
    report.append("targets: beamformer double path against a numpy delay-and-sum\n")
    result = subprocess.run([sys.executable, "scripts/pwb_crosscheck.py", dump], capture_output=True, text=True)
    report.append(result.stdout + result.stderr)
    if result.returncode != 0:
        report.append("targets: FAIL, beamformer cross-check\n")
        ok = False
    return ok, "".join(report), output, pwb_output


def figure_base(figure):
    """The figure name without its grid suffix, or None for an unknown name."""
    for suffix in SUFFIXES[1:]:
        if figure.endswith(suffix) and figure[: -len(suffix)] in FIGURES:
            return figure[: -len(suffix)]
    for base in CASE_FIGURES:
        if figure.startswith(base + "_"):
            return base
    return figure if figure in FIGURES else None


def parse_targets(text, source, build=None):
    """Target lines of one log as dictionaries, and the problems of lines that do not parse."""
    targets, problems = [], []
    for raw in text.splitlines():
        line = raw.strip()
        if not line.startswith("target:"):
            continue
        match = TARGET_LINE.match(line)
        reason = ""
        if not match:
            reason = "line does not have the form 'target: FIGURE BUILD VALUE OP LIMIT PASS|MISS'"
        elif figure_base(match["figure"]) is None:
            reason = f"unknown figure {match['figure']}"
        elif match["build"] not in BUILD_NAMES:
            reason = f"unknown build {match['build']}"
        elif build is not None and match["build"] != build:
            reason = f"build {match['build']} printed by a {build} run"
        elif match["op"] not in ("<=", ">="):
            reason = f"unknown comparison {match['op']}"
        elif match["verdict"] not in ("PASS", "MISS"):
            reason = f"verdict {match['verdict']} is neither PASS nor MISS"
        if not reason:
            try:
                value, limit = float(match["value"]), float(match["limit"])
            except ValueError:
                reason = "value or limit is not a number"
            else:
                if not (math.isfinite(value) and math.isfinite(limit)):
                    reason = "value or limit is not finite"
        if not reason:
            meets = value <= limit if match["op"] == "<=" else value >= limit
            if meets != (match["verdict"] == "PASS"):
                reason = (f"verdict {match['verdict']} does not follow from "
                          f"{match['value']} {match['op']} {match['limit']}")
        if reason:
            problems.append(f"{source}: {reason}: {line}")
            continue
        targets.append({"figure": match["figure"], "base": figure_base(match["figure"]), "build": match["build"],
                        "source": source, "value": match["value"], "op": match["op"], "limit": match["limit"],
                        "pass": match["verdict"] == "PASS", "note": (match["note"] or "").strip()})
    return targets, problems


def read_known_targets(path):
    """Listed misses: FIGURE BUILD SOURCE # reason. Returns the entries and the problems of bad lines."""
    entries, problems = {}, []
    if not os.path.exists(path):
        return entries, [f"{path} is missing"]
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body, _, reason = text.partition("#")
            words = body.split()
            if not words:
                continue
            if len(words) != 3 or figure_base(words[0]) is None or words[1] not in BUILD_NAMES or not reason.strip():
                problems.append(f"{path}:{number}: expected 'FIGURE BUILD SOURCE # reason': {text.strip()}")
                continue
            entries[tuple(words)] = reason.strip()
    return entries, problems


def check_targets(targets, problems, expected, sources_ran):
    """Judge every target line against the known list. Returns the rows of the summary and the failure count."""
    known, list_problems = read_known_targets(KNOWN_TARGETS)
    failures = []
    for problem in problems + list_problems:
        failures.append(f"bad line: {problem}")
    rows = []
    for target in targets:
        key = (target["figure"], target["build"], target["source"])
        if key in known and target["pass"]:
            status = "PASS, listed"
            print(f"targets: {' '.join(key)} listed miss now passes; take it off the list", flush=True)
        elif key in known:
            status = "known MISS"
        elif target["pass"]:
            status = "PASS"
        else:
            status = "MISS, not listed"
            failures.append(f"MISS not listed: {' '.join(key)} {target['value']} {target['op']} {target['limit']}")
        rows.append(dict(target, status=status))

    # A listed miss or an expected figure whose source ran must have been measured
    printed = {(target["figure"], target["build"], target["source"]) for target in targets}
    for key in known:
        if key[2] in sources_ran and key not in printed:
            failures.append(f"not measured: listed {' '.join(key)}, and {key[2]} printed no such figure")
    for key in expected:
        if key not in printed:
            failures.append(f"not measured: {key[2]} printed no {key[0]} figure for the {key[1]} build")
    for failure in failures:
        print(f"targets: FAIL, {failure}", flush=True)
    return rows, len(failures)


def print_summary(rows):
    """One line per target figure, grouped as the requirements state them."""
    if not rows:
        print("targets: no target figure was measured")
        return
    order = {figure: index for index, figure in enumerate(FIGURES)}
    groups = {figure: group for group, figures in GROUPS for figure in figures}
    grids = {"": 0, "_inset": 1, "_full": 2}
    rows = sorted(rows, key=lambda row: (order[row["base"]], BUILD_NAMES.index(row["build"]),
                                         grids.get(row["figure"][len(row["base"]):], len(grids)), row["figure"],
                                         row["source"]))
    header = ("group", "figure", "build", "source", "value", "target", "result")
    table = [header] + [(groups[row["base"]], row["figure"], row["build"], row["source"], row["value"],
                         f"{row['op']} {row['limit']}", row["status"]) for row in rows]
    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    print("targets: summary of the target figures")
    for line in table:
        print("  " + "  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", required=True)
    parser.add_argument("--random-start", default="")
    parser.add_argument("--model", required=True)
    parser.add_argument("--dpi-build", default="", help="compiler command that builds C sources into a library")
    parser.add_argument("--dpi-load", default="", help="simulator options that load library LIB")
    parser.add_argument("--model-check", default="build/model_check")
    parser.add_argument("--pwb-model-check", default="build/pwb_model_check")
    parser.add_argument("--rtl-root", default="")
    parser.add_argument("--only", default="")
    parser.add_argument("--no-targets", action="store_true")
    parser.add_argument("--list", action="append", default=[], help="test list to run in place of the project's")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if args.dpi_build and "LIB" not in args.dpi_load:
        print("test: FAIL, --dpi-build needs --dpi-load with LIB in it")
        return 1

    tests = [test for path in (args.list or TESTS) for test in parse_list(path)]
    if args.only:
        tests = [test for test in tests if test["name"] in args.only.split(",")]
        if not tests:
            print(f"test: FAIL, no test named {args.only}")
            return 1
    if not tests:
        print("test: FAIL, the test lists hold no test")
        return 1
    # Start the longest runs first, so they do not trail the rest
    durations_path = os.path.join(args.build, "tests", "durations.txt")
    durations = read_durations(durations_path)
    order = run_order(tests, durations)
    print(f"test: running {len(tests)} simulations on {args.jobs} jobs", flush=True)
    passed, failed, known = 0, [], []
    targets, problems, expected, sources_ran = [], [], [], set()

    # Run the model check beside the simulations, since it needs one core for a minute or two
    model_pool = concurrent.futures.ThreadPoolExecutor(max_workers=1)
    model_run = None if args.no_targets else model_pool.submit(run_targets, args)
    for test, ok, build_error, seconds, log in run_all(order, args):
        label = "PASS" if ok else ("BUILD-ERROR" if build_error else "FAIL")
        note = f"  (known issue: {test['known']})" if test["known"] else ""
        print(f"test: {label:11s} {test['name']} seed {test['seed']} {seconds:6.1f} s{note}", flush=True)
        if not build_error:
            durations[test_tag(test)] = seconds

        # Collect the target figures the run printed
        source = f"{test['name']}:{test['seed']}"
        sources_ran.add(source)
        build = None
        if test["top"] == DEFAULT_TOP:
            build = "bmode" if BMODE_DEFINE in test["defines"] else "rf"
        elif test["top"] == BEAMFORMER_TOP:
            build = "pwb"
        with open(log, errors="replace") as handle:
            found, bad = parse_targets(handle.read(), source, build)
        targets += found
        problems += bad
        expected += [(figure, build, source) for figure in TEST_FIGURES.get(test["name"], [])]
        if ok:
            passed += 1
            if test["known"]:
                print(f"test: {test['name']} now passes; take it off the known-issues list")
        elif test["known"]:
            known.append((test, log))
        else:
            failed.append((test, log))
    write_durations(durations_path, durations)

    # Report failures in the order of the lists, whatever order they finished in
    position = {id(test): index for index, test in enumerate(tests)}
    failed.sort(key=lambda item: position[id(item[0])])
    for test, log in failed:
        print(f"test: failed {test['name']} seed {test['seed']}, log {log}")
        with open(log) as handle:
            lines = [line for line in handle if re.search(r"error|mismatch|FAIL|fatal", line, re.I)]
        print("".join(lines[:12]), end="")
    targets_ok = True
    if model_run is not None:
        targets_ok, report, output, pwb_output = model_run.result()
        model_pool.shutdown()
        print(report, end="", flush=True)
        sources_ran.add("model_check")
        found, bad = parse_targets(output, "model_check")
        targets += found
        problems += bad
        expected += [(figure, build, "model_check") for build in ("rf", "bmode") for figure in MODEL_FIGURES]
        expected += [(figure, "bmode", "model_check") for figure in MODEL_SIZED_FIGURES]
        sources_ran.add("pwb_model_check")
        found, bad = parse_targets(pwb_output, "pwb_model_check", "pwb")
        targets += found
        problems += bad
        expected += [(figure, "pwb", "pwb_model_check") for figure in PWB_MODEL_FIGURES]
    if not targets_ok:
        failed.append(({"name": "targets"}, ""))

    # Judge the target figures against the list of known misses
    rows, target_failures = check_targets(targets, problems, expected, sources_ran)
    print_summary(rows)
    target_passes = sum(1 for row in rows if row["status"].startswith("PASS"))
    known_misses = sum(1 for row in rows if row["status"] == "known MISS")
    print(f"test: {len(known)} known issues ran and failed as listed")
    print(f"targets: {target_passes} figures met, {known_misses} known misses as listed in {KNOWN_TARGETS}, "
          f"{target_failures} failures")
    print(f"{passed + target_passes} passed, {len(failed) + target_failures} failed")
    return 1 if failed or target_failures else 0


if __name__ == "__main__":
    sys.exit(main())
