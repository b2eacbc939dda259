#!/usr/bin/env python3
"""Run the tests named in a manifest and print one summary line."""

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

DEFAULT_TIMEOUT = 600
BUILD_TIMEOUT = 2400
MAX_BUILDS = 3
TESTBENCH = re.compile(r"build/tb-\w+/Vdct_tb")
BINARY = re.compile(r"build/(?:tb-\w+/Vdct_tb|test-unit/[\w/]+/V\w+)")
COSTS = Path(__file__).resolve().parents[1] / "test_costs.tsv"


def parse_manifest(path):
    # Lines are: name | command [| known-issue: reason] [| timeout: seconds]
    tests = []
    names = set()
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) < 2 or not fields[0] or not fields[1]:
            raise ValueError(f"{path}:{number}: expected 'name | command'")
        test = {"name": fields[0], "command": fields[1], "known_issue": None,
                "timeout": DEFAULT_TIMEOUT}
        for option in fields[2:]:
            key, _, value = option.partition(":")
            key, value = key.strip(), value.strip()
            if key == "known-issue" and value:
                test["known_issue"] = value
            elif key == "timeout" and value.isdigit():
                test["timeout"] = int(value)
            else:
                raise ValueError(f"{path}:{number}: cannot parse '{option}'")
        if test["name"] in names:
            raise ValueError(f"{path}:{number}: test '{test['name']}' listed twice")
        names.add(test["name"])
        tests.append(test)
    return tests


def with_coverage(command, name, data_dir):
    """The command with a coverage data file given to its top-level testbench, if it runs one."""
    data = Path(data_dir) / f"{name}.dat"
    return TESTBENCH.sub(lambda match: f"{match.group()} +coverage={data}", command, count=1)


def wait_with_usage(process, timeout):
    """Wait for the process and return (exit code or None on time-out, CPU seconds of it and its children)."""
    timed_out = threading.Event()

    def kill():
        timed_out.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, kill)
    timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if timed_out.is_set() else process.returncode), cpu


def run_command(command, log_path, timeout):
    """Returns (passed, reason, log path, wall seconds, CPU seconds)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        try:
            process = subprocess.Popen(["bash", "-c", command], stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        except OSError as error:
            return False, f"cannot start ({error})", log_path, 0.0, 0.0
        code, cpu = wait_with_usage(process, timeout)
    elapsed = time.monotonic() - start
    if code is None:
        return False, f"timed out after {timeout} s", log_path, elapsed, cpu
    if code < 0:
        return False, f"killed by signal {-code}", log_path, elapsed, cpu
    if code != 0:
        return False, f"exit code {code}", log_path, elapsed, cpu
    return True, "", log_path, elapsed, cpu


def run_test(test, log_dir):
    return run_command(test["command"], log_dir / f"{test['name']}.log", test["timeout"])


def run_all(tests, order, costs, build, jobs, log_dir):
    """Results of the tests and of the builds of the binaries that they run, if a build command is given.

    A free worker takes the next build, those whose tests cost most first, and
    otherwise the longest test whose binaries are built. At most three builds
    run at once, because each one compiles with JOBS processes of its own."""
    needs = [sorted(set(BINARY.findall(test["command"]))) if build else [] for test in tests]
    weight = {}
    for index, binaries in enumerate(needs):
        for binary in binaries:
            weight[binary] = weight.get(binary, 0.0) + costs(index)
    pending_builds = sorted(weight, key=lambda binary: -weight[binary])
    pending_tests = list(order)
    building = [0]
    built = {}
    build_results = {}
    results = [None] * len(tests)
    condition = threading.Condition()
    build_dir = log_dir / "builds"
    if pending_builds:
        build_dir.mkdir(parents=True, exist_ok=True)

    def take():
        if pending_builds and building[0] < min(jobs, MAX_BUILDS):
            building[0] += 1
            return "build", pending_builds.pop(0)
        for position, index in enumerate(pending_tests):
            if all(binary in built for binary in needs[index]):
                return "test", pending_tests.pop(position)
        return None

    def worker():
        while True:
            with condition:
                item = take()
                while item is None:
                    if not pending_tests:
                        return
                    condition.wait()
                    item = take()
            kind, key = item
            if kind == "build":
                log_path = build_dir / (key.replace("/", "_") + ".log")
                result = run_command(f"{build} {key}", log_path, BUILD_TIMEOUT)
                with condition:
                    building[0] -= 1
                    build_results[key] = result
                    built[key] = result[0]
                    condition.notify_all()
                continue
            failed = [binary for binary in needs[key] if not built[binary]]
            if failed:
                log_path = log_dir / f"{tests[key]['name']}.log"
                reason = f"{failed[0]} did not build, log: {build_results[failed[0]][2]}"
                log_path.write_text(f"$ {tests[key]['command']}\n{reason}\n")
                result = (False, reason, log_path, 0.0, 0.0)
            else:
                result = run_test(tests[key], log_dir)
            with condition:
                results[key] = result
                condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results, build_results


def read_costs(path):
    """CPU seconds of each entry in an earlier run, from a list written by --write-costs."""
    costs = {}
    if not path.exists():
        return costs
    for text in path.read_text().splitlines():
        fields = text.split("\t")
        if text.startswith("#") or len(fields) != 2:
            continue
        try:
            costs[fields[0]] = float(fields[1])
        except ValueError:
            continue
    return costs


def write_results(path, started, tests, results):
    """Verdict, wall and CPU seconds of every entry, after the wall-clock time at which the run started."""
    lines = [f"# started {started:.3f}"]
    for test, (ok, reason, _, elapsed, cpu) in zip(tests, results):
        lines.append(f"{test['name']}\t{'PASS' if ok else 'FAIL'}\t{elapsed:.1f}\t{cpu:.1f}")
    Path(path).write_text("\n".join(lines) + "\n")


def write_costs(path, tests, results):
    lines = ["# CPU seconds of each entry of dv/tests.list, written by",
             "# dv/scripts/run_tests.py --write-costs. It only sets the order in which",
             "# the entries start, longest first."]
    for test, result in sorted(zip(tests, results), key=lambda pair: -pair[1][4]):
        lines.append(f"{test['name']}\t{result[4]:.1f}")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("manifest")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--log-dir", default="build/test")
    parser.add_argument("--only", nargs="*", help="run only these tests")
    parser.add_argument("--coverage-dir",
                        help="every top-level testbench writes its coverage data here, one file per test")
    parser.add_argument("--costs", default=str(COSTS),
                        help="CPU seconds of each entry from an earlier run, to start the longest first")
    parser.add_argument("--write-costs", help="write the CPU seconds of each entry of this run here")
    parser.add_argument("--build", help="command that builds a binary named after it, for every binary that "
                                        "the entries run, so that the tests of a binary start once it is built")
    args = parser.parse_args()

    try:
        tests = parse_manifest(args.manifest)
    except (OSError, ValueError) as error:
        print(f"run_tests: {error}")
        print("test: 0 passed, 1 failed")
        return 1
    if args.only:
        unknown = set(args.only) - {test["name"] for test in tests}
        if unknown:
            print(f"run_tests: not in the manifest: {' '.join(sorted(unknown))}")
            print("test: 0 passed, 1 failed")
            return 1
        tests = [test for test in tests if test["name"] in args.only]
    if not tests:
        print("run_tests: the manifest lists no tests")
        print("test: 0 passed, 1 failed")
        return 1

    if args.coverage_dir:
        Path(args.coverage_dir).mkdir(parents=True, exist_ok=True)
        for test in tests:
            test["command"] = with_coverage(test["command"], test["name"], args.coverage_dir)

    # Longest first, so that the last entries to finish are short ones and every
    # job stays busy to the end. An entry without a cost is new and may be long,
    # so it counts as the longest.
    costs = read_costs(Path(args.costs))
    longest = max(costs.values(), default=0.0)

    def cost(index):
        return costs.get(tests[index]["name"], longest + 1)

    order = sorted(range(len(tests)), key=lambda index: -cost(index))

    log_dir = Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    started = time.time()
    start = time.monotonic()
    results, build_results = run_all(tests, order, cost, args.build, args.jobs, log_dir)
    elapsed_all = time.monotonic() - start
    write_results(log_dir / "results.tsv", started, tests, results)
    if args.write_costs:
        write_costs(args.write_costs, tests, results)

    for binary, (ok, reason, log_path, elapsed, cpu) in build_results.items():
        if ok:
            print(f"BUILD {binary}  {elapsed:.1f} s, CPU {cpu:.1f} s")
            continue
        print(f"FAIL  {binary}  {reason} ({elapsed:.1f} s, CPU {cpu:.1f} s)  log: {log_path}")
        for line in Path(log_path).read_text(errors="replace").splitlines()[-20:]:
            print(f"      {line}")

    passed = failed = known_failing = 0
    for test, (ok, reason, log_path, elapsed, cpu) in zip(tests, results):
        if ok:
            passed += 1
            note = " (listed as a known issue, now passing)" if test["known_issue"] else ""
            print(f"PASS  {test['name']}  {elapsed:.1f} s, CPU {cpu:.1f} s{note}")
        elif test["known_issue"]:
            known_failing += 1
            print(f"KNOWN {test['name']}  {reason}, known issue: {test['known_issue']}"
                  f"  log: {log_path}")
        else:
            failed += 1
            print(f"FAIL  {test['name']}  {reason} ({elapsed:.1f} s, CPU {cpu:.1f} s)  log: {log_path}")

    cpu_all = sum(result[4] for result in results)
    cpu_builds = sum(result[4] for result in build_results.values())
    builds = f" and {len(build_results)} builds (CPU {cpu_builds:.0f} s)" if build_results else ""
    print(f"time: {elapsed_all:.0f} s, CPU {cpu_all:.0f} s in {len(tests)} entries{builds} on {max(1, args.jobs)} jobs")
    print(f"known issues: {known_failing} failing as listed in README")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
