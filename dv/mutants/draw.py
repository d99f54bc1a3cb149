"""Draws RTL lines for planted test bugs and appends them to the mutant table."""

import argparse
import hashlib
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"(?<![\w'])'0", "'1"),
    ("plus-to-minus", r"(?<=[\w\])]) \+ (?=[\w(])", " - "),
    ("minus-to-plus", r"(?<=[\w\])]) - (?=[\w(])", " + "),
    ("ge-to-gt", r" >= ", " > "),
    ("lt-to-le", r"(?<=[\w\])]) < (?=[\w(])", " <= "),
    ("negate-if", r"if \((.*)\) begin", r"if (!(\1)) begin"),
    ("drop-not", r"!(?=[\w(])", ""),
]

TABLE_HEADER = (
    "# Deliberate test bugs. Each row is applied to a copy of the tree, never to the product.\n"
    "id\tclass\tfile\tline\toperator\told\tnew\ttest\n"
)


def candidate_lines(path):
    """Lines of logic outside comments, declarations and the assertion section."""
    lines = path.read_text().splitlines()
    in_assertions = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("// ASSERTIONS"):
            in_assertions = True
        if stripped.startswith("endmodule"):
            in_assertions = False
        if in_assertions or not stripped or stripped.startswith("//"):
            continue
        code = stripped.split("//")[0]
        if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|`)", code):
            continue
        for _, pattern, _ in OPERATORS:
            if re.search(pattern, code):
                yield number, text
                break


def random_bytes(seed, size=1 << 16):
    """Repeatable bytes for shuf, so the draw can be checked."""
    out = bytearray()
    block = seed.encode()
    while len(out) < size:
        block = hashlib.sha256(block).digest()
        out += block
    return bytes(out)


def mutate(text):
    code, _, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return name, new_code + ("//" + comment if comment else "")
    raise ValueError(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--control", nargs="+", required=True, help="control-logic RTL files")
    parser.add_argument("--datapath", nargs="+", required=True, help="datapath RTL files")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="shoreline")
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--test", nargs="+", default=[], help="file=test pairs")
    parser.add_argument("--kind", choices=["both", "control", "datapath"], default="both")
    args = parser.parse_args()

    tests = dict(pair.split("=", 1) for pair in args.test)
    rows = []
    existing = []
    if args.table.exists():
        existing = [r for r in args.table.read_text().splitlines() if r and not r.startswith("#")][1:]
    taken = {tuple(r.split("\t")[2:4]) for r in existing}

    # Numbers of rows that left the table are never given out again.
    used = [r.split("\t")[0] for r in existing]
    removed = args.table.with_name("removed.tsv")
    if removed.exists():
        used += [r.split("\t")[0] for r in removed.read_text().splitlines()[1:] if r]
    next_id = max((int(ident[1:]) for ident in used), default=0) + 1
    for kind, files in (("control", args.control), ("datapath", args.datapath)):
        if args.kind not in ("both", kind):
            continue
        count = args.count // 2 if args.kind == "both" else args.count
        pool = [f"{f}:{n}" for f in files for n, _ in candidate_lines(pathlib.Path(f))]
        pool = [p for p in pool if tuple(p.rsplit(":", 1)) not in taken]
        source = args.table.parent / f".random-{kind}"
        source.write_bytes(random_bytes(f"{args.seed}-{kind}"))
        drawn = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(sorted(pool)) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()
        source.unlink()
        for entry in drawn:
            file_name, number = entry.rsplit(":", 1)
            text = pathlib.Path(file_name).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            test = next((t for prefix, t in tests.items() if file_name.startswith(prefix)), "")
            rows.append(
                f"M{next_id:02d}\t{kind}\t{file_name}\t{number}\t{operator}\t"
                f"{text.strip()}\t{new.strip()}\t{test}\n"
            )
            next_id += 1

    with args.table.open("a") as table:
        if not existing:
            table.write(TABLE_HEADER)
        table.writelines(rows)


if __name__ == "__main__":
    main()
