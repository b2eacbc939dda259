#!/usr/bin/env python3
"""Coverage runs of the top-level tests and the report of their merged data."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from run_tests import parse_manifest  # noqa: E402

TARGET = 90.0
BINARY = re.compile(r"build/tb-(\w+)/Vdct_tb")


def write_manifest(args):
    """Every top-level test of the manifest, pointed at the coverage builds."""
    tests = [test for test in parse_manifest(args.manifest) if BINARY.search(test["command"])]
    if not tests:
        print("coverage: the manifest lists no top-level test")
        return 1
    lines = []
    for test in tests:
        data = f"{args.data_dir}/{test['name']}.dat"
        command = BINARY.sub(lambda match: f"build/cov-{match.group(1)}/Vdct_tb +coverage={data}",
                             test["command"], count=1)
        command = command.replace("build/tb-", "build/cov-")
        fields = [test["name"], command]
        if test["known_issue"]:
            fields.append(f"known-issue: {test['known_issue']}")
        fields.append(f"timeout: {test['timeout']}")
        lines.append(" | ".join(fields))
    Path(args.output).write_text("\n".join(lines) + "\n")
    return 0


KINDS = ("file", "ifndef-synthesis", "function", "return-arm", "arm")


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 3 or fields[0] not in KINDS or not fields[2].strip():
            raise ValueError(f"{path}:{number}: expected 'kind<TAB>pattern<TAB>reason', kind one of {', '.join(KINDS)}")
        rule = {"kind": fields[0], "pattern": fields[1], "reason": fields[2].strip(), "points": 0, "functions": ()}
        if fields[0] in ("function", "return-arm"):
            pattern, _, names = fields[1].partition(":")
            if not names:
                raise ValueError(f"{path}:{number}: expected 'file pattern:function[,function]'")
            rule["pattern"] = pattern
            rule["functions"] = tuple(name.strip() for name in names.split(","))
            rule["found"] = set()
        elif fields[0] == "arm":
            pattern, _, rest = fields[1].partition(":")
            text, _, arm = rest.rpartition(":")
            if not text or not arm:
                raise ValueError(f"{path}:{number}: expected 'file pattern:statement text:arm'")
            rule["pattern"] = pattern
            rule["functions"] = (text.strip(),)
            rule["arm"] = arm.strip()
            rule["found"] = set()
        rules.append(rule)
    return rules


def function_lines(path, names):
    """Lines of each named function of a source file, from its header to endfunction."""
    lines = {}
    current = None
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        match = re.match(r"\s*function\b.*?(\w+)\s*\(", text)
        if current is None and match and match.group(1) in names:
            current = match.group(1)
            lines[current] = set()
        if current is not None:
            lines[current].add(number)
            if re.match(r"\s*endfunction\b", text):
                current = None
    return lines


def ends_in_return(path, statements):
    """True when the last line of an arm's statement range is a return statement."""
    last = re.findall(r"(\d+)(?:-(\d+))?$", statements)
    if not last:
        return False
    line = int(last[0][1] or last[0][0])
    text = Path(path).read_text().splitlines()
    return 0 < line <= len(text) and re.match(r"\s*return\b", text[line - 1]) is not None


def simulation_only_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks of a source file."""
    lines = set()
    depth = 0
    inside = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        word = text.strip()
        if word.startswith("`ifdef") or word.startswith("`ifndef"):
            depth += 1
            if word.split()[:2] == ["`ifndef", "SYNTHESIS"] and not inside:
                inside = depth
        elif word.startswith("`endif"):
            if inside == depth:
                inside = 0
                lines.add(number)
            depth -= 1
        if inside:
            lines.add(number)
    return lines


def parse_data(path):
    """Points of a Verilator coverage data file as (attributes, count)."""
    points = []
    for number, raw in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and raw.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse '{raw[:80]}'")
        attributes = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                attributes[key] = value
        if not {"f", "l", "t"} <= attributes.keys():
            raise ValueError(f"{path}:{number}: point without file, line or type")
        points.append((attributes, int(match.group(2))))
    if not points:
        raise ValueError(f"{path}: no coverage points")
    return points


def report(args):
    tests = parse_manifest(args.manifest)
    failures = []
    data = []
    for test in tests:
        path = Path(args.data_dir) / f"{test['name']}.dat"
        if path.is_file():
            data.append(str(path))
        elif test["known_issue"]:
            print(f"coverage: no data from {test['name']} (known issue: {test['known_issue']})")
        else:
            failures.append(f"no coverage data from {test['name']} ({path})")
    if not data:
        failures.append("no coverage data at all")
        return finish(failures)

    merged = Path(args.data_dir).parent / "merged.dat"
    result = subprocess.run(["verilator_coverage", "--write", str(merged), *data],
                            capture_output=True, text=True)
    if result.returncode != 0 or not merged.is_file():
        failures.append(f"verilator_coverage failed: {(result.stdout + result.stderr).strip()[:300]}")
        return finish(failures)
    try:
        points = parse_data(merged)
        rules = read_exclusions(args.exclusions)
    except (OSError, ValueError) as error:
        failures.append(str(error))
        return finish(failures)

    # Points of one source place are merged over instances and builds
    places = defaultdict(int)
    covers = defaultdict(int)
    sim_only = {}
    bodies = {}
    texts = {}
    excluded_places = set()
    excluded_counts = defaultdict(int)
    for attributes, count in points:
        source = attributes["f"]
        if attributes["t"] == "user":
            name = attributes.get("o") or attributes.get("h", "?").split(".")[-1]
            name = name.replace("__DOT__", ".")
            covers[(source, int(attributes["l"]), name)] += count
            continue
        excluded = None
        line = int(attributes["l"])
        for rule in rules:
            if not fnmatch.fnmatch(source, rule["pattern"]):
                continue
            if rule["kind"] == "file":
                excluded = rule
            elif rule["kind"] == "ifndef-synthesis":
                if source not in sim_only:
                    sim_only[source] = simulation_only_lines(source) if Path(source).is_file() else set()
                if line in sim_only[source]:
                    excluded = rule
            elif rule["kind"] == "arm" and Path(source).is_file():
                if source not in texts:
                    texts[source] = [text.strip() for text in Path(source).read_text().splitlines()]
                statement = rule["functions"][0]
                if statement in texts[source]:
                    rule["found"].add(statement)
                if 0 < line <= len(texts[source]) and texts[source][line - 1] == statement \
                        and attributes.get("o") == rule["arm"]:
                    excluded = rule
            elif Path(source).is_file():
                if (source, rule["functions"]) not in bodies:
                    bodies[(source, rule["functions"])] = function_lines(source, rule["functions"])
                for name, body in bodies[(source, rule["functions"])].items():
                    rule["found"].add(name)
                    if line in body and (rule["kind"] == "function" or (
                            attributes.get("o") != "block" and ends_in_return(source, attributes.get("S", "")))):
                        excluded = rule
            if excluded:
                break
        key = (source, line, attributes.get("n", ""), attributes["t"], attributes.get("o", ""))
        if excluded:
            if key not in excluded_places:
                excluded_places.add(key)
                excluded["points"] += 1
            if excluded["functions"]:
                excluded_counts[(id(excluded), key)] += count
            continue
        places[key] += count

    kinds = ("line", "branch")
    per_file = defaultdict(lambda: {kind: [0, 0] for kind in kinds})
    for (source, _line, _column, kind, _what), count in places.items():
        if kind not in kinds:
            continue
        per_file[source][kind][0] += 1
        per_file[source][kind][1] += count > 0

    def percent(total, hit):
        return 100.0 * hit / total if total else 100.0

    print(f"{'file':36} {'lines':>15} {'branches':>15}")
    totals = {kind: [0, 0] for kind in kinds}
    for source in sorted(per_file):
        row = per_file[source]
        cells = []
        for kind in kinds:
            total, hit = row[kind]
            totals[kind][0] += total
            totals[kind][1] += hit
            cells.append(f"{hit:>5}/{total:<5} {percent(total, hit):5.1f}%")
        print(f"{source:36} {cells[0]} {cells[1]}")
    line_total, line_hit = totals["line"]
    branch_total, branch_hit = totals["branch"]
    both = percent(line_total + branch_total, line_hit + branch_hit)
    print(f"{'total':36} {line_hit:>5}/{line_total:<5} {percent(line_total, line_hit):5.1f}% "
          f"{branch_hit:>5}/{branch_total:<5} {percent(branch_total, branch_hit):5.1f}%")
    print(f"coverage: lines {percent(line_total, line_hit):.1f}%, branches {percent(branch_total, branch_hit):.1f}%, "
          f"together {both:.1f}% of {line_total + branch_total} points, target {TARGET:.0f}% "
          f"({len(data)} data files)")
    for rule in rules:
        pattern = rule["pattern"] + (":" + ",".join(rule["functions"]) if rule["functions"] else "")
        if rule["kind"] == "arm":
            pattern += ":" + rule["arm"]
        print(f"excluded {rule['points']:5} points  {rule['kind']} {pattern}: {rule['reason']}")
        # A function exclusion must still name real code, and its points must
        # still be dead, or the reason no longer holds
        if rule["functions"]:
            missing = sorted(set(rule["functions"]) - rule["found"])
            if missing:
                failures.append(f"exclusion {pattern} names code that has no points: {', '.join(missing)}")
            hit = sum(1 for (rule_id, _key), count in excluded_counts.items() if rule_id == id(rule) and count)
            if hit:
                failures.append(f"exclusion {pattern} drops {hit} points that were hit, so its reason no longer holds")

    missed = 0
    for (source, line, name), count in sorted(covers.items()):
        state = "hit   " if count else "MISSED"
        missed += count == 0
        print(f"cover {state} {count:8}  {name}  ({source}:{line})")
    print(f"cover points: {len(covers) - missed} of {len(covers)} hit")

    if line_total == 0 or branch_total == 0:
        failures.append("no line or branch points in the data")
    if percent(line_total, line_hit) < TARGET:
        failures.append(f"line coverage {percent(line_total, line_hit):.1f}% is under {TARGET:.0f}%")
    if percent(branch_total, branch_hit) < TARGET:
        failures.append(f"branch coverage {percent(branch_total, branch_hit):.1f}% is under {TARGET:.0f}%")
    if not covers:
        failures.append("no cover points in the data")
    if missed:
        failures.append(f"{missed} cover points missed")
    return finish(failures)


def finish(failures):
    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'FAILED' if failures else 'passed'}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    manifest = commands.add_parser("manifest", help="write the manifest of the coverage runs")
    manifest.add_argument("manifest")
    manifest.add_argument("--output", required=True)
    manifest.add_argument("--data-dir", required=True)
    summary = commands.add_parser("report", help="merge the data and report it per file")
    summary.add_argument("manifest", help="the manifest of the coverage runs")
    summary.add_argument("--data-dir", required=True)
    summary.add_argument("--exclusions", required=True)
    args = parser.parse_args()
    try:
        return write_manifest(args) if args.command == "manifest" else report(args)
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1


if __name__ == "__main__":
    sys.exit(main())
