#!/usr/bin/env python3
# =============================================================================
# coverage.py : run the test list for coverage and check it
# =============================================================================
"""Usage: coverage.py [--merge-only] BINARY LIST OUTDIR [JOBS]

Runs every test of LIST on the coverage build, merges the data of rtl/ into
an lcov file, prints the line and branch percentages, the files below the
target and the count of every cover point, and fails when a figure is below
its target or a cover point has a bin not reached, unless the miss has a line
in dv/tb/known_failures.txt (coverage_lines, coverage_branches, cover_C<n>).
With --merge-only the tests are not run and the data already in OUTDIR is
checked again. The tests of LIST named in the known failures are not run,
because a test that fails writes no coverage data.
"""

import os
import re
import subprocess
import sys
import time
from collections import OrderedDict

KNOWN_FILE = "dv/tb/known_failures.txt"
TARGET = 90.0
COVER_POINTS = 18

# Whole files left out of the figures, each with its reason.
REMOVED_FILES = OrderedDict(
    [
        ("rtl/mem/fakeram7_64x256.sv", "behavioural model of the SRAM macro, not taped out"),
        ("rtl/mem/fakeram7_256x256.sv", "behavioural model of the SRAM macro, not taped out"),
    ]
)

# Code left out of the figures inside a kept file, each span with its reason.
# A span runs from the first line matching its start pattern to the first
# line at or after it matching its end pattern. A file name of "*" applies
# the span to every file.
CONSTANT = "constant function, evaluated at elaboration only"
EXCLUDED_CODE = [
    ("rtl/canc/apd_ffir.sv", r"function automatic longint sign_bias\(", r"endfunction", CONSTANT),
    ("rtl/fext/apd_fext_path.sv", r"function automatic path_t row_bias\(", r"endfunction", CONSTANT),
    ("rtl/mon/apd_mon_detect.sv", r"function automatic poly_t (poly_mulmod|poly_power|ref_mask)\(",
     r"endfunction", CONSTANT),
    ("rtl/pkg/apd_pkg.sv",
     r"function automatic int (store_lanes|store_groups|echo_coef_w|next_coef_w|canc_coef_w|canc_psum_w)\(",
     r"endfunction", CONSTANT),
    ("rtl/rx/apd_ffe.sv", r"function automatic int sum_w\(", r"endfunction", CONSTANT),
    ("*", r"^\s*property\s", r"endproperty", "concurrent assertion declaration, a check and not logic"),
]


def known_failures():
    known = {}
    if os.path.isfile(KNOWN_FILE):
        with open(KNOWN_FILE) as handle:
            for line in handle:
                parts = line.rstrip("\n").split(" | ")
                if parts[0] and not parts[0].startswith("#"):
                    known[parts[0].strip()] = parts[-1] if len(parts) > 1 else ""
    return known


def test_names(list_file):
    names = []
    with open(list_file) as handle:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#"):
                names.append(fields[0])
    return names


def runnable_list(list_file, known, out):
    """Writes the lines of LIST_FILE whose test is not a known failure."""
    with open(list_file) as handle, open(out, "w") as kept:
        for line in handle:
            fields = line.split()
            if fields and not fields[0].startswith("#") and fields[0] in known:
                print("skipped  %s (known failure, it would write no coverage data)" % fields[0])
                continue
            kept.write(line)
    return out


def run(command, **kwargs):
    print("+ " + " ".join(command), flush=True)
    return subprocess.run(command, **kwargs)


def excluded_lines(name):
    """Line numbers of NAME inside the spans of EXCLUDED_CODE, with a report."""
    lines = set()
    spans = []
    try:
        with open(name) as handle:
            source = handle.read().split("\n")
    except OSError:
        return lines, spans
    for file_name, start, end, reason in EXCLUDED_CODE:
        if file_name not in ("*", name):
            continue
        number = 0
        while number < len(source):
            if re.search(start, source[number]):
                last = number
                while last < len(source) and not re.search(end, source[last]):
                    last += 1
                lines.update(range(number + 1, last + 2))
                spans.append((number + 1, last + 1, reason))
                number = last
            number += 1
    return lines, spans


def exclude_code(info, out):
    """Writes INFO without the DA and BRDA records of the excluded spans."""
    result = []
    name = None
    skip = set()
    counts = [0, 0, 0, 0]
    report = []
    with open(info) as handle:
        for line in handle:
            text = line.rstrip("\n")
            if text.startswith("SF:"):
                name = text[3:]
                skip, spans = excluded_lines(name)
                report += ["%s %d-%d: %s" % (name, first, last, reason) for first, last, reason in spans]
                counts = [0, 0, 0, 0]
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                if int(number) in skip:
                    continue
                counts[0] += 1
                counts[1] += int(count) > 0
            elif text.startswith("BRDA:"):
                fields = text[5:].split(",")
                if int(fields[0]) in skip:
                    continue
                counts[2] += 1
                counts[3] += fields[3] not in ("-", "0")
            elif text.startswith(("LF:", "LH:", "BRF:", "BRH:")):
                continue
            elif text == "end_of_record":
                result += ["LF:%d" % counts[0], "LH:%d" % counts[1], "BRF:%d" % counts[2],
                           "BRH:%d" % counts[3]]
            result.append(text)
    with open(out, "w") as handle:
        handle.write("\n".join(result) + "\n")
    return report


def lcov_summary(info):
    result = run(
        ["lcov", "--rc", "branch_coverage=1", "--summary", info, "--ignore-errors", "source"],
        capture_output=True,
        text=True,
    )
    text = result.stdout + result.stderr
    figures = {}
    for kind in ("lines", "branches"):
        match = re.search(r"^\s*%s\.*:\s*([0-9.]+)%%\s*\((\d+) of (\d+)" % kind, text, re.M)
        if match:
            figures[kind] = (float(match.group(1)), int(match.group(2)), int(match.group(3)))
    if result.returncode != 0 or len(figures) != 2:
        print(text)
        return None
    return figures


def per_file(info):
    files = OrderedDict()
    name = None
    with open(info) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                name = line[3:]
                files[name] = [0, 0, 0, 0]
            elif line.startswith("DA:") and name:
                count = line.split(",")[1]
                files[name][1] += 1
                files[name][0] += int(count) > 0
            elif line.startswith("BRDA:") and name:
                count = line.split(",")[3]
                files[name][3] += 1
                files[name][2] += count not in ("-", "0")
    return files


def cover_points(data_files):
    """Sums the covergroup bins of every data file by point and bin name."""
    bins = {}
    key_re = re.compile(r"\x01h\x02([^\x01']*)")
    type_re = re.compile(r"\x01t\x02covergroup")
    for data in data_files:
        with open(data, encoding="latin-1") as handle:
            for line in handle:
                if not line.startswith("C '") or not type_re.search(line):
                    continue
                match = key_re.search(line)
                if not match:
                    continue
                key = match.group(1)
                point = re.match(r"cg_c(\d+)", key)
                if not point:
                    continue
                count = int(line.rsplit(" ", 1)[1])
                name = key.split(".", 1)[1]
                bins.setdefault(int(point.group(1)), {})
                bins[int(point.group(1))][name] = bins[int(point.group(1))].get(name, 0) + count
    return bins


def main():
    args = sys.argv[1:]
    merge_only = bool(args) and args[0] == "--merge-only"
    if merge_only:
        args = args[1:]
    if len(args) < 3:
        print(__doc__)
        return 2
    binary, list_file, outdir = args[:3]
    jobs = args[3] if len(args) > 3 else "1"
    data_dir = os.path.join(outdir, "data")
    log_dir = os.path.join(outdir, "logs")
    os.makedirs(data_dir, exist_ok=True)
    os.makedirs(log_dir, exist_ok=True)
    known = known_failures()
    failures = []

    # tests
    start = time.time()
    if merge_only:
        print("merge only: the tests are not run")
    else:
        env = dict(os.environ, COVERAGE_DIR=data_dir)
        runnable = runnable_list(list_file, known, os.path.join(outdir, "tests.txt"))
        tests = run(["scripts/run_tests.sh", binary, runnable, log_dir, jobs], env=env)
        if tests.returncode != 0:
            failures.append("the test run failed")
    run_secs = int(time.time() - start)

    # data files
    data_files = []
    for name in test_names(list_file):
        data = os.path.join(data_dir, name + ".dat")
        if os.path.isfile(data) and os.path.getsize(data) > 0:
            data_files.append(data)
        elif name in known:
            print("no data  %s (known failure, not run)" % name)
        else:
            print("MISSING  %s: no coverage data in %s" % (name, data))
            failures.append("coverage data of %s missing" % name)
    if not data_files:
        print("FAIL coverage: no coverage data")
        return 1

    # merge and extract rtl/
    all_info = os.path.join(outdir, "all.info")
    rtl_info = os.path.join(outdir, "rtl.info")
    kept_info = os.path.join(outdir, "rtl_kept.info")
    steps = [
        ["verilator_coverage", "--write-info", all_info] + data_files,
        ["lcov", "--rc", "branch_coverage=1", "--extract", all_info, "rtl/*", "-o", rtl_info,
         "--ignore-errors", "unused,source"],
        ["lcov", "--rc", "branch_coverage=1", "--remove", rtl_info] + list(REMOVED_FILES) +
        ["-o", kept_info, "--ignore-errors", "unused,source"],
    ]
    for step in steps:
        result = run(step, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr)
            print("FAIL coverage: %s failed" % step[0])
            return 1
    for name, reason in REMOVED_FILES.items():
        print("removed  %s: %s" % (name, reason))
    final_info = os.path.join(outdir, "rtl_final.info")
    for span in exclude_code(kept_info, final_info):
        print("excluded " + span)
    kept_info = final_info

    # figures
    figures = lcov_summary(kept_info)
    if figures is None:
        print("FAIL coverage: lcov summary not parsed")
        return 1
    print("")
    print("coverage of rtl/ over %d tests, run time %d s" % (len(data_files), run_secs))
    for kind, known_name in (("lines", "coverage_lines"), ("branches", "coverage_branches")):
        percent, hit, total = figures[kind]
        line = "FIGURE coverage_%s %.1f %% target %.0f (%d of %d)" % (kind, percent, TARGET, hit, total)
        if percent < TARGET:
            if known_name in known:
                line += ", known: " + known[known_name]
            else:
                failures.append("%s %.1f%% below %.0f%%" % (kind, percent, TARGET))
        print(line)

    # files below the target
    print("")
    print("files below %.0f%% (lines hit/total, branches hit/total)" % TARGET)
    rows = []
    for name, (line_hit, line_total, branch_hit, branch_total) in per_file(kept_info).items():
        line_pct = 100.0 * line_hit / line_total if line_total else 100.0
        branch_pct = 100.0 * branch_hit / branch_total if branch_total else 100.0
        if min(line_pct, branch_pct) < TARGET:
            rows.append((min(line_pct, branch_pct), name, line_hit, line_total, branch_hit,
                         branch_total, line_pct, branch_pct))
    for row in sorted(rows):
        print("  %-40s lines %5.1f%% (%d/%d)  branches %5.1f%% (%d/%d)"
              % (row[1], row[6], row[2], row[3], row[7], row[4], row[5]))

    # cover points
    print("")
    points = cover_points(data_files)
    by_test = {}
    for data in data_files:
        test = os.path.basename(data)[: -len(".dat")]
        for number, bins in cover_points([data]).items():
            hit = sum(1 for count in bins.values() if count)
            if hit:
                by_test.setdefault(number, []).append((-hit, test))
    for number in range(1, COVER_POINTS + 1):
        bins = points.get(number)
        name = "cover_C%d" % number
        if not bins:
            print("C%-3d no bins in the coverage data" % number)
            failures.append("C%d has no bins" % number)
            continue
        missed = sorted(key for key, count in bins.items() if count == 0)
        reached = len(bins) - len(missed)
        line = "C%-3d %4d of %-3d bins reached, count %d" % (number, reached, len(bins),
                                                             sum(bins.values()))
        if missed:
            line += ", not reached: " + " ".join(missed)
            if name in known:
                line += "; known: " + known[name]
            else:
                failures.append("C%d not reached" % number)
        print(line)
        tests = sorted(by_test.get(number, []))
        if tests:
            print("      reached by " + ", ".join("%s (%d)" % (test, -hit) for hit, test in tests[:4]) +
                  (", %d more" % (len(tests) - 4) if len(tests) > 4 else ""))

    print("")
    if failures:
        print("FAIL coverage: " + "; ".join(failures))
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
