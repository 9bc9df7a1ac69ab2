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
dv/mutants/waivers.txt with a reason, and more than two waived survivors
(those not proved equivalent with eqy) fail it too.

A test named top_<name> runs the top-level test <name> of the test lists on
the reduced build, which takes longer to build than a unit. Row ids given on
the command line limit the run to those rows, and MUTANT_JOBS sets how many
rows run at once.

Every copy builds with the flags of the baseline build of its test, which
the Makefile sets per test, so the compiler cache shared through CCACHE_DIR
serves every object that the mutated module leaves unchanged.

Each test runs with +stop_first, which the unit tests that honour it read as
"stop at the first failing check". A unit with dv/unit/<unit>/mutant_flags
first runs its reduced environment (make unit_<unit>_mutant), whose baseline
this script builds and runs on the unmutated tree before the rows, and runs
the whole unit test only on a mutant that the reduced environment leaves
alive.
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
TIMEOUT = 3600
TOP_TIMEOUT = 2400
MAX_WAIVED = 2
PROVED = "equivalent, proved with eqy"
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


PLUSARGS = "PLUSARGS=+stop_first"


def reduced(test):
    """The reduced-environment target of a unit test, or None."""
    if not test.startswith("unit_"):
        return None
    if not (ROOT / "dv/unit" / test[len("unit_"):] / "mutant_flags").exists():
        return None
    return test + "_mutant"


def binary_of(directory, target):
    if target.startswith("top_"):
        return directory / "build" / "tb" / "Vtb"
    if target.endswith("_mutant"):
        return directory / "build" / "mutant" / target[: -len("_mutant")] / "Vtb"
    return directory / "build" / target / "Vtb"


def make(directory, target, extra=()):
    top = target.startswith("top_")
    try:
        result = subprocess.run(["make", "-s", target, "JOBS=" + str(BUILD_JOBS), *extra],
                                cwd=directory, capture_output=True, text=True,
                                timeout=TOP_TIMEOUT if top else TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout"
    if not binary_of(directory, target).exists():
        return "build-error"
    return "pass" if result.returncode == 0 else "fail"


def stages(tests):
    """The row's tests, each in its reduced environment where it has one, then
    the whole tests that have one."""
    return [reduced(test) or test for test in tests] + [test for test in tests if reduced(test)]


def cost(row):
    """Rows that take longest start first, so that none is left alone at the end."""
    tests = row["test"].split()
    if any(test.startswith("top_") for test in tests):
        return 0
    if any(reduced(test) for test in tests):
        return 1
    return 2


def run_row(row):
    start = time.monotonic()
    identifier, verdict = judge_row(row)
    # A copy with its builds takes about 250 MB, so the copy of a killed row
    # is removed and only the others are kept to be looked at.
    if verdict == "killed":
        shutil.rmtree(WORK / row["id"], ignore_errors=True)
    return identifier, verdict, round(time.monotonic() - start)


def judge_row(row):
    target = WORK / row["id"]
    copy_tree(target)
    if not apply(row, target):
        return row["id"], "line-gone"
    verdicts = []
    for name in stages(row["test"].split()):
        verdicts.append(make(target, name, [PLUSARGS]))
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
        unknown = set(sys.argv[1:]) - {row["id"] for row in rows}
        if unknown:
            sys.exit(f"run_mutants: no row {' '.join(sorted(unknown))} in the mutant table")
        rows = [row for row in rows if row["id"] in sys.argv[1:]]
    waivers = {}
    waiver_file = ROOT / "dv/mutants/waivers.txt"
    if waiver_file.exists():
        for line in waiver_file.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                waivers[key] = reason
    jobs = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    # the passing baseline of every reduced environment the rows use
    for small in sorted({reduced(test) for row in rows for test in row["test"].split()} - {None}):
        start = time.monotonic()
        verdict = make(ROOT, small)
        print(f"baseline {small}: {verdict} ({round(time.monotonic() - start)} s)", flush=True)
        if verdict != "pass":
            print(f"the baseline {small} does not pass, so no row can be judged")
            sys.exit(1)
    results = {}
    seconds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run_row, row) for row in sorted(rows, key=cost)]
        for future in concurrent.futures.as_completed(futures):
            identifier, verdict, elapsed = future.result()
            results[identifier] = verdict
            seconds[identifier] = elapsed
            print(f"done {identifier} {verdict} {elapsed} s", flush=True)
    # a survivor proved equivalent is not a waiver; at most two others are
    bad = 0
    waived = 0
    for row in rows:
        verdict = results[row["id"]]
        note = ""
        reason = waivers.get(row["id"])
        if verdict == "survived" and reason and reason.startswith(PROVED):
            note = " (" + reason + ")"
        elif verdict in ("survived", "timeout") and reason:
            note = " (waived: " + reason + ")"
            waived += 1
        elif verdict != "killed":
            bad += 1
        print(f"{row['id']}  {verdict:12s} {seconds[row['id']]:5d} s  {row['file']}:{row['line']}  "
              f"{row['test']}{note}")
    killed = sum(1 for verdict in results.values() if verdict == "killed")
    if waived > MAX_WAIVED:
        print(f"{waived} rows waived, more than {MAX_WAIVED}")
        bad += 1
    print(f"{killed} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
