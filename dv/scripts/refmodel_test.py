#!/usr/bin/env python3
"""Reference model against Spike"""

import argparse
import itertools
import os
import subprocess
import sys
import threading
from multiprocessing import Pool

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import commitlog  # noqa: E402

SPIKE_SLACK = 1000

# FP, supervisor, envcfg and counter-inhibit CSRs, whose logged writes are compared as well
EXTRA_CSRS = {0x001, 0x002, 0x105, 0x106, 0x10A, 0x140, 0x141, 0x142, 0x143, 0x180, 0x30A, 0x320}


def compare_extra_csrs(expected, seen):
    """Describe a difference in the writes of EXTRA_CSRS; empty when they match."""
    if expected.kind != "commit" or expected.text == seen.text:
        return ""
    written = [[(number, value) for number, value in record.fields()[4] if number in EXTRA_CSRS]
               for record in (expected, seen)]
    if written[0] == written[1]:
        return ""
    show = lambda entries: " ".join(f"c{n:03x}=0x{v:016x}" for n, v in entries) or "none"
    return f"expected CSR writes {show(written[0])}, seen {show(written[1])} at pc 0x{seen.pc:016x}"


def run_one(job):
    elf, hart_id, options = job
    name = os.path.splitext(os.path.basename(elf))[0]
    if hart_id:
        name += f".hart{hart_id}"
    label = f"{name}"
    try:
        return label, compare_program(elf, hart_id, name, options)
    except commitlog.LogError as error:
        return label, (False, str(error))


def compare_program(elf, hart_id, name, options):
    symbols = commitlog.elf_symbols(elf, ["tohost"])
    entry = symbols["entry"]
    tohost = symbols["tohost"]
    model_log = os.path.join(options.work, name + ".model.log")
    spike_log = os.path.join(options.work, name + ".spike.log")

    # Reference model
    command = [options.iss, f"--isa={options.model_isa}", f"--hartid={hart_id}", "--irq-levels=0x80",
               f"--log={model_log}", elf]
    try:
        model = subprocess.run(command, capture_output=True, text=True, timeout=options.timeout)
    except (OSError, subprocess.TimeoutExpired) as error:
        return False, f"reference model did not finish: {error}"
    if model.returncode not in (0, 1):
        return False, f"reference model exited with {model.returncode}: {model.stderr.strip()}"
    with open(model_log) as handle:
        model_records = list(commitlog.program_records(commitlog.parse(handle), entry, tohost))
    if not model_records:
        return False, "reference model wrote an empty log"

    # Spike, stopped once it has logged the store to tohost or run too long
    spike = commitlog.Spike(options.spike, options.spike_isa, elf, hart_id, spike_log)
    timer = threading.Timer(options.timeout, spike.process.kill)
    timer.start()
    count = 0
    traps = 0
    difference = ""
    last = None
    try:
        spike_records = commitlog.program_records(commitlog.parse(spike.lines()), entry, tohost)
        for expected, seen in itertools.zip_longest(spike_records, model_records):
            if expected is None:
                difference = f"Spike's log ends after {count} records, the model continues with {seen.describe()}"
                break
            if seen is None:
                difference = f"the model's log ends after {count} records, Spike continues with {expected.describe()}"
                break
            difference = commitlog.compare_records(expected, seen, strict=True) or compare_extra_csrs(expected, seen)
            if difference:
                break
            count += 1
            traps += expected.kind == "trap"
            last = expected
            if count > len(model_records) + SPIKE_SLACK:
                break
    finally:
        timer.cancel()
        status, errors = spike.stop()
    if difference:
        return False, f"record {count + 1}: {difference}"
    if count == 0:
        return False, f"Spike logged nothing for the program (status {status}): {errors.strip()}"

    # Both logs end with the store to tohost, which must report a pass
    value = commitlog.tohost_value(last, tohost) if last is not None else None
    if value is None:
        return False, f"the logs do not end with a store to tohost (last {last.describe() if last else 'none'})"
    if value != 1:
        return False, f"{count} records match but the program reports failure code {value >> 1} through tohost"
    if model.returncode != 0:
        return False, f"the reference model reports failure: {model.stderr.strip()}"
    return True, f"{count - traps} instructions and {traps} traps match, tohost reports pass"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--iss", required=True, help="reference model runner")
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--spike-isa", default="rv64imac_zicntr")
    parser.add_argument("--model-isa", default="rv64imac")
    parser.add_argument("--work", required=True, help="folder for the logs")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=120.0)
    parser.add_argument("programs", nargs="+", help="ELF files, each optionally followed by :HARTID")
    options = parser.parse_args()
    os.makedirs(options.work, exist_ok=True)

    jobs = []
    for program in options.programs:
        elf, _, hart = program.partition(":")
        jobs.append((elf, int(hart or 0), options))

    passed = 0
    failed = 0
    instructions = 0
    with Pool(max(1, options.jobs)) as pool:
        for label, (ok, message) in pool.imap_unordered(run_one, jobs):
            print(f"test-refmodel: {label}: {'ok' if ok else 'FAIL'}: {message}", flush=True)
            if ok:
                passed += 1
                instructions += int(message.split()[0])
            else:
                failed += 1
    print(f"test-refmodel: {passed + failed} programs, {instructions} instructions compared")
    print(f"test-refmodel: {passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
