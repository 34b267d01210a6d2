#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : merge regression coverage and check the RTL figures
# ============================================================================

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from run_tests import ROOT, ListError, load_benches, load_regression, read_rows, relative

MINIMUM = 90.0
PAIR_PATTERN = re.compile(r"\b([a-z][a-z0-9_]*) / ([a-z][a-z0-9_]*)"
                          r"((?:(?:, *| and )[a-z][a-z0-9_]*\b(?! /))*)")


class ReportError(Exception):
    pass


# ============================================================================
# Inputs
# ============================================================================

def rtl_sources(filelist):
    sources = []
    for word in filelist.read_text().split():
        if word.startswith(("+", "-")):
            continue
        if not (ROOT / word).is_file():
            raise ReportError(f"{relative(filelist)} names {word}, which is missing")
        sources.append(word)
    if not sources:
        raise ReportError(f"{relative(filelist)} names no source")
    return sources


def read_run(coverage_dir, benches, regression):
    """Tests of the coverage run and their data files; the run must be the whole regression."""
    rows = read_rows(coverage_dir / "run.tsv", 6, "bench test seed status seconds coverage")
    run = {}
    for _, fields in rows:
        run[(fields[0], fields[1], int(fields[2]))] = {"status": fields[3], "data": fields[5]}
    listed = [(entry["bench"], entry["test"], entry["seed"])
              for entry in load_regression(regression, load_benches(benches))]
    missing = [key for key in listed if key not in run]
    if missing:
        raise ReportError(f"the coverage run holds {len(listed) - len(missing)} of the "
                          f"{len(listed)} tests of {relative(regression)}, first missing "
                          f"{' '.join(map(str, missing[0]))}; run make test COVERAGE=1 over "
                          f"the whole regression")
    return run


# ============================================================================
# Coverage data
# ============================================================================

def run_tool(arguments):
    try:
        process = subprocess.run(["verilator_coverage", *arguments], cwd=ROOT,
                                 capture_output=True, text=True)
    except OSError as error:
        raise ReportError(f"cannot start verilator_coverage: {error}")
    if process.returncode != 0:
        raise ReportError(f"verilator_coverage {' '.join(arguments[:2])} failed: "
                          f"{(process.stderr or process.stdout).strip()[-400:]}")


def read_points(path):
    """Every point of a coverage data file as a dict of its key fields and count."""
    points = []
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise ReportError(f"{relative(path)}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        if "f" not in fields or "l" not in fields or "page" not in fields:
            raise ReportError(f"{relative(path)}:{number}: coverage point without file, line "
                              f"or page")
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        raise ReportError(f"{relative(path)} holds no coverage point")
    return points


def read_lines(path):
    """Line counts per source file from the lcov form written by verilator_coverage."""
    lines = defaultdict(dict)
    source = None
    for text in path.read_text().splitlines():
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:") and source is not None:
            line, count = text[3:].split(",")[:2]
            lines[source][int(line)] = max(int(count), lines[source].get(int(line), 0))
    return lines


# ============================================================================
# Exclusions
# ============================================================================

def load_exclusions(path, sources):
    """Excluded line ranges per file, each with its reason and the lines it matched."""
    exclusions = []
    layout = "file first-line-text last-line-text|- reason"
    for where, fields in read_rows(path, 4, layout):
        source, first, last = fields[:3]
        reason = " ".join(fields[3:])
        if source not in sources:
            raise ReportError(f"{where}: {source} is not an RTL source of the build")
        text = (ROOT / source).read_text().splitlines()
        starts = [number for number, line in enumerate(text, 1) if first in line]
        if len(starts) != 1:
            raise ReportError(f"{where}: '{first}' matches {len(starts)} lines of {source}, "
                              f"not exactly one")
        start = starts[0]
        end = start
        if last != "-":
            ends = [number for number in range(start, len(text) + 1) if last in text[number - 1]]
            if not ends:
                raise ReportError(f"{where}: '{last}' is not found in {source} after line {start}")
            end = ends[0]
        exclusions.append({"where": where, "file": source, "start": start, "end": end,
                           "reason": reason, "lines": 0, "branches": 0})
    return exclusions


def excluded_by(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] == source and exclusion["start"] <= line <= exclusion["end"]:
            return exclusion
    return None


def load_known_misses(path):
    """Figures under the requirement and covers never hit that may land, with reasons."""
    known = {}
    for where, fields in read_rows(path, 3, "item figure reason"):
        if not re.fullmatch(r"(total|rtl/[\w.]+\.sv):(lines|branches)|cover:[\w./]+:[\w.]+",
                            fields[0]):
            raise ReportError(f"{where}: '{fields[0]}' is not FILE:lines, FILE:branches, "
                              f"total:lines, total:branches or cover:FILE:NAME")
        known[fields[0]] = {"figure": fields[1], "reason": " ".join(fields[2:])}
    return known


# ============================================================================
# Test plan covers
# ============================================================================

def named_pairs(text, known):
    """Bench / test pairs of a cell; "adm / a, b and c" names three tests of adm."""
    pairs = []
    for bench, test, more in PAIR_PATTERN.findall(text):
        pairs.append((bench, test))
        for word in re.findall(r"[a-z][a-z0-9_]*", more):
            if word == "and":
                continue
            if "_" not in word and (bench, word) not in known:
                break
            pairs.append((bench, word))
    return pairs


def plan_tests(review, readme, known):
    """Bench / test pairs named as covers in the review tables and as measuring the targets."""
    named = defaultdict(set)
    if not review.is_file():
        raise ReportError(f"{relative(review)} is missing")
    text = review.read_text()
    for block in re.split(r"\n(?=   \* - )", text):
        cells = re.split(r"\n     - ", block)
        if len(cells) >= 5 and re.match(r"\s*\* - [A-Z][0-9]", cells[0]):
            ident = cells[0].split("-", 1)[1].strip()
            for bench, test in named_pairs(" ".join(cells[4].split()), known):
                named[(bench, test)].add(f"review {ident}")
    if not readme.is_file():
        raise ReportError(f"{relative(readme)} is missing")
    for line in readme.read_text().splitlines():
        cells = [cell.strip() for cell in line.strip().strip("|").split("|")]
        if len(cells) >= 4 and "make test" in cells[-1]:
            for bench, test in named_pairs(cells[-1], known):
                named[(bench, test)].add(f"target '{cells[0]}'")
    if not named:
        raise ReportError("no bench / test cover is named in the review tables or the targets")
    return named


# ============================================================================
# Report
# ============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def shown(hit, total):
    return f"{percent(hit, total):6.1f}" if total else f"{'-':>6}"


def build_report(coverage_dir, run, sources, exclusions, plan, minimum):
    lines_out = []
    failures = []
    misses = {}

    # Merge
    data = [coverage_dir / entry["data"] for entry in run.values()
            if entry["status"] == "pass" and entry["data"] != "-"]
    lost = [" ".join(map(str, key)) for key, entry in sorted(run.items())
            if entry["status"] == "pass" and entry["data"] == "-"]
    if lost:
        raise ReportError(f"{len(lost)} passing tests left no coverage data, first {lost[0]}")
    if not data:
        raise ReportError("no passing test left coverage data")
    merged = coverage_dir / "merged.dat"
    info = coverage_dir / "merged.info"
    run_tool(["--write", relative(merged), *[relative(path) for path in data]])
    run_tool(["--write-info", relative(info), relative(merged)])
    run_tool(["--annotate", relative(coverage_dir / "annotated"), "--annotate-min", "1",
              relative(merged)])
    points = read_points(merged)
    line_counts = read_lines(info)
    failed = sorted(" ".join(map(str, key)) for key, entry in run.items()
                    if entry["status"] != "pass")
    lines_out.append(f"Coverage of {len(data)} passing tests of {len(run)}, merged with "
                     f"verilator_coverage. Tests that failed add no data: "
                     f"{', '.join(failed) if failed else 'none'}.")
    lines_out.append("")

    # Branch points, one per file, line, column and arm over every instance
    branches = defaultdict(dict)
    for point in points:
        if point["page"].startswith("v_branch/") and point["f"] in sources:
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[point["f"]][key] = max(point["count"], branches[point["f"]].get(key, 0))

    # Lines and branches per file
    lines_out.append("1. Lines and branches of the RTL")
    lines_out.append("")
    header = f"{'File':<30} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Excluded':>9}"
    lines_out.append(header)
    lines_out.append("-" * len(header))
    totals = [0, 0, 0, 0]
    for source in sources:
        line_hit = line_total = branch_hit = branch_total = excluded = 0
        for line, count in line_counts.get(source, {}).items():
            exclusion = excluded_by(exclusions, source, line)
            if exclusion:
                exclusion["lines"] += 1
                excluded += 1
                continue
            line_total += 1
            line_hit += count > 0
        for (line, _, _), count in branches.get(source, {}).items():
            exclusion = excluded_by(exclusions, source, line)
            if exclusion:
                exclusion["branches"] += 1
                excluded += 1
                continue
            branch_total += 1
            branch_hit += count > 0
        if line_total + branch_total + excluded == 0:
            # Continuous assignments and package constants carry no point.
            procedural = re.search(r"^\s*always", (ROOT / source).read_text(), re.MULTILINE)
            lines_out.append(f"{source:<30} no point, "
                             f"{'but it has always blocks' if procedural else 'no always block'}")
            if procedural:
                failures.append(f"{source} has always blocks but no coverage point")
            continue
        totals = [totals[0] + line_hit, totals[1] + line_total,
                  totals[2] + branch_hit, totals[3] + branch_total]
        line_figure = percent(line_hit, line_total)
        branch_figure = percent(branch_hit, branch_total)
        marks = []
        if line_total and line_figure < minimum:
            marks.append("lines")
        if branch_total and branch_figure < minimum:
            marks.append("branches")
        lines_out.append(f"{source:<30} {line_hit:>6}/{line_total:<6} "
                         f"{shown(line_hit, line_total)} {branch_hit:>6}/{branch_total:<6} "
                         f"{shown(branch_hit, branch_total)} {excluded:>9}"
                         f"{'   below ' + ' and '.join(marks) if marks else ''}")
        if "lines" in marks:
            misses[f"{source}:lines"] = f"{line_figure:.1f}%"
        if "branches" in marks:
            misses[f"{source}:branches"] = f"{branch_figure:.1f}%"
    lines_out.append("-" * len(header))
    line_figure = percent(totals[0], totals[1])
    branch_figure = percent(totals[2], totals[3])
    lines_out.append(f"{'Total':<30} {totals[0]:>6}/{totals[1]:<6} {line_figure:6.1f} "
                     f"{totals[2]:>6}/{totals[3]:<6} {branch_figure:6.1f}")
    lines_out.append("")
    if totals[1] == 0 or totals[3] == 0:
        failures.append("the RTL has no line or no branch point in the data")
    if line_figure < minimum:
        misses["total:lines"] = f"{line_figure:.1f}%"
    if branch_figure < minimum:
        misses["total:branches"] = f"{branch_figure:.1f}%"

    # Exclusions
    lines_out.append("2. Exclusions")
    lines_out.append("")
    if not exclusions:
        lines_out.append("None.")
    for exclusion in exclusions:
        span = (f"line {exclusion['start']}" if exclusion["start"] == exclusion["end"] else
                f"lines {exclusion['start']} to {exclusion['end']}")
        lines_out.append(f"{exclusion['file']} {span}: {exclusion['lines']} line and "
                         f"{exclusion['branches']} branch points. {exclusion['reason']}")
        if exclusion["lines"] + exclusion["branches"] == 0:
            failures.append(f"{exclusion['where']} excludes no coverage point")
    lines_out.append("")

    # Cover properties and covergroup bins
    lines_out.append("3. Cover points")
    lines_out.append("")
    user = defaultdict(int)
    for point in points:
        where = f"{point['f']}:{point['l']}"
        if point["page"].startswith("v_user/"):
            user[(where, point.get("o", "cover"))] += point["count"]
        elif point["page"].startswith("v_covergroup/"):
            user[(where, point.get("h", point.get("bin", "bin")))] += point["count"]
    if not user:
        failures.append("the data holds no cover point")
        lines_out.append("No cover point in the data.")
    for (where, name), count in sorted(user.items()):
        lines_out.append(f"{where:<34} {name:<40} {count:>10}{'   never hit' if not count else ''}")
        if count == 0:
            misses[f"cover:{where.split(':')[0]}:{name}"] = "0"
    lines_out.append("")

    # Tests named by the review tables and the targets
    lines_out.append("4. Review and target tests")
    lines_out.append("")
    for (bench, test), origins in sorted(plan.items()):
        seeds = sorted((key[2], entry["status"]) for key, entry in run.items()
                       if key[0] == bench and key[1] == test)
        if not seeds:
            state = "not in the regression"
            failures.append(f"{bench} / {test} ({', '.join(sorted(origins))}) is not in the "
                            f"regression")
        else:
            state = ", ".join(f"seed {seed} {status}" for seed, status in seeds)
            if not any(status == "pass" for _, status in seeds):
                failures.append(f"{bench} / {test} did not pass")
        lines_out.append(f"{bench + ' / ' + test:<42} {state:<28} {'; '.join(sorted(origins))}")
    lines_out.append("")
    return lines_out, failures, misses, (line_figure, branch_figure)


def main():
    parser = argparse.ArgumentParser(description="Merge the coverage of a regression run and "
                                                 "check it against the required figures.")
    parser.add_argument("--build-dir", default="build/regress")
    parser.add_argument("--benches", default="dv/benches.list")
    parser.add_argument("--regression", default="dv/regression.list")
    parser.add_argument("--filelist", default="rtl/bdt.f")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.list")
    parser.add_argument("--known-misses", default="dv/coverage_known_misses.list")
    parser.add_argument("--review", default="doc/design_review.rst")
    parser.add_argument("--readme", default="README.md")
    parser.add_argument("--minimum", type=float, default=MINIMUM)
    args = parser.parse_args()

    coverage_dir = (ROOT / args.build_dir / "coverage").resolve()
    try:
        if not coverage_dir.is_dir():
            raise ReportError(f"{relative(coverage_dir)} is missing; run make test COVERAGE=1 "
                              f"first")
        sources = rtl_sources(ROOT / args.filelist)
        run = read_run(coverage_dir, ROOT / args.benches, ROOT / args.regression)
        exclusions = load_exclusions(ROOT / args.exclusions, sources)
        plan = plan_tests(ROOT / args.review, ROOT / args.readme,
                          {(key[0], key[1]) for key in run})
        known = load_known_misses(ROOT / args.known_misses)
        report, failures, misses, figures = build_report(coverage_dir, run, sources, exclusions,
                                                         plan, args.minimum)
    except (ReportError, ListError) as error:
        print(f"COVERAGE FAILED: {error}")
        return 1

    # Figures under the minimum and covers never hit fail unless listed
    report.append("5. Misses against the required figures")
    report.append("")
    for item, figure in sorted(misses.items()):
        if item in known:
            report.append(f"KNOWN-MISS  {item}  {figure} (listed at {known[item]['figure']}): "
                          f"{known[item]['reason']}")
        else:
            report.append(f"MISS        {item}  {figure}, not listed in "
                          f"{relative(ROOT / args.known_misses)}")
            failures.append(f"{item} at {figure} is below the requirement and not a listed "
                            f"known miss")
    for item in sorted(set(known) - set(misses)):
        report.append(f"NOW MET     {item}  (listed as a known miss at {known[item]['figure']})")
    if not misses and not known:
        report.append("None.")
    report.append("")

    (coverage_dir / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"RTL lines {figures[0]:.1f}%, branches {figures[1]:.1f}%, required "
          f"{args.minimum:.0f}% (report: {relative(coverage_dir / 'report.txt')}, annotated "
          f"sources: {relative(coverage_dir / 'annotated')})")
    if failures:
        for failure in failures:
            print(f"COVERAGE FAILED: {failure}")
        return 1
    listed = sum(item in known for item in misses)
    if listed:
        print(f"COVERAGE: no unlisted miss, {listed} known misses (KNOWN-MISS lines above)")
    else:
        print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
