#!/usr/bin/env python3
"""Run the tests named in a manifest and print one summary line."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

DEFAULT_TIMEOUT = 600
TESTBENCH = re.compile(r"build/tb-\w+/Vdct_tb")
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


def run_test(test, log_dir):
    """Returns (passed, reason, log path, wall seconds, CPU seconds)."""
    log_path = log_dir / f"{test['name']}.log"
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {test['command']}\n")
        log.flush()
        try:
            process = subprocess.Popen(["bash", "-c", test["command"]], stdout=log,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        except OSError as error:
            return False, f"cannot start ({error})", log_path, 0.0, 0.0
        code, cpu = wait_with_usage(process, test["timeout"])
    elapsed = time.monotonic() - start
    if code is None:
        return False, f"timed out after {test['timeout']} s", log_path, elapsed, cpu
    if code < 0:
        return False, f"killed by signal {-code}", log_path, elapsed, cpu
    if code != 0:
        return False, f"exit code {code}", log_path, elapsed, cpu
    return True, "", log_path, elapsed, cpu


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
    order = sorted(range(len(tests)), key=lambda index: -costs.get(tests[index]["name"], longest + 1))

    log_dir = Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    started = time.time()
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {index: pool.submit(run_test, tests[index], log_dir) for index in order}
        results = [futures[index].result() for index in range(len(tests))]
    elapsed_all = time.monotonic() - start
    write_results(log_dir / "results.tsv", started, tests, results)
    if args.write_costs:
        write_costs(args.write_costs, tests, results)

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
    print(f"time: {elapsed_all:.0f} s, CPU {cpu_all:.0f} s in {len(tests)} entries on {max(1, args.jobs)} jobs")
    print(f"known issues: {known_failing} failing as listed in README")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
