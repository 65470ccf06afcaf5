#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""
import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\twaiver"

# Fixed operator list, tried in a random order per line: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("land-to-lor", r"&&", "||"),
    ("lor-to-land", r"\|\|", "&&"),
    ("not-drop", r"!(?!=)", ""),
    ("inv-drop", r"~(?![&|^])", ""),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-bitand", r"(?<![|])\|(?![|])", "&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![>-])>(?![>=])", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]

# Operators that are left out of part selects and replication counts
WIDTH_SAFE = ("plus-to-minus", "minus-to-plus")

CONTROL = re.compile(r"\bif\b|\bcase\b|\?|valid|ready|kill|flush|stall|_en\b|_we\b|busy|full|empty|state")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s*\[|reg\s*\[|module|endmodule|\.|\)|genvar|integer)")


def candidates(path):
    """Yield (line number, text, kind) of lines that an operator applies to."""
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code):
            continue
        if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
            yield number, text, "control" if CONTROL.search(code) else "data"


def in_width(code, position):
    """True inside [...] or inside the count of a replication {N{...}}."""
    if code[:position].count("[") > code[:position].count("]"):
        return True
    opened = []
    for index, char in enumerate(code[:position]):
        if char == "{":
            opened.append(index)
        elif char == "}" and opened:
            opened.pop()
    if not opened or "," in code[opened[-1] + 1:position]:
        return False
    # A replication count is followed by a brace before any comma or closing brace
    after = re.search(r"[{},]", code[position:])
    return after is not None and after.group(0) == "{"


def mutate(text, rng):
    """Apply one operator at one place, chosen at random; None if nothing applies."""
    code, sep, comment = text.partition("//")
    order = OPERATORS[:]
    rng.shuffle(order)
    for name, pattern, replacement in order:
        spots = [m for m in re.finditer(pattern, code)]
        # A non-blocking assignment is not a comparison
        spots = [m for m in spots if not (m.group(0) == "<" and code[m.end():m.end() + 1] == "=")]
        # Keep + and - out of widths, whose change the assignment often truncates away
        if name in WIDTH_SAFE:
            spots = [m for m in spots if not in_width(code, m.start())]
        # Leave loop headers alone: a changed bound or step only hangs elaboration or simulation
        spots = [m for m in spots if not re.match(r"\s*for\s*\(", code[: m.start()])]
        if not spots:
            continue
        spot = rng.choice(spots)
        new_code = code[: spot.start()] + replacement + code[spot.end():]
        return name, new_code + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("--test", required=True, help="make target that must catch the faults")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--control", type=int, help="rows in control logic, half of count rounded up by default")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    tracked = subprocess.run(["git", "ls-files", f"rtl/{args.unit}/*.v"], capture_output=True, text=True,
                             check=True)
    files = [Path(name) for name in sorted(tracked.stdout.split())]
    if not files:
        sys.exit(f"draw: no RTL in rtl/{args.unit}")
    pool = [f"{path}\t{number}\t{kind}" for path in files for number, _, kind in candidates(path)]

    # Draw the line order once with shuf
    shuffled = subprocess.run(["shuf"], input="\n".join(pool), capture_output=True, text=True, check=True)
    lines = shuffled.stdout.splitlines()

    rows = TABLE.read_text().splitlines() if TABLE.exists() else [HEADER]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows[1:]}
    next_id = len(rows)
    control = (args.count + 1) // 2 if args.control is None else min(args.control, args.count)
    want = {"control": control, "data": args.count - control}
    added = []
    for entry in lines:
        path, number, kind = entry.split("\t")
        if (path, number) in taken or want[kind] == 0:
            continue
        text = Path(path).read_text().splitlines()[int(number) - 1]
        result = mutate(text, rng)
        if result is None:
            continue
        _, new_text = result
        want[kind] -= 1
        added.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new_text.strip()}\t{args.test}\t")
        next_id += 1
        if not any(want.values()):
            break
    if any(want.values()):
        print(f"draw: only {len(added)} lines found in {args.unit}", file=sys.stderr)
    TABLE.write_text("\n".join(rows + added) + "\n")
    for row in added:
        print("draw:", row.replace("\t", " | "))


if __name__ == "__main__":
    main()
