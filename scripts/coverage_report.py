#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator: build each testbench once, run every test, merge and
report each block apart."""

import argparse
import collections
import concurrent.futures
import contextlib
import glob
import heapq
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

MODULE_LINE = re.compile(r"^\s*module\s+(\w+)", re.M)
INSTANCE_LINE = re.compile(r"^\s*(ill_\w+)\s*(?:#\s*\(|\w+\s*\()", re.M)
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property", re.M)
TARGET = 90.0
TIME_LIMIT = 1800
BUILD_LIMIT = 1800
# Fast code in a file larger than this is compiled without optimization
UNOPTIMIZED_BYTES = 4 << 20
BMODE_DEFINE = "ILL_TB_BMODE"
# Each block's RTL, top module, cover plan, exclusions, and the testbenches built without optimization.
# The engine's runs leave the beamformer's testbenches out, and the beamformer's take only those. Each
# block is merged and judged on its own runs.
BLOCKS = {
    "ste": {"rtl": ["rtl/ill_ste_rf.f", "rtl/ill_ste_bmode.f"], "top": "ill_ste_top",
            "plan": ["dv/checkers/ill_ste_cover.sv"], "exclusions": "dv/coverage_exclusions.txt",
            "build_limit": BUILD_LIMIT, "split_compile": False, "unoptimized": []},
    "pwb": {"rtl": ["rtl/ill_pwb.f"], "top": "ill_pwb_top",
            "plan": ["dv/pwb/checkers/ill_pwb_cover.sv", "dv/pwb/checkers/ill_pwb_cover_gen.sv"],
            "exclusions": "", "build_limit": 3 * BUILD_LIMIT, "split_compile": True,
            "unoptimized": ["tb_pwb_taps", "tb_compound"]},
}
BEAMFORMER_DV = "dv/pwb/"
RUNS_FILE = "runs.json"
UNIT_LIST = "dv/unit/tests.list"
VERILATOR_FLAGS = ["--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
                   "--x-initial", "unique", "--output-split", "3000", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION_LINE = re.compile(r"^(\S+?):(\d+(?:-\d+)?|/.+?/)\s+(\S.*)$")
WAIVER_LINE = re.compile(r"^cover:(\w+)\s+(\S.*)$")
BRANCH_KINDS = ("if", "else", "cond_then", "cond_else")


class ReportError(Exception):
    pass


def log(message):
    print(f"coverage: {message}", flush=True)


def defines_text(defines):
    return f" ({','.join(defines)})" if defines else ""


class Slots:
    """A budget of parallel jobs, taken several at a time by a build, and handed out by rank, lowest first."""

    def __init__(self, count):
        self.free = count
        self.waiting = []
        self.serial = 0
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def take(self, count, rank):
        with self.condition:
            entry = (rank, self.serial)
            self.serial += 1
            heapq.heappush(self.waiting, entry)
            self.condition.wait_for(lambda: self.waiting[0] == entry and self.free >= count)
            heapq.heappop(self.waiting)
            self.free -= count
            self.condition.notify_all()
        try:
            yield
        finally:
            with self.condition:
                self.free += count
                self.condition.notify_all()


class Tee:
    """Standard output, copied to a file."""

    def __init__(self, stream, handle):
        self.stream = stream
        self.handle = handle
        self.lock = threading.Lock()

    def write(self, text):
        with self.lock:
            self.stream.write(text)
            self.handle.write(text)
        return len(text)

    def flush(self):
        with self.lock:
            self.stream.flush()
            self.handle.flush()


# ----------------------------------------------------------------------
# Builds and runs

def block_dv(files, block):
    """True when a testbench belongs to the block."""
    return files.startswith(BEAMFORMER_DV) == (block == "pwb")


def unit_lists(block):
    return sorted(path for path in glob.glob("dv/unit/*/tb_*.f") + glob.glob(BEAMFORMER_DV + "unit/*/tb_*.f")
                  if block_dv(path, block))


def test_sources(test, args):
    """C sources of a test: its own list, or the model, plus the reference code beside a unit testbench."""
    if "c" in test:
        return list(test["c"])
    sources = list(args.model_sources)
    if os.path.dirname(test["files"]) != os.path.dirname(run_tests.DEFAULT_FILES):
        sources += sorted(glob.glob(os.path.join(os.path.dirname(test["files"]), "*.c")))
    return sources


def collect_tests(args, block):
    """Tests of the lists plus one run of every unit testbench that no list names, for one block."""
    # The unit list holds unit testbenches of both blocks
    lists = [path for path in run_tests.TESTS if block_dv(path, block) or path == UNIT_LIST]
    tests = [test for path in lists if os.path.exists(path) for test in run_tests.parse_list(path)
             if block_dv(test["files"], block)]
    for path in lists:
        if not os.path.exists(path):
            log(f"FAIL, test list {path} is missing")
            args.list_missing = True
    listed = {test["files"] for test in tests}
    for files in unit_lists(block):
        if files not in listed:
            top = os.path.splitext(os.path.basename(files))[0]
            tests.append({"name": top, "seed": "1", "top": top, "files": files, "defines": [],
                          "init": "", "plusargs": [], "known": "", "tags": "unit"})
    for test in tests:
        test["sources"] = test_sources(test, args)
        test["block"] = block
    if args.only:
        tests = [test for test in tests if test["name"] in args.only.split(",")]
    return tests


def config_key(test):
    return (test["top"], test["files"], tuple(sorted(test["defines"])), tuple(test["sources"]))


def build(config, jobs):
    """Verilate one testbench with coverage and return (ok, seconds, binary, log path).

    Verilator skips its own run when every input and output is unchanged, and make then finds every
    object current, so a testbench built before in the same folder is not built again.
    """
    top, files, defines, sources = config["key"]
    block = BLOCKS[config["block"]]
    work = config["dir"]
    os.makedirs(work, exist_ok=True)
    words = []
    run_tests.flatten(files, "", words)
    listing = os.path.join(work, "files.f")
    text = "\n".join(words) + "\n"
    if not os.path.exists(listing) or open(listing).read() != text:
        with open(listing, "w") as handle:
            handle.write(text)
    sources = list(sources)
    include_dirs = sorted({os.path.abspath(os.path.dirname(source)) for source in sources})
    split = block["split_compile"]
    cflags = " ".join(([] if split else ["-O1"]) + [f"-I{path}" for path in include_dirs])
    obj = os.path.join(work, "obj")
    flags = VERILATOR_FLAGS
    if split:
        # Keep every file its own object, since the build jobs would otherwise set as many groups of
        # concatenated files, and a group that holds the large file of fast code is compiled at -O1
        flags = [flag for flag in VERILATOR_FLAGS if flag != "--binary"] + ["--cc", "--exe", "--main",
                                                                            "--output-groups", "0"]
    command = ["verilator"] + flags + ["--top-module", top, "-Mdir", obj, "-o", "sim", "--build-jobs", str(jobs)]
    command += [f"+define+{define}" for define in defines]
    command += ["-f", listing] + sources + (["-CFLAGS", cflags] if cflags else []) + ["-LDFLAGS", "-lm"]
    start = time.time()
    build_log = os.path.join(work, "build.log")
    limit = block["build_limit"]
    commands = [command]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=limit)
        text, code = result.stdout + result.stderr, result.returncode
        if split and code == 0:
            rules = write_compile_rules(obj, top, sources, top not in block["unoptimized"])
            command = ["make", "-C", obj, "-f", rules, "-j", str(jobs), "default"]
            commands.append(command)
            result = subprocess.run(command, capture_output=True, text=True,
                                    timeout=max(1, limit - (time.time() - start)))
            text, code = text + result.stdout + result.stderr, result.returncode
    except subprocess.TimeoutExpired:
        text, code = "TIME-OUT\n", 124
    with open(build_log, "w") as handle:
        handle.write("".join(" ".join(shlex.quote(word) for word in words) + "\n" for words in commands) + text)
    binary = os.path.join(obj, "sim")
    return code == 0 and os.path.exists(binary), time.time() - start, binary, build_log


def write_compile_rules(obj, top, sources, optimize):
    """Write a makefile over Verilator's own that compiles the model at -O1, but its slow code and any very
    large file of fast code at -O0, and the C sources as C, and return its name. A testbench that is not
    to be optimized is compiled at -O0 throughout.

    A test program written as module tasks is inlined into one coroutine of several hundred thousand
    lines, which gcc does not finish in an hour at -O1 and compiles in minutes at -O0. The tap array's
    unit testbench took 316 s of CPU to build at -O1 and 99 s at -O0, and a run 8 s and 50 s, so its three
    runs are cheaper at -O0, as are the compounder's runs of a few seconds. The delay generator's runs
    take minutes, so it keeps -O1.
    """
    prefix = f"V{top}"
    level = "-O1" if optimize else "-O0"
    large = sorted(name for name in os.listdir(obj) if name.startswith(prefix) and name.endswith(".cpp")
                   and "__Slow" not in name and os.path.getsize(os.path.join(obj, name)) > UNOPTIMIZED_BYTES)
    lines = [f"include {prefix}.mk", f"OPT_FAST = {level}", "OPT_SLOW = -O0", f"OPT_GLOBAL = {level}"]

    # The precompiled header holds -O1 code, so these files read the header itself
    for name in large:
        target = os.path.splitext(name)[0] + ".o"
        lines += [f"{target}: private OPT_FAST = -O0",
                  f"{target}: private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) {prefix}__pch.h"]

    # Verilator compiles C sources as C++, which mangles DPI functions declared without extern "C"
    for source in sources:
        if source.endswith(".c"):
            target = os.path.splitext(os.path.basename(source))[0] + ".o"
            lines += [f"{target}: {os.path.abspath(source)}",
                      "\t$(CC) $(OPT_FAST) -std=gnu11 -I$(VERILATOR_ROOT)/include/vltstd $(VM_USER_CFLAGS) -c -o $@ $<"]
    name = "coverage.mk"
    text = "\n".join(lines) + "\n"
    path = os.path.join(obj, name)
    if not os.path.exists(path) or open(path).read() != text:
        with open(path, "w") as handle:
            handle.write(text)
    return name


def test_tag(test):
    return "_".join([test["name"], test["seed"]] + [define.lower() for define in test["defines"]])


def run_one(test, binary, args):
    tag = test_tag(test)
    work = os.path.join(args.build, test["block"], "tests", tag)
    os.makedirs(work, exist_ok=True)
    data = os.path.join(work, "coverage.dat")
    if os.path.exists(data):
        os.remove(data)
    seed = int(test["seed"]) if test["seed"].isdigit() else 1
    command = [binary, f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}"]
    if test["init"] == "random":
        command.append("+verilator+rand+reset+2")
    command += test["plusargs"]
    start = time.time()
    test_log = os.path.join(work, "sim.log")
    text, code = run_tests.run_logged(command, test_log, TIME_LIMIT, cwd=work)
    passed = (code == 0 and re.search(r"^\s*\d+ passed, 0 failed", text, re.M) is not None
              and "%Error" not in text and os.path.exists(data))
    return test, passed, time.time() - start, test_log, data


def run_all(args):
    """Build every configuration of the blocks measured, run every test and merge each block's passing runs.

    Returns (ok, notes by block, times by block).
    """
    tests = [test for block in args.blocks for test in collect_tests(args, block)]
    if args.only:
        args.blocks = [block for block in args.blocks if any(test["block"] == block for test in tests)]
    notes = {block: [] for block in args.blocks}
    times = {block: {"builds": [], "runs": [], "end": 0.0} for block in args.blocks}
    if getattr(args, "list_missing", False):
        return False, notes, times
    if not tests:
        log("FAIL, no test selected")
        return False, notes, times
    configs = {}
    for test in tests:
        key = (test["block"],) + config_key(test)
        if key not in configs:
            words = []
            run_tests.flatten(test["files"], "", words)
            index = sum(1 for other in configs if other[0] == test["block"])
            configs[key] = {"key": key[1:], "block": test["block"], "tests": [],
                            "dir": os.path.join(args.build, test["block"], f"build_{index}_{key[1]}"),
                            "large": f"rtl/{BLOCKS[test['block']]['top']}.v" in words}
        configs[key]["tests"].append(test)
    if "ste" in args.blocks and not any(BMODE_DEFINE in key[3] for key in configs if key[0] == "ste"):
        notes["ste"].append(f"no test of {run_tests.TESTS} sets define={BMODE_DEFINE}, so code that only the "
                            "bmode build elaborates is not measured")

    # Build every testbench and run its tests as soon as it is built, longest first, within the job budget
    timing_path = os.path.join(args.build, "durations.json")
    durations = {}
    if os.path.exists(timing_path):
        with open(timing_path) as handle:
            durations = json.load(handle)
    slots = Slots(args.jobs)
    outcome = {"ok": True, "data": collections.defaultdict(list), "failed": []}
    lock = threading.Lock()
    test_futures = []
    start = time.time()

    def run_test(test, binary):
        with slots.take(1, (1, -durations.get(f"{test['block']}/{test_tag(test)}", 0.0))):
            test, passed, seconds, test_log, data = run_one(test, binary, args)
        with lock:
            durations[f"{test['block']}/{test_tag(test)}"] = round(seconds, 1)
            times[test["block"]]["runs"].append(seconds)
            times[test["block"]]["end"] = max(times[test["block"]]["end"], time.time() - start)
        known = test.get("known", "")
        label = "PASS" if passed else ("KNOWN-FAIL" if known else "FAIL")
        log(f"{label:10s} {test['block']} {test['name']} seed {test['seed']}{defines_text(test['defines'])} "
            f"{seconds:6.1f} s{'  (known issue: ' + known + ')' if known else ''}")
        if passed and known:
            log(f"{test['name']} seed {test['seed']}{defines_text(test['defines'])} passes under Verilator, "
                "whose random stream for a seed differs from the simulator's, so the known issue is not repeated here")
        with lock:
            if passed:
                outcome["data"][test["block"]].append((test, data))
            elif not known:
                outcome["failed"].append((test, test_log))

    # The top-level builds share the job budget, and each unit testbench takes one job
    large_count = sum(1 for config in configs.values() if config["large"])

    def build_and_run(config, rank, pool):
        jobs = max(1, args.jobs // large_count) if config["large"] else 1
        with slots.take(jobs, (0, rank)):
            built, seconds, binary, build_log = build(config, jobs)
        with lock:
            durations[f"{config['block']}/build {os.path.basename(config['dir'])}"] = round(seconds, 1)
            times[config["block"]]["builds"].append(seconds)
            times[config["block"]]["end"] = max(times[config["block"]]["end"], time.time() - start)
        log(f"{'built' if built else 'BUILD-ERROR'} {config['block']} {config['key'][0]} from {config['key'][1]}"
            f"{defines_text(config['key'][2])} in {seconds:.0f} s on {jobs} jobs")
        if not built:
            with lock:
                outcome["ok"] = False
            log(f"build log {build_log}")
            with open(build_log) as handle:
                print("".join([line for line in handle if "%Error" in line][:12]), end="", flush=True)
            for test in config["tests"]:
                log(f"CANNOT-RUN {test['name']} seed {test['seed']}: its testbench did not build under Verilator")
            return
        with lock:
            for test in sorted(config["tests"],
                               key=lambda test: -durations.get(f"{test['block']}/{test_tag(test)}", 0.0)):
                test_futures.append(pool.submit(run_test, test, binary))

    # Builds take the free jobs before any test, the top levels first and the longest first, as the last
    # run in this folder timed them. With no such run, the beamformer's build goes first, because it
    # takes longest. Tests then run longest first.
    def build_order(config):
        seconds = durations.get(f"{config['block']}/build {os.path.basename(config['dir'])}", 0.0)
        return (not config["large"], -seconds, not BLOCKS[config["block"]]["split_compile"], -len(config["tests"]))

    ordered = sorted(configs.values(), key=build_order)
    log(f"building {len(ordered)} testbenches of {', '.join(args.blocks)} and running {len(tests)} tests "
        f"on {args.jobs} jobs")
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(ordered) + args.jobs) as pool:
        build_futures = [pool.submit(build_and_run, config, rank, pool) for rank, config in enumerate(ordered)]
        for future in build_futures:
            future.result()
        index = 0
        while True:
            with lock:
                pending = test_futures[index:]
                index = len(test_futures)
            if not pending:
                break
            for future in pending:
                future.result()
    log(f"builds and tests took {time.time() - start:.0f} s")
    ok = outcome["ok"]
    for test, test_log in outcome["failed"]:
        ok = False
        log(f"failed {test['block']} {test['name']} seed {test['seed']} under Verilator, log {test_log}")
        with open(test_log) as handle:
            lines = [line for line in handle if re.search(r"error|mismatch|FAIL|fatal", line, re.I)]
        print("".join(lines[:12]), end="")

    # Merge each block's runs apart
    for block in args.blocks:
        ok = merge(args, block, outcome["data"][block]) and ok
    with open(timing_path, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    return ok, notes, times


def merge(args, block, runs):
    """Merge one block's passing runs, annotate the sources and list the runs. Returns False on a failure."""
    work = os.path.join(args.build, block)
    merged = os.path.join(work, "merged.dat")
    for name in (merged, os.path.join(work, RUNS_FILE)):
        if os.path.exists(name):
            os.remove(name)
    if not runs:
        log(f"FAIL, no coverage data was written for {block}")
        return False
    result = subprocess.run(["verilator_coverage", "--write", merged] + [data for _, data in runs],
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        log(f"FAIL, verilator_coverage could not merge the runs of {block}")
        print(result.stdout + result.stderr, end="")
        return False
    annotated = os.path.join(work, "annotated")
    result = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                            capture_output=True, text=True)
    if result.returncode != 0:
        log(f"FAIL, verilator_coverage could not annotate the merged data of {block}")
        print(result.stdout + result.stderr, end="")
        return False
    with open(os.path.join(work, RUNS_FILE), "w") as handle:
        json.dump([{"name": test["name"], "seed": test["seed"], "defines": test["defines"], "data": data}
                   for test, data in runs], handle, indent=1)
    log(f"merged {len(runs)} runs of {block} into {merged}, annotated sources in {annotated}")
    return True


# ----------------------------------------------------------------------
# Report

def read_points(path):
    """Sum the counts of every point over its instances, keyed by file, line, column, page and kind."""
    points = collections.defaultdict(lambda: [0, None])
    if not os.path.exists(path):
        raise ReportError(f"{path} is missing")
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT_LINE.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: unparsed line")
            try:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                name = fields["f"]
                line = int(fields["l"])
                column = int(fields.get("n", "0"))
                page = fields["page"].split("/")[0]
            except (KeyError, ValueError) as error:
                raise ReportError(f"{path}:{number}: point without a file, line or page ({error})")
            if page not in ("v_line", "v_branch", "v_user", "v_toggle", "v_expr"):
                raise ReportError(f"{path}:{number}: unknown coverage page {page}")
            if os.path.isabs(name):
                name = os.path.relpath(name)
            key = (name, line, column, page, fields.get("o", ""))
            points[key][0] += int(match.group(2))
            points[key][1] = fields.get("S")
    if not points:
        raise ReportError(f"{path} holds no coverage point")
    return points


def span_lines(span, line):
    if not span:
        return []
    lines = []
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path):
    """Excluded RTL lines, and cover points allowed to stay unhit, each with its reason."""
    exclusions = []
    waivers = {}
    if not os.path.exists(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if text.startswith("cover:"):
                match = WAIVER_LINE.match(text)
                if not match:
                    raise ReportError(f"{path}:{number}: expected 'cover:name reason'")
                if match.group(1) in waivers:
                    raise ReportError(f"{path}:{number}: cover point {match.group(1)} waived twice")
                waivers[match.group(1)] = match.group(2)
                continue
            match = EXCLUSION_LINE.match(text)
            if not match:
                raise ReportError(f"{path}:{number}: expected 'file:line reason' or 'file:/pattern/ reason'")
            name, where, reason = match.groups()
            if not os.path.exists(name):
                raise ReportError(f"{path}:{number}: {name} does not exist")
            with open(name) as source:
                source_lines = source.read().split("\n")
            if where.startswith("/"):
                pattern = re.compile(where[1:-1])
                lines = {index + 1 for index, body in enumerate(source_lines) if pattern.search(body)}
            else:
                low, _, high = where.partition("-")
                lines = set(range(int(low), int(high or low) + 1))
            if not lines:
                raise ReportError(f"{path}:{number}: {where} matches no line of {name}")
            exclusions.append({"file": name, "where": where, "reason": reason, "lines": lines,
                               "lines_removed": set(), "hit_lines": 0, "branches": 0, "hit_branches": 0})
    return exclusions, waivers


def ranges(numbers):
    numbers = sorted(set(numbers))
    parts = []
    index = 0
    while index < len(numbers):
        end = index
        while end + 1 < len(numbers) and numbers[end + 1] == numbers[end] + 1:
            end += 1
        parts.append(str(numbers[index]) if end == index else f"{numbers[index]}-{numbers[end]}")
        index = end + 1
    return ",".join(parts)


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def rtl_files(block):
    names = []
    for listing in BLOCKS[block]["rtl"]:
        words = []
        run_tests.flatten(listing, "", words)
        names += [word for word in words if word.endswith(".v") and word not in names]
    return names


def file_units(block):
    """Each RTL file's unit: the instance of the top whose subtree holds it, the top itself, or the
    shared cells when several units hold it."""
    names = rtl_files(block)
    module_file = {}
    children = {}
    for name in names:
        with open(name) as handle:
            text = handle.read()
        for module in MODULE_LINE.findall(text):
            module_file[module] = name
        children[name] = set(INSTANCE_LINE.findall(text))
    top = module_file[BLOCKS[block]["top"]]
    holders = collections.defaultdict(set)
    for child in children[top]:
        unit = child.replace(f"ill_{block}_", "", 1)
        pending = [child]
        while pending:
            module = pending.pop()
            name = module_file.get(module)
            if name is None or unit in holders[name]:
                continue
            holders[name].add(unit)
            pending.extend(children[name])
    units = {top: "top"}
    for name, owners in holders.items():
        units[name] = owners.pop() if len(owners) == 1 else "shared cells"
    return units


def cover_hits(work):
    """Names of the runs that hit each cover point, from the run list of the merge."""
    path = os.path.join(work, RUNS_FILE)
    if not os.path.exists(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        runs = json.load(handle)
    hits = collections.defaultdict(list)
    for run in runs:
        name = f"{run['name']} {run['seed']}{defines_text(run['defines'])}"
        labels = set()
        with open(run["data"], "rb") as handle:
            for text in handle:
                if b"v_user" not in text:
                    continue
                match = POINT_LINE.match(text.decode("latin-1").rstrip("\n"))
                if not match:
                    raise ReportError(f"{run['data']}: unparsed cover line")
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
                if int(match.group(2)) > 0:
                    labels.add(fields.get("o", ""))
        for label in labels:
            hits[label].append(name)
    return hits


def report(args, block, notes):
    """Print one block's coverage and cover points. Returns (ok, line %, branch %, covers hit, covers)."""
    work = os.path.join(args.build, block)
    exclusion_path = args.exclusions if args.exclusions is not None else BLOCKS[block]["exclusions"]
    print(f"coverage: ---- {block} ({BLOCKS[block]['top']}), data in {work}")
    points = read_points(os.path.join(work, "merged.dat"))
    if exclusion_path:
        exclusions, waivers = read_exclusions(exclusion_path)
    else:
        exclusions, waivers = [], {}
    block_files = set(rtl_files(block))
    excluded = collections.defaultdict(list)
    for exclusion in exclusions:
        for line in exclusion["lines"]:
            excluded[(exclusion["file"], line)].append(exclusion)

    # Lines carry every line and branch point whose span holds them
    files = collections.defaultdict(lambda: {"lines": collections.defaultdict(list), "branches": []})
    covers = []
    for (name, line, column, page, kind), (count, span) in points.items():
        if page == "v_user":
            covers.append((name, line, kind, count))
            continue
        if not name.startswith("rtl/") or page not in ("v_line", "v_branch"):
            continue
        if block != "ste" and name not in block_files:
            continue
        # An excluded line leaves the line count, and a branch leaves with the line it starts on
        entry = files[name]
        for number in span_lines(span, line):
            if (name, number) in excluded:
                for exclusion in excluded[(name, number)]:
                    exclusion["lines_removed"].add(number)
                    exclusion["hit_lines"] += int(count > 0)
            else:
                entry["lines"][number].append(count)
        if (page == "v_branch" and kind in BRANCH_KINDS) or (page == "v_line" and kind == "case"):
            if (name, line) in excluded:
                for exclusion in excluded[(name, line)]:
                    exclusion["branches"] += 1
                    exclusion["hit_branches"] += int(count > 0)
            else:
                entry["branches"].append((line, kind, count))
    if not files:
        raise ReportError("no RTL coverage point under rtl/")

    print("coverage: per file (a point counts as covered when hit at least once)")
    print(f"  {'file':32s} {'lines':>16s} {'branches':>16s}")
    totals = [0, 0, 0, 0]
    rows = []
    for name in sorted(files):
        entry = files[name]
        line_total = len(entry["lines"])
        line_hit = sum(1 for counts in entry["lines"].values() if all(count > 0 for count in counts))
        branch_total = len(entry["branches"])
        branch_hit = sum(1 for item in entry["branches"] if item[2] > 0)
        totals = [totals[0] + line_hit, totals[1] + line_total, totals[2] + branch_hit, totals[3] + branch_total]
        rows.append((name, line_hit, line_total, branch_hit, branch_total))
        print(f"  {os.path.basename(name):32s} {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:5d}/{branch_total:<5d}{percent(branch_hit, branch_total):5.1f}%")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    print(f"  {'total':32s} {totals[0]:5d}/{totals[1]:<5d}{line_pct:5.1f}% "
          f"{totals[2]:5d}/{totals[3]:<5d}{branch_pct:5.1f}%")

    # Units of the beamformer: each file once, the cells that several units share apart
    if block == "pwb":
        units = file_units(block)
        unit_totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
        for name, line_hit, line_total, branch_hit, branch_total in rows:
            counts = unit_totals[units.get(name, "not instantiated")]
            for index, value in enumerate((1, line_hit, line_total, branch_hit, branch_total)):
                counts[index] += value
        print("coverage: per unit (the files under each instance of the top, shared cells apart)")
        print(f"  {'unit':32s} {'files':>5s} {'lines':>16s} {'branches':>16s}")
        for unit in sorted(unit_totals, key=lambda unit: (unit in ("top", "shared cells"), unit)):
            count, line_hit, line_total, branch_hit, branch_total = unit_totals[unit]
            print(f"  {unit:32s} {count:5d} {line_hit:5d}/{line_total:<5d}{percent(line_hit, line_total):5.1f}% "
                  f"{branch_hit:5d}/{branch_total:<5d}{percent(branch_hit, branch_total):5.1f}%")

    silent = [name for name in rtl_files(block) if name not in files]
    for name in silent:
        print(f"coverage: no point in {name} (not elaborated by a test, or instances only)")
    for note in notes:
        print(f"coverage: note, {note}")

    exclusion_source = exclusion_path or "no exclusion list"
    print(f"coverage: {len(exclusions)} exclusions from {exclusion_source}")
    stale = False
    for exclusion in exclusions:
        removed = len(exclusion["lines_removed"])
        print(f"  {exclusion['file']}:{exclusion['where']} (lines {removed}, branches {exclusion['branches']}, "
              f"of them hit {exclusion['hit_branches']}): {exclusion['reason']}")
        if removed == 0 and exclusion["branches"] == 0:
            stale = True
            print(f"coverage: FAIL, exclusion {exclusion['file']}:{exclusion['where']} removes no line or branch")

    # Uncovered lines and branches, worst files first
    listing = os.path.join(work, "uncovered.txt")
    worst = sorted(rows, key=lambda row: min(percent(row[1], row[2]), percent(row[3], row[4])))
    with open(listing, "w") as handle:
        for name, *_ in worst:
            entry = files[name]
            lines = [number for number, counts in entry["lines"].items() if not all(count > 0 for count in counts)]
            arms = sorted({f"{line}:{kind}" for line, kind, count in entry["branches"] if count == 0},
                          key=lambda text: int(text.split(":")[0]))
            if lines or arms:
                handle.write(f"{name}\n  lines {ranges(lines)}\n  branches {' '.join(arms)}\n")
    below = [row for row in worst if min(percent(row[1], row[2]), percent(row[3], row[4])) < TARGET]
    if below:
        print(f"coverage: files below {TARGET:.0f}%, worst first (full list in {listing})")
        for name, line_hit, line_total, branch_hit, branch_total in below[:8]:
            entry = files[name]
            lines = [number for number, counts in entry["lines"].items() if not all(count > 0 for count in counts)]
            arms = sorted({line for line, kind, count in entry["branches"] if count == 0})
            print(f"  {name}: lines {percent(line_hit, line_total):.1f}%, branches "
                  f"{percent(branch_hit, branch_total):.1f}%")
            print(f"    uncovered lines {ranges(lines)[:300]}")
            print(f"    lines with an untaken branch {ranges(arms)[:300]}")

    # Cover points of the test plan, each hit or waived with a reason, and the runs that hit it
    covers.sort()
    hits = cover_hits(work)
    hits_listing = os.path.join(work, "cover_hits.txt")
    print(f"coverage: {len(covers)} cover points, {len(waivers)} waived in {exclusion_source}, "
          f"the runs that hit each in {hits_listing}")
    missed = []
    hit = 0
    counts = collections.defaultdict(int)
    for name, line, kind, count in covers:
        label = kind or f"line {line}"
        counts[label] += count
        if count:
            hit += 1
            state = "hit   "
        elif label in waivers:
            state = "WAIVED"
        else:
            state = "MISSED"
            missed.append(label)
        reason = f": {waivers[label]}" if label in waivers else ""
        runs = hits.get(kind, [])
        shown = f" by {', '.join(runs[:3])}{f' and {len(runs) - 3} more' if len(runs) > 3 else ''}" if runs else ""
        print(f"  {state} {os.path.basename(name)}:{line} {label} ({count}){reason}{shown}")
    with open(hits_listing, "w") as handle:
        for name, line, kind, count in covers:
            handle.write(f"{kind or f'line {line}'} ({count}): {' '.join(hits.get(kind, [])) or 'no run'}\n")
    plan = BLOCKS[block]["plan"]
    if not covers and plan:
        print("coverage: FAIL, no cover point was compiled")
    for label in missed:
        print(f"coverage: FAIL, cover point {label} is missed and not waived")
    absent = []
    for path in plan:
        if not os.path.exists(path):
            raise ReportError(f"{path} is missing")
        with open(path) as handle:
            planned = COVER_LABEL.findall(handle.read())
        if not planned:
            raise ReportError(f"{path} holds no labelled cover property")
        for label in planned:
            if label not in counts:
                absent.append(label)
                print(f"coverage: FAIL, cover point {label} of {path} has no count in the merged data")
    stale_waivers = [label for label in waivers if label not in counts or counts[label] > 0]
    for label in stale_waivers:
        state = "names no compiled cover point" if label not in counts else "is hit"
        print(f"coverage: FAIL, the waiver of cover point {label} {state}")

    ok = (line_pct >= TARGET and branch_pct >= TARGET and not stale and (bool(covers) or not plan) and not missed
          and not stale_waivers and not absent)
    print(f"coverage: {block} RTL lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {TARGET:.0f}%; "
          f"{hit} of {len(covers)} cover points hit, {len(missed)} missed, {len(covers) - hit - len(missed)} waived")
    if line_pct < TARGET or branch_pct < TARGET:
        print(f"coverage: FAIL, {block} below target")
    return ok, line_pct, branch_pct, hit, len(covers)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS) + ["all"], default="all",
                        help="block to measure: ste, the engine, pwb, the beamformer, or all, both apart")
    parser.add_argument("--build", default="build/cov", help="build folder, with a folder for each block")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--model", default="", help="C sources of the engine's DPI model")
    parser.add_argument("--exclusions", default=None,
                        help="exclusions and waivers of a single block, by default each block's own")
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--report-only", action="store_true", help="report on the existing merged data")
    parser.add_argument("--log", default="", help="file that also receives everything printed")
    args = parser.parse_args()
    args.blocks = list(BLOCKS) if args.block == "all" else [args.block]
    if args.exclusions is not None and len(args.blocks) > 1:
        parser.error("--exclusions needs --block ste or --block pwb")
    args.build = os.path.abspath(args.build)
    args.model_sources = args.model.split()
    os.makedirs(args.build, exist_ok=True)
    if args.log:
        sys.stdout = Tee(sys.stdout, open(args.log, "w"))

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage: FAIL, {tool} is not installed")
            return 1
    start = time.time()
    if args.report_only:
        ok, notes, times = True, {block: [] for block in args.blocks}, {}
    else:
        ok, notes, times = run_all(args)

    # Report each block, then the figures of both and the time spent
    results = {}
    for block in args.blocks:
        try:
            results[block] = report(args, block, notes[block])
        except ReportError as error:
            print(f"coverage: FAIL, {block}: {error}")
            results[block] = None
    print("coverage: summary")
    for block in args.blocks:
        result = results[block]
        if result is None:
            print(f"  {block}: FAIL, no report")
            continue
        passed, line_pct, branch_pct, hit, total = result
        print(f"  {block}: lines {line_pct:.1f}%, branches {branch_pct:.1f}%, {hit} of {total} cover points hit, "
              f"{'PASS' if passed else 'FAIL'}")
    for block, spent in times.items():
        builds, runs = spent["builds"], spent["runs"]
        print(f"  {block}: {len(builds)} builds, {sum(builds):.0f} s in all and {max(builds, default=0):.0f} s the "
              f"longest; {len(runs)} runs, {sum(runs):.0f} s in all and {max(runs, default=0):.0f} s the longest; "
              f"last one done after {spent['end']:.0f} s")
    passed = ok and all(result is not None and result[0] for result in results.values())
    print(f"coverage: {'PASS' if passed else 'FAIL'} in {time.time() - start:.0f} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
