#!/usr/bin/env python3
"""Error injection at random points of a run, one verdict per injection"""

import argparse
import concurrent.futures
import os
import random
import re
import subprocess
import sys
import time

# ERR_INJ fields and targets, from the APB registers of the interface document
ARM_BIT = 0
DOUBLE_BIT = 1
TARGET_LSB = 4
BIT0_LSB = 8
BIT1_LSB = 16

L1I_TAG, L1I_DATA, L1D_TAG, L1D_DATA, ITLB, DTLB, L2TLB = range(7)
TARGET_NAMES = ["L1I tag", "L1I data", "L1D tag", "L1D data", "ITLB", "DTLB", "L2 TLB"]
TARGET_WIDTHS = [28, 132, 35, 72, 64, 64, 64]
L1I_PARITY_GROUP_BITS = 32
L1I_DATA_BITS = 128

# Program pools: cache programs, the three L1D streams and programs that translate
CACHE, CONSUME, WRITEBACK, READ, TLB = "cache", "consume", "writeback", "read", "tlb"

# Each kind: target, double, the case it must reach, the pool it runs on and the event that shows it
KINDS = [
    (L1I_TAG, False, "single", CACHE),
    (L1I_TAG, True, "unprotected", CACHE),
    (L1I_DATA, False, "single", CACHE),
    (L1I_DATA, True, "two parity groups", CACHE),
    (L1D_TAG, False, "single", CONSUME),
    (L1D_TAG, True, "dirty line", WRITEBACK),
    (L1D_TAG, True, "clean line", READ),
    (L1D_DATA, False, "single", CONSUME),
    (L1D_DATA, True, "clean line", READ),
    (L1D_DATA, True, "dirty, consumed", CONSUME),
    (L1D_DATA, True, "dirty, written back", WRITEBACK),
    (ITLB, False, "single", TLB),
    (ITLB, True, "unprotected", TLB),
    (DTLB, False, "single", TLB),
    (DTLB, True, "unprotected", TLB),
    (L2TLB, False, "single", TLB),
    (L2TLB, True, "unprotected", TLB),
]

# In the L1 TLB word, positions 28 and up hold the VPN and the ASID, and in the L2 TLB word the
# tag, the ASID and the hart. A lookup checks parity only on an entry that matches, so a flip
# there hides the entry without an event (jc_mmu unit document, Errors), and it is judged by the
# commit stream alone.
TLB_MATCH_FIELD_LSB = 28

# Spike runs the core's ISA, so that misa and the reads of it agree
SPIKE_ISA = "rv64imafdc_zicntr"

# Part of the baseline run in which an injection is armed
POINT_FIRST = 0.03
POINT_LAST = 0.75

RESULT_RE = re.compile(r"^tb: (PASS|FAIL)")
DONE_RE = re.compile(r"^jc_trace_monitor: hart 0 wrote tohost \S+ at cycle (\d+)")
APPLIED_RE = re.compile(r"^tb: injection ERR_INJ ([0-9a-f]+) applied by cycle (\d+)")
EVENT_RE = re.compile(r"^tb: error event (\w+) array (\d+) hart (\d+) address ([0-9a-f]+) at cycle (\d+)")
IRQ_RE = re.compile(r"^tb: err_irq asserted at cycle (\d+)")
POISON_RE = re.compile(r"^jc_trace_monitor: cause 24 at pc ([0-9a-f]+) tval ([0-9a-f]+), physical address "
                       r"([0-9a-f]+), (?:hart \d+, )?cycle (\d+)")
CLEARED_RE = re.compile(r"^tb: ERR_STATUS ([0-9a-f]+) cleared at cycle (\d+)")
MEMORY_RE = re.compile(r"^tb: (\d+) stored bytes lost with a tag, (\d+) differ by the injected bits")
MISMATCH_RE = re.compile(r"trace mismatch: .* cycle (\d+) hart \d+ slot \d+ .*expected commit x\d+=0x([0-9a-f]+), "
                         r"seen commit x\d+=0x([0-9a-f]+)")
ERROR_RE = re.compile(r"^(?!tb: error (registers|events?) )(%Error|%Fatal|\[\d+\] %Error|.*\berror\b|trace mismatch|tb: FAIL)",
                      re.IGNORECASE)
FAILURE_TEXT_MAX = 200


class Injection:
    def __init__(self, number, kind, bit0, bit1, program, elf, seed):
        self.number = number
        self.target, self.double, self.case, self.pool = kind
        self.bit0 = bit0
        self.bit1 = bit1
        self.program = program
        self.elf = elf
        self.seed = seed

    @property
    def name(self):
        return f"inj{self.number:02d}"

    def value(self):
        word = 1 << ARM_BIT | (1 if self.double else 0) << DOUBLE_BIT | self.target << TARGET_LSB
        return word | self.bit0 << BIT0_LSB | (self.bit1 if self.double else 0) << BIT1_LSB

    def bits_text(self):
        return f"bits {self.bit0},{self.bit1}" if self.double else f"bit {self.bit0}"

    def title(self):
        return f"{TARGET_NAMES[self.target]} {'double' if self.double else 'single'} ({self.case})"


class RunLog:
    def __init__(self, path, status, timed_out):
        self.status = status
        self.timed_out = timed_out
        self.result = None
        self.done_cycle = None
        self.applied = None
        self.events = []
        self.irq_cycles = []
        self.poison = []
        self.clears = 0
        self.lost = 0
        self.flipped = 0
        self.first_error = ""
        self.mismatch = None
        if os.path.exists(path):
            with open(path, errors="replace") as log:
                log.readline()
                for line in log:
                    self.read_line(line.rstrip())

    def read_line(self, line):
        for pattern, action in ((RESULT_RE, lambda m: setattr(self, "result", m.group(1))),
                                (DONE_RE, lambda m: setattr(self, "done_cycle", int(m.group(1)))),
                                (APPLIED_RE, lambda m: setattr(self, "applied", int(m.group(2)))),
                                (IRQ_RE, lambda m: self.irq_cycles.append(int(m.group(1))))):
            match = pattern.match(line)
            if match:
                action(match)
        match = EVENT_RE.match(line)
        if match:
            self.events.append((match.group(1), int(match.group(2)), int(match.group(4), 16), int(match.group(5))))
        match = POISON_RE.match(line)
        if match:
            self.poison.append((int(match.group(1), 16), int(match.group(3), 16), int(match.group(4))))
        match = MISMATCH_RE.search(line)
        if match and self.mismatch is None:
            self.mismatch = (int(match.group(1)), int(match.group(2), 16) ^ int(match.group(3), 16))
        if CLEARED_RE.match(line):
            self.clears += 1
        match = MEMORY_RE.match(line)
        if match:
            self.lost, self.flipped = int(match.group(1)), int(match.group(2))
        if not self.first_error and ERROR_RE.match(line):
            self.first_error = line

    def passed(self):
        return self.status == 0 and self.result == "PASS" and not self.timed_out

    def failure_text(self):
        if self.timed_out:
            return "no end within the wall-clock limit"
        text = self.first_error or (f"exit status {self.status}" if self.status else "no PASS line")
        text = re.sub(r"^.*Assertion failed in \S+: ", "", text)
        return text[:FAILURE_TEXT_MAX] + ("..." if len(text) > FAILURE_TEXT_MAX else "")

    def named(self, name, array):
        return [event for event in self.events if event[0] == name and event[1] == array]

    def events_text(self):
        if not self.events:
            return "no event logged"
        return ", ".join(f"{name} array {array} at {addr:x}" for name, array, addr, _ in self.events[:4])


def run_model(options, name, elf, seed, plusargs):
    log_path = os.path.join(options.work, f"{name}.log")
    command = [options.bin, f"+elf0={elf}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", f"+trace_log={os.path.join(options.work, name + '.trace')}"]
    command += plusargs + options.plusarg
    command.append(f"+verilator+coverage+file+{os.path.join(options.work, name + '.dat')}")
    timed_out = False
    status = None
    try:
        with open(log_path, "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            status = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=options.timeout).returncode
    except subprocess.TimeoutExpired:
        timed_out = True
    except OSError as error:
        with open(log_path, "a") as log:
            log.write(f"cannot run: {error}\n")
        status = -1
    return RunLog(log_path, status, timed_out), log_path


def spike_matches(options, name, elf):
    """The run's commit log equals Spike's, commit by commit"""
    trace = os.path.join(options.work, name + ".trace")
    out = os.path.join(options.work, name + ".cosim.log")
    with open(out, "w") as log:
        status = subprocess.run([sys.executable, options.cosim, "--spike", options.spike, "--isa", SPIKE_ISA,
                                 "--program", elf, "--log", trace], stdout=log, stderr=subprocess.STDOUT).returncode
    if status == 0:
        return True, "commits equal Spike's"
    with open(out, errors="replace") as log:
        last = [line.strip() for line in log if line.strip()][-1:]
    return False, f"commit log differs from Spike's ({last[0] if last else 'no output'})"


def data_mask(injection):
    bits = [injection.bit0] + ([injection.bit1] if injection.double else [])
    return sum(1 << bit for bit in bits if bit < 64)


def reread_after_wb_poison(injection, run):
    """The run stopped at a load that read back, from memory, a word written back with its poison
    and err_irq, as the specification gives: the difference is exactly the flipped data bits"""
    if run.mismatch is None or injection.target != L1D_DATA or not injection.double:
        return False
    cycle, difference = run.mismatch
    events = [event for event in run.named("WB_POISON", L1D_DATA) if event[3] <= cycle]
    return bool(events) and bool(run.irq_cycles) and run.irq_cycles[0] <= cycle and difference == data_mask(injection)


def judge(injection, run, options, name):
    """'passed', 'failed' or 'again' (the flip did not land in the case the kind asks for)"""
    target = injection.target
    if reread_after_wb_poison(injection, run):
        event = run.named("WB_POISON", L1D_DATA)[0]
        if injection.case == "dirty, written back":
            return "passed", (f"err_irq at cycle {run.irq_cycles[0]}, WB_POISON for line {event[2]:x}, and a load "
                              f"at cycle {run.mismatch[0]} read the word back from memory with exactly the "
                              f"flipped bits")
        return "again", f"written back with WB_POISON at cycle {event[3]} before any load consumed it"
    if not run.passed():
        return "failed", run.failure_text()
    if run.applied is None:
        return "again", "ERR_INJ.ARM still set at the end, the array was not written"
    case = injection.case

    # Double flips outside the protection, and single TLB flips that hide their entry: recovered
    # only when nothing architectural changed
    hidden = case == "single" and target in (ITLB, DTLB, L2TLB) and injection.bit0 >= TLB_MATCH_FIELD_LSB
    if case == "unprotected" or hidden:
        same, text = spike_matches(options, name, injection.elf)
        if run.irq_cycles:
            return "failed", f"err_irq at cycle {run.irq_cycles[0]}, {run.events_text()}"
        if not same:
            return "failed", f"flip {'in a match field' if hidden else 'outside the parity protection'}, {text}"
        others = [event for event in run.events if event[0] != "REFETCHED" or event[1] != target]
        if hidden and others:
            return "failed", f"flip in a match field, {run.events_text()}"
        note = "flip in a match field hides the entry, " if hidden else ""
        return "passed", f"{note}applied at cycle {run.applied}, {text}, {run.events_text()}"

    # Single flips, double flips that parity finds, and double flips in clean lines: a recovery
    # event of the target, no err_irq and Spike's commit stream
    if case in ("single", "two parity groups", "clean line"):
        wanted = "CORRECTED" if case == "single" and target in (L1D_TAG, L1D_DATA) else "REFETCHED"
        others = [event for event in run.events if event[0] not in ("CORRECTED", "REFETCHED")]
        if run.irq_cycles or others:
            return "failed", f"err_irq {run.irq_cycles[:1]}, {run.events_text()}"
        wrong = [event for event in run.events if event[1] != target]
        if wrong:
            return "failed", f"event names array {wrong[0][1]}: {run.events_text()}"
        if not run.named(wanted, target):
            return "again", f"applied at cycle {run.applied}, but no {wanted} (the entry was not read again)"
        same, text = spike_matches(options, name, injection.elf)
        if not same:
            return "failed", text
        event = run.named(wanted, target)[0]
        return "passed", f"{wanted} at cycle {event[3]} for {event[2]:x}, {text}"

    if case == "dirty, consumed":
        if not run.poison:
            return "again", f"applied at cycle {run.applied}, no load took cause 24 ({run.events_text()})"
        if not run.named("POISON_TRAP", L1D_DATA):
            return "failed", f"cause 24 without POISON_TRAP in the log ({run.events_text()})"
        pc, paddr, cycle = run.poison[0]
        return "passed", (f"cause 24 at the load at pc {pc:x} (line {paddr >> 6 << 6:x}) at cycle {cycle}, "
                          f"POISON_TRAP for that line, commits equal the reference model")

    if case == "dirty, written back":
        events = run.named("WB_POISON", L1D_DATA)
        if not events:
            return "again", f"applied at cycle {run.applied}, no poisoned write-back ({run.events_text()})"
        if not run.irq_cycles:
            return "failed", "WB_POISON without err_irq"
        return "passed", (f"err_irq at cycle {run.irq_cycles[0]}, WB_POISON for line {events[0][2]:x}, "
                          f"{run.flipped} written-back bytes differ by the injected bits, {run.clears} clears")

    if case == "dirty line":
        events = run.named("TAG_LOSS", L1D_TAG)
        if not events:
            return "again", f"applied at cycle {run.applied}, no TAG_LOSS ({run.events_text()})"
        if not run.irq_cycles:
            return "failed", "TAG_LOSS without err_irq"
        return "passed", (f"err_irq at cycle {run.irq_cycles[0]}, TAG_LOSS for line {events[0][2]:x}, "
                          f"{run.lost} stored bytes lost in that line only")
    return "failed", f"no rule for the case {case}"


def run_injection(injection, options, baselines):
    start = time.time()
    rng = random.Random(injection.seed)
    cycles = baselines[injection.program]
    notes = []
    plusargs = ["+err_irq_ok", "+err_clear"] if injection.double else []
    if injection.case == "dirty, consumed":
        plusargs.append("+poison_ok")
    outcome, text, point, log_path = "failed", "", 0, ""
    for attempt in range(1, options.attempts + 1):
        point = int(cycles * (POINT_FIRST + (POINT_LAST - POINT_FIRST) * rng.random())) + 1
        name = f"{injection.name}_{attempt}"
        run, log_path = run_model(options, name, injection.elf, injection.seed + attempt,
                                  plusargs + [f"+inj_word={injection.value():x}", f"+inj_at={point}"])
        outcome, text = judge(injection, run, options, name)
        if outcome != "again":
            break
        notes.append(f"cycle {point}: {text}")
        print(f"inject: {injection.name} armed at cycle {point} did not land ({text}), armed again", flush=True)
    if outcome == "again":
        outcome = "failed"
        text = f"never landed in {options.attempts} points: " + "; ".join(notes)
    return injection, outcome, text, point, log_path, time.time() - start


def draw(options, pools):
    rng = random.Random(options.seed)
    kinds = list(KINDS)
    rng.shuffle(kinds)
    if options.kinds:
        kinds = [KINDS[int(index)] for index in options.kinds.split(",")]
    injections = []
    for number in range(options.count):
        kind = kinds[number % len(kinds)]
        target, double, case, pool = kind
        width = TARGET_WIDTHS[target]
        bit0 = rng.randrange(width)
        bit1 = rng.randrange(width - 1)
        bit1 += 1 if bit1 >= bit0 else 0

        # Two L1I data bits under different parity bits, so that parity finds them
        while target == L1I_DATA and double and l1i_group(bit0) == l1i_group(bit1):
            bit1 = rng.randrange(width)
        program, elf = pools[pool][rng.randrange(len(pools[pool]))]
        injections.append(Injection(number + 1, kind, bit0, bit1, program, elf, rng.randrange(1, 1 << 16)))
    return injections


def l1i_group(bit):
    return bit - L1I_DATA_BITS if bit >= L1I_DATA_BITS else bit // L1I_PARITY_GROUP_BITS


def run_baseline(options, program, elf):
    run, log_path = run_model(options, f"base_{program}", elf, 1, [])
    same, text = spike_matches(options, f"base_{program}", elf) if run.passed() else (False, "")
    return program, run, same, text, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True, help="seed of the drawn injections")
    parser.add_argument("--count", type=int, default=len(KINDS), help="injections, each kind in turn")
    parser.add_argument("--kinds", help="indices into the list of kinds, in place of a shuffled list")
    parser.add_argument("--bin", required=True, help="testbench model")
    parser.add_argument("--work", required=True, help="folder of the logs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit of one run, seconds")
    parser.add_argument("--attempts", type=int, default=3, help="points tried before an injection fails")
    parser.add_argument("--plusarg", action="append", default=[], help="plusarg given to every run")
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--cosim", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "cosim.py"))
    for pool in (CACHE, CONSUME, WRITEBACK, READ, TLB):
        parser.add_argument(f"--{pool}", action="append", default=[], help=f"NAME=ELF of the {pool} pool")
    options = parser.parse_args()

    pools = {}
    for pool in (CACHE, CONSUME, WRITEBACK, READ, TLB):
        pools[pool] = []
        for text in getattr(options, pool):
            name, _, elf = text.partition("=")
            if not name or not os.path.isfile(elf):
                print(f"inject: the {pool} program '{text}' is not NAME=ELF of an existing file")
                return 1
            pools[pool].append((name, elf))
        if not pools[pool]:
            print(f"inject: no program in the {pool} pool")
            return 1
    if not os.access(options.bin, os.X_OK):
        print(f"inject: the model {options.bin} is missing")
        return 1
    os.makedirs(options.work, exist_ok=True)

    injections = draw(options, pools)
    print(f"inject: seed {options.seed}, {len(injections)} injections, {options.jobs} runs at a time", flush=True)
    for injection in injections:
        print(f"inject: {injection.name} {injection.title()} {injection.bits_text()} on {injection.program}, "
              f"ERR_INJ {injection.value():08x}", flush=True)

    # Each program once without an injection: it must pass, and its length bounds the points
    programs = sorted({(i.program, i.elf) for i in injections})
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for program, run, same, text, log_path in pool.map(lambda p: run_baseline(options, *p), programs):
            if not run.passed() or run.done_cycle is None or not same:
                reason = run.failure_text() if not run.passed() or run.done_cycle is None else text
                print(f"inject: {program} fails without an injection: {reason} (log {log_path})")
                return 1
            baselines[program] = run.done_cycle
            print(f"inject: {program} runs {run.done_cycle} cycles without an injection, {text}", flush=True)

    counts = {"passed": 0, "failed": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for injection, outcome, text, point, log_path, elapsed in pool.map(
                lambda i: run_injection(i, options, baselines), injections):
            counts[outcome] += 1
            print(f"inject: {injection.name} {injection.title()} {injection.bits_text()} {injection.program} "
                  f"point {point}: {'passed' if outcome == 'passed' else 'FAILED'} in {elapsed:.0f} s, {text} "
                  f"(log {log_path})", flush=True)
    print(f"inject: {len(injections)} injections, {counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
