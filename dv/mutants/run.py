#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its catching test
# ============================================================================

import argparse
import heapq
import itertools
import json
import os
import re
import shutil
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQY_DIR = ROOT / "dv" / "mutants" / "eqy"
MAX_WAIVED = 2
EQY_TIMEOUT = 1800
EQY_JOBS = 4

# Expected seconds of work not yet timed in the work folder
GUESS = {"baseline": 60.0, "mutant": 30.0, "proof": 300.0}

# Rows that end in one of these pass the run
PASSING = ("KILLED", "EQUIVALENT", "WAIVED")


class TableError(Exception):
    pass


# ============================================================================
# Table
# ============================================================================

def load_table(path):
    if not path.is_file():
        raise TableError(f"{run_tests.relative(path)} is missing")
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        where = f"{run_tests.relative(path)}:{number}"
        if len(fields) not in (6, 7) or not fields[2].isdigit() or not fields[3]:
            raise TableError(f"{where}: expected id, file, line, old, new, test [, notes]")
        notes = fields[6] if len(fields) == 7 else ""
        row = {"id": fields[0], "file": fields[1], "line": int(fields[2]), "old": fields[3],
               "new": fields[4], "test": fields[5], "notes": notes,
               "waived": notes.partition("waived:")[2].strip(), "eqy": None}
        if "waived:" in notes and not row["waived"]:
            raise TableError(f"{where}: a waiver needs a reason")
        if any(other["id"] == row["id"] for other in rows):
            raise TableError(f"{where}: id {row['id']} is repeated")
        if row["test"].startswith("eqy:"):
            row["eqy"] = row["test"][4:]
            if not run_tests.NAME_PATTERN.match(row["eqy"]):
                raise TableError(f"{where}: '{row['eqy']}' is not an eqy configuration name")
        elif row["test"] != "tbd":
            parts = row["test"].split(":")
            if len(parts) not in (2, 3) or not all(parts):
                raise TableError(f"{where}: test must be bench:test[:seed], eqy:name or tbd")
            row["bench"], row["name"] = parts[:2]
            row["seed"] = run_tests.parse_seed(where, parts[2]) if len(parts) == 3 else None
        rows.append(row)
    if not rows:
        raise TableError(f"{run_tests.relative(path)} has no rows")
    waived = [row["id"] for row in rows if row["waived"]]
    if len(waived) > MAX_WAIVED:
        raise TableError(f"{len(waived)} mutants are waived ({', '.join(waived)}), "
                         f"at most {MAX_WAIVED} may be")
    return rows


def select_tests(root, row):
    benches = run_tests.load_benches(root / "dv" / "benches.list")
    tests = run_tests.load_regression(root / "dv" / "regression.list", benches)
    chosen = [entry for entry in tests
              if entry["bench"] == row["bench"] and entry["test"] == row["name"]
              and row["seed"] in (None, entry["seed"])]
    if not chosen:
        raise TableError(f"{row['id']}: {row['test']} is not in the regression list")
    return benches, chosen


# ============================================================================
# Copies
# ============================================================================

def make_copy(copy):
    """Fresh copy of the sources, so nothing built from the design is reused."""
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv", "syn"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))


def apply_mutant(row, copy):
    """Write the fault into the copy; return a note, or raise TableError if the line is gone.

    A line that moved but whose text is still unique in the file is mutated
    where it now stands, and the note asks for the table to be corrected.
    """
    path = copy / row["file"]
    if not path.is_file():
        raise TableError(f"{row['file']} is gone")
    lines = path.read_text().split("\n")
    index = row["line"] - 1
    note = ""
    if not (0 <= index < len(lines) and lines[index].count(row["old"]) == 1):
        matches = [number for number, text in enumerate(lines) if text.count(row["old"]) == 1]
        if len(matches) != 1:
            raise TableError(f"line {row['line']} of {row['file']} is gone or changed")
        index = matches[0]
        note = f"line moved to {index + 1}, correct the table"
    lines[index] = lines[index].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return note


# ============================================================================
# Builds
# ============================================================================

def build_bench(name, bench, root, build_dir, log_dir, jobs):
    """Build one bench as make test COVERAGE=1 does; return (binary or None, message).

    The C++ goes through the compiler cache, which is keyed on the text of
    each file, so a mutant build compiles afresh every file whose generated
    code the fault changed and takes the rest from the baseline build. The
    coverage flags of the regression are kept, so that after make test
    COVERAGE=1 a baseline compiles nothing. The build folder does not enter
    the key, because the compiles name their files relative to it and are
    made without -g, which is when ccache hashes the working folder.
    """
    binary, message = run_tests.build_bench(name, bench, root, build_dir, log_dir,
                                            coverage=True, jobs=jobs)
    if binary is None:
        return binary, message
    compiled, cached = run_tests.cache_outcome(log_dir / f"{name}.ccache.log")
    if shutil.which("ccache") and compiled == 0 and cached == 0:
        message += " (the build folder was up to date)"
    elif shutil.which("ccache") and compiled == 0:
        message += " (the generated C++ equals a cached build's)"
    return binary, message


# ============================================================================
# Tests and proofs
# ============================================================================

def run_tests_of(root, benches, tests, build_dir, timeout, on_built=None):
    """Build one bench and run tests; return build error or None, the build note and results.

    A baseline (on_built given) compiles the whole model with two jobs. A
    mutant takes most files from the cache, so one job is enough and a pool
    of as many mutants as cores does not overload the machine.
    """
    name = tests[0]["bench"]
    log_dir = build_dir / "logs"
    jobs = 2 if on_built is not None else 1
    binary, message = build_bench(name, benches[name], root, build_dir, log_dir, jobs)
    if on_built is not None:
        on_built()
    if binary is None:
        return message, message, []
    # Coverage data goes to the log folder, not to the folder the test runs in
    return None, message, [run_tests.run_test(binary, entry, root, log_dir, timeout, log_dir)
                           for entry in tests]


def baseline(bench, rows, work, timeout, on_built=None):
    """Run the catching tests of one bench on the unchanged design; map test to error or None.

    on_built is called once the bench is built, before its tests run.
    """
    chosen = {row["test"]: select_tests(ROOT, row) for row in rows}
    benches = next(iter(chosen.values()))[0]
    entries = {(entry["test"], entry["seed"]): entry
               for _, tests in chosen.values() for entry in tests}
    error, built, results = run_tests_of(ROOT, benches, list(entries.values()),
                                         work / "baseline" / bench, timeout, on_built)
    print(f"baseline {bench:<14} {built}", flush=True)
    outcome = dict(zip(entries, results))
    errors = {}
    for test, (_, tests) in chosen.items():
        failed = [outcome[(entry["test"], entry["seed"])] for entry in tests
                  if error is None and outcome[(entry["test"], entry["seed"])]["status"] != "pass"]
        errors[test] = (f"baseline: {error}" if error else
                        f"baseline: {failed[0]['reason']} ({failed[0]['log']})" if failed else None)
    return errors


def run_eqy(row, copy):
    """Prove the copy equivalent to the design with the row's eqy configuration."""
    template = EQY_DIR / f"{row['eqy']}.eqy"
    if not template.is_file():
        return "NO PROOF", f"{run_tests.relative(template)} is missing"
    if shutil.which("eqy") is None:
        return "NO PROOF", "eqy is not on PATH"
    text = template.read_text()
    for token, folder in (("@GOLD@", ROOT), ("@GATE@", copy)):
        text = text.replace(token, str(folder.resolve()))
    config = copy / "eqy" / f"{row['eqy']}.eqy"
    config.parent.mkdir(parents=True, exist_ok=True)
    config.write_text(text)
    log = copy / "eqy" / "eqy.log"
    usage = {"cpu": 0.0}
    code = run_tests.run_logged(["eqy", "-f", "-j", str(EQY_JOBS), "-d", "work", config.name],
                                config.parent, log, EQY_TIMEOUT, usage)
    where = f"{run_tests.relative(log)}, {usage['cpu']:.0f} s of CPU"
    if code is None:
        return "NO PROOF", f"eqy exceeded {EQY_TIMEOUT} s ({where})"
    outcome = re.findall(r"DONE \((\w+), rc=\d+\)", log.read_text(errors="replace"))
    if code == 0 and outcome == ["PASS"]:
        return "EQUIVALENT", f"proved by eqy ({where})"
    if outcome == ["FAIL"]:
        return "NOT EQUIVALENT", f"eqy found a difference ({where})"
    return "NO PROOF", f"eqy ended with exit code {code} ({where})"


def run_mutant(row, work, timeout):
    """Apply the row to a fresh copy and decide it; return status and detail."""
    if row["test"] == "tbd":
        return "NOT RUN", "no catching test named yet"
    copy = work / row["id"]
    make_copy(copy)
    try:
        note = apply_mutant(row, copy)
        if row["eqy"]:
            status, detail = run_eqy(row, copy)
            return status, "; ".join(filter(None, [note, detail]))
        benches, tests = select_tests(copy, row)
    except (TableError, run_tests.ListError) as error:
        return "LINE GONE", str(error)
    error, built, results = run_tests_of(copy, benches, tests, copy / "obj", timeout)
    shutil.rmtree(copy / "obj" / row["bench"], ignore_errors=True)
    failed = [result for result in results if result["status"] == "fail"]
    if error:
        status, detail = "BUILD ERROR", error
    elif failed:
        status, detail = "KILLED", f"{failed[0]['reason']} ({failed[0]['log']}); {built}"
    elif any(result["status"] == "timeout" for result in results):
        status, detail = "TIMEOUT", "wall-clock limit reached"
    elif row["waived"]:
        status, detail = "WAIVED", row["waived"]
    else:
        status, detail = "SURVIVED", "the test passed with the fault in place"
    return status, "; ".join(filter(None, [note, detail]))


# ============================================================================
# Schedule
# ============================================================================

def load_times(work):
    """Seconds of each baseline and row in earlier runs of this work folder."""
    try:
        times = json.loads((work / "times.json").read_text())
    except (OSError, ValueError):
        return {}
    return times if isinstance(times, dict) else {}


def run_all(rows, work, timeout, jobs):
    """Run baselines, proofs and mutants on a pool of jobs; return one outcome per row.

    The mutants of a bench start once its baseline is built, so that their
    builds find the unchanged files in the compiler cache. The longest chain
    of work starts first and the short ones fill the other jobs around it.
    A baseline's chain is its own time and that of its longest mutant, taken
    from the last run in the work folder, or guessed on a first run. On a
    first run the eqy proofs go first, then the benches with the most
    mutants, and every bench's baseline starts as soon as a job is free.
    """
    groups = {}
    for row in rows:
        if "bench" in row:
            groups.setdefault(row["bench"], []).append(row)
    history = load_times(work)

    def expected(kind, key, proof=False):
        guess = GUESS["proof" if proof else kind]
        return float(history.get(f"{kind}:{key}", guess))

    rank = {row["id"]: expected("mutant", row["id"], bool(row["eqy"])) for row in rows}
    chain = {bench: expected("baseline", bench) + max(rank[row["id"]] for row in members)
             for bench, members in groups.items()}

    ready = []
    order = itertools.count()
    waiting = {bench: [] for bench in groups}
    results = {}
    times = {}
    errors = []
    state = {"left": 0}
    condition = threading.Condition()

    def push(seconds, size, kind, key, item):
        # Called with the condition held. Ties go to the larger bench.
        heapq.heappush(ready, (-seconds, -size, next(order), kind, key, item))
        state["left"] += 1
        condition.notify()

    def release(bench):
        with condition:
            for row in waiting.pop(bench, []):
                push(rank[row["id"]], len(groups[bench]), "mutant", row["id"], row)

    def one(kind, key, item):
        start = time.time()
        if kind == "baseline":
            result = baseline(key, item, work, timeout, lambda: release(key))
        else:
            result = run_mutant(item, work, timeout)
        return result, round(time.time() - start, 1)

    def worker():
        while True:
            with condition:
                while not ready and state["left"]:
                    condition.wait()
                if not ready:
                    return
                _, _, _, kind, key, item = heapq.heappop(ready)
            try:
                result, seconds = one(kind, key, item)
            except Exception as error:
                result, seconds = None, 0.0
                errors.append(error)
            if kind == "baseline":
                release(key)
            with condition:
                results[(kind, key)] = result
                times[f"{kind}:{key}"] = seconds
                state["left"] -= 1
                condition.notify_all()

    with condition:
        for bench, members in groups.items():
            push(chain[bench], len(members), "baseline", bench, members)
        for row in rows:
            if "bench" in row:
                waiting[row["bench"]].append(row)
            else:
                push(rank[row["id"]], 0, "mutant", row["id"], row)
    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]
    # Rows not run this time keep their earlier times for the next schedule
    (work / "times.json").write_text(json.dumps({**history, **times}, indent=1, sort_keys=True)
                                     + "\n")

    clean = {}
    for bench in groups:
        clean.update(results[("baseline", bench)])
    outcomes = []
    for row in rows:
        status, detail = results[("mutant", row["id"])]
        if status in ("KILLED", "SURVIVED", "WAIVED", "TIMEOUT") and clean.get(row["test"]):
            status, detail = "BASELINE FAILS", clean[row["test"]]
        outcomes.append((status, detail, times.get(f"mutant:{row['id']}", 0.0)))
    return outcomes


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the mutant table.")
    parser.add_argument("--id", action="append", help="run only this mutant (repeatable)")
    parser.add_argument("--jobs", type=int, default=4, help="builds and runs at once")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per test (s)")
    parser.add_argument("--work", default="build/mutants", help="folder of the copies")
    args = parser.parse_args()

    # Yosys-abc hangs with a long TMPDIR, so eqy and everything else get /tmp.
    os.environ["TMPDIR"] = "/tmp"
    work = (ROOT / args.work).resolve()
    start = time.time()
    try:
        rows = load_table(TABLE)
        rows = [row for row in rows if not args.id or row["id"] in args.id]
        if not rows:
            raise TableError("no mutant selected")
        work.mkdir(parents=True, exist_ok=True)
        outcomes = run_all(rows, work, args.timeout, args.jobs)
    except (TableError, run_tests.ListError) as error:
        print(f"ERROR: {error}")
        return 2

    for row, (status, detail, seconds) in zip(rows, outcomes):
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<5} {status:<14} {seconds:>6.0f} s  {place:<34} {row['test']:<32} "
              f"{detail}".rstrip())

    statuses = [status for status, _, _ in outcomes]
    counts = {status: statuses.count(status) for status in set(statuses)}
    undecided = len(statuses) - sum(counts.get(status, 0) for status in PASSING)
    print(f"{counts.get('KILLED', 0)} killed, {counts.get('EQUIVALENT', 0)} proved equivalent, "
          f"{counts.get('WAIVED', 0)} waived, {undecided} not killed or not decided "
          f"of {len(rows)} mutants in {time.time() - start:.0f} s with {args.jobs} jobs")
    return 1 if undecided else 0


if __name__ == "__main__":
    sys.exit(main())
