"""Latest paths of the whole core, grouped by unit and by the unit boundary they cross."""

import re
import sys
from collections import defaultdict

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)")
STARTPOINT = re.compile(r"^Startpoint (\S+),")


# Name the unit of a register or port from its instance under jc_core
def unit_of(name):
    match = re.match(r"u_([a-z]+)[./]", name)
    if match:
        return "jc_" + match.group(1)
    if "/" not in name and "." not in name:
        return "port"
    return "jc_core"


def main(path):
    groups = defaultdict(list)
    end = None
    with open(path) as report:
        for line in report:
            match = ENDPOINT.match(line)
            if match:
                end = (match.group(1), float(match.group(2)))
                continue
            match = STARTPOINT.match(line)
            if match and end:
                start = match.group(1)
                groups[(unit_of(start), unit_of(end[0]))].append((end[1], start, end[0]))
                end = None
    if not groups:
        print(f"paths: no path in {path}")
        return 1

    # Print one line per unit or boundary, the latest first
    print(f"paths: {sum(len(g) for g in groups.values())} endpoints, by start and end unit")
    for (source, sink), paths in sorted(groups.items(), key=lambda item: min(item[1])[0]):
        slack, start, end = min(paths)
        where = source if source == sink else f"{source} -> {sink}"
        late = sum(1 for p in paths if p[0] < 0)
        print(f"paths: {where:24} {len(paths):4} ends, {late:4} late, worst {slack:9.1f} ps  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
