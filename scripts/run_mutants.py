#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : apply each mutant to a copy and run its test
# =============================================================================
"""Runs every row of dv/mutants/mutants.tsv against its unit tests.

CI runs the unit tests on the unmutated tree before this script, so a kill
here always stands against a passing baseline.

Each mutant is applied to a copy of the tree under build/mutants/<id>/ and
its test is run there. A mutant is killed only when its test builds and then
fails. A build error, a missing line or a wall-clock time-out is reported as
such and never counts as a kill. Survivors fail the run unless listed in
dv/mutants/waivers.txt with a reason.

A test named top_<name> runs the top-level test <name> of the test lists on
the reduced build, which takes longer to build than a unit. Row ids given on
the command line limit the run to those rows, and MUTANT_JOBS sets how many
rows run at once.

Every copy builds with the flags of the baseline build of its test, which
the Makefile sets per test, so the compiler cache shared through CCACHE_DIR
serves every object that the mutated module leaves unchanged.
"""
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
WORK = ROOT / "build" / "mutants"
TIMEOUT = 1800
TOP_TIMEOUT = 2400
BUILD_JOBS = 2

def load_rows():
    lines = [line for line in (ROOT / "dv/mutants/mutants.tsv").read_text().splitlines()
             if not line.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, line.split("\t"))) for line in lines[1:] if line.strip()]


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in ("rtl", "dv", "syn", "scripts", "Makefile"):
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, target / name)
        else:
            shutil.copy(source, target / name)


def apply(row, target):
    path = target / row["file"]
    lines = path.read_text().splitlines()
    wanted = int(row["line"]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda candidate: abs(candidate - wanted))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines) + "\n")
    return True


def run_test(directory, test):
    top = test.startswith("top_")
    try:
        result = subprocess.run(["make", "-s", test, "JOBS=" + str(BUILD_JOBS)], cwd=directory,
                                capture_output=True, text=True, timeout=TOP_TIMEOUT if top else TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout"
    binary = directory / "build" / ("tb" if top else test) / "Vtb"
    if not binary.exists():
        return "build-error"
    return "pass" if result.returncode == 0 else "fail"


def run_row(row):
    start = time.monotonic()
    identifier, verdict = judge_row(row)
    return identifier, verdict, round(time.monotonic() - start)


def judge_row(row):
    target = WORK / row["id"]
    copy_tree(target)
    if not apply(row, target):
        return row["id"], "line-gone"
    verdicts = []
    for test in row["test"].split():
        verdicts.append(run_test(target, test))
        if verdicts[-1] == "fail":
            break
    if "build-error" in verdicts:
        return row["id"], "build-error"
    if "fail" in verdicts:
        return row["id"], "killed"
    if "timeout" in verdicts:
        return row["id"], "timeout"
    return row["id"], "survived"


def main():
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    rows = load_rows()
    if len(sys.argv) > 1:
        rows = [row for row in rows if row["id"] in sys.argv[1:]]
    waivers = {}
    waiver_file = ROOT / "dv/mutants/waivers.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waivers[key] = reason
    jobs = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    results = {}
    seconds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for identifier, verdict, elapsed in pool.map(run_row, rows):
            results[identifier] = verdict
            seconds[identifier] = elapsed
    bad = 0
    for row in rows:
        verdict = results[row["id"]]
        note = ""
        if verdict in ("survived", "timeout") and row["id"] in waivers:
            note = " (waived: " + waivers[row["id"]] + ")"
        elif verdict != "killed":
            bad += 1
        print(f"{row['id']}  {verdict:12s} {seconds[row['id']]:5d} s  {row['file']}:{row['line']}  "
              f"{row['test']}{note}")
    killed = sum(1 for verdict in results.values() if verdict == "killed")
    print(f"{killed} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
