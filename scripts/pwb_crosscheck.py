#!/usr/bin/env python3
# Beamformer delay-and-sum cross-check

import argparse
import math
import os
import sys

import numpy as np

CHANNELS = 128
APOD_ENTRIES = 32
TOLERANCE = 1e-9
RECEIVE_SAMPLES = 200000


def field(words, offset, low, width):
    return (int(words[offset // 4]) >> low) & ((1 << width) - 1)


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


def read_descriptor(path):
    raw = np.fromfile(path, dtype="<u4")
    job = {
        "angles": field(raw, 0x004, 0, 5),
        "q": 2 if field(raw, 0x004, 8, 1) else 1,
        "line_stride": field(raw, 0x010, 0, 24),
        "angle_stride": field(raw, 0x014, 0, 32),
        "samples": field(raw, 0x018, 0, 14),
        "t0": field(raw, 0x01C, 0, 20),
        "pitch16": field(raw, 0x020, 0, 7),
        "x_first16": field(raw, 0x024, 0, 14),
        "columns": field(raw, 0x028, 0, 9),
        "first_row": field(raw, 0x02C, 0, 13),
        "rows": field(raw, 0x02C, 16, 13),
        "fnum16": field(raw, 0x030, 0, 7),
        "amin": field(raw, 0x030, 16, 7),
        "shift": field(raw, 0x004, 16, 4),
    }
    job["apod"] = np.frombuffer(raw.tobytes()[0x060:0x080], dtype=np.uint8).astype(np.float64)
    job["origin"] = [signed32(int(raw[(0x080 + 16 * a) // 4])) for a in range(job["angles"])]
    job["row_a"] = [signed32(int(raw[(0x084 + 16 * a) // 4])) for a in range(job["angles"])]
    job["col_a"] = [signed32(int(raw[(0x088 + 16 * a) // 4])) for a in range(job["angles"])]
    return job


def beamform(job, data):
    rows = np.arange(job["first_row"], job["first_row"] + job["rows"], dtype=np.int64)
    elements = np.arange(CHANNELS, dtype=np.int64)
    samples = job["samples"]
    bits = int(np.ceil(np.log2(job["angles"]))) if job["angles"] > 1 else 0
    image = np.zeros((job["columns"], job["rows"]))

    # Half-aperture of every row in 1/16 sample lengths
    slope = 65536 // job["fnum16"]
    aperture = np.maximum(job["amin"] * job["pitch16"], (rows * slope) // 1024)
    weights = np.append(job["apod"], 0.0)

    for a in range(job["angles"]):
        base = a * job["angle_stride"] // 2
        lines = np.stack([data[base + i * job["line_stride"] // 2:][:samples] for i in range(CHANNELS)])
        padded = np.concatenate([lines, np.zeros((CHANNELS, 1))], axis=1)
        print(f"angle {a}: origin {job['origin'][a]}, row {job['row_a'][a]}, column {job['col_a'][a]}", flush=True)
        for c in range(job["columns"]):
            x16 = job["x_first16"] + c * job["pitch16"] // job["q"]
            offset = x16 - elements * job["pitch16"]

            # Apodization weight of every row and element
            distance = np.abs(offset)[None, :]
            index = np.where(distance >= aperture[:, None], APOD_ENTRIES, (32 * distance) // aperture[:, None])
            weight = weights[index]

            # Exact delays and linear interpolation
            tx = (job["origin"][a] * 256 + rows * job["row_a"][a] + c * job["col_a"][a]) / 2.0**22
            rx = np.sqrt(64.0 * rows[:, None] ** 2 + offset[None, :].astype(np.float64) ** 2) / 16.0
            position = tx[:, None] + rx - job["t0"] / 64.0
            whole = np.floor(position)
            k = whole.astype(np.int64)
            fraction = position - whole
            valid0 = (k >= 0) & (k < samples)
            valid1 = (k + 1 >= 0) & (k + 1 < samples)
            v0 = np.where(valid0, padded[elements[None, :], np.clip(k, 0, samples)], 0.0)
            v1 = np.where(valid1, padded[elements[None, :], np.clip(k + 1, 0, samples)], 0.0)
            image[c] += (weight * (v0 + (v1 - v0) * fraction)).sum(axis=1) / 2.0 ** (7 + bits)
    return image


def round_root(radicand):
    # Round half up: r^2 - r < N <= r^2 + r
    root = np.floor(np.sqrt(radicand.astype(np.float64)) + 0.5).astype(np.int64)
    for _ in range(2):
        root = np.where(root * root + root < radicand, root + 1, root)
        root = np.where((root > 0) & (root * root - root >= radicand), root - 1, root)
    exact = ((root * root - root < radicand) & (radicand <= root * root + root)) | ((radicand == 0) & (root == 0))
    assert exact.all(), "integer root out of range"
    return root


def receive64(radicand):
    # 4 r + q from the root and residual, q counting the four compares
    root = round_root(radicand)
    residual = radicand - root * root
    count = sum((64 * residual >= bias * root + square).astype(np.int64)
                for bias, square in ((-48, 9), (-16, 1), (16, 1), (48, 9)))
    return np.where(root == 0, 0, 4 * root + count - 2)


def outside_half(k, first, samples):
    # The word of sample k holds a recorded sample and lies outside the half from first
    word = 16 * (k >> 4)
    return (word <= samples - 1) & (word + 15 >= 0) & ((word < first) | (word > first + 511))


def beamform_fixed(job, data, halves):
    rows = np.arange(job["first_row"], job["first_row"] + job["rows"], dtype=np.int64)
    elements = np.arange(CHANNELS, dtype=np.int64)
    samples = job["samples"]
    bits = int(np.ceil(np.log2(job["angles"]))) if job["angles"] > 1 else 0
    accumulator = np.zeros((job["columns"], job["rows"]), dtype=np.int64)
    slope = 65536 // job["fnum16"]
    aperture = np.maximum(job["amin"] * job["pitch16"], (rows * slope) // 1024)
    weights = np.append(job["apod"], 0.0).astype(np.int64)
    outside = 0

    for a in range(job["angles"]):
        base = a * job["angle_stride"] // 2
        lines = np.stack([data[base + i * job["line_stride"] // 2:][:samples] for i in range(CHANNELS)])
        padded = np.concatenate([lines, np.zeros((CHANNELS, 1))], axis=1).astype(np.int64)
        first = halves[a][:, None]
        for c in range(job["columns"]):
            x16 = job["x_first16"] + c * job["pitch16"] // job["q"]
            offset = x16 - elements * job["pitch16"]
            distance = np.abs(offset)[None, :]
            index = np.where(distance >= aperture[:, None], APOD_ENTRIES, (32 * distance) // aperture[:, None])
            weight = weights[index]

            # Rounded delays in T/64
            tx = job["origin"][a] * 256 + rows * job["row_a"][a] + c * job["col_a"][a]
            txr = (tx + (1 << 15)) >> 16
            rx = receive64(64 * rows[:, None] ** 2 + offset[None, :] ** 2)
            position = txr[:, None] + rx - job["t0"]
            k = position >> 6
            fraction = position & 63
            v0 = np.where((k >= 0) & (k < samples), padded[elements[None, :], np.clip(k, 0, samples)], 0)
            v1 = np.where((k + 1 >= 0) & (k + 1 < samples), padded[elements[None, :], np.clip(k + 1, 0, samples)], 0)
            inside = index < APOD_ENTRIES
            outside += int((inside & (outside_half(k, first, samples) | outside_half(k + 1, first, samples))).sum())
            interpolated = v0 + (((v1 - v0) * fraction + 32) >> 6)
            total = (weight * interpolated).sum(axis=1)
            accumulator[c] += (total + (1 << (6 + bits))) >> (7 + bits)

    shift = job["shift"]
    shifted = (accumulator + ((1 << shift) >> 1)) >> shift
    output = np.clip(shifted, -32768, 32767)
    return output, int((output != shifted).sum()), outside


def plan(job):
    # Grow each band one row at a time while every angle still fits
    last = job["columns"] - 1
    passes = sum(1 for c in range(job["columns"]) if (c // job["q"]) % 2 == 0)
    slope = 65536 // job["fnum16"]

    def x16(c):
        return job["x_first16"] + c * job["pitch16"] // job["q"]

    def txr(a, n, c):
        return (job["origin"][a] * 256 + n * job["row_a"][a] + c * job["col_a"][a] + (1 << 15)) >> 16

    def rx64(n, d16):
        radicand = 64 * n * n + d16 * d16
        root = math.isqrt(radicand)
        root = root + 1 if radicand - root * root > root else root
        residual = radicand - root * root
        compares = [64 * residual >= bias * root + square for bias, square in ((-48, 9), (-16, 1), (16, 1), (48, 9))]
        return 4 * root + sum(compares) - 2 if root else 0

    def aperture(n):
        return max(job["amin"] * job["pitch16"], (n * slope) // 1024)

    # Count only the recorded samples, from a half that starts at sample 0 or later
    def fit(a, n0, n1):
        low = min(txr(a, n0, 0), txr(a, n0, last)) + 32 * n0 - job["t0"]
        klo = 16 * (low // 1024)
        first = max(klo, 0)
        span = max(x16(last), 127 * job["pitch16"] - x16(0))
        reach = min(aperture(n1) - 1, span)
        high = max(txr(a, n1, 0), txr(a, n1, last)) + rx64(n1, reach) - job["t0"]
        khi = (high >> 6) + 1
        return min(khi, job["samples"] - 1) - first <= 511, (klo, first, min(first + 511, job["samples"] - 1))

    bands = []
    n0 = job["first_row"]
    n_last = job["first_row"] + job["rows"] - 1
    while n0 <= n_last:
        rows = 1
        while (n0 + rows <= n_last and passes * ((rows + 1 + 3) // 4) <= 8192
               and all(fit(a, n0, n0 + rows)[0] for a in range(job["angles"]))):
            rows += 1
        if not all(fit(a, n0, n0)[0] for a in range(job["angles"])):
            return passes, None
        bands.append((n0, rows, [fit(a, n0, n0 + rows - 1)[1] for a in range(job["angles"])]))
        n0 += rows
    return passes, bands


def receive_rounding():
    # Compare 4 r + q with round(4 sqrt(N)) = (isqrt(64 N) + 1) // 2 on random and small offsets
    rng = np.random.default_rng(1)
    rows = np.concatenate([rng.integers(0, 8192, RECEIVE_SAMPLES), np.repeat(np.arange(16), 64)])
    offsets = np.concatenate([rng.integers(-16384, 16385, RECEIVE_SAMPLES), np.tile(np.arange(-32, 32), 16)])
    radicands = 64 * rows.astype(np.int64) ** 2 + offsets.astype(np.int64) ** 2
    formula = receive64(radicands)
    direct = np.array([(math.isqrt(64 * int(n)) + 1) // 2 for n in radicands])
    return int((formula != direct).sum()), radicands.size


def read_result(path):
    saturated, passes, bands = None, None, []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "saturated":
                saturated = int(words[1])
            elif words[0] == "passes":
                passes = int(words[1])
            elif words[0] == "band":
                numbers = [int(w) for w in words[3:]]
                bands.append((int(words[1]), int(words[2]), [tuple(numbers[i:i + 3]) for i in range(0, len(numbers), 3)]))
    return saturated, passes, bands


def check_job(folder):
    job = read_descriptor(os.path.join(folder, "descriptor.bin"))
    data = np.fromfile(os.path.join(folder, "channels.bin"), dtype="<i2").astype(np.float64)
    model = np.fromfile(os.path.join(folder, "exact.bin"), dtype="<f8")
    print(f"job {folder}: {job['angles']} angles, {job['columns']} x {job['rows']} pixels, q {job['q']}, "
          f"pitch {job['pitch16']}/16, Ns {job['samples']}, t0 {job['t0']}/64", flush=True)
    if model.size != job["columns"] * job["rows"]:
        print(f"FAIL double path holds {model.size} pixels, expected {job['columns'] * job['rows']}")
        return {"double path": False}
    model = model.reshape(job["columns"], job["rows"])

    print("double path", flush=True)
    image = beamform(job, data)
    peak = np.abs(model).max()
    difference = np.abs(image - model).max() / peak if peak > 0 else np.abs(image).max()
    print(f"double path: peak {peak:.3f}, max relative difference {difference:.3e}")
    checks = {"double path": peak > 0 and difference <= TOLERANCE}

    print("band plan", flush=True)
    passes, bands = plan(job)
    model_saturated, model_passes, model_bands = read_result(os.path.join(folder, "result.txt"))
    for band in bands or []:
        print(f"  rows {band[0]} to {band[0] + band[1] - 1}, klo, half start and fill end {band[2]}")
    checks["band plan"] = passes == model_passes and bands == model_bands
    print(f"band plan: {passes} passes and {len(bands or [])} bands here, "
          f"{model_passes} passes and {len(model_bands)} bands in the model")

    # Each row's half start, from this plan
    halves = np.zeros((job["angles"], job["rows"]), dtype=np.int64)
    for row0, rows, fills in bands or []:
        for a, (_, first, _) in enumerate(fills):
            halves[a, row0 - job["first_row"]:row0 - job["first_row"] + rows] = first

    print(f"fixed path, output shift {job['shift']}", flush=True)
    fixed = np.fromfile(os.path.join(folder, "fixed.bin"), dtype="<i2").reshape(job["columns"], job["rows"])
    output, saturated, outside = beamform_fixed(job, data, halves)
    mismatches = int((output != fixed).sum())
    print(f"fixed path: {mismatches} pixels differ, saturated {saturated} here and {model_saturated} in the model")
    checks["fixed path"] = mismatches == 0 and saturated == model_saturated
    print(f"half: {outside} in-aperture taps need a word of recorded samples outside their half")
    checks["half holds the recorded samples"] = bands is not None and outside == 0
    return checks


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder written by pwb_model_check --dump, with a job in it and in "
                                       "each of its subfolders")
    args = parser.parse_args()

    checks = {}
    folders = [args.folder] + sorted(os.path.join(args.folder, name) for name in os.listdir(args.folder)
                                     if os.path.isdir(os.path.join(args.folder, name)))
    for folder in folders:
        name = os.path.relpath(folder, args.folder)
        if not os.path.isfile(os.path.join(folder, "descriptor.bin")):
            print(f"FAIL {folder} holds no job")
            checks[f"job, {name}"] = False
            continue
        for check, passed in check_job(folder).items():
            checks[check if name == "." else f"{check}, {name}"] = passed

    print("receive rounding", flush=True)
    wrong, total = receive_rounding()
    print(f"receive rounding: {wrong} of {total} radicands differ from round(4 sqrt(N))")
    checks["receive rounding"] = wrong == 0

    for name, passed in checks.items():
        print(f"{'PASS' if passed else 'FAIL'} {name}")
    failed = sum(1 for passed in checks.values() if not passed)
    print(f"pwb_crosscheck: {len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
