"""Ports of each unit whose budgeted paths miss the clock, from the synthesis reports."""

import re
import sys
from collections import defaultdict
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)")
STARTPOINT = re.compile(r"^Startpoint (\S+),")
NO_PATH = re.compile(r"^No paths found|^No path")


# Name a port bus, or None for a register pin
def port_of(name):
    if "/" in name or "." in name or "$" in name:
        return None
    return re.sub(r"\[\d+\]$", "", name)


# Read start, end and slack of every path in one report
def read_paths(path):
    paths = []
    end = None
    for line in path.read_text().splitlines():
        match = ENDPOINT.match(line)
        if match:
            end = (match.group(1), float(match.group(2)))
            continue
        match = STARTPOINT.match(line)
        if match and end:
            paths.append((match.group(1), end[0], end[1]))
            end = None
    return paths


def main(folder, units):
    status = 0
    for unit in units:
        reports = [Path(folder) / unit / name for name in ("input_paths.txt", "output_paths.txt")]
        missing = [str(r) for r in reports if not r.is_file()]
        if missing:
            print(f"ports: {unit}: no report {' '.join(missing)}")
            status = 1
            continue

        # Group failing bits by kind and port bus, the worst slack first
        groups = defaultdict(lambda: [0, 0.0, ""])
        seen = set()
        for report in reports:
            for start, end, slack in read_paths(report):
                if (start, end) in seen:
                    continue
                seen.add((start, end))
                start_port, end_port = port_of(start), port_of(end)
                if start_port and end_port:
                    key = ("in->out", f"{start_port} -> {end_port}")
                elif start_port:
                    key = ("in->reg", start_port)
                elif end_port:
                    key = ("reg->out", end_port)
                else:
                    continue
                group = groups[key]
                group[0] += 1
                if slack < group[1]:
                    group[1], group[2] = slack, end if start_port else start
        print(f"ports: {unit}: {len(groups)} port groups below zero")
        for (kind, name), (count, worst, other) in sorted(groups.items(), key=lambda g: g[1][1]):
            print(f"ports: {unit:13} {kind:8} {name:50} {count:5} paths, worst {worst:8.1f} ps  ({other})")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
