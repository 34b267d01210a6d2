#!/usr/bin/env python3
# ============================================================================
# report.py : synthesis figures and slow-corner timing
# ============================================================================

import argparse
import re
import subprocess
import sys
from pathlib import Path

PLATFORM = "asap7"

# Path groups by the registers they end on. A unit is named by patterns on
# the full instance name, which match the flat and the hierarchical netlist.
GROUPS = [
    ("S1 scan to accept and denied registers",
     "-to [unit {*u_queue[./]accept_[oq]* *u_queue[./]denied_q*}]"),
    ("S2 step from accept to accept registers",
     "-from [unit {*u_queue[./]accept_[oq]*}] -to [unit {*u_queue[./]accept_[oq]*}]"),
    ("window", "-to [unit {*u_window[./]*}]"),
    ("S2 grant, heads, order copies, requests",
     "-to [unit {*u_queue[./]head_* *u_queue[./]slot_entry_* *u_grant[./]* *u_gate[./]*}]"),
    ("aging", "-to [unit {*u_aging[./]*}]"),
    ("bypass from hint_i", "-from [get_ports hint_i*]"),
    ("activity monitor", "-to [unit {*u_monitor[./]*}]"),
    ("register unit", "-to [unit {*u_regs[./]*} {*u_validate[./]*}]"),
    ("validator", "-to [unit {*u_validate[./]*}]"),
    ("telemetry", "-to [unit {*u_telemetry[./]*}]"),
    ("APB read data to prdata_o", "-to [get_ports prdata_o*]"),
]

# Every other register, so that a new register outside the groups is seen
GROUPS.append(("other registers", "-to [unit {*} {%s}]" % " ".join(
    " ".join(re.findall(r"-to \[unit \{([^}]*)\}", options)) for _, options in GROUPS)))

# A unit synthesized alone has none of the instance names above, so its paths
# are grouped by their ends. Its ports carry the input and output delays of
# the block.
UNIT_GROUPS = [
    ("register to register", "-from [all_registers -clock_pins] -to [all_registers -data_pins]"),
    ("input to register", "-from [all_inputs -no_clocks] -to [all_registers -data_pins]"),
    ("register to output", "-from [all_registers -clock_pins] -to [all_outputs]"),
    ("input to output", "-from [all_inputs -no_clocks] -to [all_outputs]"),
]

# Units of the statistics by module name, in print order. The instances of a
# unit are those of its first module.
UNITS = [
    ("admission queues", ["bdt_adm_queue", "bdt_adm_scan", "bdt_adm_prefix", "bdt_adm_csa_tree"]),
    ("admission engine without queues",
     ["bdt_admission", "bdt_adm_window", "bdt_adm_grant", "bdt_adm_aging", "bdt_adm_bypass"]),
    ("activity monitors and stuck tick", ["bdt_activity_monitor", "bdt_tick"]),
    ("availability interface", ["bdt_avail", "bdt_gate_fsm"]),
    ("progressive sequencers", ["bdt_prog_seq"]),
    ("preemptive path", ["bdt_preempt"]),
    ("droop units", ["bdt_droop"]),
    ("configuration unit and validator",
     ["bdt_regs", "bdt_regs_apb", "bdt_regs_settings", "bdt_regs_shadow", "bdt_regs_irq",
      "bdt_cfg_validate"]),
    ("telemetry", ["bdt_telemetry"]),
    ("top level", ["bdt_top", "bdt_layout_top"]),
]
BLOCKS = ("bdt_top", "bdt_layout_top")

STA_SCRIPT = """\
foreach lib {{{libs}}} {{ read_liberty $lib }}
read_verilog {netlist}
link_design {design}
read_sdc {sdc}
# The reset net is not buffered before placement, so only data paths are timed here.
set_false_path -from [get_ports rst_ni]
proc unit {{patterns {{excludes {{}}}}}} {{
  set cells {{}}
  foreach cell [get_cells -hierarchical *] {{
    if {{[get_property $cell is_hierarchical]}} {{ continue }}
    set name [get_full_name $cell]
    set keep 0
    foreach pattern $patterns {{ if {{[string match $pattern $name]}} {{ set keep 1 }} }}
    foreach pattern $excludes {{ if {{[string match $pattern $name]}} {{ set keep 0 }} }}
    if {{$keep}} {{ lappend cells $cell }}
  }}
  if {{[llength $cells] == 0}} {{ puts "NO CELLS $patterns" }}
  return $cells
}}
puts "SECTION wns"
report_wns
puts "SECTION worst"
report_worst_slack -max
puts "SECTION tns"
report_tns
puts "SECTION paths"
report_checks -path_delay max -group_path_count {count} -endpoint_path_count 1 \\
  -fields {{fanout}} -digits 1
{groups}puts "SECTION end"
"""

GROUP_SCRIPT = """\
puts "SECTION group{index}"
report_checks -path_delay max {options} -group_path_count 1 -endpoint_path_count 1 -digits 1
"""


def fail(message):
    print(f"ERROR: {message}")
    sys.exit(1)


def read_stat(path, design):
    if not path.is_file():
        fail(f"{path.name} is missing; run make synth first")
    text = path.read_text()
    section = text.split(f"=== {design} ===")
    if len(section) < 2:
        fail(f"{path.name} has no statistics section for {design}")
    # A hierarchical netlist has its totals after the hierarchy
    totals = text.split("=== design hierarchy ===")[-1] if "=== design hierarchy ===" in text \
        else section[-1]
    cells = re.search(r"^\s*(\d+)\s+[\d.Ee+-]+\s+cells\s*$", totals, re.MULTILINE)
    area = re.search(rf"Chip area for (?:top )?module '\\{design}': ([\d.]+)", totals)
    sequential = re.search(r"of which used for sequential elements: ([\d.]+)", totals)
    if not (cells and area and sequential):
        fail(f"{path.name} lacks the cell count, chip area or sequential area line")
    return int(cells.group(1)), float(area.group(1)), float(sequential.group(1))


# Cells and area of each unit, and the largest admission queue. Areas are
# read from the chip area lines, because the table columns round them.
def read_units(path, design, total_cells, total_area):
    modules = {}
    text = path.read_text().split("=== design hierarchy ===")[0]
    for block in re.split(r"^=== ", text, flags=re.MULTILINE)[1:]:
        name, body = block.split(" ===\n", 1)
        cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", body, re.MULTILINE)
        area = re.search(rf"Chip area for module '\\{re.escape(name)}': ([\d.]+)", body)
        # A module of submodules only has no cell count line
        empty = area and float(area.group(1)) == 0 and not re.search(r"\d\s+[\d.]+\s+\S+$",
                                                                     body, re.MULTILINE)
        if not (area and (cells or empty)):
            fail(f"the statistics of {name} lack the cell count or chip area line")
        subs = re.search(r"^\s*\d+\s+-\s+submodules\n((?:\s*\d+\s+-\s+\S+\n)*)", body,
                         re.MULTILINE)
        subs = re.findall(r"(\d+)\s+-\s+(\S+)", subs.group(1)) if subs else []
        modules[name] = (int(cells.group(1)) if cells else 0, float(area.group(1)),
                         [(sub, int(number)) for number, sub in subs])

    # Cells and area of a module with its submodules, added to its units
    def visit(name, units):
        if name not in modules:
            fail(f"{path.name}: {name} is neither a module nor a cell of known area")
        base = name.split("$")[0]
        unit = next((unit for unit, bases in UNITS if base in bases), None)
        if unit is None:
            fail(f"module {name} belongs to no unit of the report")
        cells, area, subs = modules[name]
        entry = units.setdefault(unit, [0, 0, 0.0])
        entry[0] += base == dict(UNITS)[unit][0]
        entry[1] += cells
        entry[2] += area
        for sub, number in subs:
            for _ in range(number):
                visit(sub, units)
        return units

    units = visit(design, {})
    if sum(entry[1] for entry in units.values()) != total_cells:
        fail("the cells of the units do not add up to the total")
    if abs(sum(entry[2] for entry in units.values()) - total_area) > 0.01:
        fail("the area of the units does not add up to the total")
    queues = [visit(name, {})["admission queues"] for name in modules
              if name.split("$")[0] == "bdt_adm_queue"]
    return units, max(queues, key=lambda entry: entry[1], default=None)


# Wall time of each synthesis step of the flow
def read_run_time(logs):
    steps = []
    for name in ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth"):
        path = logs / f"{name}.log"
        if not path.is_file():
            fail(f"{path.name} is missing; run make synth first")
        match = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.",
                          path.read_text(), re.MULTILINE)
        if not match:
            fail(f"{path.name} has no elapsed time line")
        hours, minutes, seconds = match.groups()
        steps.append((name, int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)))
    return steps


def run_sta(results, design, libs, count, log_path):
    netlist = results / "1_2_yosys.v"
    sdc = results / "1_synth.sdc"
    for path in (netlist, sdc):
        if not path.is_file():
            fail(f"{path.name} is missing; run make synth first")
    if not libs:
        fail("no Liberty files were given for the slow corner")
    script = log_path.with_suffix(".tcl")
    groups = "".join(GROUP_SCRIPT.format(index=index, options=options)
                     for index, (_, options) in enumerate(path_groups(design)))
    script.write_text(STA_SCRIPT.format(libs=" ".join(libs), netlist=netlist, design=design,
                                        sdc=sdc, count=count, groups=groups))
    result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(script)],
                            capture_output=True, text=True)
    log_path.write_text(result.stdout + result.stderr)
    if result.returncode != 0 or "SECTION end" not in result.stdout:
        fail(f"OpenSTA failed with exit code {result.returncode} (log: {log_path})")
    return result.stdout


def path_groups(design):
    return GROUPS if design in BLOCKS else UNIT_GROUPS


def section(text, name):
    match = re.search(rf"^SECTION {name}\n(.*?)^SECTION ", text, re.MULTILINE | re.DOTALL)
    if not match:
        fail(f"the timing report has no {name} section")
    return match.group(1)


def parse_paths(text, allow_empty=False):
    paths = []
    for block in re.split(r"^Startpoint: ", text, flags=re.MULTILINE)[1:]:
        start = block.split("\n", 1)[0].split(" (")[0]
        end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:VIOLATED|MET)\)", block, re.MULTILINE)
        arrival = re.search(r"^\s*(-?[\d.]+)\s+data arrival time", block, re.MULTILINE)
        if not (end and slack and arrival):
            fail("a timing path has no endpoint, arrival or slack line")
        paths.append((float(slack.group(1)), float(arrival.group(1)), start, end.group(1)))
    if not paths and not (allow_empty and "No paths found." in text):
        fail("the timing report lists no path")
    return paths


# Cells and arrival times of the first path of a report, indented
def path_text(text):
    path = re.search(r"^Startpoint: .*?data arrival time\n", text, re.MULTILINE | re.DOTALL)
    if not path:
        fail("a timing path has no data arrival time line")
    return "\n".join("    " + line for line in path.group(0).splitlines())


def main():
    parser = argparse.ArgumentParser(description="Print synthesis and slow-corner timing figures.")
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow run")
    parser.add_argument("--libs", required=True, help="Liberty files of the slow corner")
    parser.add_argument("--paths", type=int, default=20, help="number of endpoints listed")
    parser.add_argument("--design", default="bdt_top")
    parser.add_argument("--full", action="store_true", help="print each group's worst path")
    args = parser.parse_args()
    design = args.design

    work = Path(args.work)
    reports = work / "reports" / PLATFORM / design / "base"
    results = work / "results" / PLATFORM / design / "base"
    cells, area, sequential = read_stat(reports / "synth_stat.txt", design)
    units, queue = read_units(reports / "synth_stat.txt", design, cells, area)
    steps = read_run_time(work / "logs" / PLATFORM / design / "base")
    timing = run_sta(results, design, args.libs.split(), args.paths, work / "sta_wc.log")

    wns = re.search(r"wns\s+(?:max\s+)?(-?[\d.]+)", section(timing, "wns"))
    worst = re.search(r"worst slack\s+(?:max\s+)?(-?[\d.]+)", section(timing, "worst"))
    tns = re.search(r"tns\s+(?:max\s+)?(-?[\d.]+)", section(timing, "tns"))
    if not (wns and worst and tns):
        fail("the timing report has no wns, worst slack or tns figure")
    paths = parse_paths(section(timing, "paths"))

    print("Synthesis (ASAP7, OpenROAD flow synth)")
    print(f"  cells             {cells}")
    print(f"  area              {area:.3f} um^2 ({sequential:.3f} um^2 sequential)")
    print(f"  run time          {sum(time for _, time in steps) / 60:.1f} min ("
          + ", ".join(f"{name} {time:.0f} s" for name, time in steps) + ")")
    print(f"  {'unit':<38} {'instances':>9} {'cells':>9} {'area um^2':>11}")
    for unit, _ in UNITS:
        if unit in units:
            count, unit_cells, unit_area = units[unit]
            print(f"  {unit:<38} {count:>9} {unit_cells:>9} {unit_area:>11.3f}")
    if queue:
        print(f"  {'one admission queue (largest)':<38} {1:>9} {queue[1]:>9} {queue[2]:>11.3f}")
    print(f"  {'total':<38} {'':>9} {cells:>9} {area:>11.3f}")
    print("Timing (OpenSTA, slow corner WC, clock clk_i)")
    print(f"  worst neg. slack  {float(wns.group(1)):.1f} ps")
    print(f"  worst slack       {float(worst.group(1)):.1f} ps")
    print(f"  total neg. slack  {float(tns.group(1)):.1f} ps")
    print("  worst setup path")
    print(path_text(section(timing, "paths")))
    print("  worst setup path of each group")
    for index, (name, _) in enumerate(path_groups(design)):
        text = section(timing, f"group{index}")
        if "NO CELLS" in text:
            fail(f"no cell matches the {name} group")
        group = parse_paths(text, allow_empty=True)
        if group:
            slack, arrival, start, end = group[0]
            print(f"  {name:<38} {slack:8.1f} ps  {start} -> {end}")
            if args.full:
                print(path_text(text))
        else:
            print(f"  {name:<38} no timing path")
    print(f"  worst setup paths (one per endpoint, full report: {work / 'sta_wc.log'})")
    print(f"  {'slack':>8}  {'arrival':>8}  startpoint -> endpoint")
    for slack, arrival, start, end in paths:
        print(f"  {slack:8.1f}  {arrival:8.1f}  {start} -> {end}")


if __name__ == "__main__":
    main()
