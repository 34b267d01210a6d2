#!/usr/bin/env python3
# ============================================================================
# run_formal.py : run the SymbiYosys tasks and tabulate their results
# ============================================================================

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

# SymbiYosys resolves the [files] section against its working folder, so
# every sby call runs in the folder of the .sby file.
FORMAL = Path("dv/formal")
SBY_FILE = "bdt_formal.sby"
KNOWN_FILE = Path("dv/formal/known_failures.list")
CI_FILE = Path("dv/formal/ci.list")
BUILD = Path("build/formal")
PREFIX = BUILD / "run"

# Statuses that mean the solver neither proved nor refuted the task
UNDECIDED = {"TIMEOUT", "UNKNOWN"}

# Sessions of the tasks that run now, stopped if the runner is
running = set()
running_lock = threading.Lock()


# ============================================================================
# Task list, options and lists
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
    if mode == "prove" and engine.startswith("smtbmc"):
        depth = f"unbounded (k = {depth or 20})"
    elif mode == "prove":
        depth = "unbounded"
    return mode, depth, engine


def read_list(path, columns):
    """Rows of a whitespace-separated list; the last column takes the rest."""
    rows = {}
    path = ROOT / path
    if not path.is_file():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, columns - 1)
        if len(fields) < columns - 1:
            raise SystemExit(f"{path.name}:{number}: expected {columns} columns: {line}")
        fields += [""] * (columns - len(fields))
        if fields[0] in rows:
            raise SystemExit(f"{path.name}:{number}: task {fields[0]} listed twice")
        rows[fields[0]] = fields[1:]
    return rows


# Best-bound entry of a task that is decided and fails, with the reason
FAILS = "counterexample"


def known_failures():
    """Undecided and failing tasks: task -> (best bound, reason)."""
    return {task: (bound, reason) for task, (bound, reason) in read_list(KNOWN_FILE, 3).items()}


def ci_plan():
    """task -> (run, expected seconds, reason it is left to the full run)."""
    plan = {}
    for task, (where, seconds, reason) in read_list(CI_FILE, 4).items():
        if where not in ("ci", "full"):
            raise SystemExit(f"{CI_FILE.name}: task {task}: where must be ci or full")
        if where == "full" and not reason:
            raise SystemExit(f"{CI_FILE.name}: task {task} is left out of CI without a reason")
        plan[task] = (where == "ci", int(seconds), reason)
    return plan


# ============================================================================
# Runs
# ============================================================================

def run_task(task, deadline):
    """Run one task, stopping it at the deadline (monotonic seconds)."""
    workdir = ROOT / f"{PREFIX}_{task}"
    log = ROOT / BUILD / f"{task}.log"
    start = time.monotonic()
    if deadline is not None and start >= deadline:
        log.write_text("not started: the time budget of the run was spent\n")
        return task, "NOT RUN", 0.0, ["not started: the time budget of the run was spent"]
    stopped = False
    with open(log, "w") as handle:
        # Each task gets its own work folder (-d): with a shared prefix, two
        # runs at once race on deleting the common status database. The task
        # runs in a session of its own so that a stop reaches the solvers.
        process = subprocess.Popen(["sby", "-f", "-d", str(workdir), SBY_FILE, task],
                                   cwd=ROOT / FORMAL, stdout=handle, stderr=subprocess.STDOUT,
                                   env={**os.environ, "TMPDIR": "/tmp"},
                                   start_new_session=True)
        with running_lock:
            running.add(process.pid)
        try:
            process.wait(timeout=None if deadline is None else max(1.0, deadline - start))
        except subprocess.TimeoutExpired:
            stopped = True
            # Sby stops its solvers on SIGTERM. Whatever is left after 30 s,
            # in any process group of the session, is killed.
            try:
                os.killpg(process.pid, signal.SIGTERM)
            except ProcessLookupError:
                pass
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                pass
            run_tests.kill_session(process.pid)
            process.wait()
        finally:
            with running_lock:
                running.discard(process.pid)
    status, _, detail = read_log(task)
    if stopped:
        status = "TIMEOUT"
        detail.insert(0, "stopped at the time budget of the run")
    return task, status, time.monotonic() - start, detail


def read_log(task):
    """Status, elapsed seconds and summary lines of the last run of a task."""
    log = ROOT / BUILD / f"{task}.log"
    if not log.is_file():
        return "NOT RUN", 0.0, []
    text = log.read_text()
    status = "ERROR"
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    if match:
        status = match.group(1)
    match = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", text)
    seconds = float(match.group(1)) if match else 0.0
    detail = []
    for line in text.splitlines():
        if "failed assertion" in line or "Unreached cover" in line or "reached cover" in line:
            detail.append(line.split("summary:")[-1].strip())
    reached = last_step(text)
    if status != "PASS" and "returned FAIL for induction" in text:
        detail.append("last step checked: base case passed, induction step failed")
    elif status != "PASS" and "returned pass for basecase" in text:
        detail.append("last step checked: base case passed, induction step open")
    elif status != "PASS" and reached is not None:
        detail.append(f"last step checked: {reached}")
    return status, seconds, detail


def last_step(text):
    """Deepest step an engine finished, or None."""
    # smtbmc names a step when it starts to check it, abc bmc3 when done.
    steps = [int(m.group(1)) - 1 for m in re.finditer(r"Checking assertions in step (\d+)", text)]
    steps += [int(m.group(1)) - 1 for m in re.finditer(r"No output asserted in frame (\d+)", text)]
    steps += [int(m.group(1)) for m in re.finditer(r"engine_\d+: +(\d+) \+ :", text)]
    return max(steps) if steps else None


# ============================================================================
# Verdicts and reports
# ============================================================================

def verdict(task, status, known):
    """Verdict text and whether it fails the run."""
    if status == "PASS":
        if task in known:
            return "PASS (listed as undecided: take it off the list)", False
        return "PASS", False
    if status in UNDECIDED and task in known and known[task][0] != FAILS:
        return f"UNDECIDED, known ({status})", False
    if status in UNDECIDED:
        return f"UNDECIDED ({status}), not listed", True
    # A listed counterexample stays a failure in the report, like a known
    # failure of the simulation regression, but leaves the exit status.
    if status == "FAIL" and task in known and known[task][0] == FAILS:
        return "FAIL, known (counterexample)", False
    return status, True


def rst_table(rows, source):
    """The results as a list-table for the formal document."""
    out = [f".. Generated by run_formal.py from {source}.", "",
           ".. list-table:: Formal results", "   :header-rows: 1", "",
           "   * - Task", "     - Engine", "     - Depth", "     - Seconds", "     - Verdict"]
    for task, _, engine, depth, result, seconds in rows:
        if not task:
            # Only the depth an unfinished run reached goes into the table.
            if "last step checked" in result:
                out[-1] += f", last step checked {result.split(':')[-1].strip()}"
            continue
        out += [f"   * - ``{task}``", f"     - {engine}", f"     - {depth}",
                f"     - {seconds}", f"     - {result}"]
    return "\n".join(out) + "\n"


def stop(signum, _frame):
    """Kill the running tasks with their solvers and leave with the signal's status."""
    with running_lock:
        for session in list(running):
            run_tests.kill_session(session)
    print(f"formal: stopped by signal {signum}", flush=True)
    os._exit(128 + signum)


def main():
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)
    parser = argparse.ArgumentParser(description="Run the formal tasks")
    parser.add_argument("tasks", nargs="*", help="tasks to run (default: all, or the CI set)")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="tasks run at once")
    parser.add_argument("--ci", action="store_true",
                        help="run the CI set of ci.list within the time budget")
    parser.add_argument("--budget", type=int, default=840,
                        help="seconds the CI run may take before its tasks are stopped")
    parser.add_argument("--collect", action="store_true",
                        help="tabulate the last logged run of each task instead of running")
    args = parser.parse_args()

    all_tasks = sby_tasks()
    known = known_failures()
    plan = ci_plan()
    unplanned = [task for task in all_tasks if task not in plan]
    stale = [task for task in list(plan) + list(known) if task not in all_tasks]
    if unplanned or stale:
        for task in unplanned:
            print(f"formal: task {task} is not in {CI_FILE.name}")
        for task in stale:
            print(f"formal: listed task {task} is not in {SBY_FILE}")
        return 1

    if args.ci:
        tasks = args.tasks or [task for task in all_tasks if plan[task][0]]
        # Longest first, so the run ends as early as the jobs allow
        tasks.sort(key=lambda task: -plan[task][1])
    else:
        tasks = args.tasks or all_tasks
    unknown = [task for task in tasks if task not in all_tasks]
    if unknown:
        print(f"unknown task(s): {' '.join(unknown)}")
        return 1

    (ROOT / BUILD).mkdir(parents=True, exist_ok=True)
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip() or "unknown"
    dirty = subprocess.run(["git", "status", "--porcelain", "--", "rtl", "dv/formal"], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    source = f"a run of rtl and dv/formal at {commit}" + (" with local changes" if dirty else "")
    settings = {task: task_settings(task) for task in tasks}

    start = time.monotonic()
    deadline = start + args.budget if args.ci else None
    if args.collect:
        source = "the last logged run of each task"
        results = [(task, *read_log(task)) for task in tasks]
    else:
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            results = list(pool.map(lambda task: run_task(task, deadline), tasks))
    wall = time.monotonic() - start

    rows = []
    failed = 0
    for task, status, seconds, detail in results:
        mode, depth, engine = settings[task]
        result, fails = verdict(task, status, known)
        failed += fails
        rows.append((task, mode, engine, depth, result, f"{seconds:.0f}"))
        for line in detail:
            rows.append(("", "", "", "", "  " + line, ""))

    header = ("task", "mode", "engine", "depth", "result", "seconds")
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    lines = ["  ".join(str(value).ljust(width) for value, width in zip(row, widths)).rstrip()
             for row in [header] + rows]
    report = [f"formal: {source}"]
    if args.ci:
        report.append(f"formal: {len(tasks)} tasks of the CI set at {args.jobs} jobs, "
                      f"budget {args.budget} s; seconds are each task's wall time")
    report += lines

    # Undecided tasks, with their reason and the best bound reached so far
    report.append("")
    report.append("known failing and undecided tasks (dv/formal/known_failures.list):")
    for task, (bound, reason) in known.items():
        ran = "run above" if task in tasks else "not run here"
        if bound == FAILS:
            report.append(f"  {task}: FAILS, {ran}; {reason}")
        else:
            report.append(f"  {task}: UNDECIDED, {ran}; best bound {bound}; {reason}")
    if args.ci:
        report.append("")
        report.append("decided tasks left to the full run (dv/formal/ci.list):")
        for task in all_tasks:
            if not plan[task][0] and task not in known and task not in tasks:
                report.append(f"  {task}: not run in CI; {plan[task][2]}")

    passed = sum(1 for _, status, _, _ in results if status == "PASS")
    listed_fail = sum(1 for task, status, _, _ in results
                      if status == "FAIL" and known.get(task, ("",))[0] == FAILS)
    report.append("")
    report.append(f"formal: {passed} passed, {len(tasks) - passed - failed - listed_fail} "
                  f"undecided and listed, {listed_fail} failing and listed, {failed} failed, "
                  f"of {len(tasks)} tasks run in {wall:.0f} s")
    text = "\n".join(report) + "\n"
    print(text, end="")
    name = "results_ci" if args.ci else "results"
    (ROOT / BUILD / f"{name}.txt").write_text(text)
    (ROOT / BUILD / f"{name}.rst").write_text(rst_table(rows, source))
    if args.ci and wall > args.budget:
        print(f"formal: the run took {wall:.0f} s, over its budget of {args.budget} s")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
