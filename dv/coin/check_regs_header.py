#!/usr/bin/env python3
"""Register header check"""

import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COIN = "THY_COIN_"
HIST = "THY_HIST_"


class CheckError(Exception):
    """A source that cannot be read as expected."""


def parse_number(text):
    """Read a SystemVerilog or document number, or return None."""
    text = text.strip().replace("_", "")
    sized = re.fullmatch(r"\d*'([hdb])([0-9A-Fa-f]+)", text)
    if sized:
        return int(sized.group(2), {"h": 16, "d": 10, "b": 2}[sized.group(1)])
    if re.fullmatch(r"0x[0-9A-Fa-f]+", text):
        return int(text, 16)
    if re.fullmatch(r"\d+", text):
        return int(text)
    return None


def bit_range(text):
    """Read '15:0' or '31' as (shift, width)."""
    match = re.fullmatch(r"(\d+)(?::(\d+))?", text.strip())
    if not match:
        raise CheckError(f"unreadable bit range '{text}'")
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return low, high - low + 1


def shown(path):
    """Name a file relative to the repository when it lies inside it."""
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def read_localparams(text):
    """Read the numeric localparams of a package."""
    values = {}
    pattern = r"localparam\s+(?:int unsigned|logic(?:\s*\[[^\]]+\])?)\s+(\w+)\s*=\s*([^;]+);"
    for match in re.finditer(pattern, text):
        name, expression = match.group(1), match.group(2).strip()
        number = parse_number(expression)
        if number is None:
            # Constants built from earlier ones, for example TIME_W - 32
            try:
                number = eval(expression, {"__builtins__": {}}, dict(values))
            except (NameError, SyntaxError, TypeError):
                continue
        values[name] = number
    return values


def header_values(header, prefix, expansions):
    """Compile a program that prints every constant of the header."""
    compiler = shutil.which("cc")
    if compiler is None:
        raise CheckError("no C compiler (cc) on PATH")
    text = header.read_text()
    names = [m.group(1) for m in re.finditer(rf"^#define\s+({prefix}\w+)\s+\S", text, re.M)
             if not m.group(1).endswith("_H")]
    lines = [f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names]
    for name, expression in expansions:
        lines.append(f'  printf("{name} %llu\\n", (unsigned long long)({expression}));')
    source = (f'#include <stdio.h>\n#include "{header.name}"\nint main(void) {{\n' + "\n".join(lines) +
              "\n  return 0;\n}\n")
    with tempfile.TemporaryDirectory() as work:
        program = Path(work) / "dump.c"
        program.write_text(source)
        subprocess.run([compiler, "-O0", "-std=c99", "-Wall", "-Werror", f"-I{header.parent}", "-o",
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


def find_table(tables, header, document):
    """Return the body of the one table with this header row."""
    matches = [table[1:] for table in tables if table[0] == header]
    if len(matches) != 1:
        raise CheckError(f"expected one table headed {header} in {document.name}, found {len(matches)}")
    return matches[0]


# Coincidence processor

def coin_package(path):
    """Read the localparams, policy codes and payload layout of thy_coin_pkg."""
    text = path.read_text()
    values = read_localparams(text)
    for match in re.finditer(r"(POLICY_\w+)\s*=\s*(\d+'d\d+)", text):
        values[match.group(1)] = parse_number(match.group(2))

    # Place payload fields from the top bit down
    body = re.search(r"typedef struct packed \{(.*?)\}\s*payload_t;", text, re.S)
    if not body:
        raise CheckError("payload_t not found in the package")
    fields = re.findall(r"logic\s*\[(\w+)-1:0\]\s+(\w+);", body.group(1))
    position = 0
    for width_name, field in reversed(fields):
        values[f"SIDE_{field.upper()}_LSB"] = position
        values[f"SIDE_{field.upper()}_W"] = values[width_name]
        position += values[width_name]
    return values, {}


def coin_document(path):
    """Pair header names with the values the coincidence interface document gives."""
    tables = read_tables(path.read_text())
    pairs = []

    # Register offsets and fields
    registers = find_table(tables, ["Offset", "Name", "Access", "Fields and reset value"], path)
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
            pairs.append((f"THY_COIN_{name}_RESET", parse_number(config.group(2).replace(",", ""))))

    # Record, side and input single layouts
    for header, prefix in ((["Bits", "Field", "Description"], "REC"), (["Side bits", "Field", "Description"], "SIDE"),
                           (["Bits", "Field", "Use"], "IN")):
        for bits, field_text, _description in find_table(tables, header, path):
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


def coin_expected(package, _enums):
    """Pair header names with the coincidence package's values."""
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


def coin_uncovered(header, _expected, document, tag):
    """Flag header register offsets that the document's register table lacks."""
    documented = {name for name, _ in document}
    missing = sorted(n for n in header if n.startswith("THY_COIN_REG_") and n not in documented)
    for name in missing:
        print(f"{tag}: MISMATCH {name} is not in the interface document's register table")
    return len(missing)


# Histogrammer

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


def single_bit(name, shift):
    """Pair a one-bit histogrammer field's shift and mask."""
    return [(f"{HIST}{name}_SHIFT", shift), (f"{HIST}{name}_MASK", 1 << shift)]


def labelled_fields(fields, labels):
    """Find 'bits label' items of a field list whose label is known."""
    found = {}
    for item in re.split(r",\s*(?=\d)", " ".join(fields.split())):
        match = re.fullmatch(r"(\d+(?::\d+)?) (.+?)(?:;.*)?", item.strip())
        if match and match.group(2) in labels:
            found[labels[match.group(2)]] = bit_range(match.group(1))
    return found


def hist_package(path):
    """Read the localparams and the enum values of thy_hist_pkg."""
    text = path.read_text()
    values = read_localparams(text)
    enums = {}
    for body, type_name in re.findall(r"typedef enum logic \[[^\]]+\] \{(.*?)\}\s*(\w+);", text, re.S):
        enums[type_name] = {name: parse_number(value) for name, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body)}
    for type_name in ("bank_state_e", "cause_e"):
        if type_name not in enums:
            raise CheckError(f"{type_name} not found in {path.name}")
    return values, enums


def hist_document(path):
    """Pair header names with the values the histogrammer interface document gives."""
    tables = read_tables(path.read_text())
    pairs = []

    # Register offsets
    registers = find_table(tables, ["Offset", "Name", "Access", "Fields and reset value"], path)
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
        pairs.append((f"{HIST}REG_{name}", offset))
        if name.startswith("CNT_") and first_counter is None:
            first_counter = offset

        # Fields
        if name == "ID":
            pairs.append((f"{HIST}ID_VALUE", parse_number(re.search(r"0x[0-9A-Fa-f]+", fields).group(0))))
        elif name in ("CTRL", "PARAM"):
            for bits, field in re.findall(r"(\d+(?::\d+)?) ``(\w+)``", fields):
                shift, width = bit_range(bits)
                field = "BIN_W_32" if field == "BIN_W" else field
                pairs.append((f"{HIST}{name}_{field}_SHIFT", shift))
                pairs.append((f"{HIST}{name}_{field}_MASK", ((1 << width) - 1) << shift))
        elif name == "STATUS":
            found = labelled_fields(fields, {**STATUS_LABELS, **STATUS_FIELDS})
            if len(found) != len(STATUS_LABELS) + len(STATUS_FIELDS):
                raise CheckError(f"STATUS fields not all found in '{fields}'")
            for field, (shift, width) in found.items():
                pairs.append((f"{HIST}STATUS_{field}_SHIFT", shift))
                pairs.append((f"{HIST}STATUS_{field}_MASK", ((1 << width) - 1) << shift))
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
                pairs.append((f"{HIST}MODULE_{axis}_SHIFT", shift))
                pairs.append((f"{HIST}MODULE_{axis}_MASK", ((1 << width) - 1) << shift))

        if name in FIELD_MASKS:
            first = re.match(r"(\d+):0\b", fields)
            if not first:
                raise CheckError(f"no field at bit 0 in the {name} row '{fields}'")
            pairs.append((f"{HIST}{FIELD_MASKS[name]}", (1 << (int(first.group(1)) + 1)) - 1))
        if name == "MODULE_AXIAL":
            pairs.extend(single_bit("MODULE_Y_NEGATE", int(re.search(r"(\d+) ``Y_NEGATE``", fields).group(1))))
        if name == "PLANE_DATA":
            pairs.extend(single_bit("PLANE_VALID", int(re.search(r"(\d+) valid", fields).group(1))))

    if first_counter is None or len(frame_blocks) != 2:
        raise CheckError("counter rows not found in the register table")
    pairs.append((f"{HIST}REG_CNT_BASE", first_counter))
    for bank, offset in frame_blocks:
        pairs.append((f"{HIST}FRAME_ADDR_{bank}", offset))
        if bank == 0:
            pairs.append((f"{HIST}REG_FRAME_BASE", offset))
    pairs.append((f"{HIST}FRAME_STRIDE", frame_blocks[1][1] - frame_blocks[0][1]))

    # Frame counter offsets
    for offset_text, name_text, _counts in find_table(tables, ["Offset", "Name", "Counts"], path):
        name = re.fullmatch(r"``(\w+)``", name_text)
        if not name:
            raise CheckError(f"unreadable frame counter row '{offset_text}' '{name_text}'")
        pairs.append((f"{HIST}FRAME_{name.group(1)}", parse_number(offset_text)))
    return pairs


def hist_expected(values, enums):
    """Pair header names with the histogrammer package's values."""
    pairs = [(f"{HIST}{name}", value) for name, value in values.items() if name.startswith("REG_")]
    pairs.append((f"{HIST}ID_VALUE", values["HIST_ID"]))

    # Counter addresses and frame counter offsets
    for name in [n for n in values if n.startswith("CNT_")]:
        pairs.append((f"{HIST}REG_{name}", values["REG_CNT_BASE"] + 4 * values[name]))
    pairs.append((f"{HIST}FRAME_STRIDE", values["FRAME_STRIDE"]))
    for name in ("RECORDS", "PROMPT", "DELAYED", "WRITTEN", "SATURATED", "LOST", "TIME_FIRST", "TIME_LAST",
                 "OUTSTANDING"):
        pairs.append((f"{HIST}FRAME_{name}", 4 * values[f"FRAME_{name}"]))
    for cause, code in enums["cause_e"].items():
        if cause != "CAUSE_NONE":
            index = values["FRAME_REJECT_BASE"] + code - 1
            pairs.append((f"{HIST}FRAME_REJECT_{cause[len('CAUSE_'):]}", 4 * index))
    for bank in (0, 1):
        pairs.append((f"{HIST}FRAME_ADDR_{bank}", values["REG_FRAME_BASE"] + bank * values["FRAME_STRIDE"]))

    # Register fields
    for name in [n for n in values if n.startswith("CTRL_")]:
        pairs.extend(single_bit(name, values[name]))
    state_width = max(enums["bank_state_e"].values()).bit_length()
    for name in [n for n in values if n.startswith("STATUS_")]:
        if name.endswith("_LSB"):
            field = name[: -len("_LSB")]
            pairs.append((f"{HIST}{field}_SHIFT", values[name]))
            pairs.append((f"{HIST}{field}_MASK", ((1 << state_width) - 1) << values[name]))
        else:
            pairs.extend(single_bit(name, values[name]))
    for name in [n for n in values if n.startswith("IRQ_") and n != "IRQ_W"]:
        pairs.extend(single_bit(name, values[name]))
    pairs.append((f"{HIST}IRQ_ALL_MASK", (1 << values["IRQ_W"]) - 1))
    for state, code in enums["bank_state_e"].items():
        pairs.append((f"{HIST}{state}", code))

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
        pairs.append((f"{HIST}{name}", (1 << values[width]) - 1))
    pairs.append((f"{HIST}ADDR_HI_MASK", (1 << (values["ADDR_W"] - 32)) - 1))
    pairs.append((f"{HIST}MODULE_X_MASK", (1 << values["VECTOR_W"]) - 1))
    pairs.append((f"{HIST}MODULE_Y_MASK", ((1 << values["VECTOR_W"]) - 1) << 16))
    pairs.append((f"{HIST}BANK_ALIGN", 1 << values["PAGE_SHIFT"]))
    return pairs


def hist_uncovered(header, expected, document, tag):
    """Flag header constants that neither the package nor the document checks."""
    checked = {name for name, _ in expected} | {name for name, _ in document}
    unchecked = sorted(set(header) - checked)
    for name in unchecked:
        print(f"{tag}: UNCHECKED {name} is in neither the package nor the document")
    return len(unchecked)


# Per-block sources and rules
#
# Keep each block's log tag and closing line as the two separate checks printed
# them, to avoid changing the lines that regression logs already show.
BLOCKS = {
    "coin": {
        "tag": "regs",
        "prefix": COIN,
        "header": ROOT / "include" / "thy_coin_regs.h",
        "package": ROOT / "rtl" / "coin" / "thy_coin_pkg.sv",
        "interface": ROOT / "doc" / "coin_interface.rst",
        "expansions": [(f"{COIN}{macro}_{index}", f"{COIN}{macro}({index}u)")
                       for macro in ("CNT_STORED_ADDR", "CNT_DROPPED_ADDR", "ACCEPT_LO_ADDR", "ACCEPT_HI_ADDR")
                       for index in (0, 1)],
        "read_package": coin_package,
        "read_document": coin_document,
        "expected": coin_expected,
        "uncovered": coin_uncovered,
        "summary": lambda passed, failed: "PASS" if failed == 0 else "FAIL",
        "summary_after_error": False,
    },
    "hist": {
        "tag": "hist-regs-header",
        "prefix": HIST,
        "header": ROOT / "include" / "thy_hist_regs.h",
        "package": ROOT / "rtl" / "hist" / "thy_hist_pkg.sv",
        "interface": ROOT / "doc" / "hist_interface.rst",
        "expansions": [(f"{HIST}FRAME_ADDR_{bank}", f"{HIST}FRAME_ADDR({bank}u, {HIST}FRAME_RECORDS)")
                       for bank in (0, 1)],
        "read_package": hist_package,
        "read_document": hist_document,
        "expected": hist_expected,
        "uncovered": hist_uncovered,
        "summary": lambda passed, failed: f"{passed} passed, {failed} failed",
        "summary_after_error": True,
    },
}


def compare(tag, label, pairs, header):
    """Print every pair whose header value differs, and count the results."""
    passed = failed = 0
    for name, expected in pairs:
        seen = header.get(name)
        if seen == expected:
            passed += 1
        else:
            failed += 1
            print(f"{tag}: MISMATCH {name}: header {seen}, {label} {expected}")
    print(f"{tag}: {len(pairs)} constants compared with the {label}, {failed} mismatches")
    return passed, failed


def main():
    parser = argparse.ArgumentParser(description="Compare a block's register header with its RTL package "
                                                 "and interface document.")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="coin", help="block to check (default coin)")
    parser.add_argument("--header", type=Path, help="header to check instead of the one in include/")
    arguments = parser.parse_args()
    block = BLOCKS[arguments.block]
    tag = block["tag"]
    header_path = arguments.header.resolve() if arguments.header else block["header"]

    # Read the three sources
    try:
        print(f"{tag}: reading {shown(block['package'])}")
        values, enums = block["read_package"](block["package"])
        print(f"{tag}: compiling {shown(header_path)}")
        header = header_values(header_path, block["prefix"], block["expansions"])
        print(f"{tag}: reading the register tables of {shown(block['interface'])}")
        document = block["read_document"](block["interface"])
        expected = block["expected"](values, enums)
    except (CheckError, KeyError, OSError, subprocess.CalledProcessError) as error:
        print(f"{tag}: FAIL, {error}")
        if block["summary_after_error"]:
            print(f"{tag}: {block['summary'](0, 1)}")
        return 1
    print(f"{tag}: {len(header)} header constants, {len(values)} package constants")

    # Compare the header with each source
    passed = failed = 0
    for label, pairs in (("RTL package", expected), ("interface document", document)):
        result = compare(tag, label, pairs, header)
        passed += result[0]
        failed += result[1]

    # Catch header constants that no source covers
    failed += block["uncovered"](header, expected, document, tag)

    print(f"{tag}: {block['summary'](passed, failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
