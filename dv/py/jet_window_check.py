#!/usr/bin/env python3
"""Check the jet finder's 9x9 sums and pile-up strips against NumPy window sums."""

import sys

try:
    import numpy as np
    from numpy.lib.stride_tricks import sliding_window_view
except ImportError:
    print("FAIL numpy is not installed")
    sys.exit(1)

HALO = 4
NAMES = ("raw", "north", "south", "east", "west")


def read_dump(path):
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    if not lines or lines[0][0] != "core":
        raise ValueError(f"{path}: no core line")
    core = int(lines[0][1])
    grid_size = core + 2 * HALO
    crossings = []
    index = 1
    while index < len(lines):
        if lines[index][0] != "crossing":
            raise ValueError(f"{path}: expected a crossing at record line {index}")
        name = " ".join(lines[index][1:])
        index += 1
        maps = {}
        for label, size in (("grid", grid_size),) + tuple((n, core) for n in NAMES):
            if lines[index] != [label]:
                raise ValueError(f"{path}: expected {label} in crossing {name}")
            rows = lines[index + 1:index + 1 + size]
            maps[label] = np.array(rows, dtype=np.int64)
            if maps[label].shape != (size, size):
                raise ValueError(f"{path}: {label} of crossing {name} is not {size} x {size}")
            index += 1 + size
        crossings.append((name, maps))
    return core, crossings


def expected_sums(core, grid):
    # Rows are phi and columns eta; core tower (p, e) sits at grid (p + 4, e + 4).
    size = core + 2 * HALO
    raw = sliding_window_view(grid, (9, 9)).sum(axis=(2, 3))
    eta_strips = sliding_window_view(grid, 9, axis=1).sum(axis=2)   # [phi][eta - 4]
    phi_strips = sliding_window_view(grid, 9, axis=0).sum(axis=2)   # [phi - 4][eta]
    phi = np.arange(core)[:, None] + HALO
    eta = np.arange(core)[None, :] + HALO
    eta_index = np.broadcast_to(eta - HALO, (core, core))
    phi_index = np.broadcast_to(phi - HALO, (core, core))

    def strip_rows(rows):
        return eta_strips[np.clip(rows, 0, size - 1), eta_index]

    def strip_cols(cols):
        return phi_strips[phi_index, np.clip(cols, 0, size - 1)]

    north_row = np.broadcast_to(phi + 5, (core, core))
    south_row = np.broadcast_to(phi - 5, (core, core))
    east_col = np.broadcast_to(eta + 5, (core, core))
    west_col = np.broadcast_to(eta - 5, (core, core))
    north, south = strip_rows(north_row), strip_rows(south_row)
    east, west = strip_cols(east_col), strip_cols(west_col)
    # A strip off the grid takes the opposite strip.
    north_out, south_out = north_row >= size, south_row < 0
    east_out, west_out = east_col >= size, west_col < 0
    north, south = np.where(north_out, south, north), np.where(south_out, north, south)
    east, west = np.where(east_out, west, east), np.where(west_out, east, west)
    return {"raw": raw, "north": north, "south": south, "east": east, "west": west}


def main():
    if len(sys.argv) != 2:
        print("usage: jet_window_check.py WINDOW_SUM_DUMP")
        return 1
    try:
        core, crossings = read_dump(sys.argv[1])
    except (OSError, ValueError) as error:
        print(f"FAIL {error}")
        return 1
    checked = 0
    mismatches = 0
    for name, maps in crossings:
        expected = expected_sums(core, maps["grid"])
        for label in NAMES:
            difference = np.argwhere(expected[label] != maps[label])
            checked += expected[label].size
            mismatches += len(difference)
            for phi, eta in difference[:5]:
                print(f"crossing {name} {label} at core phi {phi} eta {eta}: "
                      f"unit {maps[label][phi, eta]}, NumPy {expected[label][phi, eta]}")
    if not crossings:
        print("FAIL no crossings in the dump")
        return 1
    verdict = "PASS" if mismatches == 0 else "FAIL"
    print(f"{verdict} CORE {core}: {len(crossings)} crossings, {checked} sums, "
          f"{mismatches} mismatches")
    return 0 if mismatches == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
