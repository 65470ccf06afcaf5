#!/usr/bin/env python3
"""Apply each planted runahead fault to a copy of the tree and run the runahead runs against it."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

TABLE = Path(__file__).with_name("ra_planted.tsv")
COPY = ["Makefile", "mk", "rtl", "dv", "tools", "sw"]

# Messages of the runahead checkers in a run's log
CHECKER_RE = re.compile(r"(jc_ra_inv_checker|jc_ra_checker)[^\n]*")
RUN_RE = re.compile(r"^test-ra: (\S+) seed (\d+) (passed|FAILED)")


def make_copy(tree):
    """A fresh copy of the sources, without any build folder."""
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for name in COPY:
        src = Path(name)
        if src.is_dir():
            shutil.copytree(src, tree / name)
        elif src.exists():
            shutil.copy(src, tree / name)


def plant(tree, path, old, new):
    """Replace the one line that reads old; refuse a line that is missing or not unique."""
    target = tree / path
    lines = target.read_text().splitlines(keepends=True)
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        raise ValueError(f"{path} has {len(matches)} lines that read '{old}'")
    index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    target.write_text("".join(lines))
    return index + 1


def checker_messages(work):
    """First runahead checker message of each run log, by log name."""
    found = {}
    for log in sorted(work.glob("**/*.log")):
        text = log.read_text(errors="replace")
        match = CHECKER_RE.search(text)
        if match:
            found[log.relative_to(work).as_posix()] = match.group(0).strip()
    return found


def run_one(ident, path, old, new, build, target, jobs, timeout):
    tree = build / ident
    print(f"planted: {ident}: copying the tree to {tree}", flush=True)
    make_copy(tree)
    line = plant(tree, path, old, new)
    print(f"planted: {ident}: {path} line {line} now reads '{new}'", flush=True)
    start = time.time()
    # Every run counts here, so the known-failure list is emptied in the copy
    command = ["make", "-s", target, "BUILD=build", "RA_KNOWN=", f"RA_JOBS={jobs}", f"TB_JOBS={jobs}",
               f"CORE_JOBS={jobs}"]
    proc = subprocess.Popen(command, cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "timeout", [], {}, time.time() - start
    (build / f"{ident}.log").write_text(output)
    runs = [m.groups() for m in map(RUN_RE.match, output.splitlines()) if m]
    messages = checker_messages(tree / "build" / "ra")
    if not runs:
        # A build error or a run that never started is no catch
        return "no-runs", runs, messages, time.time() - start
    return "ran", runs, messages, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/planted")
    parser.add_argument("--target", default="ra-runs", help="make target of the runs in each copy")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=5400)
    parser.add_argument("--uncaught", default="", help="faults listed in the known issues as not caught")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    rows = [r.split("\t") for r in TABLE.read_text().splitlines()[1:] if r.strip()]
    rows = [r for r in rows if not args.ids or r[0] in args.ids]
    if not rows:
        sys.exit("planted: the table has no rows to run")
    uncaught_known = set(filter(None, args.uncaught.split(",")))
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    print(f"planted: {len(rows)} deliberate test bugs, one copy each, runs of make {args.target}", flush=True)
    status = 0
    summary = []
    for ident, path, old, new, intent in rows:
        print(f"planted: {ident} ({intent})", flush=True)
        try:
            verdict, runs, messages, seconds = run_one(ident, path, old, new, build, args.target, args.jobs,
                                                       args.timeout)
        except ValueError as error:
            print(f"planted: {ident}: {error}")
            status = 1
            continue
        failed = [f"{name} seed {seed}" for name, seed, result in runs if result == "FAILED"]
        for log, message in messages.items():
            print(f"planted: {ident}: {log}: {message}")
        caught = verdict == "ran" and bool(messages)
        result = "caught" if caught else ("not caught" if verdict == "ran" else verdict)
        print(f"planted: {ident}: {result} in {seconds / 60:.0f} minutes, {len(runs)} runs, "
              f"failed: {', '.join(failed) or 'none'}", flush=True)
        summary.append(f"{ident}\t{result}\t{', '.join(sorted(messages)) or '-'}\t{', '.join(failed) or '-'}")
        if not caught and ident not in uncaught_known:
            status = 1
        if caught and ident in uncaught_known:
            print(f"planted: {ident} is listed as not caught but was caught; update the list")
            status = 1
    (build / "summary.tsv").write_text("id\tresult\tlogs with a checker message\tfailed runs\n" +
                                       "\n".join(summary) + "\n")
    print(f"planted: summary in {build / 'summary.tsv'}")
    sys.exit(status)


if __name__ == "__main__":
    main()
