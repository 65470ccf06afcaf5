#!/usr/bin/env python3
"""Runs programs on one built testbench model, several at a time"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

RESULT_RE = re.compile(r"^tb: (PASS|FAIL)")
FIGURE_RE = re.compile(r"^tb: hart (\d+) counters: cycles (\d+) instructions (\d+) ipc ([0-9.]+)")
COUNTS_RE = re.compile(r"^tb: hart (\d+) counts: (.*)")
ASSERT_RE = re.compile(r"^(\[\d+\] )?%(Error|Fatal)")
ERROR_RE = re.compile(r"^(?!tb: error (registers|events?) )(%Error|%Fatal|\[\d+\] %Error|.*\berror\b|trace mismatch|tb: FAIL)",
                      re.IGNORECASE)


class Case:
    def __init__(self, text):
        parts = text.split(",")
        if len(parts) < 3 or not parts[2].isdigit():
            raise ValueError(f"case '{text}' is not NAME,ELF,SEED[,+PLUSARG...]")
        self.name = parts[0]
        self.elf = parts[1]
        self.seed = int(parts[2])
        self.plusargs = parts[3:]


def run(case, options):
    log_path = os.path.join(options.work, f"{case.name}.log")
    command = [options.bin, f"+elf0={case.elf}", f"+seed={case.seed}", f"+verilator+seed+{case.seed}",
               "+verilator+rand+reset+2"] + case.plusargs + options.plusarg
    # A model built with coverage writes its data here, and elsewhere the plusarg is ignored
    command.append(f"+verilator+coverage+file+{os.path.join(options.work, case.name + '.dat')}")
    start = time.time()
    try:
        with open(log_path, "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=options.timeout).returncode
    except subprocess.TimeoutExpired:
        return case, False, f"no end after {options.timeout} s", time.time() - start
    except OSError as error:
        return case, False, f"cannot run: {error}", time.time() - start

    # Pass only with a zero status and the testbench's own PASS line
    result = None
    figures = []
    first_error = ""
    first_assert = ""
    with open(log_path, errors="replace") as log:
        log.readline()
        for line in log:
            line = line.rstrip()
            match = RESULT_RE.match(line)
            if match:
                result = match.group(1)
            figure = FIGURE_RE.match(line)
            if figure:
                figures.append(f"cycles {figure.group(2)} ipc {figure.group(4)}")
            counts = COUNTS_RE.match(line)
            if counts:
                figures.append(f"hart {counts.group(1)} counts {counts.group(2)}")
            if not first_error and ERROR_RE.match(line):
                first_error = line
            if not first_assert and ASSERT_RE.match(line):
                first_assert = line
    elapsed = time.time() - start
    if status == 0 and result == "PASS":
        return case, True, ", ".join(figures), elapsed
    # Coverage counts passing runs only
    data = os.path.join(options.work, case.name + ".dat")
    if os.path.exists(data):
        os.remove(data)
    # A failed check names the fault better than an earlier line that merely mentions errors
    reason = first_assert or first_error or (f"exit status {status}" if status else "no PASS line")
    return case, False, f"{reason} (log {log_path})", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True, help="testbench model")
    parser.add_argument("--work", required=True, help="folder of the logs")
    parser.add_argument("--name", default="test-core", help="name in the messages")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=600.0, help="wall-clock limit of one run, seconds")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg given to every run, after the case's own, which win")
    parser.add_argument("--known", action="append", default=[], help="case listed as a known issue")
    parser.add_argument("cases", nargs="+", help="NAME,ELF,SEED[,+PLUSARG...]")
    options = parser.parse_args()

    try:
        cases = [Case(text) for text in options.cases]
    except ValueError as error:
        print(f"{options.name}: {error}")
        return 1
    if not os.access(options.bin, os.X_OK):
        print(f"{options.name}: the model {options.bin} is missing")
        return 1
    for case in cases:
        if not os.path.isfile(case.elf):
            print(f"{options.name}: the program {case.elf} of {case.name} is missing")
            return 1
    os.makedirs(options.work, exist_ok=True)
    print(f"{options.name}: {len(cases)} runs, {options.jobs} at a time", flush=True)

    passed = 0
    failed = 0
    known_failed = []
    unexpected = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for case, ok, text, elapsed in pool.map(lambda c: run(c, options), cases):
            known = case.name in options.known
            if ok:
                passed += 1
                note = " (listed as a known issue)" if known else ""
                print(f"{options.name}: {case.name} seed {case.seed} passed in {elapsed:.0f} s{note}: {text}",
                      flush=True)
            else:
                failed += 1
                (known_failed if known else unexpected).append(case.name)
                note = "known issue, " if known else ""
                print(f"{options.name}: {case.name} seed {case.seed} FAILED ({note}{elapsed:.0f} s): {text}",
                      flush=True)
    if known_failed:
        print(f"{options.name}: {len(known_failed)} failures are listed known issues: {' '.join(known_failed)}")
    print(f"{options.name}: {passed} passed, {failed} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
