#!/usr/bin/env python3
"""Histogrammer register header check against the RTL package and the interface document"""

import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "thy_hist_regs.h"
PACKAGE = ROOT / "rtl" / "hist" / "thy_hist_pkg.sv"
INTERFACE = ROOT / "doc" / "hist_interface.rst"
PREFIX = "THY_HIST_"


class CheckError(Exception):
    """A source that cannot be read as expected."""


def parse_number(text):
    """Read a SystemVerilog or C number, or return None."""
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"\d*'([hdb])([0-9A-Fa-f]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def package_values():
    """Read the numeric localparams and the enum values of thy_hist_pkg."""
    text = PACKAGE.read_text()
    values = {}
    pattern = r"localparam\s+(?:int unsigned|logic(?:\s*\[[^\]]+\])?)\s+(\w+)\s*=\s*([^;]+);"
    for match in re.finditer(pattern, text):
        name, expression = match.group(1), match.group(2).strip()
        number = parse_number(expression)
        if number is None:
            # Constants built from earlier ones, for example FRAME_WRITTEN + 1
            try:
                number = eval(expression, {"__builtins__": {}}, dict(values))
            except (NameError, SyntaxError, TypeError):
                continue
        values[name] = number

    enums = {}
    for body, type_name in re.findall(r"typedef enum logic \[[^\]]+\] \{(.*?)\}\s*(\w+);", text, re.S):
        enums[type_name] = {name: parse_number(value) for name, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body)}
    for type_name in ("bank_state_e", "cause_e"):
        if type_name not in enums:
            raise CheckError(f"{type_name} not found in {PACKAGE.name}")
    return values, enums


def header_values():
    """Compile a program that prints every constant of the header."""
    compiler = shutil.which("cc")
    if compiler is None:
        raise CheckError("no C compiler (cc) on PATH")
    text = HEADER.read_text()
    names = [m.group(1) for m in re.finditer(r"^#define\s+(THY_HIST_\w+)\s+\S", text, re.M)
             if not m.group(1).endswith("_H")]
    lines = [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    for bank in (0, 1):
        lines.append(f'  printf("THY_HIST_FRAME_ADDR_{bank} %llu\\n", '
                     f"(unsigned long long)(THY_HIST_FRAME_ADDR({bank}u, THY_HIST_FRAME_RECORDS)));")
    source = ('#include <stdio.h>\n#include "thy_hist_regs.h"\nint main(void) {\n' + "\n".join(lines) +
              "\n  return 0;\n}\n")
    with tempfile.TemporaryDirectory() as work:
        program = Path(work) / "dump.c"
        program.write_text(source)
        subprocess.run([compiler, "-O0", "-std=c99", "-Wall", "-Werror", f"-I{HEADER.parent}", "-o",
                        str(Path(work) / "dump"), str(program)], check=True)
        output = subprocess.run([str(Path(work) / "dump")], capture_output=True, text=True, check=True).stdout
    return {line.split()[0]: int(line.split()[1]) for line in output.splitlines()}


def bit_range(text):
    """Read '15:0' or '31' as (shift, width)."""
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    if not match:
        raise CheckError(f"unreadable bit range '{text}'")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def single_bit(name, shift):
    """Pair a one-bit field's shift and mask."""
    return [(f"{PREFIX}{name}_SHIFT", shift), (f"{PREFIX}{name}_MASK", 1 << shift)]


def read_tables(text):
    """Split every simple reStructuredText table into rows of cells, joining continuation lines."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if not re.fullmatch(r"=+( +=+)+", lines[index]):
            index += 1
            continue
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[index])]
        rows = []
        rules = 1
        index += 1
        while index < len(lines) and rules < 3:
            line = lines[index]
            if re.fullmatch(r"=+( +=+)+", line):
                rules += 1
            elif line.strip():
                cells = []
                for number, (start, _end) in enumerate(spans):
                    stop = spans[number + 1][0] if number + 1 < len(spans) else len(line)
                    cells.append(line[start:stop].strip())
                if cells[0] or not rows:
                    rows.append(cells)
                else:
                    rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], cells)]
            index += 1
        if rows:
            tables.append(rows)
        index += 1
    return tables


def find_table(tables, header):
    """Return the body of the one table with this header row."""
    matches = [table[1:] for table in tables if table[0] == header]
    if len(matches) != 1:
        raise CheckError(f"expected one table headed {header} in {INTERFACE.name}, found {len(matches)}")
    return matches[0]


# Field labels of the document's STATUS, IRQ_STATUS and CLEAR rows, by header name
STATUS_LABELS = {
    "``IDLE``": "IDLE", "active bank": "ACTIVE_BANK", "swap pending": "SWAP_PENDING",
    "``ALIGN``": "REFUSE_ALIGN", "``OVERLAP``": "REFUSE_OVERLAP", "``STRIDE``": "REFUSE_STRIDE",
    "``BANK``": "REFUSE_BANK", "bank 0 error": "ERROR0", "bank 1 error": "ERROR1", "``PROTOCOL``": "PROTOCOL",
}
STATUS_FIELDS = {"bank 0 state": "BANK0", "bank 1 state": "BANK1"}
IRQ_LABELS = {
    "bank 0 closed": "CLOSED0", "bank 1 closed": "CLOSED1", "bank 0 clean": "CLEARED0",
    "bank 1 clean": "CLEARED1", "bus error": "BUS_ERROR", "overrun": "OVERRUN", "protocol error": "PROTOCOL",
}
CLEAR_LABELS = {"clear bank 0": "BANK0", "clear bank 1": "BANK1"}

# Registers whose first field, at bit 0, has a mask in the header
FIELD_MASKS = {
    "MODULE_SELECT": "MODULE_SELECT_MASK", "MODULE_ORIGIN_X": "MODULE_ORIGIN_MASK",
    "MODULE_ORIGIN_Y": "MODULE_ORIGIN_MASK", "MODULE_AXIAL": "MODULE_AXIAL_MASK",
    "PLANE_SELECT": "PLANE_SELECT_MASK", "PLANE_DATA": "PLANE_OFFSET_MASK", "DOI_SCALE": "DOI_SCALE_MASK",
    "DOI_OFFSET": "DOI_OFFSET_MASK", "ANGLES": "ANGLES_MASK", "RADIAL": "RADIAL_MASK",
    "RADIAL_SCALE": "RADIAL_SCALE_MASK", "RADIAL_CENTER": "RADIAL_CENTER_MASK", "RINGS": "RINGS_MASK",
    "Z_MIN": "Z_MIN_MASK", "RING_SCALE": "RING_SCALE_MASK", "TOF_BINS": "TOF_BINS_MASK",
    "TOF_SCALE": "TOF_SCALE_MASK", "TOF_CENTER": "TOF_CENTER_MASK", "TOF_DT_SCALE": "TOF_DT_SCALE_MASK",
    "BANK0_BASE_HI": "ADDR_HI_MASK", "BANK1_BASE_HI": "ADDR_HI_MASK", "BANK_SIZE_HI": "ADDR_HI_MASK",
}


def labelled_fields(fields, labels):
    """Find 'bits label' items of a field list whose label is known."""
    found = {}
    for item in re.split(r",\s*(?=\d)", " ".join(fields.split())):
        match = re.fullmatch(r"(\d+(?::\d+)?) (.+?)(?:;.*)?", item.strip())
        if match and match.group(2) in labels:
            found[labels[match.group(2)]] = bit_range(match.group(1))
    return found


def document_pairs():
    """Pair header names with the values the interface document gives."""
    tables = read_tables(INTERFACE.read_text())
    pairs = []

    # Register offsets
    registers = find_table(tables, ["Offset", "Name", "Access", "Fields and reset value"])
    frame_blocks = []
    first_counter = None
    for offset_text, name_text, _access, fields in registers:
        offset = parse_number(offset_text)
        if offset is None:
            raise CheckError(f"unreadable register offset '{offset_text}'")
        block = re.fullmatch(r"bank (\d) frame counters", name_text)
        if block:
            frame_blocks.append((int(block.group(1)), offset))
            continue
        name = re.fullmatch(r"``(\w+)``", name_text)
        if not name:
            raise CheckError(f"unreadable register name '{name_text}'")
        name = name.group(1)
        pairs.append((f"{PREFIX}REG_{name}", offset))
        if name.startswith("CNT_") and first_counter is None:
            first_counter = offset

        # Fields
        if name == "ID":
            pairs.append((f"{PREFIX}ID_VALUE", parse_number(re.search(r"0x[0-9A-Fa-f]+", fields).group(0))))
        elif name in ("CTRL", "PARAM"):
            for bits, field in re.findall(r"(\d+(?::\d+)?) ``(\w+)``", fields):
                shift, width = bit_range(bits)
                field = "BIN_W_32" if field == "BIN_W" else field
                pairs.append((f"{PREFIX}{name}_{field}_SHIFT", shift))
                pairs.append((f"{PREFIX}{name}_{field}_MASK", ((1 << width) - 1) << shift))
        elif name == "STATUS":
            found = labelled_fields(fields, {**STATUS_LABELS, **STATUS_FIELDS})
            if len(found) != len(STATUS_LABELS) + len(STATUS_FIELDS):
                raise CheckError(f"STATUS fields not all found in '{fields}'")
            for field, (shift, width) in found.items():
                pairs.append((f"{PREFIX}STATUS_{field}_SHIFT", shift))
                pairs.append((f"{PREFIX}STATUS_{field}_MASK", ((1 << width) - 1) << shift))
        elif name == "IRQ_STATUS":
            found = labelled_fields(fields, IRQ_LABELS)
            if len(found) != len(IRQ_LABELS):
                raise CheckError(f"IRQ_STATUS fields not all found in '{fields}'")
            for field, (shift, _width) in found.items():
                pairs.extend(single_bit(f"IRQ_{field}", shift))
        elif name == "CLEAR":
            found = labelled_fields(fields, CLEAR_LABELS)
            if len(found) != len(CLEAR_LABELS):
                raise CheckError(f"CLEAR fields not all found in '{fields}'")
            for field, (shift, _width) in found.items():
                pairs.extend(single_bit(f"CLEAR_{field}", shift))
        elif name in ("MODULE_AXIS", "MODULE_DEPTH"):
            for bits, field in re.findall(r"(\d+:\d+) ``(\w+)``", fields):
                shift, width = bit_range(bits)
                axis = field.split("_")[-1]
                pairs.append((f"{PREFIX}MODULE_{axis}_SHIFT", shift))
                pairs.append((f"{PREFIX}MODULE_{axis}_MASK", ((1 << width) - 1) << shift))

        if name in FIELD_MASKS:
            first = re.match(r"(\d+):0\b", fields)
            if not first:
                raise CheckError(f"no field at bit 0 in the {name} row '{fields}'")
            pairs.append((f"{PREFIX}{FIELD_MASKS[name]}", (1 << (int(first.group(1)) + 1)) - 1))
        if name == "MODULE_AXIAL":
            pairs.extend(single_bit("MODULE_Y_NEGATE", int(re.search(r"(\d+) ``Y_NEGATE``", fields).group(1))))
        if name == "PLANE_DATA":
            pairs.extend(single_bit("PLANE_VALID", int(re.search(r"(\d+) valid", fields).group(1))))

    if first_counter is None or len(frame_blocks) != 2:
        raise CheckError("counter rows not found in the register table")
    pairs.append((f"{PREFIX}REG_CNT_BASE", first_counter))
    for bank, offset in frame_blocks:
        pairs.append((f"{PREFIX}FRAME_ADDR_{bank}", offset))
        if bank == 0:
            pairs.append((f"{PREFIX}REG_FRAME_BASE", offset))
    pairs.append((f"{PREFIX}FRAME_STRIDE", frame_blocks[1][1] - frame_blocks[0][1]))

    # Frame counter offsets
    for offset_text, name_text, _counts in find_table(tables, ["Offset", "Name", "Counts"]):
        name = re.fullmatch(r"``(\w+)``", name_text)
        if not name:
            raise CheckError(f"unreadable frame counter row '{offset_text}' '{name_text}'")
        pairs.append((f"{PREFIX}FRAME_{name.group(1)}", parse_number(offset_text)))
    return pairs


def package_pairs(values, enums):
    """Pair header names with the package's values."""
    pairs = [(f"{PREFIX}{name}", value) for name, value in values.items() if name.startswith("REG_")]
    pairs.append((f"{PREFIX}ID_VALUE", values["HIST_ID"]))

    # Counter addresses and frame counter offsets
    for name in [n for n in values if n.startswith("CNT_")]:
        pairs.append((f"{PREFIX}REG_{name}", values["REG_CNT_BASE"] + 4 * values[name]))
    pairs.append((f"{PREFIX}FRAME_STRIDE", values["FRAME_STRIDE"]))
    for name in ("RECORDS", "PROMPT", "DELAYED", "WRITTEN", "SATURATED", "LOST", "TIME_FIRST", "TIME_LAST",
                 "OUTSTANDING"):
        pairs.append((f"{PREFIX}FRAME_{name}", 4 * values[f"FRAME_{name}"]))
    for cause, code in enums["cause_e"].items():
        if cause != "CAUSE_NONE":
            index = values["FRAME_REJECT_BASE"] + code - 1
            pairs.append((f"{PREFIX}FRAME_REJECT_{cause[len('CAUSE_'):]}", 4 * index))
    for bank in (0, 1):
        pairs.append((f"{PREFIX}FRAME_ADDR_{bank}", values["REG_FRAME_BASE"] + bank * values["FRAME_STRIDE"]))

    # Register fields
    for name in [n for n in values if n.startswith("CTRL_")]:
        pairs.extend(single_bit(name, values[name]))
    state_width = max(enums["bank_state_e"].values()).bit_length()
    for name in [n for n in values if n.startswith("STATUS_")]:
        if name.endswith("_LSB"):
            field = name[: -len("_LSB")]
            pairs.append((f"{PREFIX}{field}_SHIFT", values[name]))
            pairs.append((f"{PREFIX}{field}_MASK", ((1 << state_width) - 1) << values[name]))
        else:
            pairs.extend(single_bit(name, values[name]))
    for name in [n for n in values if n.startswith("IRQ_") and n != "IRQ_W"]:
        pairs.extend(single_bit(name, values[name]))
    pairs.append((f"{PREFIX}IRQ_ALL_MASK", (1 << values["IRQ_W"]) - 1))
    for state, code in enums["bank_state_e"].items():
        pairs.append((f"{PREFIX}{state}", code))

    # Field widths
    widths = {
        "MODULE_SELECT_MASK": "MODULE_W", "MODULE_ORIGIN_MASK": "ORIGIN_W", "MODULE_AXIAL_MASK": "AXIAL_W",
        "PLANE_OFFSET_MASK": "PLANE_OFFSET_W", "DOI_SCALE_MASK": "DOI_SCALE_W", "DOI_OFFSET_MASK": "DOI_OFFSET_W",
        "ANGLES_MASK": "ANGLES_W", "RADIAL_MASK": "RADIAL_W", "RADIAL_SCALE_MASK": "SCALE_W",
        "RADIAL_CENTER_MASK": "CENTER_W", "RINGS_MASK": "RINGS_W", "Z_MIN_MASK": "ZMIN_W",
        "RING_SCALE_MASK": "SCALE_W", "TOF_BINS_MASK": "TOF_BINS_W", "TOF_SCALE_MASK": "SCALE_W",
        "TOF_CENTER_MASK": "CENTER_W", "TOF_DT_SCALE_MASK": "SCALE_W", "STRIDE_MASK": "STRIDE_W",
    }
    for name, width in widths.items():
        pairs.append((f"{PREFIX}{name}", (1 << values[width]) - 1))
    pairs.append((f"{PREFIX}ADDR_HI_MASK", (1 << (values["ADDR_W"] - 32)) - 1))
    pairs.append((f"{PREFIX}MODULE_X_MASK", (1 << values["VECTOR_W"]) - 1))
    pairs.append((f"{PREFIX}MODULE_Y_MASK", ((1 << values["VECTOR_W"]) - 1) << 16))
    pairs.append((f"{PREFIX}BANK_ALIGN", 1 << values["PAGE_SHIFT"]))
    return pairs


def compare(label, pairs, header):
    """Print every pair whose header value differs, and count the results."""
    passed = failed = 0
    for name, expected in pairs:
        seen = header.get(name)
        if seen == expected:
            passed += 1
        else:
            failed += 1
            print(f"hist-regs-header: MISMATCH {name}: header {seen}, {label} {expected}")
    print(f"hist-regs-header: {len(pairs)} constants compared with the {label}, {failed} mismatches")
    return passed, failed


def main():
    passed = failed = 0
    try:
        print(f"hist-regs-header: reading {PACKAGE.relative_to(ROOT)}")
        values, enums = package_values()
        print(f"hist-regs-header: compiling {HEADER.relative_to(ROOT)}")
        header = header_values()
        print(f"hist-regs-header: reading the register tables of {INTERFACE.relative_to(ROOT)}")
        document = document_pairs()
        expected = package_pairs(values, enums)
    except (CheckError, KeyError, OSError, subprocess.CalledProcessError) as error:
        print(f"hist-regs-header: FAIL, {error}")
        print("hist-regs-header: 0 passed, 1 failed")
        return 1
    print(f"hist-regs-header: {len(header)} header constants, {len(values)} package constants")

    for label, pairs in (("RTL package", expected), ("interface document", document)):
        result = compare(label, pairs, header)
        passed += result[0]
        failed += result[1]

    # Every header constant must be checked by at least one source
    checked = {name for name, _ in expected} | {name for name, _ in document}
    for name in sorted(set(header) - checked):
        failed += 1
        print(f"hist-regs-header: UNCHECKED {name} is in neither the package nor the document")

    print(f"hist-regs-header: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
