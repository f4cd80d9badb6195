#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
FINISH_METRICS = {
    "setup_tns": "finish__timing__setup__tns",
    "hold_tns": "finish__timing__hold__tns",
    "instances": "finish__design__instance__count",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
}
DRC_METRIC = "detailedroute__route__drc_errors"

# Lines of the sign-off text that syn/check.tcl writes after make pnr-UNIT
SLACK_LINE = re.compile(r"^(\S+)\s+(\d+) ps\s+(\S+)\s+(max|min)\s+worst slack\s+(-?\d+(?:\.\d+)?) ps$")
UNCONSTRAINED_LINE = re.compile(r"^(\S+)\s+(\S+)\s+(max|min)\s+no constrained path$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")
STEP_LOG = re.compile(r"^\d_\d*_?[\w.]*\.log$")


class ReportError(Exception):
    pass


def read_json(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing {path}")
    try:
        with open(path) as handle:
            return json.load(handle)
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from None


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"{path}: {key} is {value!r}, not a number")
    return value


# SLACK PER CORNER
def corner_slacks(path):
    """Worst setup and hold slack per corner over every clock group."""
    if not os.path.isfile(path):
        raise ReportError(f"missing sign-off text {path}")
    worst = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            slack = SLACK_LINE.match(line)
            unconstrained = UNCONSTRAINED_LINE.match(line)
            if slack:
                group, _, corner, delay, value = slack.groups()
                if corner not in CORNERS:
                    raise ReportError(f"{path}:{number}: unknown corner {corner}")
                key = (delay, corner)
                worst[key] = min(worst.get(key, float(value)), float(value))
            elif unconstrained:
                if unconstrained.group(1) != "asynchronous":
                    raise ReportError(f"{path}:{number}: clock group {unconstrained.group(1)} "
                                      "has no constrained path")
            elif "slack" in line or "constrained" in line:
                raise ReportError(f"{path}:{number}: cannot parse: {line}")
    for delay in ("max", "min"):
        for corner in CORNERS:
            if (delay, corner) not in worst:
                raise ReportError(f"{path}: no {delay} slack at {corner}")
    return worst


# RUN TIME
def run_seconds(log_dir):
    total = 0.0
    steps = 0
    for name in sorted(os.listdir(log_dir)):
        if name.endswith(".tmp.log"):
            raise ReportError(f"{log_dir}/{name}: step still running or stopped")
        if not STEP_LOG.match(name):
            continue
        with open(os.path.join(log_dir, name), errors="replace") as handle:
            lines = [line for line in handle if line.startswith("Elapsed time:")]
        if not lines:
            continue
        match = ELAPSED_LINE.match(lines[-1])
        if not match:
            raise ReportError(f"{log_dir}/{name}: cannot parse: {lines[-1].strip()}")
        hours, minutes, seconds = match.groups()
        total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        steps += 1
    if steps == 0:
        raise ReportError(f"{log_dir}: no step log with an elapsed time")
    return total


# ROUTER DRC
def drc_count(route_json, drc_report):
    metrics = read_json(route_json)
    count = metric(metrics, DRC_METRIC, route_json)
    if not os.path.isfile(drc_report):
        raise ReportError(f"missing {drc_report}")
    with open(drc_report, errors="replace") as handle:
        listed = sum(1 for line in handle if line.lstrip().startswith("violation type:"))
    if listed != count:
        raise ReportError(f"{drc_report} lists {listed} violations, {route_json} counts {count}")
    return int(count)


def unit_row(work, platform, design, unit):
    log_dir = os.path.join(work, "logs", platform, design, unit)
    report_dir = os.path.join(work, "reports", platform, design, unit)
    finish_json = os.path.join(log_dir, "6_report.json")
    if not os.path.isdir(log_dir):
        return "not run"
    if not os.path.isfile(finish_json):
        steps = sorted(name[:-len(".log")] for name in os.listdir(log_dir)
                       if STEP_LOG.match(name) or name.endswith(".tmp.log"))
        return f"not finished, last step {steps[-1] if steps else 'none'}"
    metrics = read_json(finish_json)
    row = {key: metric(metrics, name, finish_json) for key, name in FINISH_METRICS.items()}
    row["slack"] = corner_slacks(os.path.join(work, f"{unit}_final.txt"))
    row["drc"] = drc_count(os.path.join(log_dir, "5_2_route.json"),
                           os.path.join(report_dir, "5_route_drc.rpt"))
    row["seconds"] = run_seconds(log_dir)
    return row


def main():
    parser = argparse.ArgumentParser(description="Sign-off table of the layout units.")
    parser.add_argument("--work", required=True, help="flow work folder (WORK_HOME)")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="sbt", help="design nickname")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ("unit", "setup WC", "setup BC", "hold WC", "hold BC", "setup TNS", "hold TNS",
              "instances", "macros", "area um2", "util %", "DRC", "run time")
    print("slacks in ps, worst per corner over all clock groups, TNS over both corners")
    print("%-10s %9s %9s %9s %9s %10s %10s %10s %6s %10s %6s %5s %9s" % header)
    status = 0
    for unit in args.units:
        try:
            row = unit_row(args.work, args.platform, args.design, unit)
        except ReportError as error:
            print(f"{unit:<10} FAIL: {error}")
            status = 2
            continue
        if isinstance(row, str):
            print(f"{unit:<10} {row}")
            status = max(status, 1)
            continue
        slack = row["slack"]
        seconds = int(row["seconds"])
        print("%-10s %9.1f %9.1f %9.1f %9.1f %10.1f %10.1f %10d %6d %10.1f %6.1f %5d %3d:%02d:%02d" % (
            unit, slack[("max", "WC")], slack[("max", "BC")], slack[("min", "WC")],
            slack[("min", "BC")], row["setup_tns"], row["hold_tns"], row["instances"],
            row["macros"], row["area"], 100 * row["utilization"], row["drc"], seconds // 3600,
            seconds // 60 % 60, seconds % 60))
        unmet = [name for name, value in (("negative slack", min(slack.values()) < 0),
                                          ("router DRC violations", row["drc"] > 0)) if value]
        if unmet:
            print(f"{unit:<10} sign-off not met: {', '.join(unmet)}")
            status = max(status, 1)
    return status


if __name__ == "__main__":
    sys.exit(main())
