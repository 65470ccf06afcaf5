#!/usr/bin/env python3
"""Compares compute's IPC beside hash-probe on smt2 with its IPC alone on st1"""

import argparse
import re
import sys

TRACE = re.compile(r"^tb: hart (\d) trace: cycles (\d+) instructions (\d+) ipc ([0-9.]+)")
PROGRAM = re.compile(r"^tb: hart (\d) program (\S+)")


def read_harts(path):
    """Returns {hart: (program, cycles, instructions)} from the trace lines of a sim log"""
    programs = {}
    harts = {}
    with open(path, encoding="utf-8", errors="replace") as log:
        for line in log:
            found = PROGRAM.match(line)
            if found:
                programs[int(found.group(1))] = found.group(2)
            found = TRACE.match(line)
            if found:
                hart = int(found.group(1))
                harts[hart] = (programs.get(hart, "?"), int(found.group(2)), int(found.group(3)))
    return harts


def print_monitors(path, label):
    """Copies the load-pipe and grant monitor lines of a log"""
    with open(path, encoding="utf-8", errors="replace") as log:
        for line in log:
            if line.startswith(("ldpipe:", "grants:")):
                print(f"smt-share: {label} {line.rstrip()}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--st1", required=True, help="sim log of compute alone on st1")
    parser.add_argument("--smt2", required=True, help="sim log of hash-probe and compute on smt2")
    parser.add_argument("--hart", type=int, default=1, help="hart of compute on smt2")
    parser.add_argument("--target", type=float, default=75.0, help="percent of the st1 IPC")
    options = parser.parse_args()

    alone = read_harts(options.st1)
    beside = read_harts(options.smt2)
    if 0 not in alone or options.hart not in beside or len(beside) < 2:
        print("smt-share: a run ended without its trace counts, no figure")
        return 1

    print_monitors(options.st1, "st1")
    print_monitors(options.smt2, "smt2")
    _, alone_cycles, alone_insns = alone[0]
    _, cycles, insns = beside[options.hart]
    if alone_insns != insns:
        print(f"smt-share: compute committed {alone_insns} instructions alone and {insns} beside, no figure")
        return 1
    for hart, (program, other_cycles, other_insns) in sorted(beside.items()):
        if hart != options.hart:
            print(f"smt-share: smt2 hart {hart} ({program}) {other_cycles} cycles, {other_insns} instructions")
    share = 100.0 * alone_cycles / cycles
    met = share >= options.target
    print(f"smt-share: compute {alone_cycles} cycles alone (IPC {alone_insns / alone_cycles:.3f}), "
          f"{cycles} beside (IPC {insns / cycles:.3f}), share {share:.1f}% "
          f"(target at least {options.target:.0f}%) {'met' if met else 'NOT MET'}")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
