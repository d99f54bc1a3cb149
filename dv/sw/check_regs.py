#!/usr/bin/env python3
"""Compare the register map and counter table of the interface specification
with the C register header, and fail on any disagreement."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SPEC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "sw" / "sl_regs.h"

# Counter names in the header, keyed by a phrase of the table row
COUNTER_UNITS = {
    "timing": "TMR_TIMING",
    "aligner": "TMR_ALIGN",
    "normalizer": "TMR_NORM",
    "MAC array": "TMR_MAC",
    "weight store": "TMR_STORE",
    "frame builder": "TMR_FRAME",
    "slow control": "TMR_SLOW",
}
COUNTER_PHRASES = {
    "single errors corrected": "SRAM_SINGLE",
    "double errors": "SRAM_DOUBLE",
    "Alignment-buffer ECC": "ALIGN_ECC",
    "Delay-line ECC": "DLINE_ECC",
    "Ring parity repairs": "RING_REPAIR",
    "codes corrected": "FCMD_CORRECTED",
    "detected as uncorrectable": "FCMD_DETECTED",
    "Orbit errors": "ORBIT_ERROR",
    "Lock losses": "LOCK_LOSS",
    "Stamp mismatches": "STAMP_MISMATCH",
    "Dropped frames": "DROPPED",
    "Crossing-history ECC": "HIST_ECC",
    "marker errors": "PHASE_ERROR",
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


def parse_spec(text):
    ports = list_table(section(text, "Ports"))
    lanes = None
    for row in ports:
        if row[0] == "``link_valid``":
            lanes = int(row[2])
    if lanes is None:
        raise SystemExit("check_regs: link_valid width not found in the port table")

    counters = {}
    for row in list_table(section(text, "Counters")):
        index, description = row[0], row[1]
        span = re.fullmatch(r"(\d+) to (\d+)", index)
        if span:
            units = re.split(r", | and ", description.split(" in ", 1)[1])
            indices = range(int(span.group(1)), int(span.group(2)) + 1)
            if len(units) != len(indices):
                fail(f"counter row {index} names {len(units)} units")
            for i, unit in zip(indices, units):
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
    registers = {}
    for row in list_table(section(text, "Register map")):
        if len(row) != 5:
            fail(f"register map row {row} does not have five columns")
            continue
        address, name, access, reset, fields = row
        match = re.fullmatch(r"``(\w+)(\[\w\])?``", name)
        if not match:
            fail(f"register name {name} not understood")
            continue
        reg = {"name": match.group(1), "access": access, "reset": int(reset, 0),
               "array": None, "fields": {}, "mask": None, "bits": None, "values": {}}
        array_match = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d*)([a-z])", address)
        pair_match = re.fullmatch(r"(0x[0-9A-Fa-f]+), (0x[0-9A-Fa-f]+)", address)
        range_match = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", address)
        if array_match:
            stride = int(array_match.group(2) or "1")
            count_match = re.search(r"\b0 to (\d+)", fields)
            if count_match:
                count = int(count_match.group(1)) + 1
            elif "table below" in fields:
                count = len(counters)
            else:
                count = lanes
            reg["addr"] = int(array_match.group(1), 16)
            reg["array"] = (count, stride)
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
            for value, label in re.findall(r"\b(\d+) ([a-z]+)\b", fields[unnamed.end():]):
                reg["values"][label.upper()] = int(value)
        for value, label in re.findall(r"\b(0x[0-9A-Fa-f]+) (write|read)\b", fields):
            reg["values"][label.upper()] = int(value, 16)
        bits = re.search(r"\b(\d+)(?: |-)bits?\b", fields)
        if bits:
            reg["bits"] = int(bits.group(1))
        registers[reg["name"]] = reg

    return registers, counters


def parse_header(text):
    if not re.search(r"#ifndef SL_REGS_H\s+#define SL_REGS_H", text):
        fail("sl_regs.h has no include guard")
    macros = {}
    for name, arg, body in re.findall(r"^#define (SL_\w+)(\(i\))? (.+)$", text, re.M):
        body = body.strip()
        array = re.fullmatch(r"\((0x[0-9A-Fa-f]+)u \+ (\d+)u \* \(i\)\)", body)
        if arg and array:
            macros[name] = ("array", int(array.group(1), 16), int(array.group(2)))
        elif re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)u", body):
            macros[name] = int(body[:-1], 0)
        elif re.fullmatch(r"SL_ACCESS_\w+", body):
            macros[name] = body
        else:
            fail(f"sl_regs.h macro {name} has an unexpected body '{body}'")
    return macros


def expect(macros, used, name, value):
    used.add(name)
    if name not in macros:
        fail(f"sl_regs.h lacks {name}")
    elif macros[name] != value:
        fail(f"sl_regs.h {name} is {macros[name]!r}, the specification gives {value!r}")


def main():
    spec = Path(sys.argv[1]) if len(sys.argv) > 1 else SPEC
    header = Path(sys.argv[2]) if len(sys.argv) > 2 else HEADER
    registers, counters = parse_spec(spec.read_text())
    macros = parse_header(header.read_text())
    used = {f"SL_ACCESS_{kind}" for kind in ("RO", "RW", "WO", "SH")}
    for kind, code in (("RO", 0), ("RW", 1), ("WO", 2), ("SH", 3)):
        if not isinstance(macros.get(f"SL_ACCESS_{kind}"), int):
            fail(f"sl_regs.h lacks SL_ACCESS_{kind}")

    for name, reg in registers.items():
        prefix = f"SL_{name}"
        if reg["array"]:
            count, stride = reg["array"]
            expect(macros, used, f"{prefix}_ADDR", ("array", reg["addr"], stride))
            expect(macros, used, f"{prefix}_COUNT", count)
        else:
            expect(macros, used, f"{prefix}_ADDR", reg["addr"])
        expect(macros, used, f"{prefix}_BYTES", reg["bytes"])
        expect(macros, used, f"{prefix}_ACCESS", f"SL_ACCESS_{reg['access']}")
        expect(macros, used, f"{prefix}_RESET", reg["reset"])
        if reg["bits"] is not None:
            expect(macros, used, f"{prefix}_BITS", reg["bits"])
        if reg["mask"] is not None:
            expect(macros, used, f"{prefix}_MASK", reg["mask"])
        for field, (pos, field_mask) in reg["fields"].items():
            expect(macros, used, f"{prefix}_{field}_POS", pos)
            expect(macros, used, f"{prefix}_{field}_MASK", field_mask)
        for label, value in reg["values"].items():
            expect(macros, used, f"{prefix}_{label}", value)

    for name, index in counters.items():
        expect(macros, used, f"SL_CNT_{name}", index)
    expect(macros, used, "SL_CNT_NUM", len(counters))
    if sorted(counters.values()) != list(range(len(counters))):
        fail("counter indices in the specification are not 0 to N-1")
    if "COUNTER" in registers and registers["COUNTER"]["array"][0] != len(counters):
        fail("COUNTER register count differs from the counter table")

    for name in sorted(set(macros) - used):
        fail(f"sl_regs.h defines {name}, which the specification does not name")

    if errors:
        for message in errors:
            print(f"check_regs: {message}")
        print(f"check_regs: FAIL ({len(errors)} disagreements)")
        return 1
    print(f"check_regs: PASS ({len(registers)} registers, {len(counters)} counters)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
