#!/usr/bin/env python3
"""Plant each fault of a table into a copy of the RTL and check that its proof fails there."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BMC_DEPTH = 48


def copy_tree(out):
    if os.path.exists(out):
        shutil.rmtree(out)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(out, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv", "px", "formal"), os.path.join(out, "dv", "px", "formal"),
                    ignore=shutil.ignore_patterns("__pycache__"))


def plant(out, path, find, replace):
    target = os.path.join(out, path)
    with open(target) as handle:
        text = handle.read()
    count = text.count(find)
    if count != 1:
        return f"the text to replace occurs {count} times"
    with open(target, "w") as handle:
        handle.write(text.replace(find, replace))
    return None


def as_bmc(sby_path):
    # A k-induction proof that only fails induction proves nothing about the
    # fault, so the copy runs as a bounded check from reset instead.
    with open(sby_path) as handle:
        text = handle.read()
    if "smtbmc" not in text:
        return
    text = re.sub(r"^((?:\w+: )?)mode prove$", r"\1mode bmc", text, flags=re.M)
    text = re.sub(r"^((?:\w+: )?)depth \d+$", rf"\g<1>depth {BMC_DEPTH}", text, flags=re.M)
    with open(sby_path, "w") as handle:
        handle.write(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--faults", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--only", help="run the rows of this proof only")
    args = parser.parse_args()

    with open(args.faults) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    if not rows:
        print("plant: no faults in the table")
        return 1

    failures = 0
    for index, row in enumerate(rows, 1):
        proof = row["proof"]
        if args.only and proof != args.only:
            continue
        out = os.path.abspath(os.path.join(args.out, f"{index:02d}"))
        copy_tree(out)
        problem = plant(out, row["file"], row["find"].replace("\\n", "\n"),
                        row["replace"].replace("\\n", "\n"))
        if problem:
            print(f"{index:02d} {proof}: NOT PLANTED ({problem}): {row['fault']}")
            failures += 1
            continue
        formal = os.path.join(out, "dv", "px", "formal")
        as_bmc(os.path.join(formal, row["sby"]))
        command = ["sby", "-f", "-d", os.path.join(out, "run"), row["sby"]]
        if row["task"]:
            command.append(row["task"])
        start = time.time()
        env = dict(os.environ, TMPDIR="/tmp")
        subprocess.run(command, cwd=formal, env=env, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, check=False)
        status_file = os.path.join(out, "run", "status")
        status = open(status_file).read().split()[0] if os.path.exists(status_file) else "NONE"
        elapsed = time.time() - start
        verdict = "caught" if status == "FAIL" else f"NOT CAUGHT ({status})"
        print(f"{index:02d} {proof}: {verdict} in {elapsed:.0f} s: {row['fault']}")
        if status != "FAIL":
            failures += 1

    print(f"plant: {failures} faults not caught")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
