#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its catching test
# ============================================================================

import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
EQY_DIR = ROOT / "dv" / "mutants" / "eqy"
MAX_WAIVED = 2
EQY_TIMEOUT = 1800
EQY_JOBS = 4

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
    for folder in ("rtl", "dv"):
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

runtime_lock = threading.Lock()


def global_objects(mdir, top):
    """Object files of the Verilator run-time library named by the generated makefile."""
    text = (mdir / f"V{top}_classes.mk").read_text()
    names = []
    for block in re.findall(r"^VM_GLOBAL_(?:FAST|SLOW) \+= \\\n((?:  \S+ \\\n)*)", text, re.M):
        names += re.findall(r"^  (\S+) \\$", block, re.M)
    return [f"{name}.o" for name in names]


def runtime_key(mdir, top, objects):
    """Hash of the exact commands that compile the run-time library for this build."""
    dry = subprocess.run(["make", "-n", "-B", "-f", f"V{top}.mk", *objects], cwd=mdir,
                         capture_output=True, text=True, check=False)
    commands = [line for line in dry.stdout.splitlines() if line.startswith(("c++", "g++"))]
    if dry.returncode != 0 or len(commands) != len(objects):
        return None
    return hashlib.sha256("\n".join(commands).encode()).hexdigest()[:16]


def runtime_fresh(shared):
    """True when no source named in the stored dependency files is newer than its object."""
    for depend in shared.glob("*.d"):
        target = shared / depend.name.replace(".d", ".o")
        if not target.is_file():
            return False
        text = depend.read_text().replace("\\\n", " ")
        sources = text.partition(":")[2].split()
        if any(not Path(source).is_file() or Path(source).stat().st_mtime > target.stat().st_mtime
               for source in sources):
            return False
    return any(shared.glob("*.d"))


def build_bench(name, bench, root, build_dir, log_dir, runtime):
    """Verilate and compile one bench; return (binary or None, message).

    The arguments are those of the regression, with the compile step run
    separately so that the Verilator run-time library (verilated.cpp and its
    companions) can be taken from an earlier build with the same compile
    commands. The library does not include the design, so no fault reaches
    it; everything generated from the design is compiled afresh.
    """
    mdir = build_dir / name
    log_path = log_dir / f"{name}.build.log"
    make_log = log_dir / f"{name}.make.log"
    if not (root / bench["filelist"]).is_file():
        return None, f"file list {bench['filelist']} is missing"
    arguments = [argument for argument in run_tests.VERILATOR_ARGS if argument != "--binary"]
    command = ["verilator", "--main", "--exe", *arguments, "-f", bench["filelist"],
               "--top-module", bench["top"], "-Mdir", str(mdir), *bench["options"]]
    start = time.time()
    code = run_tests.run_logged(command, root, log_path, run_tests.BUILD_TIMEOUT)
    if code is None:
        return None, f"Verilator exceeded {run_tests.BUILD_TIMEOUT} s (log: {run_tests.relative(log_path)})"
    if code != 0:
        return None, f"Verilator failed with exit code {code} (log: {run_tests.relative(log_path)})"

    objects = global_objects(mdir, bench["top"])
    key = runtime_key(mdir, bench["top"], objects) if objects else None
    shared = runtime / key if key else None
    reused = False
    if shared and shared.is_dir() and runtime_fresh(shared):
        now = time.time()
        for item in shared.iterdir():
            shutil.copy2(item, mdir / item.name)
            os.utime(mdir / item.name, (now, now))
        reused = True

    code = run_tests.run_logged(["make", "-C", str(mdir), "-f", f"V{bench['top']}.mk", "-j", "2"],
                                root, make_log, run_tests.BUILD_TIMEOUT)
    binary = mdir / f"V{bench['top']}"
    if code is None:
        return None, f"compile exceeded {run_tests.BUILD_TIMEOUT} s (log: {run_tests.relative(make_log)})"
    if code != 0 or not binary.is_file():
        return None, f"compile failed with exit code {code} (log: {run_tests.relative(make_log)})"

    if shared and not reused:
        with runtime_lock:
            if not (shared.is_dir() and runtime_fresh(shared)):
                shutil.rmtree(shared, ignore_errors=True)
                staging = runtime / f"{key}.staging"
                shutil.rmtree(staging, ignore_errors=True)
                staging.mkdir(parents=True)
                for item in objects:
                    shutil.copy2(mdir / item, staging / item)
                    depend = mdir / item.replace(".o", ".d")
                    if depend.is_file():
                        shutil.copy2(depend, staging / depend.name)
                staging.rename(shared)
    note = ", run-time library reused" if reused else ""
    return binary, f"built in {time.time() - start:.0f} s{note}"


# ============================================================================
# Tests and proofs
# ============================================================================

def run_tests_of(root, benches, tests, build_dir, runtime, timeout):
    """Build one bench and run tests; return build error or None, and the results."""
    name = tests[0]["bench"]
    log_dir = build_dir / "logs"
    binary, message = build_bench(name, benches[name], root, build_dir, log_dir, runtime)
    if binary is None:
        return message, []
    return None, [run_tests.run_test(binary, entry, root, log_dir, timeout) for entry in tests]


def baseline(bench, rows, work, timeout):
    """Run the catching tests of one bench on the unchanged design; map test to error or None."""
    chosen = {row["test"]: select_tests(ROOT, row) for row in rows}
    benches = next(iter(chosen.values()))[0]
    entries = {(entry["test"], entry["seed"]): entry
               for _, tests in chosen.values() for entry in tests}
    error, results = run_tests_of(ROOT, benches, list(entries.values()),
                                  work / "baseline" / bench, work / "runtime", timeout)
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
    code = run_tests.run_logged(["eqy", "-f", "-j", str(EQY_JOBS), "-d", "work", config.name],
                                config.parent, log, EQY_TIMEOUT)
    where = run_tests.relative(log)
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
    error, results = run_tests_of(copy, benches, tests, copy / "obj", work / "runtime", timeout)
    shutil.rmtree(copy / "obj" / row["bench"], ignore_errors=True)
    failed = [result for result in results if result["status"] == "fail"]
    if error:
        status, detail = "BUILD ERROR", error
    elif failed:
        status, detail = "KILLED", f"{failed[0]['reason']} ({failed[0]['log']})"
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

def load_times(path):
    try:
        return json.loads(path.read_text())
    except (OSError, ValueError):
        return {}


def run_all(rows, work, timeout, jobs):
    """Run baselines and mutants in one pool, longest first by the last run's times."""
    groups = {}
    for row in rows:
        if "bench" in row:
            groups.setdefault(row["bench"], {})[row["test"]] = row
    last = load_times(work / "times.json")
    tasks = [("baseline", bench, group) for bench, group in groups.items()]
    tasks += [("mutant", row["id"], row) for row in rows]
    # Without a last run, proofs go first because they are the longest items.
    def rank(task):
        proof = task[0] == "mutant" and task[2]["eqy"] is not None
        return (-last.get(f"{task[0]}:{task[1]}", 0), 0 if proof else 1)

    tasks.sort(key=rank)

    times = {}
    lock = threading.Lock()

    def one(task):
        kind, key, item = task
        start = time.time()
        if kind == "baseline":
            result = baseline(key, list(item.values()), work, timeout)
        else:
            result = run_mutant(item, work, timeout)
        with lock:
            times[f"{kind}:{key}"] = round(time.time() - start, 1)
        return result

    with ThreadPoolExecutor(jobs) as pool:
        results = dict(zip([(kind, key) for kind, key, _ in tasks], pool.map(one, tasks)))
    (work / "times.json").write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")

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
