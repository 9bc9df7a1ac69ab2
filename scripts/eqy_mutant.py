#!/usr/bin/env python3
# =============================================================================
# eqy_mutant.py : prove a mutant row equivalent to the unmutated module in eqy
# =============================================================================
"""Checks a row of dv/mutants/mutants.tsv for equivalence with eqy.

The row's file is copied to build/eqy/<id>/gold.sv and, with the row applied
as run_mutants.py applies it, to gate.sv. Both are read with the package in
Yosys (read_slang, assertions ignored) and compared by eqy's SAT strategy
(equiv_simple and equiv_induct over the matched registers). A row is
equivalent only when eqy reports PASS. The script exits non-zero otherwise.
Usage: scripts/eqy_mutant.py <id> [top module, by default the file's name].
"""
import pathlib
import shutil
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_mutants  # noqa: E402

ROOT = run_mutants.ROOT
PACKAGE = "rtl/pkg/apd_pkg.sv"
TEMPLATE = """[gold]
read_slang --ignore-assertions apd_pkg.sv gold.sv --top {top}
prep -top {top}

[gate]
read_slang --ignore-assertions apd_pkg.sv gate.sv --top {top}
prep -top {top}

[strategy sat]
use sat
depth 5
"""


def main():
    identifier = sys.argv[1]
    rows = [row for row in run_mutants.load_rows() if row["id"] == identifier]
    if not rows:
        sys.exit(f"eqy_mutant: no row {identifier}")
    row = rows[0]
    top = sys.argv[2] if len(sys.argv) > 2 else pathlib.Path(row["file"]).stem
    work = ROOT / "build" / "eqy" / identifier
    if work.exists():
        shutil.rmtree(work)
    (work / "gate" / pathlib.Path(row["file"]).parent).mkdir(parents=True)
    shutil.copy(ROOT / PACKAGE, work / "apd_pkg.sv")
    shutil.copy(ROOT / row["file"], work / "gold.sv")
    shutil.copy(ROOT / row["file"], work / "gate" / row["file"])
    if not run_mutants.apply(row, work / "gate"):
        sys.exit(f"eqy_mutant: the line of {identifier} is gone")
    shutil.move(work / "gate" / row["file"], work / "gate.sv")
    shutil.rmtree(work / "gate")
    (work / f"{identifier}.eqy").write_text(TEMPLATE.format(top=top))
    result = subprocess.run(["eqy", "-f", f"{identifier}.eqy"], cwd=work, capture_output=True,
                            text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    verdict = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
    print(f"{identifier}  {verdict}  {row['file']}:{row['line']}  (log {work / 'eqy.log'})")
    sys.exit(0 if verdict == "PASS" else 1)


if __name__ == "__main__":
    main()
