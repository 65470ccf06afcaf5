#!/usr/bin/env python3
"""Runs each kernel with runahead enabled and disabled and compares the cycles"""

import argparse
import concurrent.futures
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import core_test  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True, help="testbench model")
    parser.add_argument("--work", required=True, help="folder of the logs")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=1800.0)
    parser.add_argument("--plusarg", action="append", default=[])
    parser.add_argument("--gain", action="append", default=[], help="NAME=ELF that must gain at least --min-gain")
    parser.add_argument("--cost", action="append", default=[], help="NAME=ELF that may cost at most --max-cost")
    parser.add_argument("--min-gain", type=float, default=25.0, help="percent fewer cycles with runahead")
    parser.add_argument("--max-cost", type=float, default=2.0, help="percent more cycles with runahead")
    options = parser.parse_args()
    os.makedirs(options.work, exist_ok=True)

    kernels = [(text.split("=", 1), "gain") for text in options.gain] + \
              [(text.split("=", 1), "cost") for text in options.cost]
    cases = []
    for (name, elf), _ in kernels:
        cases.append(core_test.Case(f"{name}-on,{elf},1,+ra_ctrl=f"))
        cases.append(core_test.Case(f"{name}-off,{elf},1,+ra_ctrl=0"))
    print(f"ra-sweep: {len(cases)} runs, {options.jobs} at a time", flush=True)

    cycles = {}
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for case, ok, text, elapsed in pool.map(lambda c: core_test.run(c, options), cases):
            if ok and text.startswith("cycles "):
                cycles[case.name] = int(text.split()[1])
                print(f"ra-sweep: {case.name} passed in {elapsed:.0f} s: {text}", flush=True)
            else:
                failed += 1
                print(f"ra-sweep: {case.name} FAILED: {text}", flush=True)

    passed = 0
    for (name, _), kind in kernels:
        on = cycles.get(f"{name}-on")
        off = cycles.get(f"{name}-off")
        if on is None or off is None:
            print(f"ra-sweep: {name}: no ratio, a run failed")
            failed += 1
            continue
        change = 100.0 * (off - on) / off
        if kind == "gain":
            met = change >= options.min_gain
            goal = f"target at least {options.min_gain:.0f}% fewer"
        else:
            met = -change <= options.max_cost
            goal = f"target at most {options.max_cost:.0f}% more"
        print(f"ra-sweep: {name}: {on} cycles with runahead, {off} without, ratio {on / off:.3f}, "
              f"{change:+.1f}% fewer cycles ({goal}) {'met' if met else 'NOT MET'}")
        if met:
            passed += 1
        else:
            failed += 1
    print(f"ra-sweep: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
