#!/usr/bin/env python3
"""Testbench commit log against Spike"""

import argparse
import itertools
import os
import re
import subprocess
import sys
import threading

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import commitlog  # noqa: E402


def show(record):
    """The log line of a record, as the log wrote it."""
    if record.kind == "trap":
        tval = "" if record.tval is None else f" tval 0x{record.tval:016x}"
        return f"exception {record.cause}, epc 0x{record.pc:016x}{tval}"
    return record.text


def program_isa(program, readelf="riscv64-unknown-elf-readelf"):
    """Spike's ISA string for a program: with F and D when the program was built for them."""
    try:
        attributes = subprocess.run([readelf, "-A", program], capture_output=True, text=True, check=True).stdout
    except (OSError, subprocess.CalledProcessError):
        return "rv64imac_zicntr"
    match = re.search(r'Tag_RISCV_arch: "([^"]*)"', attributes)
    if match and re.search(r"_d\d", match.group(1)):
        return "rv64imafdc_zicntr"
    return "rv64imac_zicntr"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--program", required=True, help="ELF file the hart ran")
    parser.add_argument("--log", required=True, help="commit log of the hart, in Spike's format")
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--isa", help="ISA string for Spike; by default from the program's build attributes")
    parser.add_argument("--hartid", type=int, default=0, help="mhartid of the hart")
    parser.add_argument("--timeout", type=float, default=300.0)
    parser.add_argument("--spike-log", help="also keep Spike's log in this file")
    options = parser.parse_args()
    name = os.path.basename(options.program)
    if not options.isa:
        options.isa = program_isa(options.program)

    try:
        symbols = commitlog.elf_symbols(options.program, ["tohost"])
        with open(options.log) as handle:
            seen_records = list(commitlog.program_records(commitlog.parse(handle), symbols["entry"],
                                                          symbols["tohost"]))
    except (OSError, commitlog.LogError) as error:
        print(f"cosim: {name}: cannot read the inputs: {error}")
        return 1
    if not seen_records:
        print(f"cosim: {name}: the log {options.log} holds no commit of the program")
        return 1
    print(f"cosim: {name}: comparing {len(seen_records)} records with Spike", flush=True)

    try:
        spike = commitlog.Spike(options.spike, options.isa, options.program, options.hartid, options.spike_log)
    except commitlog.LogError as error:
        print(f"cosim: {name}: {error}")
        return 1
    timer = threading.Timer(options.timeout, spike.process.kill)
    timer.start()
    instructions = 0
    traps = 0
    message = ""
    pair = (None, None)
    try:
        expected_records = commitlog.program_records(commitlog.parse(spike.lines()), symbols["entry"],
                                                     symbols["tohost"])
        for expected, seen in itertools.zip_longest(expected_records, seen_records):
            if expected is None:
                message = f"Spike's log ends, seen {seen.describe()}"
                break
            if seen is None:
                message = f"expected {expected.describe()}, the log ends"
                break
            difference = commitlog.compare_records(expected, seen, strict=False)
            if difference:
                message = difference
                pair = (expected, seen)
                break
            if expected.kind == "trap":
                traps += 1
            else:
                instructions += 1
    except commitlog.LogError as error:
        message = f"cannot read a log: {error}"
    finally:
        timer.cancel()
        status, errors = spike.stop()

    if message:
        print(f"cosim: {name}: mismatch at instruction {instructions + 1}: {message}")
        for source, record in zip(("Spike", "RTL"), pair):
            if record is not None:
                print(f"cosim: {name}: {source:<5} line {record.line}: {show(record)}")
        return 1
    if instructions == 0:
        print(f"cosim: {name}: Spike logged nothing (status {status}): {errors.strip()}")
        return 1
    print(f"cosim: {name}: {instructions} instructions and {traps} traps match Spike")
    return 0


if __name__ == "__main__":
    sys.exit(main())
