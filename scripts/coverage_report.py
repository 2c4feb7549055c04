#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator: build each testbench once, run every test, merge, report."""

import argparse
import collections
import concurrent.futures
import contextlib
import glob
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
# Each block's RTL, top module, cover plan, exclusions and testbenches. The engine's run leaves the
# beamformer's testbenches out, and the beamformer's run takes only those.
BLOCKS = {
    "ste": {"rtl": ["rtl/ill_ste_rf.f", "rtl/ill_ste_bmode.f"], "top": "ill_ste_top", "build": "build/cov",
            "plan": "dv/checkers/ill_ste_cover.sv", "exclusions": "dv/coverage_exclusions.txt",
            "build_limit": BUILD_LIMIT, "split_compile": False},
    "pwb": {"rtl": ["rtl/ill_pwb.f"], "top": "ill_pwb_top", "build": "build/pwb-cov", "plan": "",
            "exclusions": "", "build_limit": 3 * BUILD_LIMIT, "split_compile": True},
}
BEAMFORMER_DV = "dv/pwb/"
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
    """A budget of parallel jobs, taken several at a time by a build."""

    def __init__(self, count):
        self.free = count
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def take(self, count):
        with self.condition:
            self.condition.wait_for(lambda: self.free >= count)
            self.free -= count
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

def block_dv(files, args):
    """True when a testbench belongs to the block being measured."""
    return files.startswith(BEAMFORMER_DV) == (args.block == "pwb")


def unit_lists(args):
    return sorted(path for path in glob.glob("dv/unit/*/tb_*.f") + glob.glob(BEAMFORMER_DV + "unit/*/tb_*.f")
                  if block_dv(path, args))


def test_sources(test, args):
    """C sources of a test: its own list, or the model, plus the reference code beside a unit testbench."""
    if "c" in test:
        return list(test["c"])
    sources = list(args.model_sources)
    if os.path.dirname(test["files"]) != os.path.dirname(run_tests.DEFAULT_FILES):
        sources += sorted(glob.glob(os.path.join(os.path.dirname(test["files"]), "*.c")))
    return sources


def collect_tests(args):
    """Tests of the lists plus one run of every unit testbench that no list names, for the block measured."""
    # The unit list holds unit testbenches of both blocks
    lists = [path for path in run_tests.TESTS if block_dv(path, args) or path == UNIT_LIST]
    tests = [test for path in lists if os.path.exists(path) for test in run_tests.parse_list(path)
             if block_dv(test["files"], args)]
    for path in lists:
        if not os.path.exists(path):
            log(f"FAIL, test list {path} is missing")
            args.list_missing = True
    listed = {test["files"] for test in tests}
    for files in unit_lists(args):
        if files not in listed:
            top = os.path.splitext(os.path.basename(files))[0]
            tests.append({"name": top, "seed": "1", "top": top, "files": files, "defines": [],
                          "init": "", "plusargs": [], "known": "", "tags": "unit"})
    for test in tests:
        test["sources"] = test_sources(test, args)
    if args.only:
        tests = [test for test in tests if test["name"] in args.only.split(",")]
    return tests


def config_key(test):
    return (test["top"], test["files"], tuple(sorted(test["defines"])), tuple(test["sources"]))


def build(config, args, jobs):
    """Verilate one testbench with coverage and return (ok, seconds, binary, log path)."""
    top, files, defines, sources = config["key"]
    work = config["dir"]
    os.makedirs(work, exist_ok=True)
    words = []
    run_tests.flatten(files, "", words)
    listing = os.path.join(work, "files.f")
    with open(listing, "w") as handle:
        handle.write("\n".join(words) + "\n")
    sources = list(sources)
    include_dirs = sorted({os.path.abspath(os.path.dirname(source)) for source in sources})
    split = BLOCKS[args.block]["split_compile"]
    cflags = " ".join(([] if split else ["-O1"]) + [f"-I{path}" for path in include_dirs])
    obj = os.path.join(work, "obj")
    flags = VERILATOR_FLAGS
    if split:
        flags = [flag for flag in VERILATOR_FLAGS if flag != "--binary"] + ["--cc", "--exe", "--main"]
    command = ["verilator"] + flags + ["--top-module", top, "-Mdir", obj, "-o", "sim", "--build-jobs", str(jobs)]
    command += [f"+define+{define}" for define in defines]
    command += ["-f", listing] + sources + (["-CFLAGS", cflags] if cflags else []) + ["-LDFLAGS", "-lm"]
    start = time.time()
    build_log = os.path.join(work, "build.log")
    limit = BLOCKS[args.block]["build_limit"]
    commands = [command]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=limit)
        text, code = result.stdout + result.stderr, result.returncode
        if split and code == 0:
            command = ["make", "-C", obj, "-f", write_compile_rules(obj, top, sources), "-j", str(jobs), "default"]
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


def write_compile_rules(obj, top, sources):
    """Write a makefile over Verilator's own that compiles the model at -O1, but its slow code and any very
    large file of fast code at -O0, and the C sources as C, and return its name.

    A test program written as module tasks is inlined into one coroutine of several hundred thousand
    lines, which gcc does not finish in an hour at -O1 and compiles in minutes at -O0.
    """
    prefix = f"V{top}"
    large = sorted(name for name in os.listdir(obj) if name.startswith(prefix) and name.endswith(".cpp")
                   and "__Slow" not in name and os.path.getsize(os.path.join(obj, name)) > UNOPTIMIZED_BYTES)
    lines = [f"include {prefix}.mk", "OPT_FAST = -O1", "OPT_SLOW = -O0", "OPT_GLOBAL = -O1"]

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
    with open(os.path.join(obj, name), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return name


def test_tag(test):
    return "_".join([test["name"], test["seed"]] + [define.lower() for define in test["defines"]])


def run_one(test, binary, args):
    tag = test_tag(test)
    work = os.path.join(args.build, "tests", tag)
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
    """Build every configuration, run every test and merge the passing runs. Returns (ok, notes)."""
    tests = collect_tests(args)
    if getattr(args, "list_missing", False):
        return False, []
    if not tests:
        log("FAIL, no test selected")
        return False, []
    configs = {}
    for test in tests:
        key = config_key(test)
        if key not in configs:
            words = []
            run_tests.flatten(test["files"], "", words)
            configs[key] = {"key": key, "dir": os.path.join(args.build, f"build_{len(configs)}_{key[0]}"),
                            "tests": [], "large": f"rtl/{BLOCKS[args.block]['top']}.v" in words}
        configs[key]["tests"].append(test)
    notes = []
    if args.block == "ste" and not any(BMODE_DEFINE in key[2] for key in configs):
        notes.append(f"no test of {run_tests.TESTS} sets define={BMODE_DEFINE}, so code that only the bmode "
                     "build elaborates is not measured")

    # Build every testbench and run its tests as soon as it is built, longest first, within the job budget
    timing_path = os.path.join(args.build, "durations.json")
    durations = {}
    if os.path.exists(timing_path):
        with open(timing_path) as handle:
            durations = json.load(handle)
    slots = Slots(args.jobs)
    outcome = {"ok": True, "data": [], "failed": []}
    lock = threading.Lock()
    test_futures = []
    start = time.time()

    def run_test(test, binary):
        with slots.take(1):
            test, passed, seconds, test_log, data = run_one(test, binary, args)
        with lock:
            durations[test_tag(test)] = round(seconds, 1)
        known = test.get("known", "")
        label = "PASS" if passed else ("KNOWN-FAIL" if known else "FAIL")
        log(f"{label:10s} {test['name']} seed {test['seed']}{defines_text(test['defines'])} {seconds:6.1f} s"
            f"{'  (known issue: ' + known + ')' if known else ''}")
        if passed and known:
            log(f"{test['name']} seed {test['seed']}{defines_text(test['defines'])} passes under Verilator, "
                "whose random stream for a seed differs from the simulator's, so the known issue is not repeated here")
        with lock:
            if passed:
                outcome["data"].append(data)
            elif not known:
                outcome["failed"].append((test, test_log))

    # The top-level builds share the job budget, and each unit testbench takes one job
    large_count = sum(1 for config in configs.values() if config["large"])

    def build_and_run(config, pool):
        jobs = max(1, args.jobs // large_count) if config["large"] else 1
        with slots.take(jobs):
            built, seconds, binary, build_log = build(config, args, jobs)
        log(f"{'built' if built else 'BUILD-ERROR'} {config['key'][0]} from {config['key'][1]}"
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
            for test in sorted(config["tests"], key=lambda test: -durations.get(test_tag(test), 0.0)):
                test_futures.append(pool.submit(run_test, test, binary))

    ordered = sorted(configs.values(), key=lambda config: (not config["large"], -len(config["tests"])))
    log(f"building {len(ordered)} testbenches and running {len(tests)} tests on {args.jobs} jobs")
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(ordered) + args.jobs) as pool:
        build_futures = [pool.submit(build_and_run, config, pool) for config in ordered]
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
    with open(timing_path, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    ok = outcome["ok"]
    data_files = outcome["data"]
    for test, test_log in outcome["failed"]:
        ok = False
        log(f"failed {test['name']} seed {test['seed']} under Verilator, log {test_log}")
        with open(test_log) as handle:
            lines = [line for line in handle if re.search(r"error|mismatch|FAIL|fatal", line, re.I)]
        print("".join(lines[:12]), end="")
    if not data_files:
        log("FAIL, no coverage data was written")
        return False, notes

    merged = os.path.join(args.build, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + data_files, capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        log("FAIL, verilator_coverage could not merge the runs")
        print(result.stdout + result.stderr, end="")
        return False, notes
    annotated = os.path.join(args.build, "annotated")
    result = subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1", merged],
                            capture_output=True, text=True)
    if result.returncode != 0:
        log("FAIL, verilator_coverage could not annotate the merged data")
        print(result.stdout + result.stderr, end="")
        return False, notes
    log(f"merged {len(data_files)} runs into {merged}, annotated sources in {annotated}")
    return ok, notes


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


def report(args, notes):
    points = read_points(os.path.join(args.build, "merged.dat"))
    if args.exclusions:
        exclusions, waivers = read_exclusions(args.exclusions)
    else:
        exclusions, waivers = [], {}
    block_files = set(rtl_files(args.block))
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
        if args.block != "ste" and name not in block_files:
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
    if args.block == "pwb":
        units = file_units(args.block)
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

    silent = [name for name in rtl_files(args.block) if name not in files]
    for name in silent:
        print(f"coverage: no point in {name} (not elaborated by a test, or instances only)")
    for note in notes:
        print(f"coverage: note, {note}")

    exclusion_source = args.exclusions or "no exclusion list"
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
    listing = os.path.join(args.build, "uncovered.txt")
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

    # Cover points of the test plan, each hit or waived with a reason
    covers.sort()
    print(f"coverage: {len(covers)} cover points, {len(waivers)} waived in {exclusion_source}")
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
        print(f"  {state} {os.path.basename(name)}:{line} {label} ({count}){reason}")
    plan = BLOCKS[args.block]["plan"]
    if not covers and plan:
        print("coverage: FAIL, no cover point was compiled")
    for label in missed:
        print(f"coverage: FAIL, cover point {label} is missed and not waived")
    absent = []
    if plan:
        if not os.path.exists(plan):
            raise ReportError(f"{plan} is missing")
        with open(plan) as handle:
            planned = COVER_LABEL.findall(handle.read())
        if not planned:
            raise ReportError(f"{plan} holds no labelled cover property")
        absent = [label for label in planned if label not in counts]
        for label in absent:
            print(f"coverage: FAIL, cover point {label} of {plan} has no count in the merged data")
    else:
        print(f"coverage: note, {BLOCKS[args.block]['top']} has no cover plan yet, so only the cover properties "
              "its checkers hold are counted")
    stale_waivers = [label for label in waivers if label not in counts or counts[label] > 0]
    for label in stale_waivers:
        state = "names no compiled cover point" if label not in counts else "is hit"
        print(f"coverage: FAIL, the waiver of cover point {label} {state}")

    ok = (line_pct >= TARGET and branch_pct >= TARGET and not stale and (bool(covers) or not plan) and not missed
          and not stale_waivers and not absent)
    print(f"coverage: RTL lines {line_pct:.1f}%, branches {branch_pct:.1f}%, target {TARGET:.0f}%; "
          f"{hit} of {len(covers)} cover points hit, {len(missed)} missed, {len(covers) - hit - len(missed)} waived")
    if line_pct < TARGET or branch_pct < TARGET:
        print("coverage: FAIL, below target")
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", choices=sorted(BLOCKS), default="ste",
                        help="block to measure: ste, the engine, or pwb, the beamformer")
    parser.add_argument("--build", default="", help="build folder, by default build/cov or build/pwb-cov")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--model", default="", help="C sources of the DPI model")
    parser.add_argument("--exclusions", default=None, help="exclusions and waivers, by default the block's own")
    parser.add_argument("--only", default="", help="comma-separated test names")
    parser.add_argument("--report-only", action="store_true", help="report on an existing merged.dat")
    parser.add_argument("--log", default="", help="file that also receives everything printed")
    args = parser.parse_args()
    if args.exclusions is None:
        args.exclusions = BLOCKS[args.block]["exclusions"]
    args.build = os.path.abspath(args.build or BLOCKS[args.block]["build"])
    args.model_sources = args.model.split()
    os.makedirs(args.build, exist_ok=True)
    if args.log:
        sys.stdout = Tee(sys.stdout, open(args.log, "w"))

    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            print(f"coverage: FAIL, {tool} is not installed")
            return 1
    start = time.time()
    ok, notes = (True, []) if args.report_only else run_all(args)
    try:
        reported = report(args, notes)
    except ReportError as error:
        print(f"coverage: FAIL, {error}")
        reported = False
    print(f"coverage: {'PASS' if ok and reported else 'FAIL'} in {time.time() - start:.0f} s")
    return 0 if ok and reported else 1


if __name__ == "__main__":
    sys.exit(main())
