#!/usr/bin/env python3
"""Compare the register map and counter table of the Shoreline-PX interface
specification with the C register header, and fail on any disagreement."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
SPEC = ROOT / "doc" / "px" / "interface.rst"
HEADER = ROOT / "sw" / "sl_px_regs.h"
PREFIX = "SL_PX_"

# Counter names in the header, keyed by a phrase of the table row
COUNTER_GROUPS = {
    "dropped as late": "LATE",
    "dropped as out of order": "ORDER",
    "dropped for a full memory": "FULL",
}
COUNTER_UNITS = {
    "timing": "TMR_TIMING",
    "lanes": "TMR_LANES",
    "BX table": "TMR_TABLE",
    "trigger unit": "TMR_TRIGGER",
    "readout": "TMR_READOUT",
    "slow control": "TMR_SLOW",
}
COUNTER_PHRASES = {
    "TRIGGER commands decoded": "TRIGGERS",
    "Triggers skipped": "SKIPPED",
    "Events sent": "EVENTS",
    "lost to a fifth skip run": "SKIP_LOST",
    "records read from the hit memory": "MEM_SINGLE",
    "Hit-memory double errors": "MEM_DOUBLE",
    "Single errors corrected in the other buffers": "BUF_SINGLE",
    "Double errors in the other buffers": "BUF_DOUBLE",
    "codes corrected": "FCMD_CORRECTED",
    "detected as uncorrectable": "FCMD_DETECTED",
    "Orbit errors": "ORBIT_ERROR",
    "Phase errors": "PHASE_ERROR",
    "RESYNC commands": "RESYNC",
    "Records discarded by RESYNC": "DISCARDED_RECORDS",
    "Queue entries discarded by RESYNC": "DISCARDED_ENTRIES",
}

errors = []


def fail(message):
    errors.append(message)


def section(text, title):
    """Text of the section with the given title, up to the next title."""
    lines = text.splitlines()
    for i, line in enumerate(lines):
        if line.strip() == title and i + 1 < len(lines) and re.fullmatch(r"[-~=]+", lines[i + 1]):
            body = []
            for j in range(i + 2, len(lines)):
                if j + 1 < len(lines) and lines[j + 1] and re.fullmatch(r"[-~=]{3,}", lines[j + 1]):
                    break
                body.append(lines[j])
            return "\n".join(body)
    raise SystemExit(f"check_regs: section '{title}' not found in the specification")


def list_table(text):
    """Rows of the first list-table in the text, header row dropped."""
    rows = []
    cell = None
    for line in text.splitlines():
        match = re.match(r"^\s*\* - (.*)$", line)
        if match:
            rows.append([match.group(1).strip()])
            cell = rows[-1]
            continue
        match = re.match(r"^\s+-(?: (.*))?$", line)
        if match and cell is not None:
            cell.append((match.group(1) or "").strip())
            continue
        if cell is not None and line.strip() and line.startswith("       "):
            cell[-1] = (cell[-1] + " " + line.strip()).strip()
    if not rows:
        raise SystemExit("check_regs: no list-table found")
    return rows[1:]


def mask(msb, lsb):
    return ((1 << (msb - lsb + 1)) - 1) << lsb


def parse_counters(text):
    counters = {}
    arrays = {}
    for row in list_table(section(text, "Counters")):
        if len(row) != 2:
            fail(f"counter row {row} does not have two columns")
            continue
        index, description = row
        span = re.fullmatch(r"(\d+) to (\d+)", index)
        if span:
            first, last = int(span.group(1)), int(span.group(2))
            groups = [name for phrase, name in COUNTER_GROUPS.items() if phrase in description]
            if groups:
                if len(groups) != 1:
                    fail(f"counter row {index} matches {len(groups)} group names")
                    continue
                arrays[groups[0]] = (first, last - first + 1)
                continue
            if " in " not in description:
                fail(f"counter row {index} '{description}' not understood")
                continue
            units = re.split(r", | and ", description.split(" in ", 1)[1])
            if len(units) != last - first + 1:
                fail(f"counter row {index} names {len(units)} units")
            for i, unit in zip(range(first, last + 1), units):
                if unit not in COUNTER_UNITS:
                    fail(f"counter unit '{unit}' has no header name")
                    continue
                counters[COUNTER_UNITS[unit]] = i
            continue
        hits = [name for phrase, name in COUNTER_PHRASES.items() if phrase in description]
        if len(hits) != 1:
            fail(f"counter {index} '{description}' matches {len(hits)} header names")
            continue
        counters[hits[0]] = int(index)
    return counters, arrays


def parse_registers(text, num_counters):
    registers = {}
    for row in list_table(section(text, "Register map")):
        if len(row) != 5:
            fail(f"register map row {row} does not have five columns")
            continue
        address, name, access, reset, fields = row
        match = re.fullmatch(r"``(\w+)(\*|\[\w\])?``", name)
        if not match:
            fail(f"register name {name} not understood")
            continue
        reg = {"name": match.group(1).rstrip("_"), "access": access, "reset": None,
               "array": None, "window": None, "fields": {}, "mask": None, "bits": None}
        if match.group(2) == "*":
            # A window of active copies at a fixed offset from the shadow registers
            span = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", address)
            offset = re.search(r"plus (0x[0-9A-Fa-f]+)", fields)
            if not span or not offset or reset != "as the shadow":
                fail(f"window {name} not understood")
                continue
            reg["window"] = (int(span.group(1), 16), int(span.group(2), 16), int(offset.group(1), 16))
            registers[reg["name"]] = reg
            continue
        try:
            reg["reset"] = int(reset, 0)
        except ValueError:
            fail(f"reset value {reset} of {name} not understood")
            continue
        array_match = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d*)([a-z])", address)
        pair_match = re.fullmatch(r"(0x[0-9A-Fa-f]+), (0x[0-9A-Fa-f]+)", address)
        range_match = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", address)
        if array_match:
            stride = int(array_match.group(2) or "1")
            if "table below" not in fields:
                fail(f"array {name} has no count")
                continue
            reg["addr"] = int(array_match.group(1), 16)
            reg["array"] = (num_counters, stride)
            reg["bytes"] = stride
        elif pair_match or range_match:
            match = pair_match or range_match
            first = int(match.group(1), 16)
            last = int(match.group(2), 16)
            reg["addr"] = first
            reg["bytes"] = last - first + 1
        elif re.fullmatch(r"0x[0-9A-Fa-f]+", address):
            reg["addr"] = int(address, 16)
            reg["bytes"] = 1
        else:
            fail(f"address {address} of {reg['name']} not understood")
            continue

        for msb, lsb, field in re.findall(r"\[(\d+)(?::(\d+))?\]\s*``(\w+)``", fields):
            lsb = lsb or msb
            reg["fields"][field.upper()] = (int(lsb), mask(int(msb), int(lsb)))
        unnamed = re.match(r"^\[(\d+):(\d+)\](?!\s*``)", fields)
        if unnamed:
            reg["mask"] = mask(int(unnamed.group(1)), int(unnamed.group(2)))
        bits = re.search(r"\b(\d+)(?: |-)bits?\b", fields)
        if bits:
            reg["bits"] = int(bits.group(1))
        registers[reg["name"]] = reg
    return registers


def parse_header(text):
    if not re.search(r"#ifndef SL_PX_REGS_H\s+#define SL_PX_REGS_H", text):
        fail("sl_px_regs.h has no include guard")
    macros = {}
    for name, arg, body in re.findall(r"^#define (SL_PX_\w+)(\(\w+\))? (.+)$", text, re.M):
        body = body.strip()
        array = re.fullmatch(r"\((0x[0-9A-Fa-f]+|\d+)u \+ (\d+)u \* \(i\)\)", body)
        base = re.fullmatch(r"\((\d+)u \+ \(g\)\)", body)
        offset = re.fullmatch(r"\(\(shadow\) \+ (0x[0-9A-Fa-f]+)u\)", body)
        if arg == "(i)" and array:
            macros[name] = ("array", int(array.group(1), 0), int(array.group(2)))
        elif arg == "(g)" and base:
            macros[name] = ("group", int(base.group(1)))
        elif arg == "(shadow)" and offset:
            macros[name] = ("offset", int(offset.group(1), 16))
        elif not arg and re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u", body):
            macros[name] = int(body[:-1], 0)
        elif not arg and re.fullmatch(r"SL_PX_ACCESS_\w+", body):
            macros[name] = body
        else:
            fail(f"sl_px_regs.h macro {name} has an unexpected body '{body}'")
    return macros


def expect(macros, used, name, value):
    used.add(name)
    if name not in macros:
        fail(f"sl_px_regs.h lacks {name}")
    elif macros[name] != value:
        fail(f"sl_px_regs.h {name} is {macros[name]!r}, the specification gives {value!r}")


def main():
    spec = Path(sys.argv[1]) if len(sys.argv) > 1 else SPEC
    header = Path(sys.argv[2]) if len(sys.argv) > 2 else HEADER
    text = spec.read_text()
    counters, arrays = parse_counters(text)
    num_counters = len(counters) + sum(count for _, count in arrays.values())
    registers = parse_registers(text, num_counters)
    macros = parse_header(header.read_text())
    used = set()
    for kind, code in (("RO", 0), ("RW", 1), ("WO", 2), ("SH", 3)):
        expect(macros, used, f"{PREFIX}ACCESS_{kind}", code)

    for name, reg in registers.items():
        prefix = f"{PREFIX}{name}"
        expect(macros, used, f"{prefix}_ACCESS", f"{PREFIX}ACCESS_{reg['access']}")
        if reg["window"]:
            first, last, offset = reg["window"]
            expect(macros, used, f"{prefix}_ADDR", ("offset", offset))
            expect(macros, used, f"{prefix}_FIRST", first)
            expect(macros, used, f"{prefix}_LAST", last)
            continue
        if reg["array"]:
            count, stride = reg["array"]
            expect(macros, used, f"{prefix}_ADDR", ("array", reg["addr"], stride))
            expect(macros, used, f"{prefix}_COUNT", count)
        else:
            expect(macros, used, f"{prefix}_ADDR", reg["addr"])
        expect(macros, used, f"{prefix}_BYTES", reg["bytes"])
        expect(macros, used, f"{prefix}_RESET", reg["reset"])
        if reg["bits"] is not None:
            expect(macros, used, f"{prefix}_BITS", reg["bits"])
        if reg["mask"] is not None:
            expect(macros, used, f"{prefix}_MASK", reg["mask"])
        for field, (pos, field_mask) in reg["fields"].items():
            expect(macros, used, f"{prefix}_{field}_POS", pos)
            expect(macros, used, f"{prefix}_{field}_MASK", field_mask)

    for name, index in counters.items():
        expect(macros, used, f"{PREFIX}CNT_{name}", index)
    for name, (first, count) in arrays.items():
        expect(macros, used, f"{PREFIX}CNT_{name}", ("group", first))
        if count != 8:
            fail(f"counter group {name} has {count} entries, not one per column group")
    expect(macros, used, f"{PREFIX}CNT_NUM", num_counters)
    indices = sorted(list(counters.values()) +
                     [first + g for first, count in arrays.values() for g in range(count)])
    if indices != list(range(num_counters)):
        fail("counter indices in the specification are not 0 to N-1")

    # The window must cover exactly the shadow registers moved by its offset
    if "ACTIVE" in registers and registers["ACTIVE"]["window"]:
        first, last, offset = registers["ACTIVE"]["window"]
        shadows = [r for r in registers.values() if r["access"] == "SH"]
        low = min(r["addr"] for r in shadows) + offset
        high = max(r["addr"] + r["bytes"] - 1 for r in shadows) + offset
        if (low, high) != (first, last):
            fail(f"ACTIVE_* spans 0x{first:04X} to 0x{last:04X}, the shadows plus the offset "
                 f"0x{low:04X} to 0x{high:04X}")

    for name in sorted(set(macros) - used):
        fail(f"sl_px_regs.h defines {name}, which the specification does not name")

    if errors:
        for message in errors:
            print(f"check_regs: {message}")
        print(f"check_regs: FAIL ({len(errors)} disagreements)")
        return 1
    print(f"check_regs: PASS ({len(registers)} registers, {num_counters} counters)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
