#!/usr/bin/env python3
# ============================================================================
# run_formal.py : run the SymbiYosys tasks and tabulate their results
# ============================================================================

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
# SymbiYosys resolves the [files] section against its working folder, so
# every sby call runs in the folder of the .sby file.
FORMAL = Path("dv/formal")
SBY_FILE = "bdt_formal.sby"
KNOWN_FILE = Path("dv/formal/known_failures.list")
BUILD = Path("build/formal")
PREFIX = BUILD / "run"


# ============================================================================
# Task list and options
# ============================================================================

def sby_tasks():
    out = subprocess.run(["sby", "--dumptasks", SBY_FILE], cwd=ROOT / FORMAL,
                         capture_output=True, text=True, check=True)
    return out.stdout.split()


def task_settings(task):
    out = subprocess.run(["sby", "--dumpcfg", SBY_FILE, task], cwd=ROOT / FORMAL,
                         capture_output=True, text=True, check=True)
    mode, depth, engine, section = "", "", "", ""
    for line in out.stdout.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section == "[options]" and line.startswith("mode "):
            mode = line.split()[1]
        if section == "[options]" and line.startswith("depth "):
            depth = line.split()[1]
        if section == "[engines]" and line and not engine:
            engine = line
    if mode == "prove":
        depth = "unbounded"
    return mode, depth, engine


def known_failures():
    known = {}
    path = ROOT / KNOWN_FILE
    if path.is_file():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                task, _, reason = line.partition(" ")
                known[task] = reason.strip()
    return known


# ============================================================================
# Runs
# ============================================================================

def run_task(task):
    workdir = ROOT / f"{PREFIX}_{task}"
    log = ROOT / BUILD / f"{task}.log"
    start = time.monotonic()
    with open(log, "w") as handle:
        proc = subprocess.run(["sby", "-f", "--prefix", str(ROOT / PREFIX), SBY_FILE, task],
                              cwd=ROOT / FORMAL, stdout=handle, stderr=subprocess.STDOUT,
                              env={**os.environ, "TMPDIR": "/tmp"})
    seconds = time.monotonic() - start
    status = "ERROR"
    text = log.read_text()
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    if match:
        status = match.group(1)
    detail = []
    for line in text.splitlines():
        if "failed assertion" in line or "Unreached cover" in line or "reached cover" in line:
            detail.append(line.split("summary:")[-1].strip())
    return task, status, seconds, proc.returncode, detail, workdir


def main():
    parser = argparse.ArgumentParser(description="Run the formal tasks")
    parser.add_argument("tasks", nargs="*", help="tasks to run (default: all)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="tasks run at once")
    args = parser.parse_args()

    tasks = args.tasks or sby_tasks()
    unknown = [task for task in tasks if task not in sby_tasks()]
    if unknown:
        print(f"unknown task(s): {' '.join(unknown)}")
        return 1

    (ROOT / BUILD).mkdir(parents=True, exist_ok=True)
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip() or "unknown"
    dirty = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    source = f"rtl at {commit}" + (" with local changes" if dirty else "")
    known = known_failures()
    settings = {task: task_settings(task) for task in tasks}

    with ThreadPoolExecutor(max_workers=max(1, min(args.jobs, 2))) as pool:
        results = list(pool.map(run_task, tasks))

    rows = []
    failed = 0
    for task, status, seconds, _, detail, _ in results:
        mode, depth, engine = settings[task]
        verdict = status
        if status != "PASS":
            if task in known:
                verdict = f"{status} (known: {known[task]})"
            else:
                failed += 1
        rows.append((task, mode, engine, depth, verdict, f"{seconds:.0f}"))
        for line in detail:
            rows.append(("", "", "", "", "  " + line, ""))

    header = ("task", "mode", "engine", "depth", "result", "seconds")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(value).ljust(width) for value, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    report = f"formal: {source}\n" + "\n".join(lines) + "\n"
    print(report, end="")
    (ROOT / BUILD / "results.txt").write_text(report)

    print(f"formal: {len(tasks) - failed} of {len(tasks)} tasks passed or known")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
