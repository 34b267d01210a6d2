#!/usr/bin/env python3
# ============================================================================
# run.py : apply each mutant to a copy and run its catching test
# ============================================================================

import argparse
import shutil
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
MAX_WAIVED = 2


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
               "waived": notes.partition("waived:")[2].strip()}
        if "waived:" in notes and not row["waived"]:
            raise TableError(f"{where}: a waiver needs a reason")
        if any(other["id"] == row["id"] for other in rows):
            raise TableError(f"{where}: id {row['id']} is repeated")
        if row["test"] != "tbd":
            parts = row["test"].split(":")
            if len(parts) not in (2, 3) or not all(parts):
                raise TableError(f"{where}: test must be bench:test[:seed] or tbd")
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
# Runs
# ============================================================================

def apply_mutant(row, copy):
    """Write the fault into the copy; return a note, or raise TableError if the line is gone."""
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
        note = f"line moved to {index + 1}"
    lines[index] = lines[index].replace(row["old"], row["new"])
    path.write_text("\n".join(lines))
    return note


def run_tests_of(root, benches, tests, build_dir, timeout):
    """Build one bench and run tests; return build error or None, and the results."""
    name = tests[0]["bench"]
    log_dir = build_dir / "logs"
    binary, message = run_tests.build_bench(name, benches[name], root, build_dir, log_dir)
    if binary is None:
        return message, []
    return None, [run_tests.run_test(binary, entry, root, log_dir, timeout) for entry in tests]


def baselines(rows, timeout, jobs):
    """Run each catching test on the unchanged design; map it to an error or None."""
    groups = {}
    for row in rows:
        if row["test"] != "tbd":
            groups.setdefault(row["bench"], {})[row["test"]] = row

    def one_bench(group):
        chosen = {test: select_tests(ROOT, row) for test, row in group.items()}
        benches = next(iter(chosen.values()))[0]
        entries = {(entry["test"], entry["seed"]): entry
                   for _, tests in chosen.values() for entry in tests}
        error, results = run_tests_of(ROOT, benches, list(entries.values()),
                                      WORK / "baseline", timeout)
        outcome = dict(zip(entries, results))
        errors = {}
        for test, (_, tests) in chosen.items():
            failed = [outcome[(entry["test"], entry["seed"])] for entry in tests
                      if error is None and outcome[(entry["test"], entry["seed"])]["status"] != "pass"]
            errors[test] = (f"baseline: {error}" if error else
                            f"baseline: {failed[0]['reason']}" if failed else None)
        return errors

    merged = {}
    with ThreadPoolExecutor(jobs) as pool:
        for errors in pool.map(one_bench, groups.values()):
            merged.update(errors)
    return merged


def run_mutant(row, baseline_error, timeout):
    if row["test"] == "tbd":
        return "NOT RUN", "no catching test named yet"
    if baseline_error:
        return "BASELINE FAILS", baseline_error
    copy = WORK / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__"))
    try:
        note = apply_mutant(row, copy)
        benches, tests = select_tests(copy, row)
    except (TableError, run_tests.ListError) as error:
        return "LINE GONE", str(error)
    error, results = run_tests_of(copy, benches, tests, copy / "obj", timeout)
    if error:
        return "BUILD ERROR", error
    failed = [result for result in results if result["status"] == "fail"]
    if failed:
        return "KILLED", "; ".join(filter(None, [note, failed[0]["reason"]]))
    if any(result["status"] == "timeout" for result in results):
        return "TIMEOUT", "; ".join(filter(None, [note, "wall-clock limit reached"]))
    if row["waived"]:
        return "WAIVED", "; ".join(filter(None, [note, row["waived"]]))
    return "SURVIVED", note


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the mutant table.")
    parser.add_argument("--id", action="append", help="run only this mutant (repeatable)")
    parser.add_argument("--jobs", type=int, default=4, help="mutants built and run at once")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit per test (s)")
    args = parser.parse_args()

    try:
        rows = load_table(TABLE)
        rows = [row for row in rows if not args.id or row["id"] in args.id]
        if not rows:
            raise TableError("no mutant selected")
        clean = baselines(rows, args.timeout, args.jobs)
        with ThreadPoolExecutor(args.jobs) as pool:
            outcomes = list(pool.map(
                lambda row: run_mutant(row, clean.get(row["test"]), args.timeout), rows))
    except (TableError, run_tests.ListError) as error:
        print(f"ERROR: {error}")
        return 2

    for row, (status, detail) in zip(rows, outcomes):
        place = f"{row['file']}:{row['line']}"
        print(f"{row['id']:<5} {status:<14} {place:<36} {row['test']:<30} {detail}".rstrip())

    statuses = [status for status, _ in outcomes]
    killed = statuses.count("KILLED")
    survived = statuses.count("SURVIVED") + statuses.count("WAIVED")
    undecided = len(statuses) - killed - survived - statuses.count("NOT RUN")
    if statuses.count("NOT RUN"):
        print(f"{statuses.count('NOT RUN')} mutants have no catching test yet and were not run")
    if undecided:
        print(f"{undecided} mutants were neither killed nor survived (see above)")
    if statuses.count("WAIVED"):
        print(f"{statuses.count('WAIVED')} of the survivors are waived")
    print(f"{killed} killed, {survived} survived")
    ran = killed + survived
    return 0 if ran and not undecided and not statuses.count("SURVIVED") else 1


if __name__ == "__main__":
    sys.exit(main())
