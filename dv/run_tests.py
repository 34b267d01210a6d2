#!/usr/bin/env python3
# ============================================================================
# run_tests.py : build the testbenches and run the regression
# ============================================================================

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Loops of more than four passes stay loops, so a testbench helper that scans
# every module and entry is not unrolled into each of its callers. Unrolled,
# the top-level bench came to a million lines of C++ and over 20 minutes of
# compile time.
#
# With -j alone Verilator joins the model into as many C++ files as compile
# jobs, each needing 3 GB and recompiled whole after any change. The output
# is kept in its small files instead, for the compiler cache and to bound
# the memory of a build. Every build is compiled at -O1, which roughly halves
# the compile time of the top-level bench against -Os for a slightly slower
# simulation.
VERILATOR_ARGS = [
    "--binary", "--assert", "--timing", "--output-groups", "0",
    "--x-assign", "unique", "--x-initial", "unique",
    "--unroll-count", "4",
    "-Wno-fatal", "+incdir+rtl",
    "-MAKEFLAGS", "OPT_FAST=-O1",
]

# Added with --coverage: line and branch points of the RTL, and the points of
# cover properties and covergroups.
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]

NAME_PATTERN = re.compile(r"^[A-Za-z0-9_][A-Za-z0-9_.-]*$")
PLUSARG_PATTERN = re.compile(r"^\+\w+=")
ERROR_PATTERN = re.compile(r"%Error|TEST FAILED|Assertion failed")
ASSERTION_PATTERN = re.compile(r"\bassertion\b.*\bfailed\b", re.IGNORECASE)

BUILD_TIMEOUT = 3600

# Compiler cache of every Verilator build. Verilator writes the model as many
# small C++ files, so a build that differs from an earlier one in a few
# modules (a mutant) recompiles only the files whose text changed. The cache
# lives in the build folder, so CI needs no home folder.
CACHE_DIR = ROOT / "build" / "ccache"
CACHE_SIZE = "20G"

running = set()
running_lock = threading.Lock()


class ListError(Exception):
    pass


# ============================================================================
# List files
# ============================================================================

def read_rows(path, min_fields, layout):
    if not path.is_file():
        raise ListError(f"{relative(path)}: file is missing")
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        try:
            fields = shlex.split(text)
        except ValueError as error:
            raise ListError(f"{relative(path)}:{number}: cannot parse ({error})")
        if len(fields) < min_fields:
            raise ListError(f"{relative(path)}:{number}: expected '{layout}', got '{text}'")
        rows.append((f"{relative(path)}:{number}", fields))
    return rows


def parse_seed(where, text):
    if not re.fullmatch(r"[0-9]+", text) or not 0 < int(text) < 2**31:
        raise ListError(f"{where}: seed '{text}' is not an integer from 1 to 2^31-1")
    return int(text)


def load_benches(path):
    """Benches by name. Options of the form +name=value are plusargs of every test
    of the bench, the rest go to Verilator, and benches that differ only in
    plusargs share the build of the first of them."""
    benches = {}
    builds = {}
    for where, fields in read_rows(path, 3, "name top_module filelist [options]"):
        name, top, filelist = fields[:3]
        if not NAME_PATTERN.match(name) or name in benches:
            raise ListError(f"{where}: bench name '{name}' is invalid or repeated")
        plusargs = [option for option in fields[3:] if PLUSARG_PATTERN.match(option)]
        options = [option for option in fields[3:] if option not in plusargs]
        build = builds.setdefault((top, filelist, tuple(options)), name)
        benches[name] = {"top": top, "filelist": filelist, "options": options,
                         "plusargs": plusargs, "build": build}
    return benches


def load_regression(path, benches):
    tests = []
    seen = set()
    for where, fields in read_rows(path, 3, "bench test seed [plusargs]"):
        bench, test = fields[:2]
        seed = parse_seed(where, fields[2])
        if bench not in benches:
            raise ListError(f"{where}: bench '{bench}' is not in the bench list")
        if not NAME_PATTERN.match(test):
            raise ListError(f"{where}: test name '{test}' is invalid")
        plusargs = fields[3:]
        for plusarg in plusargs:
            if not plusarg.startswith("+"):
                raise ListError(f"{where}: '{plusarg}' is not a plusarg")
        if (bench, test, seed) in seen:
            raise ListError(f"{where}: {bench} {test} {seed} is listed twice")
        seen.add((bench, test, seed))
        tests.append({"bench": bench, "test": test, "seed": seed,
                      "plusargs": benches[bench]["plusargs"] + plusargs})
    return tests


def load_known(path):
    known = {}
    for where, fields in read_rows(path, 4, "bench test seed reason"):
        key = (fields[0], fields[1], parse_seed(where, fields[2]))
        known[key] = " ".join(fields[3:])
    return known


# ============================================================================
# Processes
# ============================================================================

def run_logged(command, cwd, log_path, timeout, usage=None, env=None):
    """Run a command with its output in a log; return the exit code or None on time-out.

    With a usage dict, its "cpu" entry is raised by the user and system time
    of the command and every descendant it waited for (compilers, make).
    """
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        log.write("# " + " ".join(shlex.quote(str(part)) for part in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True,
                                       env=env)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return 127
        with running_lock:
            running.add(process)
        expired = threading.Event()

        def expire():
            expired.set()
            kill_session(process.pid)

        # Reaped with wait4 rather than Popen.wait, which gives no resource use
        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, resources = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
        finally:
            timer.cancel()
            with running_lock:
                running.discard(process)
        # A member that forked while the time-out was killing the session
        if expired.is_set():
            kill_session(process.pid)
        if usage is not None:
            usage["cpu"] = usage.get("cpu", 0.0) + resources.ru_utime + resources.ru_stime
        return None if expired.is_set() else process.returncode


def session_members(session):
    """Live processes of a session, read from /proc; zombies are left out."""
    members = []
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            with open(f"/proc/{entry.name}/stat", "rb") as handle:
                fields = handle.read().rpartition(b")")[2].split()
        except OSError:
            continue
        # state, ppid, pgrp, session
        if fields[0] != b"Z" and int(fields[3]) == session:
            members.append(int(entry.name))
    return members


def kill_session(session):
    """Kill every process of the session that a command was started in.

    Eqy and SymbiYosys move each solver and make into a process group of its
    own, which a kill of the leader's group misses, so every member of the
    session is killed until none is left.
    """
    for _ in range(100):
        members = session_members(session)
        if not members:
            return
        for pid in members:
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass
        time.sleep(0.05)


def kill_running():
    with running_lock:
        for process in running:
            kill_session(process.pid)


def cache_env(stats_log):
    """Environment of a build whose C++ compiles through ccache, or None without ccache.

    Each compile appends its outcome to stats_log, read back by cache_outcome.
    """
    if shutil.which("ccache") is None:
        return None
    stats_log.parent.mkdir(parents=True, exist_ok=True)
    stats_log.unlink(missing_ok=True)
    # The generated headers are written just before the compile starts, which
    # ccache would otherwise take as a header changed during the compile.
    return {**os.environ, "OBJCACHE": "ccache", "CCACHE_DIR": str(CACHE_DIR),
            "CCACHE_MAXSIZE": CACHE_SIZE, "CCACHE_STATSLOG": str(stats_log),
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}


def cache_outcome(stats_log):
    """(compiled, cached) counts of the C++ files of one build from its ccache stats log."""
    blocks = []
    if stats_log.is_file():
        for line in stats_log.read_text(errors="replace").splitlines():
            if line.startswith("# "):
                blocks.append(set())
            elif blocks:
                blocks[-1].add(line.strip())
    cached = sum(1 for counters in blocks
                 if counters & {"direct_cache_hit", "preprocessed_cache_hit"})
    return len(blocks) - cached, cached


def cache_note(env, stats_log):
    if env is None:
        return ", ccache not installed"
    compiled, cached = cache_outcome(stats_log)
    files = "C++ file" if compiled == 1 else "C++ files"
    return f", {compiled} {files} compiled and {cached} taken from the cache"


def build_bench(name, bench, root, build_dir, log_dir, coverage=False, jobs=2):
    """Build one bench with Verilator and jobs compile jobs; return (binary or None, message)."""
    mdir = build_dir / name
    log_path = log_dir / f"{name}.build.log"
    stats_log = log_dir / f"{name}.ccache.log"
    if not (root / bench["filelist"]).is_file():
        return None, f"file list {bench['filelist']} is missing"
    command = ["verilator", *VERILATOR_ARGS, "-j", str(jobs), *(COVERAGE_ARGS if coverage else []),
               "-f", bench["filelist"], "--top-module", bench["top"], "-Mdir", str(mdir),
               *bench["options"]]
    start = time.time()
    usage = {}
    env = cache_env(stats_log)
    code = run_logged(command, root, log_path, BUILD_TIMEOUT, usage, env)
    binary = mdir / f"V{bench['top']}"
    if code is None:
        return None, f"build exceeded {BUILD_TIMEOUT} s (log: {relative(log_path)})"
    if code != 0 or not binary.is_file():
        return None, f"build failed with exit code {code} (log: {relative(log_path)})"
    return binary, (f"built in {time.time() - start:.0f} s, {usage['cpu']:.0f} s of CPU"
                    f"{cache_note(env, stats_log)}")


def check_log(log_path):
    """Return (passed, reason, figures) from a test log."""
    lines = log_path.read_text(errors="replace").splitlines()[1:]
    figures = [line.strip() for line in lines if line.lstrip().startswith("FIGURE")]
    for line in lines:
        if ERROR_PATTERN.search(line) or ASSERTION_PATTERN.search(line):
            return False, line.strip(), figures
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return False, "no TEST PASSED line", figures
    return True, "", figures


def run_test(binary, entry, root, log_dir, timeout, coverage_dir=None):
    """Run one test; return a dict with status pass, fail or timeout."""
    seed = entry["seed"]
    stem = f"{entry['bench']}.{entry['test']}.{seed}"
    log_path = log_dir / f"{stem}.log"
    command = [str(binary), f"+test={entry['test']}", f"+seed={seed}",
               f"+out_stem={relative(log_path.with_suffix(''))}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}", *entry["plusargs"]]
    if coverage_dir is not None:
        command.append(f"+verilator+coverage+file+{coverage_dir / (stem + '.dat')}")
    start = time.time()
    usage = {"cpu": 0.0}
    code = run_logged(command, root, log_path, timeout, usage)
    passed, reason, figures = check_log(log_path)
    result = {"figures": figures, "log": relative(log_path), "seconds": time.time() - start,
              "cpu": usage["cpu"]}
    if code is None:
        return {**result, "status": "timeout", "reason": f"wall-clock limit of {timeout} s"}
    if code != 0 and not reason:
        reason = f"exit code {code}"
    elif code != 0:
        reason = f"exit code {code}: {reason}"
    return {**result, "status": "pass" if passed and code == 0 else "fail", "reason": reason}


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def run_all(benches, tests, root, build_dir, log_dir, timeout, build_jobs, test_jobs, report,
            coverage_dir=None):
    """Build the benches the tests need and run the tests; report(entry, result) per test."""
    # Builds start in the order of the bench list, which puts the longest first.
    order = list(benches)
    needed = sorted({benches[entry["bench"]]["build"] for entry in tests}, key=order.index)
    coverage = coverage_dir is not None
    results = []
    with ThreadPoolExecutor(build_jobs) as builders, ThreadPoolExecutor(test_jobs) as runners:
        waiting = {builders.submit(build_bench, name, benches[name], root, build_dir, log_dir,
                                   coverage): ("build", name)
                   for name in needed}
        try:
            wait_all(benches, tests, waiting, builders, runners, results, root, log_dir, timeout,
                     report, coverage_dir)
        except KeyboardInterrupt:
            # Leaving the pools waits for their threads, so stop what runs first
            for pool in (builders, runners):
                pool.shutdown(wait=False, cancel_futures=True)
            kill_running()
            raise
    return results


def wait_all(benches, tests, waiting, builders, runners, results, root, log_dir, timeout, report,
             coverage_dir):
    """Collect builds and tests as they end, starting the tests of each finished build."""
    while waiting:
        done, _ = wait(waiting, return_when=FIRST_COMPLETED)
        for future in done:
            kind, item = waiting.pop(future)
            if kind == "test":
                result = future.result()
                results.append((item, result))
                report(item, result)
                continue
            binary, message = future.result()
            shared = sorted({entry["bench"] for entry in tests
                             if benches[entry["bench"]]["build"] == item} - {item})
            if shared:
                message += f", shared by {', '.join(shared)}"
            print(f"BUILD {'OK  ' if binary else 'FAIL'}  {item}  {message}", flush=True)
            for entry in (entry for entry in tests if benches[entry["bench"]]["build"] == item):
                if binary is None:
                    result = {"status": "fail", "reason": f"build {item} failed",
                              "figures": [], "log": "", "seconds": 0.0, "cpu": 0.0}
                    results.append((entry, result))
                    report(entry, result)
                else:
                    waiting[runners.submit(run_test, binary, entry, root, log_dir,
                                           timeout, coverage_dir)] = ("test", entry)


def write_results(path, results, coverage_dir):
    """One row per test: bench, test, seed, status, seconds, coverage data file, CPU seconds."""
    rows = ["# bench\ttest\tseed\tstatus\tseconds\tcoverage\tcpu"]
    for entry, result in sorted(results, key=lambda item: (item[0]["bench"], item[0]["test"],
                                                           item[0]["seed"])):
        data = "-"
        if coverage_dir is not None:
            candidate = coverage_dir / f"{entry['bench']}.{entry['test']}.{entry['seed']}.dat"
            data = candidate.name if candidate.is_file() else "-"
        rows.append("\t".join([entry["bench"], entry["test"], str(entry["seed"]),
                               result["status"], f"{result['seconds']:.1f}", data,
                               f"{result['cpu']:.1f}"]))
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(rows) + "\n")


# ============================================================================
# Main
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Build the testbenches and run the regression.")
    parser.add_argument("--benches", default="dv/benches.list")
    parser.add_argument("--regression", default="dv/regression.list")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--build-dir", default="build/regress")
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("BDT_TEST_TIMEOUT", 900)),
                        help="wall-clock limit of one test in seconds")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    # Each build runs two compile jobs, so half as many builds as cores fill them.
    parser.add_argument("--build-jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--bench", action="append", help="run only this bench (repeatable)")
    parser.add_argument("--test", action="append", help="run only this test (repeatable)")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and keep each test's data")
    args = parser.parse_args()

    build_dir = (ROOT / args.build_dir).resolve()
    log_dir = build_dir / "logs"
    try:
        benches = load_benches(ROOT / args.benches)
        tests = load_regression(ROOT / args.regression, benches)
        known = load_known(ROOT / args.known)
    except ListError as error:
        print(f"ERROR: {error}")
        return 2
    tests = [entry for entry in tests
             if (not args.bench or entry["bench"] in args.bench)
             and (not args.test or entry["test"] in args.test)]
    if not tests:
        print("ERROR: the regression selects no test")
        return 2
    for key in sorted(set(known) - {(e["bench"], e["test"], e["seed"]) for e in tests}):
        print(f"NOTE  known failure {' '.join(map(str, key))} is not in this run")

    # A coverage run starts from an empty folder, so no data of an older build
    # or an earlier selection is merged with it.
    coverage_dir = None
    if args.coverage:
        coverage_dir = build_dir / "coverage"
        shutil.rmtree(coverage_dir, ignore_errors=True)
        coverage_dir.mkdir(parents=True)

    counts = {"passed": 0, "failed": 0, "known": 0, "unlisted": 0}
    start = time.time()

    def report(entry, result):
        key = (entry["bench"], entry["test"], entry["seed"])
        columns = [entry["bench"], entry["test"], str(entry["seed"])]
        if result["status"] == "pass":
            counts["passed"] += 1
            label = "PASS"
            detail = "; ".join(result["figures"])
            if key in known:
                detail = (detail + "  " if detail else "") + "(listed as a known failure, now passes)"
        else:
            counts["failed"] += 1
            label = "KNOWN-FAIL" if key in known else "FAIL"
            counts["known" if key in known else "unlisted"] += 1
            detail = result["reason"]
            if result["log"]:
                detail += f"  (log: {result['log']})"
            if result["figures"]:
                detail += "  " + "; ".join(result["figures"])
        columns.append(f"{result['seconds']:.0f} s ({result['cpu']:.0f} s CPU)")
        print(f"{label:<10}  {'  '.join(columns)}  {detail}".rstrip(), flush=True)

    try:
        results = run_all(benches, tests, ROOT, build_dir, log_dir, args.timeout,
                          args.build_jobs, args.jobs, report, coverage_dir)
    except KeyboardInterrupt:
        kill_running()
        raise

    write_results(build_dir / "results.tsv", results, coverage_dir)
    if coverage_dir is not None:
        write_results(coverage_dir / "run.tsv", results, coverage_dir)
    print(f"regression wall time {time.time() - start:.0f} s with {args.build_jobs} builds "
          f"and {args.jobs} tests at once")
    if counts["known"]:
        print(f"{counts['known']} of the failures are listed known issues")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["unlisted"] else 0


if __name__ == "__main__":
    sys.exit(main())
