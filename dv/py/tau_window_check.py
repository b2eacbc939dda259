#!/usr/bin/env python3
"""Check the tau sums of the model and the taus of the output frames with NumPy."""

import argparse
import sys

try:
    import numpy as np
except ImportError:
    print("tau_window_check: FAILED, numpy is not installed")
    sys.exit(1)

from window_check import Config, calibrate, usable

ET_MAX = 16383


def read_dump(path):
    """Return (core, tau build, configs by epoch, tau parameters by epoch, crossings)."""
    core, tau_built = 16, None
    configs, tau_params = {}, {}
    crossings = []
    cal_rows, jet_rows = {}, {}
    current = None
    with open(path) as dump:
        for line in dump:
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "core":
                core = int(parts[1])
                if "tau" in parts:
                    tau_built = int(parts[parts.index("tau") + 1])
            elif kind == "cal":
                cal_rows[int(parts[1])] = [int(word, 16) for word in parts[2:9]]
            elif kind == "jet":
                jet_rows[int(parts[1])] = [int(word, 16) for word in parts[2:9]]
            elif kind == "param":
                params = [int(word, 16) for word in parts[1:]]
                if len(params) != 12:
                    raise ValueError(f"parameter line with {len(params)} words, expected 12")
                configs[params[0]] = Config(core, cal_rows, jet_rows, params[:9])
                tau_params[params[0]] = tuple(params[9:12])
                cal_rows, jet_rows = {}, {}
            elif kind == "frame":
                current = {"raw": None, "model": None}
                crossings.append(current)
            elif kind == "raw":
                current["raw"] = np.array([int(word, 16) for word in parts[1:]], dtype=np.int64)
            elif kind in ("out0", "out1"):
                current[kind] = [int(word, 16) for word in parts[1:10]]
            elif kind == "taus":
                current["model"] = {}
            elif kind == "tau":
                values = [int(word) for word in parts[1:9]]
                current["model"][(values[0], values[1])] = tuple(values[2:])
    return core, tau_built, configs, tau_params, crossings


def box_sums(total, height, width):
    """Sum of every height x width box, indexed by its lowest phi and eta."""
    return np.lib.stride_tricks.sliding_window_view(total, (height, width)).sum(axis=(2, 3))


def find_taus(total, flags, core, seed_thr, iso_floor, iso_ratio):
    """Seeds and their sums over the core, as dicts keyed by (core eta, core phi)."""
    halo = 4
    c3 = box_sums(total, 3, 3)[halo - 1:halo - 1 + core, halo - 1:halo - 1 + core]
    window = box_sums(total, 7, 7)[halo - 3:halo - 3 + core, halo - 3:halo - 3 + core]
    strips = box_sums(total, 1, 3)[:, halo - 1:halo - 1 + core]
    north = strips[halo + 2:halo + 2 + core]
    south = strips[halo - 2:halo - 2 + core]
    side = north >= south
    cluster = c3 + np.where(side, north, south)
    isolation = window - cluster
    iso = (isolation <= iso_floor) | (isolation * 128 <= cluster * iso_ratio)

    seed = total[halo:halo + core, halo:halo + core]
    spike = (flags[halo:halo + core, halo:halo + core] & 2) != 0
    is_seed = (seed > 0) & (seed >= seed_thr) & ~spike
    for dp in range(-2, 3):
        for de in range(-1, 2):
            if dp == 0 and de == 0:
                continue
            other = total[halo + dp:halo + dp + core, halo + de:halo + de + core]
            if dp > 0 or (dp == 0 and de > 0):
                is_seed &= seed > other
            else:
                is_seed &= seed >= other

    sums, records = {}, []
    for phi, eta in zip(*np.nonzero(is_seed)):
        key = (int(eta), int(phi))
        sums[key] = tuple(int(array[phi, eta]) for array in (c3, north, south, cluster, window, isolation))
        et = min(int(cluster[phi, eta]), ET_MAX)
        record = et | int(eta) << 14 | int(phi) << 18 | int(iso[phi, eta]) << 22 | int(side[phi, eta]) << 23
        slot = (int(phi) // 2) * (core // 2) + int(eta) // 2
        records.append((-et, slot, record))
    records.sort()
    return sums, [record for _, _, record in records[:4]]


def tau_words(records):
    words = [0, 0]
    for rank, record in enumerate(records):
        words[rank // 2] |= record << (24 * (rank % 2))
    return words


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()
    try:
        core, tau_built, configs, tau_params, crossings = read_dump(args.dump)
    except (OSError, ValueError) as error:
        print(f"tau_window_check: FAILED, {error}")
        return 1
    if tau_built != 1:
        print("tau_window_check: FAILED, the dump is not from a build with the tau finder")
        return 1
    grid = core + 8

    checked = seeds = sum_failures = frame_failures = 0
    ties = isolated = saturated = 0
    largest_window = 0
    for number, crossing in enumerate(crossings):
        found = usable(crossing, configs, grid)
        if found is None:
            continue
        config, raw = found
        epoch = (crossing["out0"][0] >> 32) & 0xFF
        seed_thr, iso_floor, iso_ratio = tau_params[epoch]
        _, _, total, flags = calibrate(raw, config)
        expected, records = find_taus(total, flags, core, seed_thr, iso_floor, iso_ratio)
        bcn = (crossing["out0"][0] >> 40) & 0xFFF
        checked += 1
        seeds += len(expected)
        for eta, phi in expected:
            c3, north, south, cluster, window, isolation = expected[(eta, phi)]
            largest_window = max(largest_window, window)
            ties += north == south
            saturated += cluster > ET_MAX
            isolated += isolation <= iso_floor or isolation * 128 <= cluster * iso_ratio

        model = crossing["model"]
        if model != expected:
            sum_failures += 1
            if sum_failures <= 10:
                print(f"crossing {number} (BCN {bcn}): model tau sums differ (C3, N, S, C, W, I by eta, phi)")
                for key in sorted(set(expected) | set(model or {})):
                    want, seen = expected.get(key), (model or {}).get(key)
                    if want != seen:
                        print(f"  {key}: NumPy {want}, model {seen}")

        want = tau_words(records)
        seen = [crossing["out0"][7], crossing["out1"][7]]
        if seen != want:
            frame_failures += 1
            if frame_failures <= 10:
                print(f"crossing {number} (BCN {bcn}): word 7 differs")
                print(f"  expected {want[0]:012x} {want[1]:012x}")
                print(f"  seen     {seen[0]:012x} {seen[1]:012x}")

    print(f"tau_window_check: {checked} crossings, {seeds} tau seeds, largest 7x7 sum {largest_window}")
    print(f"tau_window_check: {ties} strip ties, {isolated} isolated, {saturated} with C past {ET_MAX}")
    if checked == 0 or seeds == 0:
        print("tau_window_check: FAILED, the dump holds no configured crossing with a tau seed")
        return 1
    if sum_failures or frame_failures:
        print(f"tau_window_check: FAILED, model sums differ in {sum_failures} crossings, "
              f"word 7 in {frame_failures}")
        return 1
    print("tau_window_check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
