#!/usr/bin/env python3
# =============================================================================
# synth_report.py : area, canceller tap cost and timing of apd_top
# =============================================================================
"""Combines the unit results of scripts/synth.sh into one report.

Usage: synth_report.py OUTDIR LEF_DIR
"""
import json
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
NAND2_CELL = "NAND2xp33_ASAP7_75t_R"
MACROS = ("fakeram7_64x256", "fakeram7_256x256")
TARGET_PER_TAP = 1800

# top-level geometry
NUM_PAIRS = 4
LANES = 2
ECHO_TAPS = 192
NEXT_TAPS = 96
BLOCK_TAPS = 16
NEXT_PATHS = NUM_PAIRS * (NUM_PAIRS - 1)
WIN_ACTIVE = 4
WIN_ENGINES = 5
WIN_TAPS = 24
FEXT_TAPS = 16

# LMS lanes by class
ECHO_LANES = NUM_PAIRS * (ECHO_TAPS // BLOCK_TAPS) * LANES
NEXT_LANES = NEXT_PATHS * (NEXT_TAPS // BLOCK_TAPS) * LANES
FFE_LANES = NUM_PAIRS * 2 * LANES
DFE_LANES = NUM_PAIRS * LANES
WIN_LANES = NUM_PAIRS * WIN_ENGINES * 2 * LANES
FEXT_LANES = NEXT_PATHS * LANES

CANCELLER_UNITS = ("echo_bank", "ffir_echo", "next_bank", "ffir_next", "hist_store",
                   "window_pair", "ffir_window", "placer", "fext_bank", "fext_path")


def load_units():
    units = []
    for line in (ROOT / "syn/units.txt").read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        params = " ".join(fields[5:])
        units.append({"unit": fields[0], "module": fields[1], "parent": fields[2],
                      "boxes": [] if fields[4] == "-" else fields[4].split(","),
                      "params": "" if params == "-" else params})
    # a module that its parent does not keep as a black box is measured alone
    # as well, and its area is already part of the parent's
    by_name = {unit["unit"]: unit for unit in units}
    for unit in units:
        parent = by_name.get(unit["parent"])
        unit["inside"] = parent is not None and unit["module"] not in parent["boxes"]
    return units


def nand2_area(lib_dir):
    for lib in sorted(lib_dir.glob("*SIMPLE*.lib")):
        text = lib.read_text()
        match = re.search(r"cell\s*\(\s*\"?" + NAND2_CELL + r"\"?\s*\)\s*\{[^}]*?area\s*:\s*([\d.]+)",
                          text)
        if match:
            return float(match.group(1))
    sys.exit(f"no {NAND2_CELL} in {lib_dir}")


def macro_area(lef_dir, macro):
    lef = pathlib.Path(lef_dir) / (macro + ".lef")
    match = re.search(r"MACRO\s+" + macro + r"\b.*?SIZE\s+([\d.]+)\s+BY\s+([\d.]+)",
                      lef.read_text(), re.S)
    if not match:
        sys.exit(f"no SIZE for {macro} in {lef}")
    return float(match.group(1)) * float(match.group(2))


def module_stat(path, module):
    modules = json.loads(path.read_text())["modules"]
    return modules["\\" + module]


def timing(path):
    text = path.read_text()
    if "No paths found." in text.split("Startpoint:")[0]:
        return None
    starts = re.findall(r"^Startpoint:\s+(\S+)", text, re.M)
    ends = re.findall(r"^Endpoint:\s+(\S+)", text, re.M)
    slacks = re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", text, re.M)
    violations = path.with_name("violations.txt")
    if not (starts and ends and slacks and violations.exists()):
        return "unparsed"
    # the second check is register to register
    return {"slack": float(slacks[0]), "start": starts[0], "end": ends[0],
            "reg": float(slacks[1]) if len(slacks) > 1 else None,
            "failing": violations.read_text().count("(VIOLATED)")}


def cross_timing(path):
    if not path.exists():
        return None
    text = path.read_text()
    starts = re.findall(r"^Startpoint:\s+(\S+)", text, re.M)
    ends = re.findall(r"^Endpoint:\s+(\S+)", text, re.M)
    slacks = re.findall(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", text, re.M)
    if not (starts and ends and slacks):
        return None
    return {"slack": float(slacks[0]), "start": starts[0], "end": ends[0]}


def main():
    out = pathlib.Path(sys.argv[1])
    nand2 = nand2_area(out / "lib")
    macro = {name: macro_area(sys.argv[2], name) for name in MACROS}
    units = load_units()
    by_name = {unit["unit"]: unit for unit in units}
    missing = []

    # ------------------------------------------------------------------------
    # Areas and instance counts
    # ------------------------------------------------------------------------
    for unit in units:
        folder = out / unit["unit"]
        try:
            stat = module_stat(folder / "stat.json", unit["module"])
            # a wrapper without ASAP7 cells has no entry in the cell tally
            cells = json.loads((folder / "area.json").read_text())["modules"]
            area = cells.get("\\" + unit["module"], {}).get("area", 0.0)
        except (OSError, KeyError, ValueError):
            missing.append(unit["unit"])
            stat, area = None, None
        unit["stat"] = stat
        unit["cell_area"] = area
        unit["macros"] = {name: stat["num_cells_by_type"].get(name, 0) if stat else 0
                          for name in MACROS}
        times = {}
        if (folder / "time.txt").exists():
            for line in (folder / "time.txt").read_text().splitlines():
                step, secs = line.split()
                times[step] = int(secs)
        unit["times"] = times
        unit["timing"] = timing(folder / "sta.txt") if (folder / "sta.txt").exists() else None

    def count(name):
        unit = by_name[name]
        if unit["parent"] == "-":
            return 1
        parent = by_name[unit["parent"]]
        if parent["stat"] is None:
            return None
        upper = count(parent["unit"])
        here = parent["stat"]["num_cells_by_type"].get(unit["module"])
        return None if upper is None or here is None else upper * here

    for unit in units:
        unit["count"] = None if unit["inside"] else count(unit["unit"])
        unit["area"] = None
        if unit["cell_area"] is not None:
            unit["area"] = unit["cell_area"] + sum(unit["macros"][name] * macro[name]
                                                   for name in MACROS)

    print("Apus-DSP ASAP7 synthesis, RVT slow corner, hierarchy kept")
    print(f"NAND2-eq = {NAND2_CELL} = {nand2:.5f} um2, "
          + ", ".join(f"{name} = {macro[name]:.1f} um2" for name in MACROS) + " (LEF size)")
    print()
    print("Area by distinct module (cells plus SRAM macros, per instance and in total)")
    print()
    header = (f"{'unit':<12} {'module':<16} {'parameters':<50} {'inst':>5} {'cells um2':>11} "
              f"{'macros':>6} {'each um2':>11} {'total um2':>12} {'total NAND2-eq':>15}")
    print(header)
    print("-" * len(header))
    total = 0.0
    cell_total = 0.0
    macro_total = {name: 0 for name in MACROS}
    for unit in units:
        if unit["inside"]:
            continue
        if unit["area"] is None or unit["count"] is None:
            print(f"{unit['unit']:<12} {unit['module']:<16} {unit['params']:<50} not run")
            continue
        subtotal = unit["area"] * unit["count"]
        total += subtotal
        cell_total += unit["cell_area"] * unit["count"]
        for name in MACROS:
            macro_total[name] += unit["macros"][name] * unit["count"]
        print(f"{unit['unit']:<12} {unit['module']:<16} {unit['params']:<50} {unit['count']:>5} "
              f"{unit['cell_area']:>11.1f} {sum(unit['macros'].values()):>6} {unit['area']:>11.1f} "
              f"{subtotal:>12.1f} {subtotal / nand2:>15,.0f}")
    print("-" * len(header))
    print(f"{'cells':<86} {cell_total:>32.1f} {cell_total / nand2:>15,.0f}")
    for name in MACROS:
        part = macro_total[name] * macro[name]
        print(f"{name + ' (' + str(macro_total[name]) + ')':<86} {part:>32.1f} "
              f"{part / nand2:>15,.0f}")
    print(f"{'apd_top':<86} {total:>32.1f} {total / nand2:>15,.0f}")
    print()

    inside = [unit for unit in units if unit["inside"]]
    if inside:
        print("Modules measured alone, whose area is already inside their parent's")
        print()
        for unit in inside:
            if unit["area"] is None:
                print(f"  {unit['unit']:<12} {unit['module']:<16} {unit['params']:<30} not run")
            else:
                print(f"  {unit['unit']:<12} {unit['module']:<16} {unit['params']:<30} "
                      f"{unit['area']:>9.1f} um2 {unit['area'] / nand2:>9,.1f} NAND2-eq "
                      f"(in {unit['parent']})")
        print()

    # ------------------------------------------------------------------------
    # Canceller area per tap
    # ------------------------------------------------------------------------
    print("Canceller area per tap (built taps)")
    print()
    canc_lanes = ECHO_LANES + NEXT_LANES + WIN_LANES + FEXT_LANES
    lanes = canc_lanes + FFE_LANES + DFE_LANES
    share = canc_lanes / lanes
    win_taps = NUM_PAIRS * WIN_ACTIVE * WIN_TAPS
    fext_taps = NEXT_PATHS * FEXT_TAPS
    taps = NUM_PAIRS * ECHO_TAPS + NEXT_PATHS * NEXT_TAPS + win_taps + fext_taps
    engine = by_name["lms_engine"]
    store = by_name["save_store"]
    needed = list(CANCELLER_UNITS) + ["lms_engine", "save_store"]
    if any(by_name[name]["area"] is None or by_name[name]["count"] is None for name in needed):
        print("not formed: a canceller unit did not run")
        missing.append("canceller")
    else:
        canceller = 0.0
        for name in CANCELLER_UNITS:
            unit = by_name[name]
            part = unit["area"] * unit["count"]
            canceller += part
            print(f"  {name:<12} {unit['count']:>3} x {unit['area']:>10.1f} um2 {part:>12.1f} um2")
        engine_part = engine["area"] * share
        canceller += engine_part
        print(f"  {'lms_engine':<12} {canc_lanes:>3} of {lanes} lanes x "
              f"{engine['area']:.1f} um2 {engine_part:>12.1f} um2 "
              f"({engine['area'] / nand2 / lanes:,.0f} NAND2-eq per lane)")
        store_part = store["area"] * share
        canceller += store_part
        print(f"  {'save_store':<12} {canc_lanes:>3} of {lanes} lanes x "
              f"{store['area']:.1f} um2 {store_part:>12.1f} um2")
        print(f"  {'sum':<12} {'':>31} {canceller:>12.1f} um2 = {canceller / nand2:,.0f} NAND2-eq")
        per_tap = canceller / nand2 / taps
        verdict = "meets" if per_tap < TARGET_PER_TAP else "misses"
        print(f"  taps         {NUM_PAIRS} x {ECHO_TAPS} echo + {NEXT_PATHS} x {NEXT_TAPS} NEXT + "
              f"{win_taps} window + {fext_taps} FEXT = {taps}")
        print(f"  per tap      {per_tap:,.1f} NAND2-eq ({verdict} the target of under "
              f"{TARGET_PER_TAP:,})")
        print(f"  The LMS lanes are {ECHO_LANES} echo, {NEXT_LANES} NEXT, {WIN_LANES} window, "
              f"{FEXT_LANES} FEXT, {FFE_LANES} FFE and {DFE_LANES} DFE,")
        print(f"  so the engine and the save store, whose words hold one field per lane, count")
        print(f"  at {share:.4f} of their area, SRAM macros included. The history stores count")
        print("  whole, with their SRAM macros. The window taps are the active ones; the")
        print("  shadow engines, the shadow error path and the placers count in the area.")
    print()

    # ------------------------------------------------------------------------
    # Timing
    # ------------------------------------------------------------------------
    print("Setup timing at 2.5 ns, slow corner, ideal clock, ports at 20 percent "
          "(pre-placement)")
    print()
    header = (f"{'unit':<12} {'slack ps':>9} {'reg-reg ps':>10} {'failing':>7}  "
              f"{'startpoint':<24} endpoint")
    print(header)
    print("-" * 110)
    for unit in units:
        result = unit["timing"]
        if result is None and (out / unit["unit"] / "sta.txt").exists():
            print(f"{unit['unit']:<12} {'none':>9} {'':>10} {'':>7}  no timed path")
        elif result is None or result == "unparsed":
            print(f"{unit['unit']:<12} {'':>9} {'':>10} {'':>7}  not run")
            missing.append(unit["unit"] + " timing")
        else:
            reg = "none" if result["reg"] is None else f"{result['reg']:.1f}"
            print(f"{unit['unit']:<12} {result['slack']:>9.1f} {reg:>10} {result['failing']:>7}  "
                  f"{result['start']:<24} {result['end']}")
    print()
    print("Slack is the worst setup path of the module, reg-reg the worst between its")
    print("own registers, and failing the number of endpoints with negative slack.")
    print()

    # ------------------------------------------------------------------------
    # Window replica sum across two modules
    # ------------------------------------------------------------------------
    print("Window replica sum, engine output register through apd_window_pair into")
    print("the replica sum register of apd_replica")
    print()
    cross = cross_timing(out / "win_sum" / "sta.txt")
    if cross is None:
        print("  not run")
        missing.append("win_sum timing")
    else:
        print(f"  slack {cross['slack']:.1f} ps, {cross['start']} to {cross['end']}")
    print()

    print("Run time in seconds")
    print()
    for unit in units:
        times = " ".join(f"{step} {secs}" for step, secs in unit["times"].items())
        print(f"  {unit['unit']:<12} {times or 'not run'}")

    if missing:
        print()
        print("Incomplete: " + ", ".join(sorted(set(missing))))
        sys.exit(1)


if __name__ == "__main__":
    main()
