#!/usr/bin/env python3
import argparse
import glob
import json
import os
import re
import sys

from pnr_hash import HashError, unit_folder, unit_hash

# Stages of syn/check.tcl in flow order, each with the result that marks it
# reached and the flow's metrics file and key prefix at that stage.
STAGES = [
    ("synth", "1_synth.odb", None, None),
    ("floorplan", "2_floorplan.odb", "2_1_floorplan.json", "floorplan"),
    ("place", "3_place.odb", "3_5_place_dp.json", "detailedplace"),
    ("cts", "4_cts.odb", "4_1_cts.json", "cts"),
    ("grt", "5_1_grt.odb", "5_1_grt.json", "globalroute"),
    ("final", "6_final.odb", "6_report.json", "finish"),
]
STAGE_NAMES = [stage[0] for stage in STAGES]
CLOCKS = {"enc_front": ["clk_core"], "enc_data": ["clk_core"], "enc_back": ["clk_core"],
          "fabric": ["clk_core", "clk_fabric"], "top2": ["clk_core", "clk_fabric"]}
CORNERS = ("WC", "BC")
ROUTING = ("every net routed", "unrouted nets", "router DRC report empty", "no router DRC report",
           "not routed at this stage, so no router DRC or routing check")

# LINES OF THE SIGN-OFF TEXT
HEADER = re.compile(r"^\S+ after (\w+), \d+ instances, timed as one netlist with .+$")
SLACK = re.compile(r"^(\S+)\s+(?:\d+|-) ps\s+(WC|BC)\s+(max|min)\s+worst slack\s+(-?\d+\.\d) ps$")
UNCONSTRAINED = re.compile(r"^(\S+)\s+(WC|BC)\s+(max|min)\s+no constrained path$")
RESET_CHECK = re.compile(r"^  (\S+)\s+(WC|BC)\s+(recovery|removal)\s+"
                         r"(?:worst slack\s+(-?\d+\.\d) ps|no constrained path)$")
REFERENCE = re.compile(r"^  \S+\s+(WC|BC)\s+(?:worst slack\s+-?\d+\.\d ps|no constrained path)$")
REFERENCE_SECTIONS = ("hold before repair, inputs included, for reference only",
                      "setup from the reset synchronizers before buffering, for reference only")
RESET_SECTION = ("recovery and removal", "recovery and removal, for reference only before placement")
TOTAL = re.compile(r"^total negative slack (WC|BC)\s+(max|min)\s+(-?\d+\.\d) ps$")
INSERTION = re.compile(r"^  (\S+)\s+(WC|BC)\s+min\s+(-?\d+\.\d) ps\s+max\s+(-?\d+\.\d) ps\s+"
                       r"reference\s+-?\d+\.\d to\s+-?\d+\.\d ps$")
GRAY = re.compile(r"^  (\S.*?)\s+(?:(WC|BC)\s+worst slack\s+(-?\d+\.\d) ps|(WC|BC)\s+no constrained path"
                  r"|missing)$")
OTHER = re.compile(r"^(|units kept as modules, slacks for reference only|clock insertion .*"
                   r"|hold judged without the input ports, not yet repaired"
                   r"|  \S+ reference pin \S+, \d+ flops|outside the \d+ encoders, \d+ endpoints"
                   r"|unit\s+copies\s+cells\s+macros\s+budget\s+result|.{26} +\d* +\d+ +\d+ +\d* +(pass|over|-)"
                   r"|whole design +1 +\d+ +\d+|instances: .*|check took \d+ s, peak memory \d+ MB)$")
PATH_DELAY_SECTIONS = ("paths under a maximum delay",
                       "paths under a maximum delay, to data pins and outputs before placement")
PATH_DELAY = re.compile(r"^  (WC|BC)\s+(max|min)\s+(?:worst slack\s+(-?\d+\.\d) ps|no constrained path)$")
PORTS_MET = "clock periods as specified, and every port has a minimum and a maximum delay"
PORTS_UNMET = re.compile(r"^(\S+ period -?\d+\.\d ps, not the specified \d+ ps"
                         r"|\d+ ports without both a minimum and a maximum delay, first .*)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")


class Missing(Exception):
    pass


def short(path):
    return os.path.relpath(path)


def read_json(path, key):
    try:
        with open(path) as handle:
            value = json.load(handle).get(key)
    except (OSError, ValueError) as error:
        raise Missing(f"{short(path)}: {error}") from None
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise Missing(f"{short(path)} has no {key}")
    return value


def read_signoff(path, stage, clocks, unmet):
    """Every line must parse, and every section of the stage must be there."""
    text = {"slack": {}, "total": {}, "insertion": {}, "reset": {}, "reset judged": None, "hold": None,
            "gray": False, "routing": [], "result": None}
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or not HEADER.match(lines[0]) or HEADER.match(lines[0]).group(1) != stage:
        raise Missing(f"{short(path)} does not begin with the header of stage {stage}")
    section = None
    for number, line in enumerate(lines[1:], 2):
        gray = GRAY.match(line) if section == "gray" else None
        reset = RESET_CHECK.match(line) if section == "reset" else None
        if line == "gray bus maximum delays":
            section, text["gray"] = "gray", True
        elif line in REFERENCE_SECTIONS:
            section = "reference"
        elif line in PATH_DELAY_SECTIONS:
            section = "path delay"
        elif section == "path delay" and PATH_DELAY.match(line):
            corner, delay, value = PATH_DELAY.match(line).groups()
            if value is not None and float(value) < 0:
                unmet.append(f"path delay {corner} {delay} slack {value} ps")
        elif line == PORTS_MET:
            pass
        elif PORTS_UNMET.match(line):
            unmet.append(line)
        elif section == "reference" and REFERENCE.match(line):
            pass
        elif line in RESET_SECTION:
            section, text["reset judged"] = "reset", line == RESET_SECTION[0]
        elif reset:
            clock, corner, check, value = reset.groups()
            if value is None:
                unmet.append(" ".join(line.split()))
                continue
            text["reset"][(clock, corner, check)] = float(value)
            if text["reset judged"] and float(value) < 0:
                unmet.append(f"{clock} {corner} {check} slack {value} ps")
        elif gray:
            if gray.group(3) is None or float(gray.group(3)) < 0:
                unmet.append("gray bus check " + " ".join(line.split()))
        elif SLACK.match(line):
            group, corner, delay, value = SLACK.match(line).groups()
            text["slack"][(group, corner, delay)] = float(value)
            if float(value) < 0:
                unmet.append(f"{group} {corner} {delay} slack {value} ps")
        elif UNCONSTRAINED.match(line):
            if UNCONSTRAINED.match(line).group(1) != "asynchronous":
                unmet.append(line)
        elif TOTAL.match(line):
            corner, delay, value = TOTAL.match(line).groups()
            text["total"][(corner, delay)] = float(value)
        elif INSERTION.match(line):
            clock, corner, low, high = INSERTION.match(line).groups()
            text["insertion"][(clock, corner)] = f"{float(low):.0f}-{float(high):.0f}"
        elif re.match(r"^hold buffers (\d+)$", line):
            text["hold"] = int(line.split()[-1])
        elif line in ROUTING or line.startswith("router DRC violations"):
            text["routing"].append(line)
            if line not in ("every net routed", "router DRC report empty", ROUTING[-1]):
                unmet.append(line)
        elif re.match(r"^  \S+\s+no flop or no reference pin$", line):
            unmet.append(line.strip())
        elif re.match(r"^sign-off checks (passed|failed) at \w+$", line):
            text["result"] = line.split()[2]
        elif not OTHER.match(line):
            raise Missing(f"{short(path)}:{number}: cannot parse: {line}")

    order = STAGE_NAMES.index(stage)
    needed = [((clock, corner, delay), "slack") for clock in clocks for corner in CORNERS
              for delay in ("max", "min")]
    needed += [((clock, corner, check), "reset") for clock in clocks for corner in CORNERS
               for check in ("recovery", "removal")]
    needed += [((corner, delay), "total") for corner in CORNERS for delay in ("max", "min")] if order >= 2 else []
    needed += [((clock, corner), "insertion") for clock in clocks for corner in CORNERS] if order >= 3 else []
    for key, table in needed:
        if key not in text[table]:
            raise Missing(f"{short(path)} has no {table} line for {' '.join(key)}")
    for name, what in (("hold", "hold buffer count"), ("routing", "routing section"),
                       ("result", "result line")):
        if text[name] in (None, []):
            raise Missing(f"{short(path)} has no {what}")
    if stage == "final" and "every net routed" not in text["routing"]:
        unmet.append("not every net routed")
    if not text["gray"]:
        raise Missing(f"{short(path)} has no gray bus section")
    if text["result"] != "passed":
        unmet.append("the check failed")
    return text


def step_times(logs, unmet):
    seconds, peak, found = 0.0, 0, False
    for path in sorted(glob.glob(os.path.join(logs, "*.log"))):
        name = os.path.basename(path)
        if name.endswith(".tmp.log"):
            unmet.append(f"step {name[:-8]} unfinished")
            continue
        if not re.match(r"^\d_\w+\.log$|^generate_abstract\.log$", name):
            continue
        with open(path, errors="replace") as handle:
            text = handle.read()
        elapsed = [line for line in text.splitlines() if line.startswith("Elapsed time:")]
        match = ELAPSED.match(elapsed[-1]) if elapsed else None
        if not match:
            raise Missing(f"{short(path)} has no elapsed time that parses")
        if "Command exited with non-zero status" in text:
            unmet.append(f"step {name[:-4]} failed")
        hours, minutes, wall, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(wall)
        peak, found = max(peak, int(memory) // 1024), True
    if not found:
        raise Missing(f"no step log in {short(logs)}")
    seconds = int(seconds)
    return f"{seconds // 3600}:{seconds // 60 % 60:02d}:{seconds % 60:02d}", str(peak)


def unit_row(unit, work, unmet):
    folder = unit_folder(unit, work)
    results, logs, reports = (os.path.join(work, kind, folder) for kind in ("results", "logs", "reports"))
    reached = [stage for stage in STAGES if os.path.isfile(os.path.join(results, stage[1]))]
    if not reached:
        raise Missing(f"no flow result in {short(results)}")
    stage, result, metrics, prefix = reached[-1]
    row = {"unit": unit, "stage": stage}
    if stage != "final":
        unmet.append(f"not routed, stopped after {stage}")

    signoff = os.path.join(work, f"{unit}_{stage}.txt")
    if not os.path.isfile(signoff):
        raise Missing(f"no sign-off text {os.path.basename(signoff)} for the stage reached "
                      f"(make pnr-check UNIT={unit} STAGE={stage})")
    if os.path.getmtime(signoff) < os.path.getmtime(os.path.join(results, result)):
        raise Missing(f"{os.path.basename(signoff)} is older than {result}")
    clocks = CLOCKS[unit]
    text = read_signoff(signoff, stage, clocks, unmet)
    for label, delay in (("setup", "max"), ("hold", "min")):
        for corner in CORNERS:
            row[f"{label} {corner}"] = "/".join(f"{text['slack'][(clock, corner, delay)]:.1f}"
                                                for clock in clocks)
    for check in ("recovery", "removal"):
        row[check] = "/".join(f"{min(text['reset'][(clock, corner, check)] for corner in CORNERS):.1f}"
                              for clock in clocks)
    for corner in CORNERS:
        row[f"insertion {corner}"] = "/".join(text["insertion"].get((clock, corner), "-") for clock in clocks)

    # hold buffers, by name in the check and by the flow's own count
    counted = 0
    for name, _, step_metrics, step_prefix in STAGES[3:5]:
        if STAGE_NAMES.index(name) <= STAGE_NAMES.index(stage):
            key = f"{step_prefix}__design__instance__count__hold_buffer"
            counted += int(read_json(os.path.join(logs, step_metrics), key))
    if counted != text["hold"]:
        raise Missing(f"the check counts {text['hold']} hold buffers and the flow's metrics {counted}")
    row["hold buffers"] = str(text["hold"])

    row["DRC"] = "-"
    if stage == "final":
        route = os.path.join(logs, "5_2_route.json")
        count = int(read_json(route, "detailedroute__route__drc_errors"))
        try:
            with open(os.path.join(reports, "5_route_drc.rpt"), errors="replace") as handle:
                listed = sum(1 for line in handle if line.lstrip().startswith("violation type:"))
        except OSError as error:
            raise Missing(f"no DRC report in {short(reports)}") from None
        if listed != count:
            raise Missing(f"the DRC report lists {listed} violations and the route metrics {count}")
        row["DRC"] = str(count)
        if count:
            unmet.append(f"{count} router DRC violations")

    if metrics:
        path = os.path.join(logs, metrics)
        key = f"{prefix}__design__instance__"
        row["cells"] = str(int(read_json(path, key + "count__stdcell")))
        row["macros"] = str(int(read_json(path, key + "count__macros")))
        row["area um2"] = f"{read_json(path, key + 'area'):.0f}"
        row["util %"] = f"{100 * read_json(path, key + 'utilization'):.1f}"
    row["run time"], row["peak MiB"] = step_times(logs, unmet)

    try:
        with open(os.path.join(results, "pnr_hash.txt")) as handle:
            run_hash, state = handle.read().split()
    except (OSError, ValueError):
        raise Missing(f"no hash stamp in {short(results)}") from None
    tree = unit_hash(unit, work)
    row["hash"] = f"{run_hash} {state}" + ("" if run_hash == tree else " stale")
    if run_hash != tree:
        unmet.append(f"stale, laid out from {run_hash} and the tree is {tree}")
    if state != "finished":
        unmet.append(f"the run is marked {state}")
    return row


def main():
    parser = argparse.ArgumentParser(description="Sign-off table of the layout units.")
    parser.add_argument("--work", required=True, help="flow work folder (WORK_HOME)")
    parser.add_argument("units", nargs="+", choices=sorted(CLOCKS))
    args = parser.parse_args()
    work = os.path.abspath(args.work)

    columns = ["unit", "stage", "setup WC", "setup BC", "hold WC", "hold BC", "recovery", "removal", "DRC",
               "cells", "macros", "area um2", "util %", "insertion WC", "insertion BC", "hold buffers",
               "run time", "peak MiB", "hash"]
    rows, notes = [], []
    for unit in args.units:
        unmet = []
        try:
            rows.append(unit_row(unit, work, unmet))
        except (Missing, HashError, OSError) as error:
            rows.append({"unit": unit})
            notes.append(f"{unit}: FAIL, {error}")
        if unmet:
            notes.append(f"{unit}: FAIL, sign-off not met: {'; '.join(unmet)}")

    table = [columns] + [[row.get(column, "?") for column in columns] for row in rows]
    widths = [max(len(line[index]) for line in table) for index in range(len(columns))]
    print("slacks and clock insertion (min-max at the flops) in ps, per clock as clk_core/clk_fabric,"
          " recovery and removal as the worst over both corners")
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    for note in notes:
        print(note)
    return 1 if notes else 0


if __name__ == "__main__":
    sys.exit(main())
