"""Applies each planted test bug of the mutant table to a copy of the tree and runs its test."""

import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

COPIED = ["rtl", "dv", "syn", "sw", "Makefile"]


def binary_for(test):
    """Executable that a successful build of the test leaves behind."""
    if test.startswith("unit-"):
        return pathlib.Path("build/unit") / test[len("unit-"):] / "tb"
    if test.startswith("px-unit-"):
        return pathlib.Path("build/px/unit") / test[len("px-unit-"):] / "tb"
    if test == "px-top-test":
        return pathlib.Path("build/px/top/obj/sl_px_top_test")
    return pathlib.Path("build/top/obj/sl_top_test")


def run_row(row, root, work, timeout, make_vars=()):
    ident, _, file_name, line, _, old, new, test = row
    copy = work / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for item in COPIED:
        source = root / item
        if source.is_dir():
            shutil.copytree(source, copy / item, ignore=shutil.ignore_patterns("build", "__pycache__"))
        elif source.exists():
            shutil.copy2(source, copy / item)

    # A baseline row has no file and runs its test on the unchanged copy.
    if file_name:
        target = copy / file_name
        lines = target.read_text().splitlines(keepends=True)
        index = int(line) - 1
        if index >= len(lines) or lines[index].strip() != old:
            # The line may have moved; it is still the mutant if its text is unique.
            matches = [i for i, text in enumerate(lines) if text.strip() == old]
            if len(matches) != 1:
                return "line-gone"
            index = matches[0]
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new + "\n"
        target.write_text("".join(lines))

    command = ["make", "--no-print-directory", "BUILD=build", *make_vars] + test.split()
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
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--survivors", type=pathlib.Path, help="hand unwaived survivors on to prove.py")
    parser.add_argument("--make-vars", nargs="*", default=[], help="variables for the make of every row")
    parser.add_argument("--test-vars", nargs="*", default=[], metavar="TEST:VAR=VALUE",
                        help="variables for the make of the rows of one test, after --make-vars")
    parser.add_argument("--baseline", action="store_true", help="first run every named test unchanged")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    lines = [r for r in args.table.read_text().splitlines() if r.strip() and not r.startswith("#")]
    rows = [r.split("\t") for r in lines[1:]]
    waived = {}
    waiver_file = args.table.with_name("waivers.tsv")
    if waiver_file.exists():
        for entry in waiver_file.read_text().splitlines()[1:]:
            ident, reason = entry.split("\t", 1)
            waived[ident] = reason

    selected = [row for row in rows if not args.only or row[0] in args.only]

    # The most used testbench is usually the largest, so its rows start first
    # and no long build is left for the end.
    uses = {}
    for row in selected:
        uses[row[7]] = uses.get(row[7], 0) + 1
    selected.sort(key=lambda row: -uses[row[7]])
    baselines = []
    if args.baseline:
        baselines = [(f"baseline-{test}", "", "", "", "", "", "", test)
                     for test in sorted(uses, key=lambda test: -uses[test]) if test.strip()]

    test_vars = {}
    for entry in args.test_vars:
        test, setting = entry.split(":", 1)
        test_vars.setdefault(test, []).append(setting)

    def evaluate(row):
        if not row[7].strip():
            return row[0], "no-test"
        make_vars = [*args.make_vars, *test_vars.get(row[7].split()[0], [])]
        return row[0], run_row(row, root, args.work, args.timeout, make_vars)

    results = []
    failed_baselines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, result in pool.map(evaluate, baselines + selected):
            if ident.startswith("baseline-"):
                # An unchanged copy must pass, or every kill of its test is void.
                result = {"survived": "pass", "killed": "fail"}.get(result, result)
                if result != "pass":
                    failed_baselines.append((ident, result))
            else:
                results.append((ident, result))
            print(f"{ident} {result}", flush=True)

    claimed = set()
    claim_file = args.table.with_name("equivalent.tsv")
    if claim_file.exists():
        claimed = {entry.split("\t", 1)[0] for entry in claim_file.read_text().splitlines()[1:]}
    if args.survivors:
        claimed |= {i for i, r in results if r == "survived" and i not in waived}
    # A claimed survivor only passes once prove.py has shown the equivalence.
    results = [(i, "equivalent-claim" if r == "survived" and i in claimed else r) for i, r in results]

    killed = sum(1 for _, r in results if r == "killed")
    accepted = sum(1 for i, r in results if r == "survived" and i in waived)
    accepted_results = ("killed", "equivalent-claim")
    bad = [(i, r) for i, r in results
           if r not in accepted_results and not (r == "survived" and i in waived)]
    claims = sum(1 for _, r in results if r == "equivalent-claim")
    if args.survivors:
        args.survivors.parent.mkdir(parents=True, exist_ok=True)
        args.survivors.write_text("".join(f"{i}\n" for i, r in results if r == "equivalent-claim"))
    print(f"mutants: {killed} killed, {claims} claimed equivalent, {accepted} waived, "
          f"{len(bad)} not killed")
    for ident, result in bad:
        print(f"  {ident}: {result}")
    for ident, result in failed_baselines:
        print(f"  {ident}: {result}")
    if len(waived) > 2:
        print("more than two waived mutants")
        return 1
    return 1 if bad or failed_baselines else 0


if __name__ == "__main__":
    sys.exit(main())
