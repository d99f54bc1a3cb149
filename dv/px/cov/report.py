#!/usr/bin/env python3
import argparse
import os
import re
import sys
from collections import defaultdict

LIMIT = 90.0
RTL_ROOTS = ("rtl/px/", "rtl/prim/")

# Files of each unit, by path prefix, first match wins
UNITS = (
    ("timing", ("rtl/px/sl_px_timing.sv", "rtl/px/timing/")),
    ("hit input", ("rtl/px/sl_px_hit_in.sv", "rtl/px/hit/sl_px_hit_lane.sv", "rtl/px/hit/sl_px_hit_count.sv",
                   "rtl/px/hit/sl_px_flop_array.sv")),
    ("hit memory", ("rtl/px/sl_px_hit_mem.sv", "rtl/px/hit/")),
    ("BX table", ("rtl/px/sl_px_bx_table.sv", "rtl/px/table/")),
    ("trigger", ("rtl/px/sl_px_trigger.sv", "rtl/px/trigger/")),
    ("readout", ("rtl/px/sl_px_readout.sv", "rtl/px/readout/")),
    ("slow control", ("rtl/px/sl_px_slow_ctrl.sv", "rtl/px/slow/")),
    ("top", ("rtl/px/sl_px_top.sv", "rtl/px/sl_px_pkg.sv")),
    ("primitives", ("rtl/prim/",)),
)


def parse_args():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage of Shoreline-PX.")
    parser.add_argument("--merged", required=True, help="merged verilator_coverage data file")
    parser.add_argument("--exclusions", required=True, help="file, line or range and reason, tab separated")
    parser.add_argument("--cover", required=True, help="SystemVerilog file with the test-plan cover points")
    parser.add_argument("--files", required=True, help="Verilator file list of the block")
    parser.add_argument("--data", action="append", default=[], help="data file of one run, every one required")
    parser.add_argument("--uncovered", action="store_true", help="list the uncovered lines of every file")
    return parser.parse_args()


def relative(path):
    if os.path.isabs(path):
        path = os.path.relpath(path)
    return os.path.normpath(path)


def in_scope(file):
    return file.startswith(RTL_ROOTS)


def unit_of(file):
    for name, prefixes in UNITS:
        if file.startswith(prefixes):
            return name
    return None


def expand(spec):
    lines = set()
    for part in spec.split(","):
        if part:
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def ranges(lines):
    text = []
    run = []
    for line in sorted(lines) + [None]:
        if run and line == run[-1] + 1:
            run.append(line)
            continue
        if run:
            text.append(str(run[0]) if len(run) == 1 else f"{run[0]}-{run[-1]}")
        run = [line]
    return ",".join(text)


# DATA FILES
# Each point is "C '<key>' <count>", the key a list of \x01 name \x02 value
# fields. Instances and runs of one source point are summed.
def read_points(path, errors):
    points = defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                errors.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    fields[name] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                errors.append(f"{path}:{number}: point without file, line or type")
                continue
            key = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""), fields["t"],
                   fields.get("o", ""), fields.get("S", fields["l"]))
            points[key] += int(match.group(2))
    if not points:
        errors.append(f"{path} holds no coverage points")
    return points


def read_file_list(path, errors):
    files = []
    with open(path, encoding="utf-8") as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if text.startswith("-f "):
                nested = text[3:].strip()
                if os.path.isfile(nested):
                    files += read_file_list(nested, errors)
                else:
                    errors.append(f"{path}: missing file list {nested}")
            elif text:
                files.append(relative(text))
    return files


def read_exclusions(path, errors):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 3 or not re.fullmatch(r"\d+(-\d+)?", columns[1].strip()):
                errors.append(f"{path}:{number}: expected file, line or range and reason")
                continue
            file, span, reason = (column.strip() for column in columns)
            if not reason:
                errors.append(f"{path}:{number}: exclusion without a reason")
                continue
            first, _, last = span.partition("-")
            exclusions.append({"file": relative(file), "first": int(first), "last": int(last or first),
                               "reason": reason, "where": f"{path}:{number}", "lines": 0, "branches": 0,
                               "hit": False})
    return exclusions


def excluded(exclusions, file, line):
    for entry in exclusions:
        if entry["file"] == file and entry["first"] <= line <= entry["last"]:
            return entry
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def format_row(name, line_hit, line_total, branch_hit, branch_total):
    return (f"{name:40} {line_hit:5}/{line_total:<5} {percent(line_hit, line_total):5.1f}%"
            f" {branch_hit:5}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%")


def main():
    args = parse_args()
    errors = []

    for path in [args.merged, args.exclusions, args.cover, args.files] + args.data:
        if not os.path.isfile(path):
            errors.append(f"missing file {path}")
    if not args.data:
        errors.append("no run data files given")
    if errors:
        for error in errors:
            print(f"FAIL {error}")
        print("coverage: FAIL")
        return 1

    runs = {os.path.splitext(os.path.basename(path))[0]: read_points(path, errors) for path in args.data}
    points = read_points(args.merged, errors)
    exclusions = read_exclusions(args.exclusions, errors)
    cover_file = relative(args.cover)

    # LINES AND BRANCHES
    # Line and branch points name the source lines of their block, and a line
    # is covered when any block on it ran.
    line_hits = defaultdict(dict)
    branches = defaultdict(dict)
    for (file, line, column, kind, comment, spans), count in points.items():
        if not in_scope(file):
            continue
        if kind in ("line", "branch"):
            for source in expand(spans):
                line_hits[file][source] = line_hits[file].get(source, False) or count > 0
        if kind == "branch":
            key = (line, column, comment)
            branches[file][key] = branches[file].get(key, 0) + count

    rows = []
    for file in sorted(set(line_hits) | set(branches)):
        lines = {}
        for source, hit in line_hits[file].items():
            entry = excluded(exclusions, file, source)
            if entry is None:
                lines[source] = hit
            else:
                entry["lines"] += 1
                entry["hit"] |= hit
        kept = {}
        for key, count in branches[file].items():
            entry = excluded(exclusions, file, key[0])
            if entry is None:
                kept[key] = count
            else:
                entry["branches"] += 1
                entry["hit"] |= count > 0
        missed = {source for source, hit in lines.items() if not hit}
        missed |= {key[0] for key, count in kept.items() if count == 0}
        rows.append((file, sum(lines.values()), len(lines),
                     sum(1 for count in kept.values() if count > 0), len(kept), missed))

    print(f"{'file':40} {'lines':>18} {'branches':>19}")
    for file, line_hit, line_total, branch_hit, branch_total, missed in rows:
        low = percent(line_hit, line_total) < LIMIT or percent(branch_hit, branch_total) < LIMIT
        print(format_row(file, line_hit, line_total, branch_hit, branch_total) + ("  below 90%" if low else ""))
        if missed and (low or args.uncovered):
            print(f"{'':4}not hit: {ranges(missed)}")
        if unit_of(file) is None:
            errors.append(f"{file} belongs to no unit of the report")

    listed = [file for file in read_file_list(args.files, errors) if file.startswith("rtl/px/")]
    silent = [file for file in listed if file not in line_hits and file not in branches]
    if silent:
        print(f"no line or branch points: {' '.join(silent)}")

    # UNITS
    print()
    print(f"{'unit':40} {'lines':>18} {'branches':>19}")
    for name, _ in UNITS:
        mine = [row for row in rows if unit_of(row[0]) == name]
        if mine:
            print(format_row(name, *(sum(row[i] for row in mine) for i in range(1, 5))))
    totals = [sum(row[i] for row in rows) for i in range(1, 5)]
    print(format_row("total", *totals))
    if not rows:
        errors.append("no RTL lines or branches in the data")
    if percent(totals[0], totals[1]) < LIMIT:
        errors.append(f"line coverage {percent(totals[0], totals[1]):.1f}% is below 90%")
    if percent(totals[2], totals[3]) < LIMIT:
        errors.append(f"branch coverage {percent(totals[2], totals[3]):.1f}% is below 90%")

    # EXCLUSIONS
    # An excluded line that ran was not unreachable, so its reason is wrong.
    print()
    print("exclusions")
    for entry in exclusions:
        span = str(entry["first"]) if entry["first"] == entry["last"] else f"{entry['first']}-{entry['last']}"
        print(f"  {entry['file']}:{span}  {entry['lines']} lines, {entry['branches']} branches"
              f"{', hit' if entry['hit'] else ''}  {entry['reason']}")
        if entry["lines"] + entry["branches"] == 0:
            errors.append(f"{entry['where']}: exclusion matches no line or branch of {entry['file']}")
        if entry["hit"]:
            errors.append(f"{entry['where']}: excluded code of {entry['file']} was hit")

    # COVER POINTS
    # Hits are summed over the instances of a checker, and the run columns
    # count the top-level and unit runs that hit the point.
    with open(args.cover, encoding="utf-8") as handle:
        names = re.findall(r"\b(\w+)\s*:\s*cover\s+property\b", handle.read())
    if not names:
        errors.append(f"no cover points in {args.cover}")
    hits = defaultdict(int)
    for (file, line, column, kind, comment, spans), count in points.items():
        if kind == "user" and file == cover_file:
            hits[comment] += count
    hit_by = defaultdict(lambda: [0, 0])
    for run, run_points in runs.items():
        seen = {comment for (file, _, _, kind, comment, _), count in run_points.items()
                if kind == "user" and file == cover_file and count > 0}
        for name in seen:
            hit_by[name][0 if run.startswith("top_") else 1] += 1
    print()
    print(f"{'cover point':32} {'hits':>10} {'top runs':>9} {'unit runs':>9}")
    for name in names:
        if name not in hits:
            print(f"{name:32} {'no data':>10}")
            errors.append(f"cover point {name} has no data")
            continue
        print(f"{name:32} {hits[name]:10} {hit_by[name][0]:9} {hit_by[name][1]:9}")
        if hits[name] == 0:
            errors.append(f"cover point {name} not hit")

    print()
    for error in errors:
        print(f"FAIL {error}")
    print("coverage: FAIL" if errors else "coverage: PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
