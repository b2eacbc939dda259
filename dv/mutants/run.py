#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run the test that must catch it."""

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "scripts"))
from run_tests import COSTS, read_costs, wait_with_usage  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "class", "file", "line", "test", "old", "new", "waiver"]
MAX_WAIVERS = 2
EQUIVALENT = "equivalent:"


def read_table():
    rows = []
    for number, text in enumerate(TABLE.read_text().splitlines(), 1):
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"run: {TABLE.name} line {number} has {len(fields)} columns, not {len(COLUMNS)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def child_environment():
    # The outer make must not hand its job server or flags to the builds in the copies.
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    env.setdefault("TMPDIR", "/tmp")
    return env


def run(command, cwd, log, timeout, cpu=None):
    """Run a shell command in its own process group. Returns (exit code or None on time-out, seconds).
    The CPU seconds of the command and its children are added to cpu[0] if cpu is given."""
    start = time.monotonic()
    with open(log, "a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        process = subprocess.Popen(["bash", "-c", command], cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=child_environment(), start_new_session=True)
        code, seconds = wait_with_usage(process, timeout)
    if cpu is not None:
        cpu[0] += seconds
    return code, time.monotonic() - start


def test_command(copy, test):
    """The test's command and its own wall-clock limit from dv/tests.list, if it names one."""
    for text in (copy / "dv/tests.list").read_text().splitlines():
        fields = [field.strip() for field in text.split("|")]
        if not text.startswith("#") and len(fields) > 1 and fields[0] == test:
            limits = [int(field.split(":", 1)[1]) for field in fields[2:] if re.fullmatch(r"timeout:\s*\d+", field)]
            return fields[1], (limits[0] if limits else None)
    return None, None


def build_command(copy, command, jobs):
    """The make call that builds what a test command runs, or None if it cannot be told."""
    binary = re.search(r"build/test-unit/[\w/-]+/V\w+", command)
    if binary:
        return f"make -s --no-print-directory JOBS={jobs} {binary.group()}"
    # A top-level test builds only the testbench it runs, so a mutant on a CORE 8
    # test costs one CORE 8 build.
    testbench = re.search(r"build/tb-\w+/Vdct_tb", command)
    if testbench:
        return f"make -s --no-print-directory JOBS={jobs} {testbench.group()}"
    words = shlex.split(command)
    if not words or words[0] != "make":
        return None
    settings = [word for word in words[1:] if "=" in word and not word.startswith("-")]
    targets = [word for word in words[1:] if "=" not in word and not word.startswith("-")]

    # A make test target builds its prerequisites, so those are the build.
    database = subprocess.run(["make", "-pq", *settings, *targets], cwd=copy, capture_output=True, text=True,
                              env=child_environment()).stdout
    prerequisites = []
    for target in targets:
        match = re.search(rf"^{re.escape(target)}:(?!=)(.*)$", database, re.M)
        if not match:
            return None
        prerequisites += match.group(1).split("|")[0].split()
    if not prerequisites:
        return None
    return "make -s --no-print-directory " + " ".join(settings + prerequisites)


def prepare(copy, row):
    """Copy the tree and apply the row. Returns a note, or raises ValueError for a stale row."""
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copy2(ROOT / "Makefile", copy / "Makefile")
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("__pycache__"))
    if row is None:
        return ""

    path = copy / row["file"]
    if not path.exists():
        raise ValueError(f"{row['file']} is gone")
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    note = ""
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            raise ValueError(f"old text not on line {row['line']} and found {len(matches)} times elsewhere")
        index = matches[0]
        note = f"line moved to {index + 1}"
    text = lines[index]
    indent = text[: len(text) - len(text.lstrip())]
    ending = "\n" if text.endswith("\n") else ""
    if row["new"] == row["old"]:
        raise ValueError("new text equals old text")
    lines[index] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return note


def prove(copy, row, jobs, timeout, cpu):
    """Run the row's eqy proof of the copy against the product RTL. Returns (passed, detail)."""
    template = ROOT / "dv/mutants/equivalence" / f"{row['id']}.eqy"
    if not template.exists():
        return False, f"no proof dv/mutants/equivalence/{template.name}"
    script = copy / f"{row['id']}.eqy"
    script.write_text(template.read_text().replace("@GOLD@", str(ROOT / "rtl")).replace("@GATE@", str(copy / "rtl")))
    log = copy / "eqy.log"
    code, seconds = run(f"eqy -f -j {jobs} -d eqy {script.name}", copy, log, timeout, cpu)
    text = log.read_text(errors="replace")
    if code == 0 and "DONE (PASS, rc=0)" in text:
        return True, f"eqy proved it equivalent in {seconds:.0f} s"
    return False, "eqy did not prove it equivalent" + (" in time" if code is None else "")


def excerpt(log):
    text = Path(log).read_text(errors="replace").splitlines()
    for line in text:
        if re.search(r"ERROR|%Error|FAIL|Assertion|mismatch", line):
            return line.strip()[:160]
    return text[-1].strip()[:160] if text else ""


BASELINE_BUILD = threading.Lock()
TEST_RESULTS = ROOT / "build/test/results.tsv"


def passed_in_make_test(test):
    """True if the last make test passed the entry and no file of the tree changed after that run began."""
    if not TEST_RESULTS.exists():
        return False
    lines = TEST_RESULTS.read_text().splitlines()
    if not lines or not lines[0].startswith("# started "):
        return False
    started = float(lines[0].split()[2])
    sources = [ROOT / "Makefile"] + [path for folder in ("rtl", "dv", "sw") for path in (ROOT / folder).rglob("*")]
    if any(path.is_file() and "__pycache__" not in path.parts and path.stat().st_mtime >= started
           for path in sources):
        return False
    return any(line.split("\t")[:2] == [test, "PASS"] for line in lines[1:])


def execute_baseline(logs, test, args, result):
    if logs.exists():
        shutil.rmtree(logs)
    logs.mkdir(parents=True)
    # The unchanged tree is what make test has just run, so its verdict stands
    # for the baseline and the test is not run a second time.
    if passed_in_make_test(test):
        result.update(status="PASS", detail="passed in make test on this tree")
        return result
    command, limit = test_command(ROOT, test)
    build = command and build_command(ROOT, command, args.baseline_build_jobs)
    if not command or not build:
        result.update(status="ERROR", detail=f"no test {test} in dv/tests.list, or no build step for it")
        return result
    with BASELINE_BUILD:
        code, result["build"] = run(build, ROOT, logs / "build.log", args.build_timeout, result["cpu"])
    if code != 0:
        result.update(status="BUILD-TIMEOUT" if code is None else "NO-BUILD", detail=excerpt(logs / "build.log"))
        return result
    timeout = max(args.timeout, limit or 0)
    code, result["time"] = run(command, ROOT, logs / "test.log", timeout, result["cpu"])
    if code is None:
        result.update(status="TIMEOUT", detail=f"no result in {timeout} s")
    else:
        result.update(status="PASS" if code == 0 else "FAIL", detail=excerpt(logs / "test.log"))
    return result


def execute(job, args):
    name, row, test = job
    copy = WORK / name
    result = {"name": name, "row": row, "test": test, "note": "", "build": 0.0, "time": 0.0, "cpu": [0.0],
              "detail": ""}
    if row is None:
        # The unchanged tree is the product itself, so its builds are shared with
        # make test. Its builds run one at a time because they share build/.
        return execute_baseline(copy, test, args, result)
    try:
        result["note"] = prepare(copy, row)
    except ValueError as error:
        result.update(status="STALE", detail=str(error))
        return result

    command, limit = test_command(copy, test)
    build = command and build_command(copy, command, args.build_jobs)
    if not command or not build:
        result.update(status="ERROR", detail=f"no test {test} in dv/tests.list, or no build step for it")
        return result

    proof = None
    if row is not None and row["waiver"].startswith(EQUIVALENT):
        proof = prove(copy, row, args.prove_jobs, args.prove_timeout, result["cpu"])

    build_log = copy / "build.log"
    test_log = copy / "test.log"
    code, result["build"] = run(build, copy, build_log, args.build_timeout, result["cpu"])
    if code != 0:
        status = "BUILD-TIMEOUT" if code is None else "NO-BUILD"
        result.update(status=status, detail=excerpt(build_log))
        return result

    timeout = max(args.timeout, limit or 0)
    code, result["time"] = run(command, copy, test_log, timeout, result["cpu"])
    if code is None:
        result.update(status="TIMEOUT", detail=f"no result in {timeout} s")
    elif row is None:
        result.update(status="PASS" if code == 0 else "FAIL", detail=excerpt(test_log))
    else:
        result.update(status="SURVIVED" if code == 0 else "KILLED", detail=excerpt(test_log))
        if proof and code == 0:
            result.update(status="EQUIVALENT" if proof[0] else "UNPROVED", detail=proof[1])
        elif proof:
            result["detail"] += f" (marked equivalent, {proof[1]})"
    if not args.keep:
        for folder in ("build", "obj_dir", "eqy"):
            shutil.rmtree(copy / folder, ignore_errors=True)
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids to run, all rows if none")
    parser.add_argument("--jobs", type=int, default=6, help="mutants built and run at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs inside one build")
    parser.add_argument("--baseline-build-jobs", type=int, default=None,
                        help="compile jobs of the unchanged tree's builds; the JOBS of make test, because "
                             "Verilator generates and compiles everything again when its options change")
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock limit of one test run, seconds")
    parser.add_argument("--build-timeout", type=int, default=1200, help="wall-clock limit of one build, seconds")
    parser.add_argument("--prove-jobs", type=int, default=4, help="eqy jobs for one equivalence proof")
    parser.add_argument("--prove-timeout", type=int, default=900, help="wall-clock limit of one proof, seconds")
    parser.add_argument("--no-baseline", action="store_true", help="skip the runs of the unchanged tree")
    parser.add_argument("--keep", action="store_true", help="keep the build products of every copy")
    args = parser.parse_args()
    if args.baseline_build_jobs is None:
        args.baseline_build_jobs = args.build_jobs

    rows = read_table()
    waived = [row for row in rows if row["waiver"].strip() and not row["waiver"].startswith(EQUIVALENT)]
    problems = []
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
    known = {row["id"] for row in rows}
    unknown = [name for name in args.ids if name not in known]
    if unknown:
        sys.exit(f"run: no mutant {' '.join(unknown)} in the table")
    selected = [row for row in rows if not args.ids or row["id"] in args.ids]

    # Every test runs on the unchanged tree too, so that a test that already fails kills nothing.
    # Rows with a proof go first, because eqy takes longest, and then the rows of the
    # longest tests, so that the last jobs to finish are short ones.
    costs = read_costs(COSTS)
    selected.sort(key=lambda row: (not row["waiver"].startswith(EQUIVALENT), -costs.get(row["test"], 0.0)))
    jobs = [(row["id"], row, row["test"]) for row in selected]
    if not args.no_baseline:
        tests = sorted({row["test"] for row in selected}, key=lambda test: -costs.get(test, 0.0))
        jobs = [(f"baseline-{test}", None, test) for test in tests] + jobs

    WORK.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda job: execute(job, args), jobs))
    elapsed = time.monotonic() - start

    # Report
    counts = {}
    with open(WORK / "results.tsv", "w") as table:
        table.write("id\ttest\tstatus\tbuild_s\ttest_s\tcpu_s\tdetail\n")
        for result in results:
            row = result["row"]
            status = result["status"]
            counts[status] = counts.get(status, 0) + 1
            where = f"{row['file']}:{row['line']}" if row else "unchanged tree"
            note = f" ({result['note']})" if result["note"] else ""
            print(f"{result['name']:22} {status:9} {result['test']:12} {where}{note}  "
                  f"build {result['build']:.0f} s, test {result['time']:.0f} s, CPU {result['cpu'][0]:.0f} s")
            if result["detail"]:
                print(f"{'':22} {result['detail']}")
            table.write(f"{result['name']}\t{result['test']}\t{status}\t{result['build']:.0f}\t"
                        f"{result['time']:.0f}\t{result['cpu'][0]:.0f}\t{result['detail']}\n")
            if row is None and status != "PASS":
                problems.append(f"{result['test']} does not pass on the unchanged tree ({status})")
            elif row is not None and status == "SURVIVED" and not row["waiver"].strip():
                problems.append(f"{row['id']} survived")
            elif row is not None and status in ("NO-BUILD", "STALE"):
                problems.append(f"{row['id']} is {status}, so its row must leave the table")
            elif row is not None and status == "UNPROVED":
                problems.append(f"{row['id']} survived and {result['detail']}")
            elif row is not None and status not in ("KILLED", "SURVIVED", "EQUIVALENT"):
                problems.append(f"{row['id']} has no result ({status})")

    mutants = [result for result in results if result["row"] is not None]
    killed = sum(result["status"] == "KILLED" for result in mutants)
    survived = sum(result["status"] == "SURVIVED" for result in mutants)
    equivalent = sum(result["status"] == "EQUIVALENT" for result in mutants)
    waived_survivors = sum(result["status"] == "SURVIVED" and result["row"]["waiver"].strip() != ""
                           for result in mutants)
    other = len(mutants) - killed - survived - equivalent
    print(f"mutants: {len(mutants)} run, {killed} killed, {equivalent} proved equivalent, {survived} survived "
          f"({waived_survivors} waived), {other} without a result, in {elapsed / 60:.1f} min, "
          f"CPU {sum(result['cpu'][0] for result in results):.0f} s")
    for problem in problems:
        print(f"mutants: {problem}")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
