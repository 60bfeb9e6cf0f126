#!/usr/bin/env python3
"""Mutant line drawing"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

from run_mutants import locate, read_rows, sibling_tables

# Fixed operator list: (name, kind, pattern, replacement)
OPERATORS = [
    ("eq_to_ne", "control", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", "control", r"!=", "=="),
    ("and_to_or", "control", r"&&", "||"),
    ("or_to_and", "control", r"\|\|", "&&"),
    ("drop_not", "control", r"!(?=[A-Za-z_(])", ""),
    ("lt_to_le", "control", r"(?<![<=])<(?![<=])", "<="),
    ("gt_to_ge", "control", r"(?<![>=-])>(?![>=])", ">="),
    ("true_to_false", "control", r"1'b1", "1'b0"),
    ("false_to_true", "control", r"1'b0", "1'b1"),
    ("add_to_sub", "data", r"(?<=[a-z0-9_)\]] )\+(?= [\w($])", "-"),
    ("sub_to_add", "data", r"(?<=[a-z0-9_)\]] )-(?= [\w($])", "+"),
    ("shr_to_shl", "data", r">>(?!=)", "<<"),
    ("bitand_to_bitor", "data", r"(?<![&])&(?![&])", "|"),
    ("xor_to_and", "data", r"\^", "&"),
    ("drop_invert", "data", r"~(?=[A-Za-z_(])", ""),
]

# Reset conditions are left out, because inverting one holds the unit in reset,
# which every test catches at once.
RESET = re.compile(r"if\s*\(\s*!\s*rst_n\s*\)")
SKIP = re.compile(
    r"^\s*(//|import|localparam|parameter|typedef|logic|input|output|module|endmodule|"
    r"assert|cover|assume|property|end|begin|else\s*$|`)"
)
CONTROL_HINT = re.compile(r"\b(if|case|valid|ready|state|count|level|full|empty|take|load|free|busy|last|first)\b")


def candidates(path):
    """Yield (line number, text, operator) for every line one operator fits."""
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text) or RESET.search(text) or not text.strip():
            continue
        code = text.split("//")[0]
        for name, kind, pattern, replacement in OPERATORS:
            if re.search(pattern, code):
                wanted = "control" if CONTROL_HINT.search(code) else "data"
                if kind == wanted:
                    yield number, text, name


def shuf(lines, count, seed):
    """Draw count lines with shuf and a fixed random source."""
    source = Path("/tmp") / f"thy_mutant_seed_{seed}"
    source.write_bytes(bytes((seed * 7919 + index * 104729) % 256 for index in range(1 << 16)))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    table = Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    header = "id\tunit\tkind\tfile\tline\toperator\told\tnew\ttest"
    if not rows:
        rows = [header]

    # Take each row's line where its text now sits, and refuse to draw around a gone row
    taken = set()
    for row in rows[1:]:
        ident, _, _, name, number, _, old = row.split("\t")[:7]
        found, _ = locate(Path(name), int(number), old)
        if found is None:
            sys.exit(f"draw: {ident} is gone from {name}, remove it from {table} first")
        taken.add((name, str(found)))

    # Number new rows past the largest id of every table beside this one, so ids never collide
    # and a removed row's id is never reused
    idents = [row.split("\t")[0] for row in rows[1:]]
    for other in sibling_tables(table):
        if other.resolve() != table.resolve():
            idents += [fields[0] for fields in read_rows(other, 9)]
    next_id = max((int(ident[1:]) for ident in idents), default=0) + 1

    # Collect candidates per kind
    pools = {"control": [], "data": []}
    for name in args.files:
        path = Path(name)
        for number, text, operator in candidates(path):
            kind = next(k for n, k, _, _ in OPERATORS if n == operator)
            if (name, str(number)) not in taken:
                pools[kind].append(f"{name}\t{number}\t{operator}")

    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        # Keep one operator per line, the first in list order
        seen = {}
        for entry in pools[kind]:
            key = tuple(entry.split("\t")[:2])
            seen.setdefault(key, entry)
        drawn = shuf(sorted(seen.values()), count, args.seed + (0 if kind == "control" else 1000))
        if len(drawn) < count:
            sys.exit(f"draw: only {len(drawn)} {kind} lines in {args.unit}")
        for entry in drawn:
            name, number, operator = entry.split("\t")
            pattern, replacement = next((p, r) for n, _, p, r in OPERATORS if n == operator)
            old = Path(name).read_text().splitlines()[int(number) - 1]
            new = re.sub(pattern, replacement, old, count=1)
            added.append(f"M{next_id:02d}\t{args.unit}\t{kind}\t{name}\t{number}\t{operator}\t{old.strip()}\t{new.strip()}\t{args.test}")
            next_id += 1

    table.write_text("\n".join(rows + added) + "\n")
    for row in added:
        print("draw:", row.replace("\t", " | "))


if __name__ == "__main__":
    main()
