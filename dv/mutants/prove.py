"""Proves with Yosys equivalence checking that a surviving planted test bug leaves its module unchanged."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys


def flatten(file_list):
    result = subprocess.run(
        ["syn/flist.sh", file_list], capture_output=True, text=True, check=True
    )
    return result.stdout.split()


def prove(row, files, internal, work, timeout, slang_flags="", cut=(), top=None):
    ident, _, file_name, line, _, old, new, _ = row
    text = pathlib.Path(file_name).read_text().splitlines(keepends=True)
    matches = [i for i, t in enumerate(text) if t.strip() == old]
    index = int(line) - 1
    if index >= len(text) or text[index].strip() != old:
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
    module = top or re.search(r"^module\s+(\w+)", "".join(text), re.M).group(1)
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + new + "\n"

    folder = work / ident
    folder.mkdir(parents=True, exist_ok=True)
    gate_file = folder / pathlib.Path(file_name).name
    gate_file.write_text("".join(text))
    gold = [str(pathlib.Path(f).resolve()) for f in files]
    gate = [str(gate_file.resolve()) if f == file_name else p for f, p in zip(files, gold)]

    # Internal signals that the bug changes on purpose are left unmatched, so
    # only the ports and the remaining state must agree. A name with a bit
    # range (seq_q[19:18]) is split into single bits and only those bits are
    # left unmatched, because the rest of the wire is needed for the induction.
    blacklist = ""
    split = ""
    if internal:
        unmatched = []
        for name in internal:
            bits = re.fullmatch(r"(.+)\[(\d+):(\d+)\]", name)
            if not bits:
                unmatched.append(name)
                continue
            wire, high, low = bits.group(1), int(bits.group(2)), int(bits.group(3))
            escaped = wire.replace("[", "\\[").replace("]", "\\]")
            split += f"splitnets w:{escaped}\n"
            unmatched += [f"{wire}[{i}]" for i in range(low, high + 1)]
        names = folder / "internal.txt"
        names.write_text("\n".join(unmatched) + "\n")
        blacklist = f"-blacklist {names}"

    # A cut macro becomes ports of the module, its outputs shared inputs of
    # gold and gate and its inputs outputs that must agree. This holds for any
    # macro contents and keeps the macro arrays out of the induction.
    boxes = "".join(f"--blackboxed-module {name} " for name in cut)
    evert = f"expose -evert {' '.join(f't:{name}' for name in cut)}\n" if cut else ""

    # Gold and gate are elaborated alike, then matched signal by signal and
    # proved with a two-cycle induction, as eqy does within each partition.
    def load(sources, name):
        return (
            f"read_slang {slang_flags}{boxes}{' '.join(sources)} --top {module}\n"
            f"proc\nflatten\n{evert}"
            f"memory\nopt -full\n{split}rename {module} {name}\ndesign -stash {name}\n"
        )

    script = (
        load(gold, "gold") + load(gate, "gate")
        + "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
        + f"equiv_make {blacklist} gold gate equiv\nhierarchy -top equiv\nasync2sync\n"
        + "equiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n"
    )
    config = folder / f"{ident}.ys"
    config.write_text(script)
    try:
        result = subprocess.run(
            ["yosys", "-q", "-l", str(folder / "yosys.log"), "-s", str(config)],
            capture_output=True,
            text=True,
            timeout=timeout,
            check=False,
        )
    except subprocess.TimeoutExpired:
        return "timeout"
    if result.returncode == 0:
        return "equivalent"
    return "not-equivalent"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--common", nargs="+", default=["rtl/sl_common.f"], help="file lists of every proof")
    parser.add_argument("--survivors", type=pathlib.Path, help="survivors from run.py, proved without a claim")
    parser.add_argument("--slang-flags", default="", help="extra read_slang options, such as -Wno-error=index-oob")
    parser.add_argument("--cut", nargs="*", default=[], help="memory macros replaced by cut points")
    args = parser.parse_args()

    rows = {}
    lines = [r for r in args.table.read_text().splitlines() if r.strip() and not r.startswith("#")]
    for entry in lines[1:]:
        row = entry.split("\t")
        rows[row[0]] = row
    # A claim may name the top module of its proof, a harness from its own
    # file list, in an optional top column.
    claims = args.table.with_name("equivalent.tsv").read_text().splitlines()
    columns = claims[0].split("\t")
    selected = []
    for entry in claims[1:]:
        fields = dict(zip(columns, entry.split("\t", len(columns) - 1)))
        claim = (fields["id"], fields["files"], fields["internal"], fields.get("top", "-"))
        if not args.only or claim[0] in args.only:
            selected.append(claim)
    if args.survivors:
        listed = {claim[0] for claim in selected}
        for ident in args.survivors.read_text().split():
            if ident not in listed and (not args.only or ident in args.only):
                selected.append((ident, "-", "-", "-"))

    def evaluate(claim):
        ident, file_list, internal, top = claim
        lists = args.common + ([] if file_list == "-" else [file_list])
        files = list(dict.fromkeys(f for name in lists for f in flatten(name)))
        names = [] if internal == "-" else internal.split()
        flags = args.slang_flags + " " if args.slang_flags else ""
        harness = None if top == "-" else top
        return ident, prove(rows[ident], files, names, args.work, args.timeout, flags, args.cut, harness)

    # Each proof is one Yosys process, and two of them take minutes.
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, result in pool.map(evaluate, selected):
            print(f"{ident} {result}", flush=True)
            failed += result != "equivalent"
    print(f"equivalence: {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
