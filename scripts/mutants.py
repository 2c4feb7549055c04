#!/usr/bin/env python3
"""Mutation runs: draw one-line RTL faults into a table, then run each against its test."""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import time

from run_tests import TESTS

TABLES = {"engine": "dv/mutants.tsv", "pwb": "dv/pwb/mutants.tsv"}
PREFIX = {"engine": "m", "pwb": "b"}
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# A waiver that names an equivalence proof is checked by running it on the mutated copy
PROOF = re.compile(r"dv/(?:pwb/)?formal/[\w.-]+\.eqy")
PROOF_TIME_LIMIT = 900

# Units and the files whose lines may be drawn
UNITS = {
    "regs": ["rtl/ill_ste_regs.v", "rtl/ill_ste_entry.v", "rtl/ill_ste_queue.v"],
    "dma": ["rtl/ill_ste_dma.v", "rtl/ill_dma_rd.v", "rtl/ill_dma_realign.v", "rtl/ill_ste_dma_wr.v"],
    "pyramid": ["rtl/ill_ste_pyramid.v", "rtl/ill_ste_pyramid_unpack.v", "rtl/ill_ste_pyramid_mean.v",
                "rtl/ill_ste_pyramid_insert.v", "rtl/ill_ste_halfband.v", "rtl/ill_ste_pyramid_writer.v", "rtl/ill_ste_tilebuf.v"],
    "corr": ["rtl/ill_ste_corr.v", "rtl/ill_ste_corr_ctrl.v", "rtl/ill_ste_corr_align.v",
             "rtl/ill_ste_corr_lane.v", "rtl/ill_ste_corr_energy.v", "rtl/ill_ste_corr_outbuf.v"],
    "peak": ["rtl/ill_ste_peak.v", "rtl/ill_ste_peak_prep.v", "rtl/ill_ste_peak_cmp.v", "rtl/ill_ste_peak_exact.v",
             "rtl/ill_ste_peak_tree.v", "rtl/ill_ste_peak_best.v", "rtl/ill_ste_csa_reduce.v",
             "rtl/ill_ste_peak_ring.v", "rtl/ill_ste_peak_nbr.v", "rtl/ill_ste_peak_ncc.v", "rtl/ill_ste_rsqrt.v"],
    "subpix": ["rtl/ill_ste_subpix.v"],
    "seq": ["rtl/ill_ste_seq.v", "rtl/ill_ste_seq_job.v", "rtl/ill_ste_seq_geom.v",
            "rtl/ill_ste_seq_plan.v", "rtl/ill_ste_seq_fetch.v", "rtl/ill_ste_seq_kdesc.v",
            "rtl/ill_ste_seq_field.v", "rtl/ill_ste_seq_median.v"],
    "strain": ["rtl/ill_ste_strain.v"],
}

# Beamformer units, drawn into their own table
PWB_UNITS = {
    "regs": ["rtl/ill_pwb_regs.v"],
    "seq": ["rtl/ill_pwb_seq*.v"],
    "dma": ["rtl/ill_pwb_dma*.v"],
    "chbuf": ["rtl/ill_pwb_chbuf.v"],
    "delay": ["rtl/ill_pwb_delay*.v", "rtl/ill_pwb_isqrt.v"],
    "taps": ["rtl/ill_pwb_taps*.v"],
    "compound": ["rtl/ill_pwb_compound*.v"],
}
BLOCK_UNITS = {"engine": UNITS, "pwb": PWB_UNITS}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![&~])&(?![&])", "|"),
    (r"(?<![|~])\|(?![|])", "&"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"valid|ready|state|done|flush|last|busy|count|full|empty|halt|error|pending|stall|advance|"
                     r"issue|accept|push|pop|release|owner|free|if \(")
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|endmodule|\)|\(|assert|end\b|begin\b|"
                  r"else\s*$|for\s*\(|genvar|integer)|aresetn")


def mutate(text):
    """Return the first fault from the operator list that applies to the right-hand side of a line."""
    split = re.search(r"(<=|=)(?!=)", text)
    if split is None:
        return None
    head, tail = text[:split.end()], text[split.end():]
    if text.lstrip().startswith("if") or text.lstrip().startswith("else if"):
        head, tail = "", text
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, tail):
            if outside_brackets(tail, match.start()):
                return head + tail[:match.start()] + replacement + tail[match.end():]
    return None


def outside_brackets(text, position):
    """True where position is outside every [...] select and {N{...}} replication count."""
    depth = 0
    for char in text[:position]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def candidates(block, unit):
    lines = []
    paths = sorted(path for pattern in BLOCK_UNITS[block][unit] for path in glob.glob(pattern))
    for path in paths:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if SKIP.match(text) or "//" in text.split("=")[0]:
                    continue
                new = mutate(text)
                if new is None or new == text:
                    continue
                kind = "control" if CONTROL.search(text) else "datapath"
                lines.append((path, number, kind, text, new))
    return lines


def shuffled(items, seed):
    """Order items with shuf, seeded so a draw can be repeated."""
    data = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = f"{seed}".encode() * 4096
    source_path = os.path.join("build", "mutant-seed")
    os.makedirs("build", exist_ok=True)
    with open(source_path, "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", f"--random-source={source_path}"], input=data,
                            capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def read_table(table):
    rows = []
    if not os.path.exists(table):
        return rows
    with open(table) as handle:
        for text in handle:
            if text.startswith("#") or text.startswith("id\t") or not text.strip():
                continue
            rows.append(dict(zip(COLUMNS, text.rstrip("\n").split("\t"))))
    return rows


def write_table(table, rows):
    with open(table, "w") as handle:
        handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL, never to the\n")
        handle.write("# product, and run against the named test. Drawn by scripts/mutants.py draw; later draws only add rows.\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row.get(column, "")) for column in COLUMNS) + "\n")


def draw(args):
    table = TABLES[args.block]
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    units = args.units.split(",")
    per_kind = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    pools = {kind: [] for kind in per_kind}
    for unit in units:
        for path, number, kind, text, new in shuffled(candidates(args.block, unit), args.seed):
            if (path, str(number)) not in taken:
                pools[kind].append((unit, path, number, kind, text, new))
    next_id = len(rows) + 1
    for kind, wanted in per_kind.items():
        # Spread the draw over the units in turn
        by_unit = {unit: [item for item in pools[kind] if item[0] == unit] for unit in units}
        picked = 0
        while picked < wanted and any(by_unit.values()):
            for unit in units:
                if picked >= wanted or not by_unit[unit]:
                    continue
                unit_name, path, number, kind_name, text, new = by_unit[unit].pop(0)
                rows.append({"id": f"{PREFIX[args.block]}{next_id:02d}", "unit": unit_name, "kind": kind_name, "file": path,
                             "line": number, "old": text.strip(), "new": new.strip(),
                             "test": args.test_for(unit_name), "waiver": ""})
                next_id += 1
                picked += 1
    write_table(table, rows)
    print(f"mutants: {table} holds {len(rows)} rows")


def one_test_lists(names):
    """Each named test's lines of the project's lists, as (name, seed, list text) in the order of the names.

    A line keeps the 'defaults:' lines above it, so the runner reads it as it reads the project's list.
    """
    found = {}
    for path in TESTS:
        defaults, prefix = "", ""
        with open(path) as handle:
            for text in handle:
                words = text.partition("#")[0].split()
                if not words:
                    continue
                if words[0] == "defaults:":
                    defaults += text
                    prefix = next((word[len("prefix="):] for word in words if word.startswith("prefix=")), prefix)
                    continue
                seed = words[1] if len(words) > 1 else "1"
                found.setdefault(prefix + words[0], []).append((seed, defaults + text))
    return [(name, seed, text) for name in names for seed, text in found.get(name, [(None, None)])]


def run_test(work, index, name, seed, listing, args):
    """Run one test line on the mutated copy and return its verdict and seconds."""
    folder = os.path.join(work, "tests", f"{index:02d}_{name}_{seed}")
    os.makedirs(folder, exist_ok=True)
    list_path = os.path.join(folder, "test.list")
    with open(list_path, "w") as handle:
        handle.write(listing)
    command = [sys.executable, "scripts/run_tests.py", "--build", folder, "--jobs", "1", "--sim", args.sim,
               "--model", args.model, "--rtl-root", work, "--list", list_path, "--no-targets"]
    start = time.time()
    result = subprocess.run(command, capture_output=True, text=True)
    seconds = time.time() - start
    log = result.stdout + result.stderr
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(log)
    if "BUILD-ERROR" in log:
        return "build-error", seconds
    if result.returncode == 0:
        return "passed", seconds
    # A run that left no simulation log never tested the copy, so it is no kill
    logs = []
    for path in glob.glob(os.path.join(folder, "tests", "*", "sim.log")):
        with open(path, errors="replace") as handle:
            logs.append(handle.read())
    if not logs:
        return "run-error", seconds
    failing = [text for text in logs if not re.search(r"^\s*\d+ passed, 0 failed", text, re.M)]
    if failing and all("TIME-OUT after" in text for text in failing):
        return "time-out", seconds
    return "killed", seconds


def run_one(row, args):
    start = time.time()
    work = os.path.abspath(os.path.join(args.build, "mutants", row["id"]))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that only moved is still the drawn line when its text is unique in the file
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "gone", "line no longer holds the drawn text", time.time() - start
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    proof = PROOF.search(row["waiver"])
    if proof:
        return (row, *prove_equivalent(work, target, proof.group(0)), time.time() - start)

    # Run the tests one at a time, unit testbenches first, and stop at the first kill
    names = row["test"].replace("+", ",").split(",")
    names.sort(key=lambda name: not name.startswith("unit_"))
    outcome, note = "survived", ""
    for index, (name, seed, listing) in enumerate(one_test_lists(names)):
        if listing is None:
            return row, "run-error", f"no test named {name}", time.time() - start
        verdict, seconds = run_test(work, index, name, seed, listing, args)
        print(f"mutants: {row['id']} {name} seed {seed} {verdict} in {seconds:.0f} s", flush=True)
        if verdict == "killed":
            return row, "killed", f"by {name} seed {seed}", time.time() - start
        if verdict == "build-error":
            return row, "build-error", "mutated copy does not build", time.time() - start
        if verdict == "run-error":
            return row, "run-error", f"{name} seed {seed} ran no simulation", time.time() - start
        if verdict == "time-out":
            # A test stopped by the wall clock is no kill, but a later test may still kill the row
            outcome, note = "time-out", f"{name} seed {seed} was stopped by the wall-clock limit, which is no kill"
    return row, outcome, note, time.time() - start


def prove_equivalent(work, target, config_path):
    """Run the named equivalence proof of the original unit against the mutated copy."""
    if shutil.which("eqy") is None:
        return "proof-error", "eqy is not installed"
    if not os.path.exists(config_path):
        return "proof-error", f"{config_path} is missing"
    with open(config_path) as handle:
        text = handle.read()
    config = os.path.join(work, "equivalence.eqy")
    with open(config, "w") as handle:
        handle.write(text.replace("@RTL@", os.path.abspath("rtl")).replace("@GATE@", target))
    print(f"mutants: proving {os.path.relpath(target, work)} equivalent with {config_path}", flush=True)
    try:
        result = subprocess.run(["eqy", "-f", "-d", os.path.join(work, "equivalence"), config], capture_output=True,
                                text=True, cwd=work, timeout=PROOF_TIME_LIMIT)
        log = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        result = None
        log = "TIME-OUT\n"
    with open(os.path.join(work, "equivalence.log"), "w") as handle:
        handle.write(log)
    if result is not None and result.returncode == 0 and "DONE (PASS" in log:
        return "proved", f"equivalent by {config_path}"
    if "DONE (FAIL" in log:
        return "not-equivalent", f"{config_path} found a difference, so a test must kill it"
    return "proof-error", f"{config_path} gave no answer, see {os.path.join(work, 'equivalence.log')}"


def run(args):
    chosen, rows = [], []
    for block, table in TABLES.items():
        block_rows = read_table(table)
        if block == "engine" and not block_rows:
            print(f"mutants: FAIL, {table} is empty")
            return 1
        for row in block_rows:
            row["block"] = block
        rows += block_rows
        # A beamformer unit runs its rows once its own tests pass; PWB_MUTANT_UNITS names those units
        units = args.units if block == "engine" else args.pwb_units
        enabled = set(units.split(",")) if units else (set(UNITS) if block == "engine" else set())
        chosen += [row for row in block_rows
                   if row["unit"] in enabled and (not args.ids or row["id"] in args.ids.split(","))]
    print(f"mutants: running {len(chosen)} of {len(rows)} rows")
    outcomes, times = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, note, seconds in pool.map(lambda item: run_one(item, args), chosen):
            print(f"mutants: {row['id']} {row['unit']:8s} {row['file']}:{row['line']} {outcome} {note} "
                  f"({seconds:.0f} s)", flush=True)
            outcomes.append((row, outcome))
            times.append((seconds, row["id"]))
    slowest = ", ".join(f"{name} {seconds:.0f} s" for seconds, name in sorted(times, reverse=True)[:5])
    print(f"mutants: slowest rows {slowest}")
    killed = sum(1 for _, outcome in outcomes if outcome == "killed")
    proved = [row for row, outcome in outcomes if outcome == "proved"]
    waived = [row for row, outcome in outcomes if outcome in ("survived", "proved") and row["waiver"]]
    # A waiver excuses only a survivor: a row that is gone, does not build, times out or ran no test still fails
    failed = [row for row, outcome in outcomes if outcome != "killed" and row not in waived]
    print(f"mutants: {killed} killed, {len(waived)} waived survivors ({len(proved)} proved equivalent), "
          f"{len(failed)} not killed")
    # Each block's table may waive at most two of its rows
    over = [block for block in TABLES if sum(1 for row in waived if row["block"] == block) > 2]
    if over:
        print(f"mutants: FAIL, more than two waivers in {', '.join(TABLES[block] for block in over)}")
        return 1
    print(f"{killed + len(waived)} passed, {len(failed)} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--block", choices=sorted(TABLES), default="engine")
    draw_parser.add_argument("--units", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="illadopsis")
    draw_parser.add_argument("--tests", default="", help="unit=test,... test run against each unit's rows")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--sim", required=True)
    run_parser.add_argument("--model", required=True)
    run_parser.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    run_parser.add_argument("--pwb-units", default=os.environ.get("PWB_MUTANT_UNITS", ""))
    run_parser.add_argument("--ids", default="")
    args = parser.parse_args()
    if args.command == "draw":
        mapping = {unit: tests.replace("+", ",") for unit, tests in (item.split("=") for item in args.tests.split(",") if item)}
        args.test_for = lambda unit: mapping.get(unit, "smoke")
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
