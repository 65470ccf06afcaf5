#!/usr/bin/env python3
"""Apply each fault of the mutant table to a copy of the tree and run the test that must catch it."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
COPY = ["Makefile", "mk", "rtl", "dv", "tools", "sw"]


def flist_files(path):
    """Verilog sources and include folders of a -F file list, nested lists followed."""
    sources, includes = [], []
    base = path.parent
    for word in path.read_text().split():
        if word.startswith("+incdir+"):
            includes.append((base / word[len("+incdir+"):]).resolve())
        elif word == "-F" or word.startswith("//"):
            continue
        elif word.endswith(".f"):
            more_sources, more_includes = flist_files(base / word)
            sources += more_sources
            includes += more_includes
        elif word.endswith((".v", ".sv")):
            sources.append((base / word).resolve())
    return sources, includes


def run_eqy(tree, name, timeout):
    """Run one eqy job in the mutant tree; True only on a full pass."""
    try:
        result = subprocess.run(["eqy", "-f", "-j", "2", f"{name}.eqy"], cwd=tree, capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    (tree / f"{name}.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def prove_equivalent(tree, path, unit, timeout, ident):
    """Prove the mutated design equal to the original with eqy, at every hart count; True only on full passes."""
    # A row with proofs of its own (ID.eqy, ID_NAME.eqy) names the original tree as {gold} and the
    # copy as {gate}, and passes only when every one of them passes
    own = sorted(TABLE.parent.glob(f"{ident}.eqy")) + sorted(TABLE.parent.glob(f"{ident}_*.eqy"))
    if own:
        for proof in own:
            text = proof.read_text().replace("{gold}", str(Path.cwd().resolve())).replace("{gate}", str(tree.resolve()))
            (tree / f"own_{proof.stem}.eqy").write_text(text)
            print(f"mutants: {ident} proof {proof.name}", flush=True)
        # The proofs run side by side, so that the row ends with its longest proof, not their sum
        with ThreadPoolExecutor(max_workers=len(own)) as pool:
            passed = list(pool.map(lambda proof: run_eqy(tree, f"own_{proof.stem}", timeout), own))
        return all(passed)

    flist = Path("rtl", unit, f"{unit}.f")
    if not flist.exists():
        return False
    sources, includes = flist_files(flist)
    sources += sorted(Path("dv", "macros").resolve().glob("*.v"))
    original = Path(path).resolve()
    mutated = (tree / path).resolve()
    text = original.read_text()
    top = re.search(r"^\s*module\s+(\w+)", text, re.M).group(1)
    hart_counts = [1, 2] if re.search(r"parameter\s+NUM_HARTS\b", text) else [None]
    incs = " ".join(f"-I{inc}" for inc in includes)
    gold = " ".join(str(src) for src in sources)
    gate = " ".join(str(mutated if src == original else src) for src in sources)
    for harts in hart_counts:
        setparam = f"chparam -set NUM_HARTS {harts} {top}\n" if harts else ""
        name = f"equiv{harts or ''}"
        (tree / f"{name}.eqy").write_text(f"""[gold]
read_verilog -sv {incs} {gold}
{setparam}prep -top {top}

[gate]
read_verilog -sv {incs} {gate}
{setparam}prep -top {top}

[strategy sat]
use sat
depth 5
""")
        if not run_eqy(tree, name, timeout):
            return False
    return True


def clean_tree(tree):
    """Remove a row's copy once its verdict is written, keeping the logs and proof scripts at its top."""
    if not tree.is_dir():
        return
    for entry in tree.iterdir():
        if entry.is_dir() and not entry.is_symlink():
            shutil.rmtree(entry, ignore_errors=True)
        elif not entry.name.endswith((".log", ".eqy")):
            entry.unlink(missing_ok=True)


def run_one(row, build, timeout, proof_timeout, stall, keep):
    ident = row.split("\t")[0]
    try:
        return run_row(row, build, timeout, proof_timeout, stall)
    finally:
        if not keep:
            clean_tree(build / ident)


def run_row(row, build, timeout, proof_timeout, stall):
    ident, unit, path, line, _kind, old, new, test, waiver = (row.split("\t") + [""])[:9]
    tree = build / ident
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPY:
        src = Path(name)
        if src.is_dir():
            shutil.copytree(src, tree / name)
        elif src.exists():
            shutil.copy(src, tree / name)

    # Apply the fault to the copy only
    target = tree / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(line) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # Follow a line that edits above it have moved: the nearest line with the drawn text
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if not matches:
            return ident, "gone", f"line {line} of {path} no longer reads as drawn"
        moved = min(matches, key=lambda i: (abs(i - index), i))
        print(f"mutants: {ident} follows its line from {line} to {moved + 1} of {path}")
        index = moved
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))

    # A fault that stalls the simulator is waived only while the elaboration check refuses it
    if ident in stall:
        if not waiver:
            return ident, "no-verdict", "stalls the simulator and has no waiver"
        result = subprocess.run(["make", "-s", "elab", f"UNITS={unit}", "BUILD=build"], cwd=tree,
                                capture_output=True, text=True)
        (build / f"{ident}.log").write_text(result.stdout + result.stderr)
        if result.returncode == 0 or f"{path}:{index + 1}" not in result.stdout + result.stderr:
            return ident, "no-verdict", "the elaboration check does not refuse its line, so its waiver does not hold"
        return ident, "survived", waiver

    # One make job, so that the test's parts run in their listed order and the first part that
    # fails ends the test, with no build of another hart count left running. The rows themselves
    # run side by side. The test runs in a session of its own, so that a time-out ends its builds
    # and simulators too.
    print(f"mutants: {ident} running {test}", flush=True)
    started = time.time()
    proc = subprocess.Popen(["make", "-s", "-j1", test, "BUILD=build"], cwd=tree, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return ident, "timeout", "wall-clock time-out, counted as no kill"
    result = subprocess.CompletedProcess(proc.args, proc.returncode, output, "")
    log = (result.stdout + result.stderr)
    (build / f"{ident}.log").write_text(log)
    print(f"mutants: {ident} {test} ended with status {result.returncode} after {time.time() - started:.0f} s",
          flush=True)
    if result.returncode == 0:
        if waiver:
            return ident, "survived", waiver
        if prove_equivalent(tree, path, unit, proof_timeout, ident):
            return ident, "equivalent", "proved equal to the original by eqy"
        return ident, "survived", waiver
    # A build error is no kill
    if "Exiting due to" in log or re.search(r"\.(cpp|h|v|sv):\d+:\d+: error:", log):
        return ident, "build-error", "does not build"
    return ident, "killed", ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--proof-timeout", type=int, default=2700)
    parser.add_argument("--known", default="", help="rows listed in the known issues, reported and not run")
    parser.add_argument("--stall", default="", help="waived rows whose fault stalls the simulator, checked by elaboration")
    parser.add_argument("--first", default="", help="rows or tests that start first, the longest first")
    parser.add_argument("--keep-trees", action="store_true",
                        help="keep each row's copy of the tree, which is otherwise removed after its verdict")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = TABLE.read_text().splitlines()[1:]
    rows = [r for r in rows if not args.ids or r.split("\t")[0] in args.ids]
    if not rows:
        sys.exit("mutants: the table has no rows to run")
    known = set(filter(None, args.known.split(",")))
    for ident in sorted(known):
        print(f"mutants: {ident} not run, listed in the known issues without a verdict")
    rows = [r for r in rows if r.split("\t")[0] not in known]

    # Start the longest rows first, named by row or by test, so that the last row to end is a short one
    first = [name for name in args.first.split(",") if name]

    def start_order(row):
        fields = row.split("\t")
        for name in (fields[0], fields[7]):
            if name in first:
                return first.index(name)
        return len(first)

    rows.sort(key=start_order)
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    print(f"mutants: running {len(rows)} faults, {args.jobs} at a time")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        stall = set(filter(None, args.stall.split(",")))
        results = list(pool.map(lambda r: run_one(r, build, args.timeout, args.proof_timeout, stall,
                                                       args.keep_trees), rows))

    killed = survived = failed = waived = 0
    for ident, status, note in results:
        print(f"mutants: {ident} {status} {note}".rstrip())
        if status in ("killed", "equivalent"):
            killed += 1
        elif status == "survived" and note:
            waived += 1
        else:
            survived += status == "survived"
            failed += status != "survived"
    print(f"mutants: {killed} killed or proved equivalent, {survived} survived, {waived} waived, {failed} did not run to a verdict")
    if waived > 2:
        print("mutants: more than two waivers")
    if known:
        print(f"mutants: {len(known)} rows without a verdict are listed in the known issues: {', '.join(sorted(known))}")
    print(f"mutants: {killed + waived} passed, {survived + failed} failed")
    sys.exit(0 if survived == 0 and failed == 0 and waived <= 2 else 1)


if __name__ == "__main__":
    main()
