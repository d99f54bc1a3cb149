"""Compiler wrapper that reuses an object file built from the same source, headers and flags."""

import hashlib
import os
import pathlib
import shutil
import subprocess
import sys


def key_of(command, source):
    """Hash of the command, the source and every header of the build folder."""
    digest = hashlib.sha256()
    digest.update("\0".join(command).encode())
    digest.update(pathlib.Path(source).read_bytes())
    # Verilator writes every header of the model into the build folder, and
    # the precompiled headers are built from them, so they cover the includes
    # that can differ between two copies.
    for header in sorted(pathlib.Path(".").glob("*.h")):
        digest.update(header.name.encode() + b"\0")
        digest.update(header.read_bytes())
    return digest.hexdigest()


def main():
    command = sys.argv[1:]
    cache = os.environ.get("MUTANT_OBJCACHE")
    sources = [arg for arg in command if arg.endswith(".cpp")]
    if not cache or "-c" not in command or len(sources) != 1:
        return subprocess.run(command, check=False).returncode

    source = sources[0]
    if "-o" in command:
        output = pathlib.Path(command[command.index("-o") + 1])
    else:
        output = pathlib.Path(pathlib.Path(source).stem + ".o")
    stored = pathlib.Path(cache) / (key_of(command, source) + ".o")
    if stored.exists():
        shutil.copyfile(stored, output)
        return 0

    status = subprocess.run(command, check=False).returncode
    if status == 0:
        # Written under a temporary name first, because copies build side by side.
        stored.parent.mkdir(parents=True, exist_ok=True)
        partial = stored.with_suffix(f".{os.getpid()}.part")
        shutil.copyfile(output, partial)
        os.replace(partial, stored)
    return status


if __name__ == "__main__":
    sys.exit(main())
