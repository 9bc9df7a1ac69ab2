#!/usr/bin/env python3
# =============================================================================
# draw_mutants.py : draw mutant lines across the RTL units
# =============================================================================
"""Draws one-line RTL faults and appends them to dv/mutants/mutants.tsv.

Lines are drawn with shuf from a fixed random source, half from control
logic and half from datapath logic, and each line's fault is the first
operator of the fixed list below that applies to it. Rows already in the
table are kept, so a later draw only adds rows. With --per-file, every file
of the folders that has no row yet gets --count rows of its own, drawn from
its lines alone in the same way. With --files, only the named files are
drawn from, each given --count rows of its own in the same way; a file may
name line ranges (path:FIRST-LAST,...), and --since COMMIT keeps only the
lines that git blame dates after that commit, such as the commit of the last
draw, so a later draw can take the lines added since.
"""
import argparse
import pathlib
import re
import subprocess

# unit of each RTL folder and the test that must catch its mutants
UNIT_TEST = {
    "canc": "unit_ffir unit_canc",
    "hist": "unit_hist",
    "rx": "unit_rx",
    "slicer": "unit_slicer",
    "lms": "unit_lms",
    "regs": "unit_regs",
    "common": "unit_hist",
    "win": "unit_win unit_placer",
    "fext": "unit_fext",
    "mon": "unit_mon",
    "timing": "unit_timing",
    "save": "unit_save",
    "top": "top_cold_start_short top_window_meet",
}

# files whose logic another unit test checks as well
FILE_TEST = {
    # the LMS unit test gives the FEXT lanes a zero error, the FEXT test checks them
    "rtl/lms/apd_lms_fext.sv": "unit_lms unit_fext",
}

# fixed operator list: (pattern, replacement), first match wins
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">>>", ">>"),
    (r"(?<![<>=!])>=", "<"),
    (r"(?<![<>=])<(?![<=])", ">"),
    (r"(?<![<>=-])>(?![>=])", "<"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!\s*(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|_en\b|en_|valid|phase|phi|done|req|ready|flush|run|"
    r"count|counter|freeze|clip|window|sel|select|armed|go|taken|rst)", re.I)
SKIP = re.compile(r"^\s*(//|for\s*\(|assert|a_\w+\s*:|`|\$|import|module|endmodule|parameter|localparam|input|output)")


def candidates(folders, paths=None):
    rows = []
    for folder in sorted(folders):
        for path in sorted(pathlib.Path("rtl", folder).glob("*.sv")):
            if paths is not None and str(path) not in paths:
                continue
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                stripped = text.strip()
                if stripped.startswith("// Assertions") or "Assertions" in stripped and "=" * 5 in text:
                    in_assert = True
                if in_assert or not stripped or SKIP.match(text):
                    continue
                if "assert property" in text or "$fatal" in text:
                    continue
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, text):
                        mutated = re.sub(pattern, replacement, text, count=1)
                        if mutated != text:
                            kind = "control" if CONTROL_WORDS.search(text) else "data"
                            rows.append((folder, str(path), number, text, mutated, kind))
                        break
    return rows


def parse_files(specs):
    """path or path:FIRST-LAST,... to a map of path to its line set (None: all)"""
    files = {}
    for spec in specs:
        path, _, ranges = spec.partition(":")
        if not ranges:
            files[path] = None
            continue
        lines = set()
        for part in ranges.split(","):
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
        files[path] = (files.get(path) or set()) | lines
    return files


def lines_since(path, commit):
    """numbers of the lines of path that git blame dates after commit"""
    result = subprocess.run(["git", "blame", "-s", f"{commit}..HEAD", "--", path],
                            capture_output=True, text=True, check=True)
    lines = set()
    for number, text in enumerate(result.stdout.splitlines(), 1):
        if not text.startswith("^"):
            lines.add(number)
    return lines


def shuf(lines, count, seed_file):
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def draw(keys, pool, args):
    if not keys:
        return []
    control = [key for key in keys if pool[int(key)][5] == "control"]
    data = [key for key in keys if pool[int(key)][5] == "data"]
    half = args.count // 2
    if not control or not data:
        return shuf(control or data, args.count, args.seed_file)
    return shuf(control, half, args.seed_file) + shuf(data, args.count - half, args.seed_file)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed-file", default="dv/mutants/random_source.txt")
    parser.add_argument("--folders", nargs="*", default=sorted(UNIT_TEST),
                        help="RTL folders to draw from (all units by default)")
    parser.add_argument("--per-file", action="store_true",
                        help="draw --count rows for every file that has none yet")
    parser.add_argument("--exclude", nargs="*", default=[],
                        help="files left out of the draw")
    parser.add_argument("--files", nargs="*", default=None,
                        help="draw --count rows from each of these files only, "
                             "path or path:FIRST-LAST,... for line ranges")
    parser.add_argument("--since", default=None,
                        help="with --files, only lines that git blame dates after this commit")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    rows = [line for line in existing if not line.startswith("#")]
    taken = {tuple(line.split("\t")[1:3]) for line in rows[1:]}

    files = parse_files(args.files) if args.files is not None else None
    folders = args.folders
    if files is not None:
        folders = sorted({pathlib.Path(path).parent.name for path in files})
        if args.since:
            for path in files:
                new = lines_since(path, args.since)
                files[path] = new if files[path] is None else files[path] & new
    pool = [row for row in candidates(folders, files) if (row[1], str(row[2])) not in taken]
    pool = [row for row in pool if row[1] not in args.exclude]
    if files is not None:
        pool = [row for row in pool if files[row[1]] is None or row[2] in files[row[1]]]
    keys = [f"{index}" for index in range(len(pool))]
    if files is not None:
        chosen = []
        for path in sorted(files):
            chosen += draw([key for key in keys if pool[int(key)][1] == path], pool, args)
    elif args.per_file:
        drawn = {line.split("\t")[1] for line in rows[1:]}
        files = sorted({row[1] for row in pool} - drawn)
        chosen = []
        for path in files:
            chosen += draw([key for key in keys if pool[int(key)][1] == path], pool, args)
    else:
        chosen = draw(keys, pool, args)

    lines = existing or [
        "# Deliberate test bugs: each row is a one-line RTL fault applied to a copy of the tree,"
        " never to the product.",
        "id\tfile\tline\tkind\ttest\told\tnew"]
    # rows whose line is gone leave the table, so numbering continues after the
    # highest id in use
    next_id = max((int(line.split("\t")[0][1:]) for line in rows[1:]), default=0) + 1
    for key in chosen:
        folder, path, number, old, new, kind = pool[int(key)]
        lines.append("\t".join([f"M{next_id:02d}", path, str(number), kind,
                                FILE_TEST.get(path, UNIT_TEST[folder]),
                                old.strip(), new.strip()]))
        next_id += 1
    table.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
