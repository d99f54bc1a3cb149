#!/usr/bin/env python3
import argparse
import math
import pathlib
import re
import sys

CORNERS = ["WC", "BC"]

SIGNOFF_LINE = re.compile(
    r"^(nets_routed|nets_total|cells) (\d+)$"
    r"|^(area_um2) (-?\d+\.\d+)$"
    r"|^(setup_ws|hold_ws) (WC|BC) (-?\d+\.\d+)$"
)
DRC_LINE = re.compile(r"^\s*(violation type: .+|srcs: .*|bbox = .+|congestion information: .*)$")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)")
STAT_CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
STAT_AREA = re.compile(r"^\s+Chip area for module '\\\S+': (\d+\.\d+)$")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text().splitlines()


def signoff(work, unit):
    reports = work / "reports/asap7" / unit / "base"
    logs = work / "logs/asap7" / unit / "base"
    values = {}
    for line in read(reports / "6_signoff.rpt"):
        match = SIGNOFF_LINE.match(line)
        if not match:
            raise ReportError(f"{reports / '6_signoff.rpt'}: cannot parse '{line}'")
        if match.group(1):
            values[match.group(1)] = int(match.group(2))
        elif match.group(3):
            values[match.group(3)] = float(match.group(4))
        else:
            values[(match.group(5), match.group(6))] = float(match.group(7))
    needed = ["nets_routed", "nets_total", "cells", "area_um2"]
    needed += [(kind, corner) for kind in ("setup_ws", "hold_ws") for corner in CORNERS]
    for key in needed:
        if key not in values:
            raise ReportError(f"{reports / '6_signoff.rpt'}: no {key}")

    # The DRC file lists one block per violation and is empty when clean.
    drc = 0
    for line in read(reports / "5_route_drc.rpt"):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{reports / '5_route_drc.rpt'}: cannot parse '{line}'")
        if "violation type:" in line:
            drc += 1
    counts = [int(m.group(1)) for line in read(logs / "5_2_route.log") for m in [ROUTE_VIOLATIONS.search(line)] if m]
    if not counts:
        raise ReportError(f"{logs / '5_2_route.log'}: no violation count")
    if counts[-1] != drc:
        raise ReportError(f"{unit}: router reports {counts[-1]} violations, DRC file lists {drc}")
    values["drc"] = drc
    return values


# A slack printed as -0.0 was negative before rounding, so the sign decides.
def non_negative(value):
    return math.copysign(1.0, value) > 0


def passed(values):
    ok = values["nets_routed"] == values["nets_total"] and values["drc"] == 0
    for corner in CORNERS:
        ok = ok and non_negative(values[("setup_ws", corner)]) and non_negative(values[("hold_ws", corner)])
    return ok


def layout_table(work, units):
    header = ["unit", "routed nets", "DRC"]
    header += [f"{kind} {corner}" for corner in CORNERS for kind in ("WNS", "hold")]
    header += ["area um2", "cells", "result"]
    rows = []
    failed = False
    for unit in units:
        try:
            values = signoff(work, unit)
        except ReportError as error:
            print(f"pnr_report: {error}", file=sys.stderr)
            rows.append([unit, "no report"] + [""] * (len(header) - 2))
            failed = True
            continue
        row = [unit, f"{values['nets_routed']}/{values['nets_total']}", str(values["drc"])]
        for corner in CORNERS:
            row += [f"{values[('setup_ws', corner)]:.1f}", f"{values[('hold_ws', corner)]:.1f}"]
        ok = passed(values)
        failed = failed or not ok
        row += [f"{values['area_um2']:.1f}", str(values["cells"]), "pass" if ok else "FAIL"]
        rows.append(row)
    return header, rows, failed


def size_table(work, units, variant):
    header = ["unit", "cells", "area um2"]
    rows = []
    for unit in units:
        path = work / "reports/asap7" / unit / variant / "synth_stat.txt"
        lines = read(path)
        cells = [m.group(1) for line in lines for m in [STAT_CELLS.match(line)] if m]
        area = [m.group(1) for line in lines for m in [STAT_AREA.match(line)] if m]
        if len(cells) != 1 or len(area) != 1:
            raise ReportError(f"{path}: expected one cell total and one area, found {len(cells)} and {len(area)}")
        rows.append([unit, cells[0], f"{float(area[0]):.1f}"])
    return header, rows, False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=pathlib.Path)
    parser.add_argument("--sizes", action="store_true", help="synthesis cell counts")
    parser.add_argument("--variant", default="full", help="flow variant of --sizes, base for the layout sizes")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    try:
        if args.sizes:
            header, rows, failed = size_table(args.work, args.units, args.variant)
        else:
            header, rows, failed = layout_table(args.work, args.units)
    except ReportError as error:
        sys.exit(f"pnr_report: {error}")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    for row in [header, ["-" * w for w in widths]] + rows:
        print("  ".join(cell.ljust(w) for cell, w in zip(row, widths)).rstrip())
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
