#!/usr/bin/env python3
"""Check ET, HT, missing ET and missing HT of a dct_top testbench dump against
double-precision trigonometry with NumPy."""

import argparse
import math
import sys

try:
    import numpy as np
except ImportError:
    print("sums_check: FAILED, numpy is not installed")
    sys.exit(1)

from window_check import calibrate, field, find_jets, payload, read_dump, usable

SUM_MAX = (1 << 20) - 1
RING_ROWS = 80
PHI_BINS = 144
# Below one ET LSB the angle is under the resolution of the sums
PHI_MIN_MAGNITUDE = 1.0


def vector(rows, weights):
    """Missing vector of per-ring-row sums: magnitude and angle in [0, 2 pi)."""
    angle = (np.asarray(rows, dtype=np.float64) + 0.5) * 2.0 * np.pi / RING_ROWS
    x = -np.sum(np.asarray(weights, dtype=np.float64) * np.cos(angle))
    y = -np.sum(np.asarray(weights, dtype=np.float64) * np.sin(angle))
    return math.hypot(x, y), math.atan2(y, x) % (2.0 * math.pi)


def bin_distance(seen, angle):
    exact = angle / (2.0 * math.pi) * PHI_BINS
    distance = abs(seen + 0.5 - exact)
    distance = min(distance, PHI_BINS - distance)
    return max(0.0, distance - 0.5)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()
    core, _, configs, crossings = read_dump(args.dump)
    grid = core + 8

    checked = failures = phi_checked = 0
    worst = {"MET": [0.0, 0.0, 0.0], "MHT": [0.0, 0.0, 0.0]}  # abs, relative, bins
    worst_scalar = {"ET": 0, "HT": 0}
    largest = {"MET": 0.0, "MHT": 0.0}

    def fail(text):
        nonlocal failures
        failures += 1
        if failures <= 12:
            print(text)

    for number, crossing in enumerate(crossings):
        found = usable(crossing, configs, grid)
        if found is None:
            continue
        config, raw = found
        _, _, total, _ = calibrate(raw, config)
        words = payload(crossing["out0"])
        seen = {"ET": field(words, 288, 20), "HT": field(words, 308, 20), "MET": field(words, 328, 20),
                "MET_PHI": field(words, 348, 8), "MHT": field(words, 356, 20), "MHT_PHI": field(words, 376, 8)}
        bcn = (crossing["out0"][0] >> 40) & 0xFFF
        offset = config.param("phi_offset")

        # towers
        core_towers = total[4:4 + core, 4:4 + core]
        counted = np.where(core_towers >= config.param("sum_tower_thr"), core_towers, 0)
        row_sums = counted.sum(axis=1)
        et = min(int(row_sums.sum()), SUM_MAX)
        met, met_angle = vector([(offset + r) % RING_ROWS for r in range(core)], row_sums)

        # jets, every slot
        jets = [jet for jet in find_jets(total, config, core) if jet[0] >= config.param("ht_thr")]
        ht = min(sum(jet[0] for jet in jets), SUM_MAX)
        mht, mht_angle = vector([(offset + jet[2]) % RING_ROWS for jet in jets], [jet[0] for jet in jets])

        checked += 1
        for name, exact in (("ET", et), ("HT", ht)):
            worst_scalar[name] = max(worst_scalar[name], abs(seen[name] - exact))
            if seen[name] != exact:
                fail(f"crossing {number} BCN {bcn}: {name} {seen[name]}, expected {exact}")
        for name, magnitude, angle in (("MET", met, met_angle), ("MHT", mht, mht_angle)):
            largest[name] = max(largest[name], magnitude)
            error = abs(seen[name] - magnitude)
            relative = error / magnitude if magnitude > 0 else 0.0
            worst[name][0] = max(worst[name][0], error)
            if error > 2.0:
                worst[name][1] = max(worst[name][1], relative)
            if error > max(2.0, 0.01 * magnitude):
                fail(f"crossing {number} BCN {bcn}: {name} {seen[name]}, exact {magnitude:.3f}")
            if magnitude >= PHI_MIN_MAGNITUDE:
                phi_checked += 1
                distance = bin_distance(seen[name + "_PHI"], angle)
                worst[name][2] = max(worst[name][2], distance)
                if seen[name + "_PHI"] >= PHI_BINS or distance > 1.0:
                    fail(f"crossing {number} BCN {bcn}: {name} phi bin {seen[name + '_PHI']}, exact "
                         f"{angle / (2 * math.pi) * PHI_BINS:.3f}")

    print(f"sums_check: {checked} crossings, {phi_checked} angles, largest MET {largest['MET']:.1f}, "
          f"largest MHT {largest['MHT']:.1f}")
    print(f"sums_check: worst ET difference {worst_scalar['ET']}, worst HT difference {worst_scalar['HT']}")
    for name in ("MET", "MHT"):
        print(f"sums_check: worst {name} error {worst[name][0]:.3f} LSB, worst relative error past 2 LSB "
              f"{100 * worst[name][1]:.3f}%, worst phi distance {worst[name][2]:.3f} bins")
    if checked == 0 or phi_checked == 0:
        print("sums_check: FAILED, the dump holds no usable crossing")
        return 1
    if failures:
        print(f"sums_check: FAILED, {failures} differences")
        return 1
    print("sums_check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
