#!/usr/bin/env python3
"""Error injection runs on the core testbench"""

import argparse
import concurrent.futures
import os
import random
import re
import subprocess
import sys
import time

# ERR_INJ fields and targets, from the APB registers of the interface document
ERR_INJ_OFFSET = 0x030
ARM_BIT = 0
DOUBLE_BIT = 1
TARGET_LSB = 4
BIT0_LSB = 8
BIT1_LSB = 16

L1I_TAG, L1I_DATA, L1D_TAG, L1D_DATA, ITLB, DTLB, L2TLB = range(7)
TARGET_NAMES = ["L1I tag", "L1I data", "L1D tag", "L1D data", "ITLB", "DTLB", "L2 TLB"]
TARGET_WIDTHS = [28, 132, 35, 72, 64, 64, 64]
TLB_TARGETS = (ITLB, DTLB, L2TLB)
L1I_PARITY_GROUP_BITS = 32
L1I_DATA_BITS = 128

# ERR_STATUS and ERR_LOG
EVENT_NAMES = {1: "CORRECTED", 2: "REFETCHED", 3: "POISON_TRAP", 4: "WB_POISON", 5: "TAG_LOSS",
               6: "BUS_WB", 7: "BUS_IO_ST", 8: "BUS_ST_FILL", 9: "BUS_FAULT", 10: "BUS_PF"}
CORRECTED, REFETCHED, POISON_TRAP, WB_POISON, TAG_LOSS = 1, 2, 3, 4, 5
RECOVERED_EVENTS = (CORRECTED, REFETCHED)
LOG_VALID_BIT = 0
LOG_EVENT_LSB = 4
LOG_ARRAY_LSB = 8
POISON_CAUSE = 24
FAILURE_TEXT_MAX = 240
DATA_BITS = 64

RESULT_RE = re.compile(r"^tb: (PASS|FAIL)")
MISMATCH_RE = re.compile(r"trace mismatch: .* cycle (\d+) hart (\d+) slot \d+ expected (.*) seen pc ([0-9a-fx]+) "
                         r"insn ([0-9a-fx]+) trap (\d) intr (\d) cause (\d+)")
IRQ_RE = re.compile(r"^tb: err_irq asserted at cycle (\d+)")
REGISTERS_RE = re.compile(r"^tb: error registers ERR_INJ ([0-9a-f]+) ERR_STATUS ([0-9a-f]+) ERR_LOG ([0-9a-f]+)",
                          re.IGNORECASE)
STATUS_RE = re.compile(r"^tb: ERR_STATUS ([0-9a-f]+) ERR_LOG ([0-9a-f]+)", re.IGNORECASE)
MEMORY_RE = re.compile(r"tb: memory byte ([0-9a-f]+) holds ([0-9a-f]+) after the flush, hart \d+ stored ([0-9a-f]+)")
ERROR_RE = re.compile(r"^(?!tb: error registers)(%Error|%Fatal|\[\d+\] %Error|.*\berror\b|trace mismatch|tb: FAIL)",
                      re.IGNORECASE)


class Injection:
    def __init__(self, number, target, double, bit0, bit1, program, elf, seed):
        self.number = number
        self.target = target
        self.double = double
        self.bit0 = bit0
        self.bit1 = bit1
        self.program = program
        self.elf = elf
        self.seed = seed

    @property
    def name(self):
        return f"inj{self.number:02d}"

    def value(self):
        word = 1 << ARM_BIT
        word |= (1 if self.double else 0) << DOUBLE_BIT
        word |= self.target << TARGET_LSB
        word |= self.bit0 << BIT0_LSB
        word |= self.bit1 << BIT1_LSB
        return word

    def bits_text(self):
        return f"bits {self.bit0},{self.bit1}" if self.double else f"bit {self.bit0}"

    def judged(self):
        """Whether the specification defines the outcome that the target asks for"""
        if not self.double:
            return True
        if self.target == L1D_DATA:
            return True
        if self.target == L1I_DATA:
            return l1i_groups_differ(self.bit0, self.bit1)
        return False


def l1i_groups_differ(bit0, bit1):
    def group(bit):
        return bit - L1I_DATA_BITS if bit >= L1I_DATA_BITS else bit // L1I_PARITY_GROUP_BITS
    return group(bit0) != group(bit1)


class RunLog:
    def __init__(self, path, status, timed_out):
        self.status = status
        self.timed_out = timed_out
        self.result = None
        self.mismatch = None
        self.irq_cycles = []
        self.err_inj = None
        self.err_status = None
        self.err_log = None
        self.memory_errors = 0
        self.memory_bytes = []
        self.irq_after_registers = False
        self.first_error = ""
        if not os.path.exists(path):
            return
        with open(path, errors="replace") as log:
            log.readline()
            for line in log:
                self.read_line(line.rstrip())

    def read_line(self, line):
        match = RESULT_RE.match(line)
        if match:
            self.result = match.group(1)
        match = MISMATCH_RE.search(line)
        if match and self.mismatch is None:
            self.mismatch = {"cycle": int(match.group(1)), "expected": match.group(3),
                             "pc": int(match.group(4), 16), "insn": int(match.group(5), 16),
                             "trap": int(match.group(6)), "intr": int(match.group(7)),
                             "cause": int(match.group(8))}
        match = IRQ_RE.match(line)
        if match:
            self.irq_cycles.append(int(match.group(1)))
            self.irq_after_registers = self.irq_after_registers or self.err_status is not None
        match = REGISTERS_RE.match(line)
        if match:
            self.err_inj = int(match.group(1), 16)
            self.err_status = int(match.group(2), 16)
            self.err_log = int(match.group(3), 16)
        match = STATUS_RE.match(line)
        if match and self.err_status is None:
            self.err_status = int(match.group(1), 16)
            self.err_log = int(match.group(2), 16)
        match = MEMORY_RE.search(line)
        if match:
            self.memory_errors += 1
            self.memory_bytes.append((int(match.group(1), 16), int(match.group(2), 16), int(match.group(3), 16)))
        if not self.first_error and ERROR_RE.match(line):
            self.first_error = line

    def passed(self):
        return self.status == 0 and self.result == "PASS" and not self.timed_out

    def events(self):
        if self.err_status is None:
            return set()
        return {code for code in EVENT_NAMES if self.err_status >> code & 1}

    def events_text(self):
        if self.err_status is None:
            return "error registers not printed"
        names = [EVENT_NAMES[code] for code in sorted(self.events())]
        return "ERR_STATUS " + ("+".join(names) if names else "clear")

    def logged_array(self):
        if self.err_log is None or not self.err_log >> LOG_VALID_BIT & 1:
            return None
        return self.err_log >> LOG_ARRAY_LSB & 7

    def failure_text(self):
        if self.timed_out:
            return "no end within the wall-clock limit"
        text = self.first_error or (f"exit status {self.status}" if self.status else "no PASS line")
        text = re.sub(r"^.*Assertion failed in \S+: ", "", text)
        return text[:FAILURE_TEXT_MAX] + ("..." if len(text) > FAILURE_TEXT_MAX else "")


def is_consuming_access(insn):
    """Load, FP load, LR or AMO, in full or compressed encoding"""
    if insn & 3 == 3:
        return insn & 0x7F in (0x03, 0x07, 0x2F)
    quadrant = insn & 3
    funct3 = insn >> 13 & 7
    return quadrant in (0, 2) and funct3 in (1, 2, 3)


def flipped_byte(injection, address):
    """Flipped data bits of one byte of the word at byte offset 0 of a line"""
    mask = 1 << injection.bit0 | (1 << injection.bit1 if injection.double else 0)
    mask &= (1 << DATA_BITS) - 1
    return mask >> 8 * (address % 8) & 0xFF


def run_model(options, name, elf, seed, plusargs):
    log_path = os.path.join(options.work, f"{name}.log")
    command = [options.bin, f"+elf0={elf}", f"+seed={seed}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2"] + plusargs + options.plusarg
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


def applied(injection, run):
    """True, False or None when the run does not tell"""
    if run.events() or run.irq_cycles:
        return True
    if run.mismatch and run.mismatch["trap"] and run.mismatch["cause"] == POISON_CAUSE:
        return True

    # ERR_INJ is read as the program ends, so a store still draining can take the flip later
    if run.err_inj is not None:
        return not run.err_inj >> ARM_BIT & 1
    return None


def judge_recoverable(injection, run):
    """A single-bit error, or a double one that parity detects: the run must pass and log a recovery"""
    if not run.passed():
        return "failed", run.failure_text()
    if run.irq_cycles:
        return "failed", f"err_irq rose at cycle {run.irq_cycles[0]}"
    unexpected = run.events() - set(RECOVERED_EVENTS)
    if unexpected:
        return "failed", run.events_text()
    array = run.logged_array()
    if array is not None and array != injection.target:
        return "failed", f"ERR_LOG names array {array}, {run.events_text()}"
    if run.events() & set(RECOVERED_EVENTS):
        return "passed", f"commits match the reference model, {run.events_text()}"
    return "not exercised", "flip applied, but no event logged (the entry was not read again)"


def judge_poison(injection, run):
    """A double-bit error in L1D data: cause 24 at the consuming access, err_irq on write-back, or a refetch"""
    mismatch = run.mismatch
    if mismatch:
        if mismatch["trap"] and not mismatch["intr"] and mismatch["cause"] == POISON_CAUSE:
            if "expected pc" in mismatch["expected"]:
                return "failed", f"cause 24 at pc {mismatch['pc']:x} out of order: {mismatch['expected']}"
            if not is_consuming_access(mismatch["insn"]):
                return "failed", f"cause 24 at pc {mismatch['pc']:x} on insn {mismatch['insn']:x}, not a load or AMO"
            return "passed", f"precise cause 24 at the load at pc {mismatch['pc']:x}, cycle {mismatch['cycle']}"
        return "failed", f"poisoned data consumed silently at cycle {mismatch['cycle']}: {mismatch['expected']}"
    if run.irq_cycles:
        at = f"err_irq at cycle {run.irq_cycles[0]}"
        if run.err_status is not None and not run.irq_after_registers:
            if WB_POISON in run.events():
                return "passed", f"{at} for the write-back, {run.events_text()}"
            return "failed", f"{at} without WB_POISON, {run.events_text()}"

        # Without ERR_STATUS, accept only a written-back word that differs from the store by the flipped bits
        if run.memory_bytes and all(flipped_byte(injection, address) == value ^ stored
                                    for address, value, stored in run.memory_bytes):
            return "passed", (f"{at}, the write-back carries exactly the flipped bits "
                              f"(byte {run.memory_bytes[0][0]:x}), no ERR_STATUS read after it")
        return "failed", f"{at}, no ERR_STATUS read after it, memory {run.memory_bytes[:2]}"
    if run.memory_errors:
        return "failed", f"{run.memory_errors} wrong memory bytes without err_irq"
    if not run.passed():
        return "failed", run.failure_text()
    if REFETCHED in run.events():
        return "passed", f"clean line refetched, commits match the reference model, {run.events_text()}"
    if run.events():
        return "failed", run.events_text()
    return "not exercised", "flip applied, but no event logged (the word was not read again)"


def describe(run):
    """Outcome of a run outside the protection, reported and not judged"""
    parts = ["passed" if run.passed() else f"failed: {run.failure_text()}"]
    if run.mismatch:
        parts.append(f"first mismatch at cycle {run.mismatch['cycle']}")
    if run.irq_cycles:
        parts.append(f"err_irq at cycle {run.irq_cycles[0]}")
    parts.append(run.events_text())
    return ", ".join(parts)


def run_injection(injection, options):
    plusargs = [f"+apbw0={ERR_INJ_OFFSET:x}:{injection.value():x}"]
    if injection.double:
        plusargs.append("+err_irq_ok")
    start = time.time()
    run, log_path = run_model(options, injection.name, injection.elf, injection.seed, plusargs)
    state = applied(injection, run)

    # Judge the outcome the specification defines
    if state is False and run.passed():
        outcome, text = "not exercised", "ERR_INJ.ARM still set when the program ended, the array was not written"
    elif state is False:
        outcome, text = "failed", f"ERR_INJ.ARM still set, {run.failure_text()}"
    elif injection.target == L1D_TAG and injection.double and run.memory_errors and not run.irq_cycles:
        outcome, text = "failed", f"dirty data lost without err_irq: {run.failure_text()}"
    elif not injection.judged():
        outcome, text = "reported", "not judged by the target: " + describe(run)
    elif injection.target == L1D_DATA and injection.double:
        outcome, text = judge_poison(injection, run)
    else:
        outcome, text = judge_recoverable(injection, run)
    if state is None and outcome in ("passed", "not exercised"):
        outcome, text = "not exercised", "ERR_INJ not read back, so the flip is not known to be applied"
    elif state is None and outcome == "reported":
        text += ", flip not known to be applied"

    # Tell a program that fails anyway from a failure of the handling
    if outcome == "failed":
        baseline, _ = run_model(options, injection.name + "_base", injection.elf, injection.seed,
                                ["+err_irq_ok"] if injection.double else [])
        if not baseline.passed():
            outcome = "not exercised"
            text = f"the program fails without the injection too ({baseline.failure_text()}); injected run: {text}"
    return injection, outcome, text, log_path, time.time() - start


def draw(options, programs, tlb_programs):
    rng = random.Random(options.seed)
    kinds = [(target, double) for target in range(len(TARGET_NAMES)) for double in (False, True)]
    rng.shuffle(kinds)
    injections = []
    for number in range(options.count):
        target, double = kinds[number % len(kinds)]
        width = TARGET_WIDTHS[target]
        bit0 = rng.randrange(width)
        bit1 = rng.randrange(width - 1)
        bit1 += 1 if bit1 >= bit0 else 0
        pool = tlb_programs if target in TLB_TARGETS and tlb_programs else programs
        program, elf = pool[rng.randrange(len(pool))]
        seed = rng.randrange(1, 1 << 16)
        injections.append(Injection(number + 1, target, double, bit0, bit1 if double else 0, program, elf, seed))
    return injections


def parse_programs(texts, label):
    programs = []
    for text in texts:
        name, _, elf = text.partition("=")
        if not name or not elf:
            raise ValueError(f"{label} '{text}' is not NAME=ELF")
        programs.append((name, elf))
    return programs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True, help="seed of the drawn injections")
    parser.add_argument("--count", type=int, default=14, help="injections, one run each")
    parser.add_argument("--bin", required=True, help="testbench model")
    parser.add_argument("--work", required=True, help="folder of the logs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0, help="wall-clock limit of one run, seconds")
    parser.add_argument("--plusarg", action="append", default=[], help="plusarg given to every run")
    parser.add_argument("--program", action="append", default=[], help="NAME=ELF for the cache targets")
    parser.add_argument("--tlb-program", action="append", default=[],
                        help="NAME=ELF for the TLB targets, programs that translate addresses")
    options = parser.parse_args()

    try:
        programs = parse_programs(options.program, "program")
        tlb_programs = parse_programs(options.tlb_program, "TLB program")
    except ValueError as error:
        print(f"inject: {error}")
        return 1
    if not programs:
        print("inject: no program given")
        return 1
    if not os.access(options.bin, os.X_OK):
        print(f"inject: the model {options.bin} is missing")
        return 1
    for name, elf in programs + tlb_programs:
        if not os.path.isfile(elf):
            print(f"inject: the program {elf} of {name} is missing")
            return 1
    os.makedirs(options.work, exist_ok=True)

    # Draw the injections
    injections = draw(options, programs, tlb_programs)
    print(f"inject: seed {options.seed}, {len(injections)} injections, {options.jobs} at a time", flush=True)
    for injection in injections:
        print(f"inject: {injection.name} {TARGET_NAMES[injection.target]} {injection.bits_text()} on "
              f"{injection.program} seed {injection.seed}, ERR_INJ {injection.value():08x}", flush=True)

    # Run them and report each as it ends
    counts = {"passed": 0, "failed": 0, "not exercised": 0, "reported": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for injection, outcome, text, log_path, elapsed in pool.map(lambda i: run_injection(i, options),
                                                                    injections):
            counts[outcome] += 1
            print(f"inject: {injection.name} {TARGET_NAMES[injection.target]} {injection.bits_text()} "
                  f"{injection.program}: {outcome.upper() if outcome == 'failed' else outcome} "
                  f"in {elapsed:.0f} s, {text} (log {log_path})", flush=True)

    print(f"inject: {counts['reported']} double-bit errors in tags, TLB entries or one L1I parity group "
          f"reported without a verdict")
    print(f"inject: {counts['passed']} passed, {counts['failed']} failed, {counts['not exercised']} not exercised")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
