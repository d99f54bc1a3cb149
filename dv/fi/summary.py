#!/usr/bin/env python3
import re
import sys


def read_log(stimulus, wanted, path, jobs):
    try:
        lines = open(path, errors="replace").read().splitlines()
    except OSError:
        lines = []
    results = [re.match(r"RESULT worker (\d+) flips (\d+) misses (\d+) seconds ([\d.]+)", line) for line in lines]
    results = [r for r in results if r]
    golden = next((line for line in lines if line.startswith("golden run:")), None)
    exit_line = next((line for line in lines if line.startswith("exit ")), "exit ?")
    flips = sum(int(r.group(2)) for r in results)

    problems = []
    if golden is None:
        problems.append(f"{stimulus}: the unflipped run did not finish")
    if exit_line != "exit 0":
        problems.append(f"{stimulus}: the campaign process ended with {exit_line}")
    if len(results) != jobs:
        problems.append(f"{stimulus}: {len(results)} of {jobs} workers reported")
    if flips != wanted:
        problems.append(f"{stimulus}: {flips} of {wanted} flips ran")
    problems += [f"{stimulus}: {line}" for line in lines if line.startswith("FAIL")]
    seconds = max((float(r.group(4)) for r in results), default=0.0)
    return lines, golden, flips, seconds, problems


def add(table, key, numbers):
    total = table.setdefault(key, [0] * len(numbers))
    for i, value in enumerate(numbers):
        total[i] += int(value)


def main():
    jobs = int(sys.argv[1])
    runs = [arg.split(":", 2) for arg in sys.argv[2:]]

    stats = {}
    aimed = {}
    areas = {}
    misses = []
    pending = []
    problems = []
    flips = 0
    classes = []
    excluded = 0
    print("Unflipped runs:")
    for stimulus, wanted, path in runs:
        lines, golden, done, seconds, found = read_log(stimulus, int(wanted), path, jobs)
        problems += found
        flips += done
        if not classes:
            classes = [line[6:] for line in lines if line.startswith("CLASS ")]
            excluded = sum(1 for line in lines if line.startswith("EXCLUDED "))
        print(f"  {golden[len('golden run: '):] if golden else stimulus + ': none'}")
        for line in lines:
            if line.startswith(("commit:", "transfer ")):
                print(f"    {line}")
        if seconds > 0:
            print(f"    {done} flips in {seconds:.1f} s with {jobs} workers, {done / seconds:.1f} flips/s")
        for line in lines:
            if line.startswith("STAT "):
                group, *numbers = line[5:].split("|")
                add(stats, group, numbers)
                add(stats, f"{group} ({stimulus})", numbers)
            elif line.startswith("AIMSTAT "):
                group, *numbers = line[8:].split("|")
                add(aimed, f"{group} ({stimulus})", numbers)
            elif line.startswith("AREA "):
                label, *numbers = line[5:].split("|")
                add(areas, label, numbers)
            elif line.startswith("MISS "):
                misses.append(f"{stimulus}: {line}")
            elif line.startswith("PENDING "):
                pending.append(f"{stimulus}: {line}")

    print("Flop classes (bits):")
    for line in classes:
        print("  " + line)
    print(f"  {excluded} variables excluded, listed in the log")

    # latent: state left wrong at the end of the watch (a miss); pending: left
    # with a repair under way that a counter reports (not a miss)
    head = ["flips", "misses", "frames", "latent", "pending", "counted", "shared"]
    print(f"{'group':40} " + " ".join(f"{h:>7}" for h in head))
    for group in sorted(stats):
        print(f"{group:40} " + " ".join(f"{v:7}" for v in stats[group]))

    if aimed:
        # live: flips that found the flop in use in the flipped cycle
        head = ["flips", "live", "misses", "frames", "latent", "pending", "counted"]
        print("Aimed flips:")
        print(f"  {'group':70} " + " ".join(f"{h:>7}" for h in head))
        for group in sorted(aimed):
            print(f"  {group:70} " + " ".join(f"{v:7}" for v in aimed[group]))
            if aimed[group][0] >= 3 and aimed[group][1] == 0:
                problems.append(f"aimed group {group}: no flip found its flop in use")

    if areas:
        print("Targets:")
        print(f"  {'area':44} {'flips':>7} {'misses':>7} {'frames':>7}")
        for label in sorted(areas):
            f, m, frames = areas[label]
            print(f"  {label:44} {f:7} {m:7} {frames:7}")

    causes = {}
    for line in misses:
        for cause in re.search(r"MISS \[([^\]]*)\]", line).group(1).split(", "):
            causes[cause] = causes.get(cause, 0) + 1
    print("Misses by cause:")
    for cause in sorted(causes):
        print(f"  {cause}: {causes[cause]}")
    if not causes:
        print("  none")
    print("Misses:")
    for line in misses:
        print("  " + line)
    if not misses:
        print("  none")
    print(f"{len(pending)} flips left a reported repair under way at the end of the watch")
    for line in pending:
        print("  " + line)

    for problem in problems:
        print("ERROR " + problem)
    failed = len(misses) + (1 if problems else 0)
    print(f"fi: {max(flips - len(misses), 0)} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
