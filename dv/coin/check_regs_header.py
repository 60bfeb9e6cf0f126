#!/usr/bin/env python3
"""Coincidence processor register header check against the RTL package and the interface document"""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "thy_coin_regs.h"
PACKAGE = ROOT / "rtl" / "coin" / "thy_coin_pkg.sv"
INTERFACE = ROOT / "doc" / "coin_interface.rst"


class CheckError(Exception):
    """A source that cannot be read as expected."""


def parse_number(text):
    """Read a SystemVerilog or document number, or return None."""
    text = text.strip().replace("_", "").replace(",", "")
    sized = re.fullmatch(r"\d*'([hdb])([0-9A-Fa-f]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def package_values():
    """Read the numeric localparams, derived widths and enum values of thy_coin_pkg."""
    text = PACKAGE.read_text()
    values = {}
    for match in re.finditer(r"localparam\s+(?:int unsigned|logic(?:\s*\[[^\]]+\])?)\s+(\w+)\s*=\s*([^;]+);", text):
        name, expression = match.group(1), match.group(2).strip()
        number = parse_number(expression)
        if number is None:
            # Widths built from earlier constants, for example TIME_W - 32
            try:
                number = eval(expression, {"__builtins__": {}}, dict(values))
            except (NameError, SyntaxError, TypeError):
                continue
        values[name] = number
    for match in re.finditer(r"(POLICY_\w+)\s*=\s*(\d+'d\d+)", text):
        values[match.group(1)] = parse_number(match.group(2))

    # Payload fields, declared from the top bit down
    body = re.search(r"typedef struct packed \{(.*?)\}\s*payload_t;", text, re.S)
    if not body:
        raise CheckError("payload_t not found in the package")
    fields = re.findall(r"logic\s*\[(\w+)-1:0\]\s+(\w+);", body.group(1))
    position = 0
    for width_name, field in reversed(fields):
        values[f"SIDE_{field.upper()}_LSB"] = position
        values[f"SIDE_{field.upper()}_W"] = values[width_name]
        position += values[width_name]
    return values


def header_values():
    """Compile a program that prints every constant of the header."""
    text = HEADER.read_text()
    names = [m.group(1) for m in re.finditer(r"^#define\s+(THY_COIN_\w+)\s+\S", text, re.M)
             if not m.group(1).endswith("_H")]
    lines = [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    for macro in ("CNT_STORED_ADDR", "CNT_DROPPED_ADDR", "ACCEPT_LO_ADDR", "ACCEPT_HI_ADDR"):
        for index in (0, 1):
            lines.append(f'  printf("THY_COIN_{macro}_{index} %llu\\n", '
                         f"(unsigned long long)(THY_COIN_{macro}({index}u)));")
    source = ("#include <stdio.h>\n#include \"thy_coin_regs.h\"\nint main(void) {\n" + "\n".join(lines) +
              "\n  return 0;\n}\n")
    with tempfile.TemporaryDirectory() as work:
        program = Path(work) / "dump.c"
        program.write_text(source)
        subprocess.run(["cc", "-O0", "-std=c99", "-Wall", "-Werror", f"-I{HEADER.parent}", "-o",
                        str(Path(work) / "dump"), str(program)], check=True)
        output = subprocess.run([str(Path(work) / "dump")], capture_output=True, text=True, check=True).stdout
    return {line.split()[0]: int(line.split()[1]) for line in output.splitlines()}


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
                for number, (start, end) in enumerate(spans):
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


def bit_range(text):
    """Read '15:0' or '52' as (shift, width)."""
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    if not match:
        raise CheckError(f"unreadable bit range '{text}'")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def document_pairs():
    """Pair header names with the values the interface document gives."""
    tables = read_tables(INTERFACE.read_text())
    pairs = []

    # Register offsets and fields
    registers = find_table(tables, ["Offset", "Name", "Access", "Fields and reset value"])
    for offset_text, name_text, access, fields in registers:
        offset = re.fullmatch(r"(0x[0-9A-Fa-f]+)(?:\+\d\*\w)?", offset_text)
        name = re.match(r"``(\w+)", name_text)
        if not offset or not name:
            raise CheckError(f"unreadable register row '{offset_text}' '{name_text}'")
        value = int(offset.group(1), 16)
        name = name.group(1)
        if name == "ACCEPT":
            pairs.append(("THY_COIN_ACCEPT_HI_ADDR_0" if "high" in name_text else "THY_COIN_ACCEPT_LO_ADDR_0",
                          value))
            if "high" not in name_text:
                pairs.append(("THY_COIN_REG_ACCEPT_BASE", value))
            continue
        if "[" in name_text:
            pairs.append((f"THY_COIN_REG_{name}_BASE", value))
            continue
        pairs.append((f"THY_COIN_REG_{name}", value))

        # Fields of the control, status and parameter registers
        if name in ("CTRL", "STATUS", "PARAM"):
            for bits, field in re.findall(r"(\d+(?::\d+)?) ``(\w+)``", fields):
                shift, width = bit_range(bits)
                pairs.append((f"THY_COIN_{name}_{field}_SHIFT", shift))
                if name == "PARAM":
                    pairs.append((f"THY_COIN_{name}_{field}_MASK", ((1 << width) - 1) << shift))
        if name == "ID":
            pairs.append(("THY_COIN_ID_VALUE", int(re.search(r"0x[0-9A-Fa-f]+", fields).group(0), 16)))

        # Configuration field widths and reset values
        config = re.fullmatch(r"(\d+):0, reset ([0-9A-Fa-fx,]+).*", fields)
        if access == "config" and not config:
            raise CheckError(f"unreadable configuration register row '{name}' '{fields}'")
        if config:
            pairs.append((f"THY_COIN_{name}_MASK", (1 << (int(config.group(1)) + 1)) - 1))
            pairs.append((f"THY_COIN_{name}_RESET", parse_number(config.group(2))))

    # Record, side and input single layouts
    for header, prefix in ((["Bits", "Field", "Description"], "REC"), (["Side bits", "Field", "Description"], "SIDE"),
                           (["Bits", "Field", "Use"], "IN")):
        for bits, field_text, _description in find_table(tables, header):
            field = re.fullmatch(r"``(\w+)``", field_text)
            shift, width = bit_range(bits)
            if field:
                pairs.append((f"THY_COIN_{prefix}_{field.group(1)}_SHIFT", shift))
                pairs.append((f"THY_COIN_{prefix}_{field.group(1)}_MASK", (1 << width) - 1))
            elif field_text.startswith("side "):
                pairs.append((f"THY_COIN_REC_SIDE_{field_text[-1].upper()}_SHIFT", shift))
                pairs.append(("THY_COIN_REC_SIDE_BITS", width))
            elif field_text != "reserved":
                raise CheckError(f"unreadable layout row '{bits}' '{field_text}'")
    return pairs


def package_pairs(package):
    """Pair header names with the package's values."""
    pairs = [(f"THY_COIN_{name}", value) for name, value in package.items() if name.startswith("REG_")]
    pairs.append(("THY_COIN_ID_VALUE", package["ID_VALUE"]))
    for name in [n for n in package if n.startswith(("CTRL_", "STATUS_"))]:
        pairs.append((f"THY_COIN_{name}_SHIFT", package[name]))
    for field in ("N_STREAMS", "STREAM_DEPTH", "MAX_GROUP", "OPENER_DEPTH"):
        pairs.append((f"THY_COIN_PARAM_{field}_SHIFT", package[f"PARAM_{field}_LSB"]))
    for policy in ("KILL", "ALL_PAIRS", "HIGHEST"):
        pairs.append((f"THY_COIN_POLICY_{policy}", package[f"POLICY_{policy}"]))
    pairs.append(("THY_COIN_KIND_PROMPT", package["KIND_PROMPT"]))
    pairs.append(("THY_COIN_KIND_DELAYED", package["KIND_DELAYED"]))

    # Configuration widths and reset values
    widths = {"WINDOW": "WINDOW_W", "DELAY": "DELAY_W", "POLICY": "POLICY_W", "LATE_LIMIT": "LIMIT_W",
              "LEAD": "LIMIT_W", "TICK": "TICK_W", "E_LOW": "ENERGY_W", "E_HIGH": "ENERGY_W", "SYNC_HI": "SYNC_HI_W"}
    for name, width in widths.items():
        pairs.append((f"THY_COIN_{name}_MASK", (1 << package[width]) - 1))
    for name in ("WINDOW", "DELAY", "LATE_LIMIT", "LEAD", "TICK", "E_HIGH"):
        pairs.append((f"THY_COIN_{name}_RESET", package[f"RESET_{name}"]))

    # Field layouts
    layout = {
        "IN_POS_X": ("IN_POS_X_LSB", "POS_W"), "IN_POS_Y": ("IN_POS_Y_LSB", "POS_W"),
        "IN_TIME": ("IN_TIME_LSB", "STAMP_W"), "IN_TIME_VALID": ("IN_TIME_VALID", None),
        "IN_DOI": ("IN_DOI_LSB", "DOI_W"), "IN_ENERGY": ("IN_ENERGY_LSB", "ENERGY_W"),
        "REC_TIME": ("REC_TIME_LSB", "REC_TIME_W"), "REC_MODULE_A": ("REC_MODULE_A_LSB", "MODULE_W"),
        "REC_MODULE_B": ("REC_MODULE_B_LSB", "MODULE_W"), "REC_DT": ("REC_DT_LSB", "DT_W"),
        "REC_KIND": ("REC_KIND", None), "REC_SIZE": ("REC_SIZE_LSB", "SIZE_W"),
        "SIDE_POS_X": ("SIDE_POS_X_LSB", "SIDE_POS_X_W"), "SIDE_POS_Y": ("SIDE_POS_Y_LSB", "SIDE_POS_Y_W"),
        "SIDE_DOI": ("SIDE_DOI_LSB", "SIDE_DOI_W"), "SIDE_ENERGY": ("SIDE_ENERGY_LSB", "SIDE_ENERGY_W"),
    }
    for field, (lsb, width) in layout.items():
        pairs.append((f"THY_COIN_{field}_SHIFT", package[lsb]))
        pairs.append((f"THY_COIN_{field}_MASK", (1 << (package[width] if width else 1)) - 1))
    pairs.append(("THY_COIN_REC_SIDE_A_SHIFT", package["REC_A_LSB"]))
    pairs.append(("THY_COIN_REC_SIDE_B_SHIFT", package["REC_B_LSB"]))
    pairs.append(("THY_COIN_REC_SIDE_BITS", package["REC_SIDE_W"]))
    return pairs


def compare(label, pairs, header):
    """Count and print the pairs whose header value differs."""
    failures = 0
    for name, expected in pairs:
        seen = header.get(name)
        if seen != expected:
            failures += 1
            print(f"regs: MISMATCH {name}: header {seen}, {label} {expected}")
    print(f"regs: {len(pairs)} constants compared with the {label}, {failures} mismatches")
    return failures


def main():
    try:
        print(f"regs: reading {PACKAGE.relative_to(ROOT)}")
        package = package_values()
        print(f"regs: compiling {HEADER.relative_to(ROOT)}")
        header = header_values()
        print(f"regs: reading the register tables of {INTERFACE.relative_to(ROOT)}")
        document = document_pairs()
        expected = package_pairs(package)
    except (CheckError, KeyError, OSError, subprocess.CalledProcessError) as error:
        print(f"regs: FAIL, {error}")
        return 1
    print(f"regs: {len(header)} header constants, {len(package)} package constants")

    failures = compare("RTL package", expected, header)
    failures += compare("interface document", document, header)

    # Every register offset of the header must appear in the document
    documented = {name for name, _ in document}
    for name in sorted(n for n in header if n.startswith("THY_COIN_REG_") and n not in documented):
        failures += 1
        print(f"regs: MISMATCH {name} is not in the interface document's register table")

    print("regs: PASS" if failures == 0 else "regs: FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
