#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : slack, area and DRC per layout unit
# =============================================================================
"""Usage: pnr_report.py OUTDIR [UNIT...]

Prints one row per unit from the flow's reports under OUTDIR/<unit>, with the
hard blocks of the units named. Cells and area are those of the standard
cells a unit places itself. Exits
non-zero when a report is missing or a line cannot be read, and when a unit
misses sign-off (negative slack, a DRC violation or an unrouted net). A unit
whose flow did not finish is listed with the last stage it reached and the
worst slack over both corners at that stage, or the slack per corner after
global routing where that report exists.
"""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
STAGES = (("5_1_grt", "globalroute"), ("4_1_cts", "cts"), ("3_5_place_dp", "detailedplace"),
          ("3_3_place_gp", "globalplace"), ("2_1_floorplan", "floorplan"))
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^slack (\S+)\s+(\S+)\s+(-?\d+(?:\.\d+)?)$")
NETS_LINE = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
# STA gives an infinite slack to a check without a constrained path
NO_PATH_PS = 1e9


class ReportError(Exception):
    pass


def unit_names(argv):
    """Units of the table in its order, or those named with their hard blocks."""
    rows = []
    for line in Path("syn/pnr/units.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            fields = line.split()
            blocks = [] if fields[4] == "-" else fields[4].split(",")
            rows.append((fields[0], blocks))
    if not argv:
        return [name for name, _ in rows]
    wanted = set(argv)
    for name, blocks in rows:
        if name in argv:
            wanted.update(blocks)
    unknown = wanted - {name for name, _ in rows}
    if unknown:
        raise SystemExit(f"pnr_report: no unit {' '.join(sorted(unknown))} in syn/pnr/units.txt")
    return [name for name, _ in rows if name in wanted]


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"unreadable {path}: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


def read_corners(path, final=True):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    nets = None
    for line in path.read_text().splitlines():
        if line.startswith("slack "):
            match = SLACK_LINE.match(line.strip())
            if not match or match.group(1) not in CORNERS or match.group(2) not in CHECKS:
                raise ReportError(f"unparsed line in {path}: {line.strip()}")
            value = float(match.group(3))
            if abs(value) >= NO_PATH_PS:
                raise ReportError(f"no constrained path in {path}: {line.strip()}")
            slack[(match.group(1), match.group(2))] = value
        elif line.startswith("nets "):
            match = NETS_LINE.match(line.strip())
            if not match:
                raise ReportError(f"unparsed line in {path}: {line.strip()}")
            nets = (int(match.group(1)), int(match.group(2)))
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"no {corner} {check} slack in {path}")
    if final and nets is None:
        raise ReportError(f"no net count in {path}")
    return slack, nets


def stage_reached(out, unit):
    """Last stage with metrics, its worst setup and hold slack over the corners."""
    logs = out / unit / "logs" / "asap7" / unit / "base"
    reports = out / unit / "reports" / "asap7" / unit / "base"
    route = logs / "5_2_route.json"
    corners = reports / "5_1_corners.rpt"
    if route.is_file():
        drc = int(metric(read_json(route), "detailedroute__route__drc_errors", route))
        slack, _ = read_corners(corners, final=False)
        return "5_2_route", f"DRC {drc}, after global route " + " ".join(
            f"{corner} {check} {slack[(corner, check)]:.1f}"
            for corner in CORNERS for check in CHECKS)
    for stem, prefix in STAGES:
        path = logs / f"{stem}.json"
        if not path.is_file():
            continue
        data = read_json(path)
        if stem == "5_1_grt" and corners.is_file():
            slack, _ = read_corners(corners, final=False)
            return stem, " ".join(f"{corner} {check} {slack[(corner, check)]:.1f}"
                                  for corner in CORNERS for check in CHECKS)
        setup = metric(data, f"{prefix}__timing__setup__ws", path)
        hold = metric(data, f"{prefix}__timing__hold__ws", path)
        return stem, f"worst of both corners setup {setup:.1f} hold {hold:.1f}"
    return "none", "no metrics"


def read_unit(out, unit):
    base = out / unit
    status_file = base / "status.txt"
    if not status_file.is_file():
        raise ReportError(f"missing {status_file}")
    status = status_file.read_text().strip()
    if status != "0":
        raise ReportError(f"flow exit {status}, see {base / 'flow.log'}")
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    final = read_json(logs / "6_report.json")
    route = read_json(logs / "5_2_route.json")
    slack, nets = read_corners(reports / "6_corners.rpt")
    return {
        "cells": int(metric(final, "finish__design__instance__count__stdcell", logs)),
        "area": float(metric(final, "finish__design__instance__area", logs)),
        "util": 100.0 * float(metric(final, "finish__design__instance__utilization", logs)),
        "slack": slack,
        "drc": int(metric(route, "detailedroute__route__drc_errors", logs)),
        "nets": nets,
        "time": int((base / "time.txt").read_text().strip()),
    }


def main():
    if len(sys.argv) < 2:
        print(__doc__)
        return 2
    out = Path(sys.argv[1])
    units = unit_names(sys.argv[2:])
    header = (f"{'unit':<12} {'cells':>7} {'area um2':>10} {'util %':>7} "
              f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} "
              f"{'DRC':>5} {'unrouted':>8} {'time s':>7}  result")
    print(header)
    failed = False
    for unit in units:
        try:
            row = read_unit(out, unit)
        except (ReportError, OSError, ValueError) as error:
            print(f"{unit:<12} ERROR {error}")
            try:
                stem, figures = stage_reached(out, unit)
                print(f"{'':<12} last stage {stem}, slack ps: {figures}")
            except (ReportError, OSError, ValueError) as stage_error:
                print(f"{'':<12} ERROR {stage_error}")
            failed = True
            continue
        slack = row["slack"]
        met = (min(slack.values()) >= 0 and row["drc"] == 0 and row["nets"][1] == 0)
        failed |= not met
        print(f"{unit:<12} {row['cells']:>7} {row['area']:>10.1f} {row['util']:>7.1f} "
              f"{slack[('WC', 'setup')]:>9.1f} {slack[('WC', 'hold')]:>8.1f} "
              f"{slack[('BC', 'setup')]:>9.1f} {slack[('BC', 'hold')]:>8.1f} "
              f"{row['drc']:>5} {row['nets'][1]:>8} {row['time']:>7}  "
              f"{'met' if met else 'MISSED'}")
    print("slack in ps after routing with extracted parasitics")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
