#!/usr/bin/env python3
"""Register header check against the RTL package"""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "include" / "thy_regs.h"
PACKAGE = ROOT / "rtl" / "thy_pkg.sv"


def package_values():
    """Read the numeric localparams of thy_pkg."""
    values = {}
    for match in re.finditer(r"localparam\s+(?:int unsigned|logic\s*\[[^\]]+\])\s+(\w+)\s*=\s*([^;]+);",
                             PACKAGE.read_text()):
        text = match.group(2).strip()
        number = re.fullmatch(r"(?:\d+'h([0-9A-Fa-f_]+))|(\d+)|(?:32'h([0-9A-Fa-f_]+))", text)
        if number:
            hex_text = number.group(1) or number.group(3)
            values[match.group(1)] = int(hex_text.replace("_", ""), 16) if hex_text else int(number.group(2))
    return values


def header_values():
    """Compile a program that prints every constant of the header."""
    names = [m.group(1) for m in re.finditer(r"^#define\s+(THY_\w+)\s+\S", HEADER.read_text(), re.M)
             if not m.group(1).endswith("_H")]
    body = "\n".join(f'  printf("{name} %llu\\n", (unsigned long long)({name}));' for name in names)
    source = f'#include <stdio.h>\n#include "thy_regs.h"\nint main(void) {{\n{body}\n  return 0;\n}}\n'
    with tempfile.TemporaryDirectory() as work:
        program = Path(work) / "dump.c"
        program.write_text(source)
        subprocess.run(["cc", "-O0", "-std=c99", "-Wall", "-Werror", f"-I{HEADER.parent}", "-o",
                        str(Path(work) / "dump"), str(program)], check=True)
        output = subprocess.run([str(Path(work) / "dump")], capture_output=True, text=True, check=True).stdout
    return {line.split()[0]: int(line.split()[1]) for line in output.splitlines()}


def main():
    package = package_values()
    header = header_values()
    print(f"regs: {len(header)} header constants, {len(package)} package constants")

    # Pair every header constant with its package source
    pairs = []
    for name in [n for n in package if n.startswith("REG_")]:
        pairs.append((f"THY_{name}", package[name]))
    pairs.append(("THY_ID_VALUE", package["ID_VALUE"]))
    for field in ("ENABLE", "APPLY", "LOAD_REQ", "SNAPSHOT"):
        pairs.append((f"THY_CTRL_{field}_SHIFT", package[f"CTRL_{field}"]))
    for field in ("LOAD_READY", "IDLE", "ENABLED", "LOAD_GATE"):
        pairs.append((f"THY_STATUS_{field}_SHIFT", package[f"STATUS_{field}"]))
    pairs.append(("THY_STATUS_LEVEL_SHIFT", package["STATUS_LEVEL_LSB"]))
    pairs.append(("THY_STATUS_CREDITS_SHIFT", package["STATUS_CREDITS_LSB"]))
    fields = {
        "POS_X": ("REC_POS_X_LSB", "POS_W"),
        "POS_Y": ("REC_POS_Y_LSB", "POS_W"),
        "TIME": ("REC_TIME_LSB", "STAMP_W"),
        "TIME_VALID": ("REC_TIME_VALID", None),
        "RECENTERED": ("REC_RECENTERED", None),
        "DOI": ("REC_DOI_LSB", "DOI_MEAN_W"),
        "SAT_COUNT": ("REC_SATCNT_LSB", "SATCNT_W"),
        "ENERGY": ("REC_ENERGY_LSB", "ENERGY_FIELD_W"),
        "NEAREST": ("REC_NEAREST_LSB", "NEAREST_FIELD_W"),
        "QUALITY": ("REC_QUALITY_LSB", "QUALITY_FIELD_W"),
    }
    for field, (lsb, width) in fields.items():
        pairs.append((f"THY_REC_{field}_SHIFT", package[lsb]))
        pairs.append((f"THY_REC_{field}_MASK", (1 << (package[width] if width else 1)) - 1))
    for region, name in (("LIB", "REGION_LIB"), ("CORR", "REGION_CORR"), ("OFFSET", "REGION_OFFSET"),
                         ("CHAN", "REGION_CHAN")):
        pairs.append((f"THY_TBL_{region}_BASE", package[name]))

    # Compare
    failures = 0
    for name, expected in pairs:
        seen = header.get(name)
        if seen != expected:
            failures += 1
            print(f"regs: MISMATCH {name}: header {seen}, RTL package {expected}")
    print(f"regs: {len(pairs)} constants compared, {failures} mismatches")
    print("regs: PASS" if failures == 0 else "regs: FAIL")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
