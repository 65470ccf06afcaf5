#!/usr/bin/env python3
"""Runs the runahead tests on a built testbench model and checks what each must show"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import core_test  # noqa: E402
import coverage_report  # noqa: E402

COUNTER_RE = re.compile(r"^tb: hart (\d+) runahead: periods entered (\d+), filtered (\d+) "
                        r"\(short (\d+), overlapping (\d+), useless (\d+)\), cycles (\d+)")
PREFETCH_RE = re.compile(r"^tb: hart (\d+) prefetches issued (\d+) dropped (\d+)")
TRACE_RE = re.compile(r"^tb: hart (\d+) trace: cycles (\d+) instructions (\d+) ipc ([0-9.]+)")
SLOT_RE = re.compile(r"^core +(\d+): (.*)$")
INSN_RE = re.compile(r"^- 0x[0-9a-f]+ \(0x([0-9a-f]+)\)")
PEAK_RE = re.compile(r"^tb: slow region: at most (\d+) L1D line reads open at once")

# Settings that need a period, left out of the run with runahead disabled
ON_ONLY_PLUSARGS = {"+ra_disable_mid"}

# CSRs whose values depend on timing: cycle, time, mcycle and mip
TIMED_CSRS = {0xC00, 0xC01, 0xB00, 0x344}


class RaCase:
    """NAME,ELF,SEED[,+PLUSARG...][,@CHECK...]; @onoff runs the case again with runahead disabled."""

    def __init__(self, text):
        parts = text.split(",")
        self.checks = [p[1:] for p in parts if p.startswith("@")]
        self.base = core_test.Case(",".join(p for p in parts if not p.startswith("@")))
        self.name = self.base.name
        self.harts = 2 if any(p.startswith("+elf1=") for p in self.base.plusargs) else 1

    def runs(self, work):
        runs = []
        if "onoff" in self.checks:
            for mode, extra in (("on", []), ("off", ["+ra_ctrl=0"])):
                case = core_test.Case(f"{self.name}.{mode},{self.base.elf},{self.base.seed}")
                plusargs = self.base.plusargs
                if mode == "off":
                    plusargs = [p for p in plusargs if p.split("=", 1)[0] not in ON_ONLY_PLUSARGS]
                case.plusargs = extra + plusargs + [f"+trace_log={os.path.join(work, case.name + '.trace')}"]
                runs.append(case)
        else:
            runs.append(self.base)
        return runs


def resolve_symbols(case, nm):
    """Plusarg values written sym:NAME become the line number of that symbol of the case's program,
    and those written addr:NAME its address. addr1:NAME takes the address from hart 1's program."""
    wanted = [p for p in case.plusargs if "=sym:" in p or "=addr:" in p or "=addr1:" in p]
    if not wanted:
        return
    elfs = {"": case.elf}
    elfs.update({"1": p.split("=", 1)[1] for p in case.plusargs if p.startswith("+elf1=")})
    tables = {}
    for hart, elf in elfs.items():
        table = tables.setdefault(hart, {})
        output = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
        for line in output.splitlines():
            fields = line.split()
            if len(fields) == 3:
                table[fields[2]] = int(fields[0], 16)
    resolved = []
    for plusarg in case.plusargs:
        key, _, value = plusarg.partition("=")
        kind, _, symbol = value.partition(":")
        if kind in ("sym", "addr", "addr1") and symbol:
            hart = "1" if kind == "addr1" else ""
            if hart not in tables:
                raise ValueError(f"{case.name} names addr1:{symbol} without a program of hart 1")
            if symbol not in tables[hart]:
                raise ValueError(f"{elfs[hart]} has no symbol {symbol}")
            address = tables[hart][symbol]
            plusarg = f"{key}={address >> 6 if kind == 'sym' else address:x}"
        resolved.append(plusarg)
    case.plusargs = resolved


def read_log(path):
    counters = {}
    prefetch = {}
    with open(path, errors="replace") as log:
        for line in log:
            match = TRACE_RE.match(line)
            if match:
                counters.setdefault("trace", {})[int(match.group(1))] = (int(match.group(2)), int(match.group(3)),
                                                                        float(match.group(4)))
            match = COUNTER_RE.match(line)
            if match:
                hart = int(match.group(1))
                counters[hart] = {"entered": int(match.group(2)), "short": int(match.group(4)),
                                  "overlap": int(match.group(5)), "useless": int(match.group(6)),
                                  "cycles": int(match.group(7))}
            match = PREFETCH_RE.match(line)
            if match:
                prefetch[int(match.group(1))] = (int(match.group(2)), int(match.group(3)))
    return counters, prefetch


def slow_peak(path):
    """The most L1D reads of the slow region open at once, as the testbench printed it, or None."""
    with open(path, errors="replace") as log:
        for line in log:
            match = PEAK_RE.match(line)
            if match:
                return int(match.group(1))
    return None


def trace_slots(path):
    """Commit log lines of each hart, with the values of timed CSR reads masked."""
    harts = {}
    with open(path, errors="replace") as log:
        for line in log:
            match = SLOT_RE.match(line.rstrip())
            if not match:
                continue
            text = match.group(2)
            insn = INSN_RE.match(text)
            if insn:
                word = int(insn.group(1), 16)
                if word & 0x7F == 0x73 and (word >> 12) & 7 != 0 and (word >> 20) in TIMED_CSRS:
                    text = re.sub(r"(x\d+ +)0x[0-9a-f]{16}", r"\1<timed>", text)
            harts.setdefault(int(match.group(1)), []).append(text)
    return harts


def until_exit(slots, tohost):
    """The slots of a hart up to and including its store to tohost; the hart then spins."""
    mark = f"mem 0x{tohost:016x} "
    for index, text in enumerate(slots):
        if mark in text:
            return slots[:index + 1]
    return slots


def symbol(nm, elf, name):
    output = subprocess.run([nm, elf], capture_output=True, text=True, check=True).stdout
    for line in output.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    raise ValueError(f"{elf} has no symbol {name}")


def compare_traces(on_path, off_path, tohost):
    """First difference of the two commit logs, hart by hart, or None."""
    on = trace_slots(on_path)
    off = trace_slots(off_path)
    for hart in sorted(set(on) | set(off)):
        a = until_exit(on.get(hart, []), tohost[hart])
        b = until_exit(off.get(hart, []), tohost[hart])
        for index, (x, y) in enumerate(zip(a, b)):
            if x != y:
                return f"hart {hart} slot {index}: with runahead '{x}', without '{y}'"
        if len(a) != len(b):
            return f"hart {hart}: {len(a)} slots with runahead, {len(b)} without"
        if not a:
            return f"hart {hart}: empty commit log"
    return None


def judge(case, results, options):
    """Problems found in the runs of a case, and a summary of what they showed."""
    problems = []
    notes = []
    for run_case, ok, text, _ in results:
        if not ok:
            problems.append(f"{run_case.name}: {text}")
    if problems:
        return problems, ""
    main_case = results[0][0]
    log_path = os.path.join(options.work, f"{main_case.name}.log")
    counters, prefetch = read_log(log_path)
    for hart in range(case.harts):
        if hart not in counters:
            problems.append(f"no runahead counters for hart {hart} in {log_path}")
    if problems:
        return problems, ""
    entered = [counters[h]["entered"] for h in range(case.harts)]
    notes.append("periods entered " + "/".join(str(e) for e in entered))
    peak = slow_peak(log_path)
    if peak is not None:
        notes.append(f"slow reads open at once {peak}")

    data = os.path.join(options.work, f"{main_case.name}.dat")
    hits = coverage_report.cover_hits(data) if os.path.exists(data) else None
    for check in case.checks:
        name, _, argument = check.partition("=")
        if name == "onoff":
            for hart in range(case.harts):
                if counters[hart]["entered"] == 0:
                    problems.append(f"hart {hart} entered no runahead period with runahead enabled")
            off_counters, _ = read_log(os.path.join(options.work, f"{results[1][0].name}.log"))
            for hart in range(case.harts):
                if off_counters.get(hart, {}).get("entered", 1) != 0:
                    problems.append(f"hart {hart} entered runahead with RA_CTRL.EN clear")
            elfs = [case.base.elf] + [p.split("=", 1)[1] for p in case.base.plusargs if p.startswith("+elf1=")]
            tohost = [symbol(options.nm, elf, "tohost") for elf in elfs]
            difference = compare_traces(os.path.join(options.work, f"{case.name}.on.trace"),
                                        os.path.join(options.work, f"{case.name}.off.trace"), tohost)
            if difference:
                problems.append(f"commit logs differ: {difference}")
            else:
                notes.append("commit logs identical up to tohost")
        elif name == "enter":
            hart = int(argument)
            if counters[hart]["entered"] == 0:
                problems.append(f"hart {hart} entered no runahead period")
        elif name == "cover":
            if hits is None:
                problems.append(f"no coverage data {data}")
            elif hits.get(argument, 0) == 0:
                problems.append(f"cover point {argument} was not hit")
            else:
                notes.append(f"{argument} {hits[argument]}")
        elif name == "useless":
            # One PC, every period useless: the first decision enters, then every eighth
            c = counters[int(argument)]
            decisions = c["entered"] + c["useless"]
            expected = 1 + (decisions - 1) // 8 if decisions else 0
            if c["useless"] == 0 or c["entered"] != expected:
                problems.append(f"hart {argument}: {c['entered']} entered and {c['useless']} blocked as useless, "
                                f"expected {expected} entered of {decisions} decisions with some blocked")
            else:
                notes.append(f"{c['entered']} of {decisions} decisions entered")
        elif name == "nouseless":
            c = counters[int(argument)]
            if c["useless"] != 0 or c["entered"] < 2:
                problems.append(f"hart {argument}: {c['useless']} blocked as useless and {c['entered']} entered, "
                                f"expected none blocked and at least two entered")
        elif name == "overlap":
            c = counters[int(argument)]
            if c["overlap"] == 0:
                problems.append(f"hart {argument}: no entry blocked by the overlap filter")
            else:
                notes.append(f"{c['overlap']} blocked as overlapping")
        elif name == "ipc":
            # The hart's IPC up to its exit, from the commit trace
            hart = int(argument)
            trace = counters.get("trace", {}).get(hart)
            if trace is None or trace[1] == 0:
                problems.append(f"hart {hart}: no trace figures in {log_path}")
            else:
                notes.append(f"hart {hart} ipc {trace[2]:.3f} ({trace[1]} instructions in {trace[0]} cycles)")
        elif name == "pfdrop":
            hart = int(argument)
            if prefetch.get(hart, (0, 0))[1] == 0:
                problems.append(f"hart {hart}: PF_DROPPED is zero")
        else:
            problems.append(f"unknown check @{check}")
    return problems, ", ".join(notes)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True, help="testbench model")
    parser.add_argument("--work", required=True, help="folder of the logs")
    parser.add_argument("--name", default="test-ra", help="name in the messages")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0)
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--known", action="append", default=[], help="case listed as a known issue")
    parser.add_argument("--nm", default="riscv64-unknown-elf-nm", help="symbol lister of the programs")
    parser.add_argument("cases", nargs="+")
    options = parser.parse_args()

    try:
        cases = [RaCase(text) for text in options.cases]
        for case in cases:
            resolve_symbols(case.base, options.nm)
    except (ValueError, subprocess.CalledProcessError, OSError) as error:
        print(f"{options.name}: {error}")
        return 1
    if not os.access(options.bin, os.X_OK):
        print(f"{options.name}: the model {options.bin} is missing")
        return 1
    for case in cases:
        elfs = [case.base.elf] + [p.split("=", 1)[1] for p in case.base.plusargs if p.startswith("+elf1=")]
        for elf in elfs:
            if not os.path.isfile(elf):
                print(f"{options.name}: the program {elf} of {case.name} is missing")
                return 1
    os.makedirs(options.work, exist_ok=True)
    runs = [(case, run) for case in cases for run in case.runs(options.work)]
    print(f"{options.name}: {len(cases)} cases in {len(runs)} runs, {options.jobs} at a time", flush=True)

    results = {case.name: [] for case in cases}
    failed = []
    known_failed = []
    passed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(core_test.run, run, options): case for case, run in runs}
        for future in concurrent.futures.as_completed(futures):
            case = futures[future]
            result = future.result()
            results[case.name].append(result)
            print(f"{options.name}: run {result[0].name} {'ended' if result[1] else 'FAILED'} in "
                  f"{result[3]:.0f} s", flush=True)
            if len(results[case.name]) < len(case.runs(options.work)):
                continue
            order = [run.name for run in case.runs(options.work)]
            ordered = sorted(results[case.name], key=lambda r: order.index(r[0].name))
            problems, notes = judge(case, ordered, options)
            known = case.name in options.known
            if problems:
                (known_failed if known else failed).append(case.name)
                note = " (known issue)" if known else ""
                print(f"{options.name}: {case.name} seed {case.base.seed} FAILED{note}: {'; '.join(problems)}",
                      flush=True)
            else:
                passed += 1
                note = " (listed as a known issue)" if known else ""
                print(f"{options.name}: {case.name} seed {case.base.seed} passed{note}: {notes}", flush=True)
    if known_failed:
        print(f"{options.name}: {len(known_failed)} failures are listed known issues: {' '.join(known_failed)}")
    print(f"{options.name}: {passed} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
