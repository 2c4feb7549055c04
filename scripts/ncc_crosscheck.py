#!/usr/bin/env python3
# NCC cross-check against scipy

import argparse
import os
import subprocess
import sys
import tempfile

import numpy as np
from scipy.signal import correlate

MEAN_WINDOWS = [16, 32, 64, 128, 256]
HALF_BAND = np.array([3, 0, -25, 0, 150, 256, 150, 0, -25, 0, 3], dtype=np.int64)
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SOURCES = ["model_check.c", "ill_ste_model.c", "ill_ste_speckle.c", "ill_ste_mem.c"]


def build_model_check(directory):
    model = os.path.join(ROOT, "dv", "model")
    binary = os.path.join(directory, "model_check")
    command = ["cc", "-O2", "-std=c11", "-o", binary]
    command += [os.path.join(model, name) for name in SOURCES] + ["-lm"]
    print("building", binary, flush=True)
    subprocess.run(command, check=True)
    return binary


def half_band_stage(values, first):
    # values sit at positions first, first + 1, ...; output m is centred on position 2m
    full = np.convolve(values, HALF_BAND[::-1], mode="valid")
    m_first = (first + 5 + 1) // 2
    start = 2 * m_first - 5 - first
    out = np.clip(np.floor_divide(full[start::2] + 256, 512), -32768, 32767)
    return out, m_first


def level_line(line, dlog):
    # Zero outside the frame for the first stage only, later stages run on
    values = np.concatenate([np.zeros(64, np.int64), line.astype(np.int64), np.zeros(64, np.int64)])
    first = -64
    for _ in range(dlog):
        values, first = half_band_stage(values, first)
    decimation = 1 << dlog
    length = (len(line) + decimation - 1) // decimation
    return values[-first : -first + length]


def normalized_correlation(reference, search):
    reference = reference.astype(np.float64)
    search = search.astype(np.float64)
    c = correlate(search, reference, mode="valid", method="direct")
    e = correlate(search * search, np.ones_like(reference), mode="valid", method="direct")
    ek = float(np.sum(reference * reference))
    ncc = np.zeros_like(c)
    valid = e > 0
    ncc[valid] = c[valid] / np.sqrt(ek * e[valid])
    return ncc


def bmode_samples(envelope, window):
    # Local mean removal, the window held at the line's end samples past the ends
    shift = window.bit_length() - 1
    half = window // 2
    envelope = envelope.astype(np.int64)
    padded = np.concatenate([np.full(half, envelope[0]), envelope, np.full(half, envelope[-1])])
    sums = np.convolve(padded, np.ones(window, np.int64), mode="valid")[: len(envelope)]
    return (128 * (window * envelope - sums) + half) >> shift


def check_build(directory, build, tolerance):
    """Cross-check one build's dump. Returns True when it passes."""
    with open(os.path.join(directory, "%s_kernels.txt" % build)) as f:
        header = f.readline().split()
        rows = [line.split() for line in f if line.strip()]
    lines = int(header[1])
    lengths = [int(header[3]), int(header[7])]
    dlogs = [int(header[5]), int(header[9])]
    window = int(header[11])
    frames = {}
    for level in (0, 1):
        for name in ("a", "b"):
            path = os.path.join(directory, "%s_level%d_%s.bin" % (build, level, name))
            data = np.fromfile(path, dtype="<i2").astype(np.int64)
            frames[level, name] = data.reshape(lines, lengths[level])

    # Rebuild level 0 from level 1, which holds the input samples
    if dlogs[1] != 0:
        print("%s: crosscheck job must end at full rate" % build)
        return False
    decimation_errors = 0
    for name in ("a", "b"):
        for x in range(lines):
            expected = level_line(frames[1, name][x], dlogs[0])
            decimation_errors += int(np.count_nonzero(expected != frames[0, name][x]))
    print("%s decimation: %d level samples differ from %d half-band stages" % (build, decimation_errors, dlogs[0]))

    # Rebuild the bmode input samples from the envelope bytes, for the job's window and every other
    input_errors = 0
    if window:
        envelope = {}
        for name in ("a", "b"):
            path = os.path.join(directory, "%s_envelope_%s.bin" % (build, name))
            envelope[name] = np.fromfile(path, dtype=np.uint8).reshape(lines, lengths[1])
        checks = [(window, name, frames[1, name]) for name in ("a", "b")]
        for other in MEAN_WINDOWS:
            path = os.path.join(directory, "%s_input%d_a.bin" % (build, other))
            checks.append((other, "a", np.fromfile(path, dtype="<i2").astype(np.int64).reshape(lines, lengths[1])))
        for size, name, samples in checks:
            errors = sum(int(np.count_nonzero(bmode_samples(envelope[name][x], size) != samples[x]))
                         for x in range(lines))
            print("%s input samples, frame %s, mean window %d: %d differ from the local mean removal"
                  % (build, name, size, errors))
            input_errors += errors

    # NCC over every legal lag of each dumped kernel
    worst_map = 0.0
    worst_peak = 0.0
    for row in rows:
        level, k, za0c, xl0c, ka, kl, ca, cl, a_lo, a_hi, l_lo, l_hi = map(int, row[:12])
        peak = float(row[12])
        model_map = np.array([float(v) for v in row[13:]])
        reference = frames[level, "a"][xl0c : xl0c + kl, za0c : za0c + ka]
        x_start = xl0c + cl + l_lo
        z_start = za0c + ca + a_lo
        search = frames[level, "b"][
            x_start : x_start + l_hi - l_lo + kl, z_start : z_start + a_hi - a_lo + ka
        ]
        ncc = normalized_correlation(reference, search)
        difference = float(np.max(np.abs(ncc.ravel() - model_map)))
        peak_difference = abs(float(np.max(ncc)) - peak)
        worst_map = max(worst_map, difference)
        worst_peak = max(worst_peak, peak_difference)
        print(
            "%s level %d kernel %4d: %3d lags, peak NCC %.6f, max difference %.2e"
            % (build, level, k, ncc.size, peak, difference)
        )

    passed = (decimation_errors == 0 and input_errors == 0 and len(rows) > 0 and
              max(worst_map, worst_peak) <= tolerance)
    print("%s: kernels %d, max NCC difference %.2e, peak difference %.2e, tolerance %.0e: %s"
          % (build, len(rows), worst_map, worst_peak, tolerance, "PASS" if passed else "FAIL"))
    return passed


def main():
    parser = argparse.ArgumentParser(description="Cross-check the model's double NCC against scipy")
    parser.add_argument("--model-check", help="model_check binary, built here when absent")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--tolerance", type=float, default=1e-9)
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as directory:
        binary = args.model_check or build_model_check(directory)
        subprocess.run([binary, "crosscheck", directory, str(args.seed)], check=True)
        results = [check_build(directory, build, args.tolerance) for build in ("rf", "bmode")]
    print("crosscheck: %s" % ("PASS" if all(results) else "FAIL"))
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
