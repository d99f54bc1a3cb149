#!/usr/bin/env python3
import re
import sys


def main():
    jobs = int(sys.argv[1])
    wanted = int(sys.argv[2])
    lines = open(sys.argv[3], errors="replace").read().splitlines()

    classes = [line[6:] for line in lines if line.startswith("CLASS ")]
    excluded = [line for line in lines if line.startswith("EXCLUDED ")]
    misses = [line for line in lines if line.startswith("MISS ")]
    latent = [line for line in lines if line.startswith("LATENT ")]
    results = [re.match(r"RESULT worker (\d+) flips (\d+) misses (\d+) seconds ([\d.]+)", line) for line in lines]
    results = [r for r in results if r]
    golden = next((line for line in lines if line.startswith("golden run:")), None)
    exit_line = next((line for line in lines if line.startswith("exit ")), "exit ?")

    stats = {}
    for line in lines:
        if line.startswith("STAT "):
            group, *numbers = line[5:].split("|")
            total = stats.setdefault(group, [0] * 5)
            for i, value in enumerate(numbers):
                total[i] += int(value)

    problems = []
    if golden is None:
        problems.append("the unflipped run did not finish")
    if exit_line != "exit 0":
        problems.append(f"the campaign process ended with {exit_line}")
    if len(results) != jobs:
        problems.append(f"{len(results)} of {jobs} workers reported")
    flips = sum(int(r.group(2)) for r in results)
    if flips != wanted:
        problems.append(f"{flips} of {wanted} flips ran")
    problems += [line for line in lines if line.startswith("FAIL")]

    print("Flop classes (bits):")
    for line in classes:
        print("  " + line)
    print(f"  {len(excluded)} variables excluded, listed in the log")
    if golden:
        print(golden)
    seconds = max((float(r.group(4)) for r in results), default=0.0)
    if seconds > 0:
        print(f"{flips} flips in {seconds:.1f} s with {jobs} workers, {flips / seconds:.1f} flips/s")

    print(f"{'group':24} {'flips':>7} {'misses':>7} {'frames':>7} {'latent':>7} {'counted':>8}")
    for group in sorted(stats):
        f, m, frames, lat, counted = stats[group]
        print(f"{group:24} {f:7} {m:7} {frames:7} {lat:7} {counted:8}")

    causes = {}
    for line in misses:
        for cause in re.match(r"MISS \[([^\]]*)\]", line).group(1).split(", "):
            causes.setdefault(cause, []).append(line)
    print("Misses by cause:")
    for cause in sorted(causes):
        print(f"  {cause}: {len(causes[cause])}, for example")
        print(f"    {causes[cause][0]}")
    if not causes:
        print("  none")
    print(f"{len(latent)} flips left state that differed at the end of the watch")

    for problem in problems:
        print("ERROR " + problem)
    failed = len(misses) + (1 if problems else 0)
    print(f"fi: {max(flips - len(misses), 0)} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
