#!/usr/bin/env python3
"""Per-unit line and branch coverage of the RTL from verilator_coverage's lcov file"""

import argparse
import collections
import os
import re
import sys

# Verilator's branch points; its 'block' points are the lines
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def unit_of(path):
    """The rtl/ folder that holds a file, jc_core for the top, or None outside rtl/."""
    parts = os.path.normpath(path).split(os.sep)
    if "rtl" not in parts:
        return None
    rest = parts[parts.index("rtl") + 1:]
    if len(rest) == 1:
        return os.path.splitext(rest[0])[0]
    return rest[0]


COVER_NAME_RE = re.compile(r"\bcp_[a-z0-9_]+\b")


def planned_cover_points(plan):
    """Cover point names of the verification plan's cover point table."""
    names = []
    with open(plan) as handle:
        text = handle.read()
    section = text.split("\nCover points\n", 1)
    if len(section) != 2:
        raise ValueError(f"{plan} has no 'Cover points' section")
    body = re.split(r"\n[^\n]+\n=+\n", section[1], maxsplit=1)[0]
    for line in body.splitlines():
        if line.startswith("   * - "):
            names += [name for name in COVER_NAME_RE.findall(line) if name not in names]
    if not names:
        raise ValueError(f"{plan} lists no cover point")
    return names


def cover_hits(data):
    """Hit counts of the cover properties in a Verilator coverage file, by label."""
    hits = collections.Counter()
    with open(data, errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            if not raw.startswith("C '"):
                continue
            key, _, count = raw.rstrip().rpartition(" ")
            fields = dict(field.split("\x02", 1) for field in key[3:-1].split("\x01") if "\x02" in field)
            if fields.get("t") != "user":
                continue
            if not count.isdigit():
                raise ValueError(f"line {number}: cannot read '{raw.strip()}'")
            hits[fields.get("o", "")] += int(count)
    return hits


def report_cover_points(plan, data, known):
    """Prints every planned cover point and returns whether each was hit or is listed as known."""
    try:
        names = planned_cover_points(plan)
        hits = cover_hits(data)
    except (OSError, ValueError) as error:
        print(f"coverage: cannot read the cover points: {error}")
        return False
    unplanned = [name for name in known if name not in names]
    if unplanned:
        print(f"coverage: known list names points the plan does not have: {' '.join(unplanned)}")
        return False
    hit = 0
    missing = 0
    unexpected = []
    for name in names:
        if name not in hits:
            state = "no cover property"
            missing += 1
        elif hits[name] == 0:
            state = "not hit"
        else:
            state = f"hit {hits[name]} times"
            hit += 1
        if hits.get(name, 0):
            note = " (listed as a known issue, now hit)" if name in known else ""
        elif name in known:
            note = " (listed as a known issue)"
        else:
            note = ""
            unexpected.append(name)
        print(f"coverage: cover point {name:<28} {state}{note}")
    print(f"coverage: cover points: {hit} of {len(names)} planned hit, {missing} without a cover property, "
          f"{len(names) - hit - len(unexpected)} of the rest listed as known issues")
    if unexpected:
        print(f"coverage: cover points neither hit nor listed: {' '.join(unexpected)}")
    return not unexpected


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--info", required=True, help="lcov file written by verilator_coverage --write-info")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--data", help="merged Verilator coverage file, for the cover points")
    parser.add_argument("--plan", help="verification plan that lists the cover points")
    parser.add_argument("--known", default="", help="comma-separated cover points listed as known issues")
    options = parser.parse_args()

    lines = collections.defaultdict(lambda: [0, 0])
    branches = collections.defaultdict(lambda: [0, 0])
    unit = None
    try:
        with open(options.info) as handle:
            for number, raw in enumerate(handle, 1):
                raw = raw.strip()
                if raw.startswith("SF:"):
                    unit = unit_of(raw[3:])
                elif raw == "end_of_record":
                    unit = None
                elif unit is None:
                    continue
                elif raw.startswith("DA:"):
                    _, count = raw[3:].split(",")[:2]
                    lines[unit][0] += 1
                    lines[unit][1] += int(count) > 0
                elif raw.startswith("BRDA:"):
                    fields = raw[5:].split(",")
                    if len(fields) != 4:
                        raise ValueError(f"line {number}: cannot read '{raw}'")
                    if fields[2] in BRANCH_KINDS:
                        branches[unit][0] += 1
                        branches[unit][1] += fields[3] not in ("-", "0")
                    elif fields[2] != "block":
                        raise ValueError(f"line {number}: unknown point kind '{fields[2]}'")
    except (OSError, ValueError) as error:
        print(f"coverage: cannot read {options.info}: {error}")
        return 1
    if not lines:
        print(f"coverage: {options.info} holds no RTL file")
        return 1

    def percent(pair):
        return 100.0 * pair[1] / pair[0] if pair[0] else 100.0

    print(f"coverage: {'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for name in sorted(lines):
        line_pair = lines[name]
        branch_pair = branches[name]
        for total, pair in ((total_lines, line_pair), (total_branches, branch_pair)):
            total[0] += pair[0]
            total[1] += pair[1]
        print(f"coverage: {name:<10} {line_pair[1]:>7}/{line_pair[0]:<7} {percent(line_pair):>6.1f} "
              f"{branch_pair[1]:>7}/{branch_pair[0]:<7} {percent(branch_pair):>6.1f}")
    print(f"coverage: {'total':<10} {total_lines[1]:>7}/{total_lines[0]:<7} {percent(total_lines):>6.1f} "
          f"{total_branches[1]:>7}/{total_branches[0]:<7} {percent(total_branches):>6.1f}")
    met = percent(total_lines) >= options.target and percent(total_branches) >= options.target
    print(f"coverage: lines {percent(total_lines):.1f}%, branches {percent(total_branches):.1f}%, "
          f"target {options.target:.0f}% {'met' if met else 'not met'}")
    covers_met = True
    if options.data or options.plan:
        if not (options.data and options.plan):
            print("coverage: cover points need both --data and --plan")
            return 1
        known = [name for name in options.known.split(",") if name]
        covers_met = report_cover_points(options.plan, options.data, known)
    return 0 if met and covers_met else 1


if __name__ == "__main__":
    sys.exit(main())
