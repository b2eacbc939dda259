#!/usr/bin/env python3
"""Run the tests named in a manifest and print one summary line."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time
from pathlib import Path

DEFAULT_TIMEOUT = 600
TESTBENCH = re.compile(r"build/tb-\w+/Vdct_tb")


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


def run_test(test, log_dir):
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
            return False, f"cannot start ({error})", log_path, 0.0
        try:
            code = process.wait(timeout=test["timeout"])
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"timed out after {test['timeout']} s", log_path, \
                time.monotonic() - start
    elapsed = time.monotonic() - start
    if code < 0:
        return False, f"killed by signal {-code}", log_path, elapsed
    if code != 0:
        return False, f"exit code {code}", log_path, elapsed
    return True, "", log_path, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("manifest")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--log-dir", default="build/test")
    parser.add_argument("--only", nargs="*", help="run only these tests")
    parser.add_argument("--coverage-dir",
                        help="every top-level testbench writes its coverage data here, one file per test")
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

    log_dir = Path(args.log_dir)
    log_dir.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_test, test, log_dir) for test in tests]
        results = [future.result() for future in futures]

    passed = failed = known_failing = 0
    for test, (ok, reason, log_path, elapsed) in zip(tests, results):
        if ok:
            passed += 1
            note = " (listed as a known issue, now passing)" if test["known_issue"] else ""
            print(f"PASS  {test['name']}  {elapsed:.1f} s{note}")
        elif test["known_issue"]:
            known_failing += 1
            print(f"KNOWN {test['name']}  {reason}, known issue: {test['known_issue']}"
                  f"  log: {log_path}")
        else:
            failed += 1
            print(f"FAIL  {test['name']}  {reason}  log: {log_path}")

    print(f"known issues: {known_failing} failing as listed in README")
    print(f"test: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
