#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : sign-off figures of a finished layout
# ============================================================================

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")

# The stock final report gives the worst slack over both corners only, so the
# final database is timed again once per corner with the flow's parasitics.
STA_SCRIPT = """\
define_corners {corners}
{liberty}read_db {odb}
read_sdc {sdc}
read_spef {spef}
set_propagated_clock [all_clocks]
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {{
  if {{[$net getSigType] ni {{SIGNAL CLOCK}}}} {{ continue }}
  if {{[llength [$net getITerms]] + [llength [$net getBTerms]] < 2}} {{ continue }}
  if {{[$net getWire] eq "NULL"}} {{ incr unrouted }} else {{ incr routed }}
}}
puts "SECTION nets"
puts "routed $routed unrouted $unrouted"
{checks}puts "SECTION end"
"""

CHECK_SCRIPT = """\
puts "SECTION {corner} {delay}"
report_checks -scenes {corner} -path_delay {delay} -format end -no_line_splits \\
  -group_path_count 1000000 -endpoint_path_count 1
"""

END_LINE = re.compile(r"^(\S+)(?: \([^)]*\))?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)$")
GROUP_LINE = re.compile(r"^(max_delay/setup|min_delay/hold|recovery|removal)[^ ]* group (\S+)$")


def fail(message):
    print(f"ERROR: {message}")
    sys.exit(2)


def read_json(path):
    if not path.is_file():
        fail(f"{path.name} is missing; the layout has not finished")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        fail(f"{path.name} has no {key}")
    return data[key]


def section(text, name):
    match = re.search(rf"^SECTION {name}\n(.*?)^SECTION ", text, re.MULTILINE | re.DOTALL)
    if not match:
        fail(f"the timing run has no {name} section")
    return match.group(1)


# Worst slack, total negative slack and endpoint count of each path group
def parse_checks(text, where):
    groups = {}
    group = None
    for line in text.splitlines():
        line = line.rstrip()
        if not line or line.startswith("---") or line in ("No paths found.",):
            continue
        if line.startswith("Endpoint") or re.match(r"^\s+Required\s+Actual$", line):
            continue
        head = GROUP_LINE.match(line)
        if head:
            group = head.group(2)
            groups.setdefault(group, [0, None, 0.0])
            continue
        row = END_LINE.match(line)
        if not row or group is None:
            fail(f"{where}: unparsed line '{line}'")
        slack = float(row.group(4))
        entry = groups[group]
        entry[0] += 1
        entry[1] = slack if entry[1] is None else min(entry[1], slack)
        entry[2] += min(slack, 0.0)
    return groups


def main():
    parser = argparse.ArgumentParser(description="Print and check the sign-off figures of a layout.")
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow run")
    parser.add_argument("--design", default="bdt_layout_top")
    for corner in CORNERS:
        parser.add_argument(f"--libs-{corner.lower()}", required=True,
                            help=f"Liberty files of the {corner} corner")
    args = parser.parse_args()

    work = Path(args.work)
    logs = work / "logs" / PLATFORM / args.design / "base"
    reports = work / "reports" / PLATFORM / args.design / "base"
    results = work / "results" / PLATFORM / args.design / "base"

    final_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    final = read_json(final_path)
    route = read_json(route_path)
    drc_errors = int(metric(route, "detailedroute__route__drc_errors", route_path))
    cells = int(metric(final, "finish__design__instance__count__stdcell", final_path))
    area = float(metric(final, "finish__design__instance__area__stdcell", final_path))
    flow_setup = float(metric(final, "finish__timing__setup__ws", final_path))
    flow_hold = float(metric(final, "finish__timing__hold__ws", final_path))
    drc_report = reports / "5_route_drc.rpt"
    if drc_errors and not drc_report.is_file():
        fail(f"{drc_errors} router violations but no {drc_report.name}")

    for path in (results / "6_final.odb", results / "6_final.sdc", results / "6_final.spef"):
        if not path.is_file():
            fail(f"{path.name} is missing; the layout has not finished")
    liberty = ""
    for corner in CORNERS:
        libs = getattr(args, f"libs_{corner.lower()}").split()
        if not libs:
            fail(f"no Liberty files were given for the {corner} corner")
        liberty += "".join(f"read_liberty -corner {corner} {lib}\n" for lib in libs)
    checks = "".join(CHECK_SCRIPT.format(corner=corner, delay=delay)
                     for corner in CORNERS for delay in ("max", "min"))
    script = work / "pnr_sta.tcl"
    log_path = work / "pnr_sta.log"
    script.write_text(STA_SCRIPT.format(corners=" ".join(CORNERS), liberty=liberty,
                                        odb=results / "6_final.odb", sdc=results / "6_final.sdc",
                                        spef=results / "6_final.spef", checks=checks))
    run = subprocess.run(["openroad", "-no_init", "-no_splash", "-exit", str(script)],
                         capture_output=True, text=True)
    log_path.write_text(run.stdout + run.stderr)
    if run.returncode != 0 or "SECTION end" not in run.stdout:
        fail(f"OpenROAD failed with exit code {run.returncode} (log: {log_path})")

    nets = re.fullmatch(r"routed (\d+) unrouted (\d+)\n", section(run.stdout, "nets"))
    if not nets:
        fail("the net section is not 'routed N unrouted N'")
    routed, unrouted = int(nets.group(1)), int(nets.group(2))

    print(f"Layout of {args.design} (ASAP7, OpenROAD flow)")
    print(f"  cells               {cells}")
    print(f"  area                {area:.1f} um^2")
    print(f"  signal nets routed  {routed} of {routed + unrouted}")
    print(f"  router DRC errors   {drc_errors}")
    print(f"  {'corner':<7}{'check':<7}{'group':<14}{'endpoints':>10}{'worst ps':>11}{'TNS ps':>11}")
    failures = []
    if unrouted:
        failures.append(f"{unrouted} signal nets have no wire")
    if drc_errors:
        failures.append(f"{drc_errors} router DRC errors")
    worst = {"max": None, "min": None}
    for corner in CORNERS:
        for delay in ("max", "min"):
            where = f"{corner} {delay}"
            groups = parse_checks(section(run.stdout, where), where)
            if not groups:
                fail(f"{where}: no timed endpoint")
            for group, (count, slack, tns) in sorted(groups.items()):
                check = "setup" if delay == "max" else "hold"
                if group == "asynchronous":
                    check = "recov" if delay == "max" else "remov"
                print(f"  {corner:<7}{check:<7}{group:<14}{count:>10}{slack:>11.1f}{tns:>11.1f}")
                if slack < 0:
                    failures.append(f"{corner} {check} {group}: worst slack {slack:.1f} ps")
                worst[delay] = slack if worst[delay] is None else min(worst[delay], slack)
            if "asynchronous" not in groups:
                failures.append(f"{where}: no recovery or removal check on the reset")

    # Both corners together must give the worst slack of the stock report
    for delay, flow_value in (("max", flow_setup), ("min", flow_hold)):
        if abs(worst[delay] - flow_value) > 0.5:
            fail(f"worst {delay} slack {worst[delay]:.1f} ps over both corners differs from "
                 f"{flow_value:.1f} ps in {final_path.name}")

    if failures:
        for failure in failures:
            print(f"FAIL: {failure}")
        sys.exit(1)
    print("PASS: every net routed, no DRC error, no negative slack at WC and BC")


if __name__ == "__main__":
    main()
