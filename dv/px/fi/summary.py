#!/usr/bin/env python3
import argparse
import re
import sys


def golden_problems(stimulus, lines):
    verdict = next((line.split()[-1] for line in lines if line.startswith("GOLDEN harness ")), None)
    if verdict is None:
        return verdict, [f"{stimulus}: the unflipped run did not finish"]
    if verdict != "PASS":
        inside = False
        found = []
        for line in lines:
            if line == "GOLDEN begin":
                inside = True
            elif line.startswith("GOLDEN harness "):
                inside = False
            elif inside and line.startswith("  "):
                found.append(f"{stimulus}: the unflipped run disagrees with the reference model: {line.strip()}")
        return verdict, found or [f"{stimulus}: the harness failed the unflipped run"]
    return verdict, []


def read_known(path, target):
    known = []
    try:
        rows = open(path).read().splitlines()
    except OSError:
        return None
    for row in rows[1:]:
        fields = row.split("\t")
        if len(fields) >= 3 and fields[0] == target:
            known.append(fields[1])
        elif fields and fields[0].startswith(target + ":"):
            known.append(fields[0][len(target) + 1:])
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", required=True)
    parser.add_argument("--jobs", type=int, required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("runs", nargs="+", help="stimulus:flips:log")
    args = parser.parse_args()

    known = read_known(args.known, args.target)
    problems = []
    if known is None:
        problems.append(f"cannot read {args.known}")
        known = []

    stats = {}
    regions = {}
    misses = []
    latent = []
    flips = 0
    pools = []
    print("Unflipped runs:")
    for run in args.runs:
        stimulus, wanted, path = run.split(":", 2)
        try:
            lines = open(path, errors="replace").read().splitlines()
        except OSError:
            lines = []
        verdict, found = golden_problems(stimulus, lines)
        problems += found
        golden = next((line for line in lines if line.startswith("golden run: ")), None)
        print(f"  {golden[len('golden run: '):] if golden else stimulus + ': none'}, harness {verdict}")
        for line in lines:
            if line.startswith("SELFTEST "):
                print(f"    {line}")
                if not line.startswith("SELFTEST ok"):
                    problems.append(f"{stimulus}: {line}")
            elif line.startswith("REGION "):
                label, span, weight = line[7:].split("|")
                print(f"    region {label}: {span}, weight {weight}")
            elif line.startswith("READS "):
                label, counts = line[6:].split("|")
                print(f"    macro reads in {label}: {counts}")
        if not pools:
            pools = [line[5:].split("|") for line in lines if line.startswith("POOL ")]
        results = [re.match(r"RESULT worker (\d+) flips (\d+) misses (\d+) seconds ([\d.]+)", line) for line in lines]
        results = [r for r in results if r]
        exit_line = next((line for line in lines if line.startswith("exit ")), "exit ?")
        if exit_line != "exit 0":
            problems.append(f"{stimulus}: the campaign process ended with {exit_line}")
        if len(results) != args.jobs:
            problems.append(f"{stimulus}: {len(results)} of {args.jobs} workers reported")
        problems += [f"{stimulus}: {line}" for line in lines if line.startswith("FAIL")]

        done = 0
        for line in lines:
            if line.startswith("FLIP "):
                fields = line[5:].split("|")
                if len(fields) != 19:
                    problems.append(f"{stimulus}: unparsed line: {line}")
                    continue
                (index, kind, group, region, aim, bit, where, events, moved, delayed, slip, busy, error, ready, sda,
                 lat, converged, counted, miss) = fields
                if aim == "read":
                    group += ", words read later"
                done += 1
                for key in (f"{kind} / {group}", f"{kind} / {group} ({stimulus})"):
                    t = stats.setdefault(key, [0] * 12)
                    for i, value in enumerate((miss, events, moved, delayed, slip, busy, error, ready, sda, lat,
                                               counted)):
                        t[i + 1] += 1 if int(value) else 0
                    t[0] += 1
                r = regions.setdefault(f"{stimulus}, {region.split()[0]}", [0, 0])
                r[0] += 1
                r[1] += int(miss)
            elif line.startswith("MISS "):
                misses.append(line)
            elif line.startswith("LATENT "):
                latent.append(f"{stimulus}: {line}")
        flips += done
        if done != int(wanted):
            problems.append(f"{stimulus}: {done} of {wanted} flips ran")
        seconds = max((float(r.group(4)) for r in results), default=0.0)
        if seconds > 0:
            print(f"    {done} flips in {seconds:.1f} s with {args.jobs} workers")

    print("Pools (bits, variables, weight):")
    for name, kind, bits, variables, weight in pools:
        print(f"  {kind:12} {name:24} {int(bits):8} {int(variables):5} {int(weight):4}")

    print("Flips by class and group: misses, flips that changed an event, moved an event, delayed an event, moved "
          "out_strobe or ts, moved busy, set an ERROR bit, changed hit_ready, changed sda_oe, left state behind, and "
          "were counted by counters 28 to 37")
    print(f"{'class / group':52} {'flips':>6} {'misses':>6} {'events':>6} {'moved':>6} {'late':>6} {'slips':>6} "
          f"{'busy':>6} {'error':>6} {'ready':>6} {'sda':>6} {'latent':>6} {'counted':>7}")
    for key in sorted(stats):
        print(f"{key:52} " + " ".join(f"{v:6}" for v in stats[key][:11]) + f" {stats[key][11]:7}")
    print("Regions (flips, misses):")
    for key in sorted(regions):
        print(f"  {key:40} {regions[key][0]:6} {regions[key][1]:6}")

    new = []
    listed = []
    for line in misses:
        match = re.match(r"MISS \[[^\]]*\] (\S+): (\S+)", line)
        stimulus, bit = match.group(1), match.group(2)
        flop = re.sub(r"(\[\d+\])+$", "", bit)
        if f"{stimulus}:{flop}" in known:
            listed.append(line)
        else:
            new.append(line)
    print(f"Misses ({len(misses)}, {len(listed)} of them listed as known):")
    for line in misses:
        print(f"  {line}")
    unread = [line for line in latent if line.endswith("not read before the end of the watch")]
    print(f"{len(latent)} flips left state that differed at the end of the watch, {len(unread)} of them only in "
          "macro words that were not read again")
    for line in [line for line in latent if line not in unread][:20]:
        print(f"  {line}")

    for problem in problems:
        print("ERROR " + problem)
    failed = len(new) + (1 if problems else 0)
    print(f"{args.target}: {flips - len(misses)} passed, {len(listed)} known failures, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
