"""Table of the routed units from the layout flow's reports."""

import argparse
import re
import sys
from pathlib import Path

CORNER = re.compile(
    r"^corner (\S+) setup_ws (\S+) setup_tns (\S+) hold_ws (\S+) hold_tns (\S+)$")
INTERNAL = re.compile(r"^internal (\S+) setup_ws (\S+)$")
PATH = re.compile(r"^path (\S+) slack (\S+) from (\S+) to (\S+)$")
RESET = re.compile(r"^reset (\S+) slack (\S+) to (\S+)$")
RESET_NONE = re.compile(r"^reset (\S+) none$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
CELLS = re.compile(r"^cells (\d+) macros (\d+) area (\S+)$")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
CORNERS = ("WC", "BC")


# Read one unit's figures, or say which report or section is missing
def read_unit(build, unit):
    base = Path(build) / unit
    signoff = base / "reports" / "asap7" / unit / "base" / "6_signoff.rpt"
    route_log = base / "logs" / "asap7" / unit / "base" / "5_2_route.log"
    if not signoff.is_file():
        return None, f"no sign-off report {signoff}"
    if not route_log.is_file():
        return None, f"no routing log {route_log}"
    figures = {"corners": {}, "internal": {}, "paths": {}, "reset": {}}
    for line in signoff.read_text().splitlines():
        match = CORNER.match(line)
        if match:
            figures["corners"][match.group(1)] = [float(v) for v in match.group(2, 3, 4, 5)]
            continue
        match = INTERNAL.match(line)
        if match:
            figures["internal"][match.group(1)] = match.group(2)
            continue
        match = PATH.match(line)
        if match:
            figures["paths"][match.group(1)] = (float(match.group(2)), match.group(3), match.group(4))
            continue
        match = RESET.match(line)
        if match:
            figures["reset"][match.group(1)] = (float(match.group(2)), match.group(3))
            continue
        match = RESET_NONE.match(line)
        if match:
            figures["reset"][match.group(1)] = None
            continue
        match = NETS.match(line)
        if match:
            figures["nets"], figures["unrouted"] = int(match.group(1)), int(match.group(2))
            continue
        match = CELLS.match(line)
        if match:
            figures["cells"], figures["macros"] = int(match.group(1)), int(match.group(2))
            figures["area"] = float(match.group(3))
            continue
        return None, f"unparsed line in {signoff}: {line}"
    missing = [c for c in CORNERS if c not in figures["corners"]]
    missing += [f"internal {c}" for c in CORNERS if c not in figures["internal"]]
    missing += [f"path {c}" for c in CORNERS if c not in figures["paths"]]
    missing += [f"reset {c}" for c in CORNERS if c not in figures["reset"]]
    missing += [k for k in ("nets", "cells") if k not in figures]
    if missing:
        return None, f"{signoff} lacks {', '.join(missing)}"

    # Check that the named path is the one behind the corner's worst slack
    for corner in CORNERS:
        if figures["paths"][corner][0] != figures["corners"][corner][0]:
            return None, (f"{signoff}: worst {corner} path slack {figures['paths'][corner][0]} "
                          f"differs from setup_ws {figures['corners'][corner][0]}")

    # Take the router's count after its last pass
    counts = VIOLATIONS.findall(route_log.read_text())
    if not counts:
        return None, f"no violation count in {route_log}"
    figures["drc"] = int(counts[-1])

    # Read the equivalence verdict, if the check ran
    status = base / "eq" / "status"
    figures["equal"] = status.read_text().strip() == "0" if status.is_file() else None

    # Read the reset-from-unknown verdict, if the simulation ran
    status = base / "xstart" / "status"
    figures["known"] = status.read_text().strip() == "0" if status.is_file() else None
    return figures, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (f"{'unit':13} {'cells':>8} {'area um2':>10} {'macros':>6}"
              + "".join(f" {c + ' setup':>9} {c + ' tns':>10} {c + ' hold':>8} {c + ' tns':>8}"
                        for c in CORNERS)
              + f" {'drc':>5} {'unrouted':>8} {'equal':>7} {'reset':>7} {'internal WC/BC':>15}  result")
    print(f"pnr: results of {len(args.units)} units")
    print(header)
    failed = []
    routed = {}
    for unit in args.units:
        figures, problem = read_unit(args.build, unit)
        if problem:
            print(f"{unit:13} no row: {problem}")
            failed.append(unit)
            continue
        row = f"{unit:13} {figures['cells']:8d} {figures['area']:10.1f} {figures['macros']:6d}"
        clean = (figures["drc"] == 0 and figures["unrouted"] == 0 and figures["equal"] is True
                 and figures["known"] is True)
        for corner in CORNERS:
            setup_ws, setup_tns, hold_ws, hold_tns = figures["corners"][corner]
            row += f" {setup_ws:9.1f} {setup_tns:10.1f} {hold_ws:8.1f} {hold_tns:8.1f}"
            clean = clean and setup_ws >= 0 and hold_ws >= 0
        verdict = {True: "yes", False: "no", None: "not run"}
        equal, reset = verdict[figures["equal"]], verdict[figures["known"]]
        internal = "/".join(figures["internal"][c] for c in CORNERS)
        row += f" {figures['drc']:5d} {figures['unrouted']:8d} {equal:>7} {reset:>7} {internal:>15}  {'pass' if clean else 'FAIL'}"
        print(row)
        if not clean:
            failed.append(unit)
        routed[unit] = figures

    # Name each corner's worst setup path and the reset's worst recovery slack
    if routed:
        print(f"{'unit':13} {'corner':6} {'worst setup path':>16}  start point, end point")
    for unit, figures in routed.items():
        for corner in CORNERS:
            slack, start, end = figures["paths"][corner]
            print(f"{unit:13} {corner:6} {slack:16.1f}  {start}, {end}")
    if routed:
        print(f"{'unit':13} {'corner':6} {'rst_ni recovery':>16}  end point")
    for unit, figures in routed.items():
        for corner in CORNERS:
            recovery = figures["reset"][corner]
            if recovery is None:
                print(f"{unit:13} {corner:6} {'no path':>16}")
            else:
                print(f"{unit:13} {corner:6} {recovery[0]:16.1f}  {recovery[1]}")
    if failed:
        print(f"pnr: {len(failed)} of {len(args.units)} units fail: {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(args.units)} units pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
