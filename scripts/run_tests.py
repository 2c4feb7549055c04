#!/usr/bin/env python3
"""Run the simulation tests of dv/tb/tests.list and the model's target checks, and summarize."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

TESTS = ["dv/unit/tests.list", "dv/tb/tests.list"]
DEFAULT_FILES = "dv/tb/tb.f"
DEFAULT_TOP = "tb"
TIME_LIMIT = 1800


def parse_list(path):
    """Each line: name seed [top=T] [files=F] [define=D] [init=random] [+plusarg..] [# known: reason]."""
    tests = []
    with open(path) as handle:
        for text in handle:
            body, _, comment = text.partition("#")
            words = body.split()
            if not words:
                continue
            test = {"name": words[0], "seed": words[1] if len(words) > 1 else "1", "top": DEFAULT_TOP,
                    "files": DEFAULT_FILES, "defines": [], "init": "", "plusargs": [],
                    "known": comment.strip()[len("known:"):].strip() if comment.strip().startswith("known:") else "",
                    "tags": comment.strip()}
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
            if test["files"] == DEFAULT_FILES and not any(arg.startswith("+TEST=") for arg in test["plusargs"]):
                test["plusargs"].append(f"+TEST={test['name']}")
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


def run_test(test, args):
    tag = f"{test['name']}_{test['seed']}"
    work = os.path.join(args.build, "tests", tag)
    os.makedirs(work, exist_ok=True)
    words = []
    flatten(test["files"], args.rtl_root, words)
    listing = os.path.join(work, "files.f")
    with open(listing, "w") as handle:
        handle.write("\n".join(words) + "\n")
    sources = test["c"] if "c" in test else shlex.split(args.model)
    command = shlex.split(args.sim) + ["-f", listing] + sources
    command += ["--top", test["top"], "--seed", test["seed"]]
    command += [f"-D{define}" for define in test["defines"]]
    if test["init"] == "random":
        command += shlex.split(args.random_start.replace("SEED", test["seed"]))
    command += test["plusargs"]
    start = time.time()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=TIME_LIMIT)
        log, code = result.stdout + result.stderr, result.returncode
    except subprocess.TimeoutExpired as expired:
        log, code = (expired.stdout or b"").decode(errors="replace") + "\nTIME-OUT\n", 124
    seconds = time.time() - start
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(" ".join(shlex.quote(word) for word in command) + "\n" + log)
    build_error = code != 0 and not re.search(r"^\s*(TEST|PASS|FAIL|\d+ passed)", log, re.M) and \
        re.search(r"error", log, re.I) and not re.search(r"\$error|Assertion|ASSERT|FAIL", log)
    passed = code == 0 and re.search(r"^\s*\d+ passed, 0 failed", log, re.M) is not None
    return test, passed, bool(build_error), seconds, os.path.join(work, "sim.log")


def run_targets(args):
    """Run the model's accuracy and tracking measurement and the double-path cross-check."""
    ok = True
    if not os.path.exists(args.model_check):
        print(f"targets: FAIL, {args.model_check} is missing")
        return False
    print("targets: model accuracy and tracking", flush=True)
    for mode in (["all"], ["selftest", "300", "1"]):
        result = subprocess.run([args.model_check] + mode, capture_output=True, text=True)
        print(result.stdout + result.stderr, end="")
        if result.returncode != 0 or not result.stdout.strip():
            print(f"targets: FAIL, model_check {mode[0]} did not complete")
            ok = False
    print("targets: double path against scipy.signal.correlate", flush=True)
    result = subprocess.run([sys.executable, "scripts/ncc_crosscheck.py", "--model-check", args.model_check],
                            capture_output=True, text=True)
    print(result.stdout + result.stderr, end="")
    if result.returncode != 0:
        print("targets: FAIL, cross-check")
        ok = False
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--sim", required=True)
    parser.add_argument("--random-start", default="")
    parser.add_argument("--model", required=True)
    parser.add_argument("--model-check", default="build/model_check")
    parser.add_argument("--rtl-root", default="")
    parser.add_argument("--only", default="")
    parser.add_argument("--no-targets", action="store_true")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    tests = [test for path in TESTS for test in parse_list(path)]
    if args.only:
        tests = [test for test in tests if test["name"] in args.only.split(",")]
        if not tests:
            print(f"test: FAIL, no test named {args.only}")
            return 1
    if not tests:
        print("test: FAIL, the test lists hold no test")
        return 1
    print(f"test: running {len(tests)} simulations on {args.jobs} jobs", flush=True)
    passed, failed, known = 0, [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, build_error, seconds, log in pool.map(lambda item: run_test(item, args), tests):
            label = "PASS" if ok else ("BUILD-ERROR" if build_error else "FAIL")
            note = f"  (known issue: {test['known']})" if test["known"] else ""
            print(f"test: {label:11s} {test['name']} seed {test['seed']} {seconds:6.1f} s{note}", flush=True)
            if ok:
                passed += 1
                if test["known"]:
                    print(f"test: {test['name']} now passes; take it off the known-issues list")
            elif test["known"]:
                known.append((test, log))
            else:
                failed.append((test, log))
    for test, log in failed:
        print(f"test: failed {test['name']} seed {test['seed']}, log {log}")
        with open(log) as handle:
            lines = [line for line in handle if re.search(r"error|mismatch|FAIL|fatal", line, re.I)]
        print("".join(lines[:12]), end="")
    targets_ok = True if args.no_targets else run_targets(args)
    if not targets_ok:
        failed.append(({"name": "targets"}, ""))
    print(f"test: {len(known)} known issues ran and failed as listed")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
