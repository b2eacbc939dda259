#!/usr/bin/env python3
"""Check the layout reports of make pnr and print the figures of every unit."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    pass


def read_json(path, keys):
    if not path.is_file():
        raise Missing(f"missing {path}")
    data = json.loads(path.read_text())
    for key in keys:
        if key not in data:
            raise Missing(f"no {key} in {path}")
    return data


def read_corners(path):
    """Worst paths per check and corner, and unrouted nets, from corner_report.tcl."""
    if not path.is_file():
        raise Missing(f"missing {path}")
    paths = {}
    unrouted = None
    pattern = re.compile(r"(setup|hold) (\w+) slack (\S+) start (\S+) end (\S+) levels (\d+)$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            check, corner, slack, start, end, levels = match.groups()
            paths[(check, corner)] = {"slack": float(slack), "start": start, "end": end, "levels": int(levels)}
        elif line.startswith("unrouted_nets "):
            unrouted = int(line.split()[1])
        elif line.strip():
            raise Missing(f"unparsed line in {path}: {line}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (check, corner) not in paths:
                raise Missing(f"no {check} path at corner {corner} in {path}")
    if unrouted is None:
        raise Missing(f"no unrouted net count in {path}")
    return paths, unrouted


def port_delay_gaps(sdc_path, verilog_path):
    """Ports of the routed unit that lack a -min or a -max input or output delay."""
    for path in (sdc_path, verilog_path):
        if not path.is_file():
            raise Missing(f"missing {path}")
    ports = {"input": [], "output": []}
    declaration = re.compile(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?([^\s;]+)\s*;")
    for line in verilog_path.read_text().splitlines():
        if line.startswith("endmodule"):
            break
        match = declaration.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            if msb is None:
                ports[direction].append(name)
            else:
                low, high = sorted((int(msb), int(lsb)))
                ports[direction].extend(f"{name}[{bit}]" for bit in range(low, high + 1))
    if not ports["input"] or not ports["output"]:
        raise Missing(f"no port declarations in {verilog_path}")

    clocks = set()
    delays = {"input": {}, "output": {}}
    setting = re.compile(r"set_(input|output)_delay\s.*\s-(min|max)\s.*\[get_ports \{([^}]*)\}\]\s*$")
    for line in sdc_path.read_text().splitlines():
        if line.startswith("create_clock"):
            clocks.update(re.findall(r"\[get_ports \{([^}]*)\}\]", line))
        match = setting.match(line)
        if match:
            direction, min_max, names = match.groups()
            for name in names.split():
                delays[direction].setdefault(name, set()).add(min_max)
    if not clocks:
        raise Missing(f"no clock in {sdc_path}")

    gaps = []
    for direction in ("input", "output"):
        for name in ports[direction]:
            if name in clocks:
                continue
            for min_max in ("min", "max"):
                if min_max not in delays[direction].get(name, set()):
                    gaps.append(f"{name} ({direction}, -{min_max})")
    return gaps


def clock_period(path):
    """Period in ps of the one clock that an SDC creates, literal or from a set variable."""
    if not path.is_file():
        raise Missing(f"missing {path}")
    text = path.read_text()
    periods = re.findall(r"^create_clock\s.*-period\s+(\S+)", text, re.M)
    if len(periods) != 1:
        raise Missing(f"{len(periods)} create_clock periods in {path}, expected 1")
    period = periods[0]
    if period.startswith("$"):
        value = re.search(rf"^set {re.escape(period[1:])}\s+(\S+)\s*$", text, re.M)
        if not value:
            raise Missing(f"no value of {period} in {path}")
        period = value.group(1)
    try:
        return float(period)
    except ValueError:
        raise Missing(f"unparsed clock period {period} in {path}") from None


def time_and_memory(path):
    """Wall-clock hours and peak memory in GB of the layout, from GNU time -v."""
    if not path.is_file():
        raise Missing(f"missing {path}")
    text = path.read_text()
    memory = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
    if not memory:
        raise Missing(f"no peak memory in {path}")
    wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): ([\d:.]+)", text)
    if not wall:
        raise Missing(f"no wall-clock time in {path}")
    seconds = 0.0
    for part in wall.group(1).split(":"):
        seconds = seconds * 60 + float(part)
    return seconds / 3600, int(memory.group(1)) / 1024 / 1024


def check_unit(build, name, max_cells, period):
    unit = build / name
    cells_file = unit / "cells"
    if not cells_file.is_file():
        raise Missing(f"not synthesized ({cells_file} missing)")
    synth_cells = int(cells_file.read_text().split()[0])
    if synth_cells > max_cells:
        return None, [f"{synth_cells} cells after synthesis, over {max_cells}, not laid out"]

    logs = unit / "logs" / "asap7" / name / "base"
    reports = unit / "reports" / "asap7" / name / "base"
    finish = read_json(logs / "6_report.json",
                       ["finish__design__instance__count__stdcell", "finish__design__instance__area"])
    route = read_json(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    paths, unrouted = read_corners(reports / "6_dct_corners.rpt")
    results = unit / "results" / "asap7" / name / "base"
    gaps = port_delay_gaps(results / "6_final.sdc", results / "6_final.v")
    # corner_report.tcl times the routed design against 6_final.sdc, which the
    # flow wrote from the SDC of its own run, so that period is the slack's.
    timed_period = clock_period(results / "6_final.sdc")
    hours, memory = time_and_memory(unit / "time.log")
    figures = {
        "synth_cells": synth_cells,
        "cells": finish["finish__design__instance__count__stdcell"],
        "area": finish["finish__design__instance__area"],
        "period": timed_period,
        "drc": route["detailedroute__route__drc_errors"],
        "unrouted": unrouted,
        "paths": paths,
        "hours": hours,
        "memory": memory,
    }

    failures = []
    if abs(timed_period - period) > 0.01:
        failures.append(f"timed at a clock period of {timed_period:g} ps, the SDC now sets {period:g} ps")
    if gaps:
        failures.append(f"{len(gaps)} port delays missing, first {', '.join(gaps[:4])}")
    if figures["drc"] != 0:
        failures.append(f"{figures['drc']} router DRC violations")
    if unrouted != 0:
        failures.append(f"{unrouted} unrouted nets")
    for (check, corner), path in sorted(paths.items()):
        if path["slack"] < 0:
            failures.append(f"{check} slack {path['slack']:.1f} ps at {corner}: {path['start']} to "
                            f"{path['end']}, {path['levels']} logic levels")
    return figures, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="build/pnr folder")
    parser.add_argument("--sdc", type=Path, required=True, help="SDC of the layout units")
    parser.add_argument("--max-cells", type=int, default=40000)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        period = clock_period(args.sdc)
    except Missing as problem:
        print(f"pnr: {problem}")
        return 1

    header = ("unit", "synth", "placed", "area um2", "clock ps", "setup WC", "hold WC", "setup BC", "hold BC", "DRC",
              "unrouted", "hours", "peak GB", "result")
    print("{:<20} {:>7} {:>7} {:>9} {:>8} {:>9} {:>8} {:>9} {:>8} {:>5} {:>8} {:>5} {:>7}  {}".format(*header))
    failed = 0
    details = []
    for name in args.units:
        try:
            figures, failures = check_unit(args.build, name, args.max_cells, period)
        except (Missing, ValueError) as problem:
            figures, failures = None, [str(problem)]
        if figures:
            slacks = [figures["paths"][(check, corner)]["slack"] for corner in CORNERS for check in ("setup", "hold")]
            print("{:<20} {:>7} {:>7} {:>9.0f} {:>8g} {:>9.1f} {:>8.1f} {:>9.1f} {:>8.1f} {:>5} {:>8} {:>5.2f} {:>7.1f}  {}".format(
                name, figures["synth_cells"], figures["cells"], figures["area"], figures["period"], *slacks, figures["drc"],
                figures["unrouted"], figures["hours"], figures["memory"], "FAIL" if failures else "pass"))
        else:
            print(f"{name:<20} {'-':>7} {'-':>7} {'-':>9} {'-':>8} {'-':>9} {'-':>8} {'-':>9} {'-':>8} {'-':>5} {'-':>8} {'-':>5} "
                  f"{'-':>7}  FAIL")
        if failures:
            failed += 1
            details.extend(f"{name}: {failure}" for failure in failures)

    for line in details:
        print(line)
    print(f"pnr: {len(args.units) - failed} of {len(args.units)} units pass at {period:g} ps")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
