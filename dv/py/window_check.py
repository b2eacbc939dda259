#!/usr/bin/env python3
"""Check the 9x9 jet window sums of a dct_top testbench dump with NumPy."""

import argparse
import sys

try:
    import numpy as np
except ImportError:
    print("window_check: FAILED, numpy is not installed")
    sys.exit(1)


def data_bits(words):
    value = 0
    for index, word in enumerate(words):
        value |= (word & (0x3FFFFFFF if index == 6 else 0xFFFFFFFF)) << (32 * index)
    return value


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Config:
    """Tables and parameters of one commit, from the dump."""

    def __init__(self, core, cal_rows, jet_rows, params):
        grid = core + 8
        positions = grid * grid // 32
        self.params = params
        self.ped = np.zeros((2, grid, grid), dtype=np.int64)
        self.gain = np.zeros((2, grid, grid), dtype=np.int64)
        self.thr = np.zeros((2, grid, grid), dtype=np.int64)
        for row, words in cal_rows.items():
            bits = data_bits(words)
            position, sram_row = row % positions, row // positions
            phi = (grid // 8) * sram_row + position // (grid // 4)
            for slot in range(4):
                eta = 4 * (position % (grid // 4)) + slot
                for layer in range(2):
                    lsb = 54 * slot + 27 * layer
                    self.ped[layer, phi, eta] = field(bits, lsb, 8)
                    self.gain[layer, phi, eta] = field(bits, lsb + 8, 9)
                    self.thr[layer, phi, eta] = field(bits, lsb + 17, 10)
        self.jet_gain = np.zeros((core, 64), dtype=np.int64)
        self.jet_offset = np.zeros((core, 64), dtype=np.int64)
        for row, words in jet_rows.items():
            bits = data_bits(words)
            for entry in range(8):
                eta, code = row // 8, 8 * (row % 8) + entry
                self.jet_gain[eta, code] = field(bits, 27 * entry, 11)
                offset = field(bits, 27 * entry + 11, 10)
                self.jet_offset[eta, code] = offset - 1024 if offset & 0x200 else offset

    def param(self, name):
        names = ["epoch", "eg_seed_thr", "eg_he_ratio", "eg_iso_ratio", "jet_seed_thr", "pu_factor",
                 "sum_tower_thr", "ht_thr", "phi_offset"]
        return self.params[names.index(name)]


def read_dump(path):
    """Return (core, egm, configs by epoch, list of crossings)."""
    core, egm = 16, 1
    configs = {}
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
                core, egm = int(parts[1]), int(parts[3])
            elif kind == "cal":
                cal_rows[int(parts[1])] = [int(word, 16) for word in parts[2:9]]
            elif kind == "jet":
                jet_rows[int(parts[1])] = [int(word, 16) for word in parts[2:9]]
            elif kind == "param":
                params = [int(word, 16) for word in parts[1:10]]
                configs[params[0]] = Config(core, cal_rows, jet_rows, params)
                cal_rows, jet_rows = {}, {}
            elif kind == "frame":
                current = {"raw": None}
                crossings.append(current)
            elif kind == "raw":
                current["raw"] = np.array([int(word, 16) for word in parts[1:]], dtype=np.int64)
            elif kind in ("out0", "out1"):
                current[kind] = [int(word, 16) for word in parts[1:10]]
    return core, egm, configs, crossings


def payload(words):
    value = 0
    for k in range(6):
        value |= words[1 + k] << (64 * k)
    return value


def calibrate(raw, config):
    """Calibrated ECAL, HCAL, total ET and flags, each grid x grid."""
    layers = []
    for layer in range(2):
        x = (raw >> (10 * layer)) & 0x3FF
        d = np.maximum(0, x - config.ped[layer])
        y = np.minimum((d * config.gain[layer] + 64) >> 7, 1023)
        y = np.where(y < config.thr[layer], 0, y)
        y = np.where(x == 1023, 1023, y)
        layers.append(y)
    return layers[0], layers[1], layers[0] + layers[1], (raw >> 20) & 3


def usable(crossing, configs, grid):
    """Configured crossings with a dump of their input and no table error."""
    if crossing["raw"] is None or "out0" not in crossing:
        return None
    header = crossing["out0"][0]
    if not header & 1 or header & 2:
        return None
    config = configs.get((header >> 32) & 0xFF)
    if config is None:
        return None
    raw = crossing["raw"].reshape(grid, grid).copy()
    lane_bad = payload(crossing["out1"]) & ((1 << 36) - 1)
    patches = grid // 4
    for lane in range(grid * grid // 16):
        if lane_bad >> lane & 1:
            phi, eta = 4 * (lane // patches), 4 * (lane % patches)
            raw[phi:phi + 4, eta:eta + 4] = 0
    return config, raw


def find_jets(total, config, core):
    """Every jet of the crossing: (ET, core eta, core phi, slot), window sums in float64."""
    grid = core + 8
    t = total.astype(np.float64)
    windows = np.lib.stride_tricks.sliding_window_view(t, (9, 9))  # [phi0, eta0, dp, de]
    jets = []
    seed_thr = config.param("jet_seed_thr")
    factor = config.param("pu_factor")
    for phi in range(4, 4 + core):
        for eta in range(4, 4 + core):
            seed = total[phi, eta]
            if seed <= 0 or seed < seed_thr:
                continue
            window = total[phi - 4:phi + 5, eta - 4:eta + 5]
            ok = True
            for dp in range(-4, 5):
                for de in range(-4, 5):
                    if dp == 0 and de == 0:
                        continue
                    other = window[dp + 4, de + 4]
                    strict = dp > 0 or (dp == 0 and de > 0)
                    if (strict and not seed > other) or (not strict and not seed >= other):
                        ok = False
                        break
                if not ok:
                    break
            if not ok:
                continue
            window_sum = windows[phi - 4, eta - 4].sum()

            def strip(p0, p1, e0, e1):
                if p0 < 0 or p1 > grid or e0 < 0 or e1 > grid:
                    return None
                return t[p0:p1, e0:e1].sum()

            north = strip(phi + 5, phi + 6, eta - 4, eta + 5)
            south = strip(phi - 5, phi - 4, eta - 4, eta + 5)
            east = strip(phi - 4, phi + 5, eta + 5, eta + 6)
            west = strip(phi - 4, phi + 5, eta - 5, eta - 4)
            north, south = (south if north is None else north), (north if south is None else south)
            east, west = (west if east is None else east), (east if west is None else west)
            strips = [north, south, east, west]
            pu = int(sum(strips) - max(strips))
            pileup = (pu * factor + 16) >> 5
            et = max(0, int(window_sum) - pileup)
            code = min(63, et >> 4)
            e, p = eta - 4, phi - 4
            cal = ((et * int(config.jet_gain[e, code]) + 128) >> 8) + int(config.jet_offset[e, code])
            cal = min(max(cal, 0), 65535)
            if cal > 0:
                jets.append((cal, e, p, (p // 4) * (core // 4) + e // 4, window_sum))
    return jets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump")
    args = parser.parse_args()
    core, _, configs, crossings = read_dump(args.dump)
    grid = core + 8

    checked = jets_checked = failures = 0
    worst = 0
    largest_window = 0.0
    for number, crossing in enumerate(crossings):
        found = usable(crossing, configs, grid)
        if found is None:
            continue
        config, raw = found
        _, _, total, _ = calibrate(raw, config)
        expected = sorted(find_jets(total, config, core), key=lambda jet: (-jet[0], jet[3]))[:12]
        words = payload(crossing["out0"])
        seen = []
        for rank in range(12):
            entry = field(words, 24 * rank, 24)
            if entry & 0xFFFF:
                seen.append((entry & 0xFFFF, field(entry, 16, 4), field(entry, 20, 4)))
        want = [(jet[0], jet[1], jet[2]) for jet in expected]
        checked += 1
        jets_checked += len(want)
        for jet in expected:
            largest_window = max(largest_window, jet[4])
        if len(seen) != len(want):
            worst = max(worst, 1 << 16)
        for a, b in zip(seen, want):
            worst = max(worst, abs(a[0] - b[0]) if a[1:] == b[1:] else 1 << 16)
        if seen != want:
            failures += 1
            if failures <= 10:
                print(f"crossing {number} (BCN {(crossing['out0'][0] >> 40) & 0xFFF}): jets differ")
                print(f"  expected {want}")
                print(f"  seen     {seen}")

    print(f"window_check: {checked} crossings, {jets_checked} jets, largest 9x9 sum {largest_window:.0f}")
    print(f"window_check: worst jet ET difference {worst if worst < 1 << 16 else 'position or count'}")
    if checked == 0 or jets_checked == 0:
        print("window_check: FAILED, the dump holds no configured crossing with jets")
        return 1
    if failures:
        print(f"window_check: FAILED, {failures} crossings differ")
        return 1
    print("window_check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
