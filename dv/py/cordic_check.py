#!/usr/bin/env python3
"""Check the MET and MHT vectors of the CORDIC test against double precision."""

import argparse
import sys

try:
    import numpy as np
except ImportError:
    print("FAIL: cordic_check needs numpy")
    sys.exit(1)

RING_ROWS = 80
PHI_BINS = 144
MAGNITUDE_MAX = 2**20 - 1
# The one-bin bound on phi holds for vectors of at least 1 ET
BIN_MIN_MAGNITUDE = 1.0


def load(path):
    kinds, offsets, vectors, weights, results = [], [], [], [], []
    with open(path) as handle:
        for line in handle:
            left, right = line.split("|")
            fields = left.split()
            kinds.append(fields[0])
            offsets.append(int(fields[1]))
            vectors.append((int(fields[2]), int(fields[3])))
            row = [int(value) for value in fields[4:]]
            weights.append(row if row else [0] * 16)
            results.append([int(value) for value in right.split()])
    return (np.array(kinds), np.array(offsets), np.array(vectors, dtype=np.int64),
            np.array(weights, dtype=np.int64), np.array(results, dtype=np.int64))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", help="vector dump written by the CORDIC test")
    args = parser.parse_args()

    kinds, offsets, vectors, weights, results = load(args.vectors)
    if len(kinds) == 0:
        print("FAIL: no vectors in", args.vectors)
        return 1

    # Per-row weights with the exact angle of each ring row, and with the s1.14 table
    rows = np.arange(16)
    ring = (offsets[:, None] + rows[None, :]) % RING_ROWS
    angle = (ring + 0.5) * 2 * np.pi / RING_ROWS
    table_cos = np.floor(16384 * np.cos(angle) + 0.5).astype(np.int64)
    table_sin = np.floor(16384 * np.sin(angle) + 0.5).astype(np.int64)

    from_rows = kinds != "raw"
    exact_x = np.where(from_rows, -(weights * np.cos(angle)).sum(axis=1), vectors[:, 0] / 16384.0)
    exact_y = np.where(from_rows, -(weights * np.sin(angle)).sum(axis=1), vectors[:, 1] / 16384.0)

    failures = 0
    table_x = -(weights * table_cos).sum(axis=1)
    table_y = -(weights * table_sin).sum(axis=1)
    mismatch = from_rows & ((table_x != vectors[:, 0]) | (table_y != vectors[:, 1]))
    if mismatch.any():
        print(f"FAIL: {mismatch.sum()} vectors differ from the cosine and sine table")
        failures += int(mismatch.sum())

    # Magnitude within 1% or 2 LSB
    length = np.hypot(exact_x, exact_y)
    magnitude = results[:, 0]
    error = np.abs(magnitude - np.minimum(length, MAGNITUDE_MAX))
    allowed = np.maximum(0.01 * length, 2.0)
    over = error > allowed
    failures += int(over.sum())

    # Phi within one bin
    exact_bin = np.floor(np.mod(np.arctan2(exact_y, exact_x), 2 * np.pi) * PHI_BINS / (2 * np.pi))
    exact_bin = exact_bin.astype(np.int64) % PHI_BINS
    distance = np.abs(exact_bin - results[:, 1]) % PHI_BINS
    distance = np.minimum(distance, PHI_BINS - distance)
    long_enough = length >= BIN_MIN_MAGNITUDE
    off = long_enough & (distance > 1)
    failures += int(off.sum())

    for index in np.flatnonzero(over | off)[:10]:
        print(f"FAIL vector {index} ({kinds[index]}, X {vectors[index, 0]}, Y {vectors[index, 1]}): "
              f"magnitude {magnitude[index]}, exact {length[index]:.3f}, "
              f"bin {results[index, 1]}, exact bin {exact_bin[index]}")

    for kind in ("met", "mht", "raw"):
        chosen = kinds == kind
        if not chosen.any():
            continue
        checked = chosen & long_enough
        large = chosen & (length >= 200)
        ratio = (error[chosen] / allowed[chosen]).max()
        worst_bin = distance[checked].max() if checked.any() else 0
        worst_relative = 100 * (error[large] / length[large]).max() if large.any() else 0.0
        print(f"{kind}: {chosen.sum()} vectors, worst magnitude error {error[chosen].max():.3f} LSB "
              f"({ratio:.3f} of the bound, {worst_relative:.4f}% above 200 LSB), "
              f"worst phi error {worst_bin} bin")
    short = ~long_enough & (length > 0)
    print(f"under {BIN_MIN_MAGNITUDE:.0f} ET: {short.sum()} vectors, "
          f"{(short & (distance > 1)).sum()} more than one bin off")

    if failures:
        print(f"FAILED: {failures} failures")
        return 1
    print("PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
