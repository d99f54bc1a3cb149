"""Proves with eqy that a surviving planted test bug leaves its module equivalent to the original."""

import argparse
import pathlib
import re
import subprocess
import sys


def flatten(file_list):
    result = subprocess.run(
        ["syn/flist.sh", file_list], capture_output=True, text=True, check=True
    )
    return result.stdout.split()


def prove(row, files, work, timeout):
    ident, _, file_name, line, _, old, new, _ = row
    text = pathlib.Path(file_name).read_text().splitlines(keepends=True)
    matches = [i for i, t in enumerate(text) if t.strip() == old]
    index = int(line) - 1
    if index >= len(text) or text[index].strip() != old:
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
    module = re.search(r"^module\s+(\w+)", "".join(text), re.M).group(1)
    indent = text[index][: len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + new + "\n"

    folder = work / ident
    folder.mkdir(parents=True, exist_ok=True)
    gate_file = folder / pathlib.Path(file_name).name
    gate_file.write_text("".join(text))
    gold = [str(pathlib.Path(f).resolve()) for f in files]
    gate = [str(gate_file.resolve()) if f == file_name else p for f, p in zip(files, gold)]
    script = (
        f"[gold]\nread_slang {' '.join(gold)} --top {module}\nprep -top {module}\n\n"
        f"[gate]\nread_slang {' '.join(gate)} --top {module}\nprep -top {module}\n\n"
        "[strategy sat]\nuse sat\ndepth 5\n"
    )
    config = folder / f"{ident}.eqy"
    config.write_text(script)
    try:
        result = subprocess.run(
            ["eqy", "-f", "-d", str(folder / "run"), str(config)],
            capture_output=True,
            text=True,
            timeout=timeout,
            check=False,
        )
    except subprocess.TimeoutExpired:
        return "timeout"
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "equivalent"
    return "not-equivalent"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = {}
    lines = [r for r in args.table.read_text().splitlines() if r.strip() and not r.startswith("#")]
    for entry in lines[1:]:
        row = entry.split("\t")
        rows[row[0]] = row
    claims = args.table.with_name("equivalent.tsv")
    failed = 0
    for entry in claims.read_text().splitlines()[1:]:
        ident, file_list, _ = entry.split("\t", 2)
        files = flatten("rtl/sl_common.f") + flatten(file_list)
        result = prove(rows[ident], files, args.work, args.timeout)
        print(f"{ident} {result}", flush=True)
        failed += result != "equivalent"
    print(f"equivalence: {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
