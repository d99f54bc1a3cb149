"""Applies each planted test bug of the mutant table to a copy of the tree and runs its test."""

import argparse
import pathlib
import shutil
import subprocess
import sys

COPIED = ["rtl", "dv", "syn", "sw", "Makefile"]


def binary_for(test):
    """Executable that a successful build of the test leaves behind."""
    if test.startswith("unit-"):
        return pathlib.Path("build/unit") / test[len("unit-"):] / "tb"
    return pathlib.Path("build/top/obj/sl_top_test")


def run_row(row, root, work, timeout):
    ident, _, file_name, line, _, old, new, test = row
    copy = work / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = root / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, copy / item)

    target = copy / file_name
    lines = target.read_text().splitlines(keepends=True)
    index = int(line) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return "line-gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    command = ["make", "--no-print-directory", "BUILD=build"] + test.split()
    try:
        result = subprocess.run(
            command, cwd=copy, capture_output=True, text=True, timeout=timeout, check=False
        )
    except subprocess.TimeoutExpired:
        return "timeout"
    (copy / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0:
        return "survived"
    if not (copy / binary_for(test.split()[0])).exists():
        return "build-error"
    return "killed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    rows = [r.split("\t") for r in args.table.read_text().splitlines()[1:] if r.strip()]
    waived = {}
    waiver_file = args.table.with_name("waivers.tsv")
    if waiver_file.exists():
        for entry in waiver_file.read_text().splitlines()[1:]:
            ident, reason = entry.split("\t", 1)
            waived[ident] = reason

    results = []
    for row in rows:
        if args.only and row[0] not in args.only:
            continue
        if not row[7].strip():
            results.append((row[0], "no-test"))
        else:
            results.append((row[0], run_row(row, root, args.work, args.timeout)))
        print(f"{results[-1][0]} {results[-1][1]}", flush=True)

    killed = sum(1 for _, r in results if r == "killed")
    accepted = sum(1 for i, r in results if r == "survived" and i in waived)
    bad = [(i, r) for i, r in results if r != "killed" and not (r == "survived" and i in waived)]
    print(f"mutants: {killed} killed, {accepted} waived, {len(bad)} not killed")
    for ident, result in bad:
        print(f"  {ident}: {result}")
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
