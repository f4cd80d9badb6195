#!/usr/bin/env python3
import argparse
import datetime
import json
import os
import re
import sys
import tempfile

from pnr_hash import HashError, unit_hash
from pnr_stage import LAYOUT, STAGE_METRICS, StageError, read_record, save

CORNERS = ("WC", "BC")
METRIC_PREFIX = {"place": "detailedplace", "cts": "cts",
                 "grt": "globalroute", "final": "finish"}
GRAY_BUSES = {"FIFO write pointer": "wr_ptr", "FIFO read pointer": "rd_ptr",
              "overflow count": "ovf", "trigger rings": "trig", "timestamp": "time",
              "overflow count port": "ovf_port"}

# Lines of the sign-off text of syn/check.tcl
WORST = re.compile(r"^(\S+)\s+(\d+|-) ps\s+(WC|BC)\s+(max|min)\s+worst slack\s+(-?\d+\.\d) ps$")
UNCONSTRAINED = re.compile(r"^(\S+)\s+(WC|BC)\s+(max|min)\s+no constrained path$")
TOTAL = re.compile(r"^total negative slack (WC|BC)\s+(max|min)\s+(-?\d+\.\d) ps$")
GRAY = re.compile(r"^  (\S.*?)\s+(?:(WC|BC)\s+worst slack\s+(-?\d+\.\d) ps"
                  r"|(WC|BC)\s+no constrained path|missing)$")
STEP = re.compile(r"^(\S+)\s+(?:(\d+\.\d) s\s+(\d+) MB( failed)?|unfinished|no time)$")


class ReportError(Exception):
    pass


def read_json(path):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, json.JSONDecodeError) as error:
        raise ReportError(f"{path}: {error}") from None


def number(metrics, key, path):
    value = metrics.get(key)
    if isinstance(value, bool) or not isinstance(value, (int, float)):
        raise ReportError(f"{path}: no number {key}")
    return value


# SIGN-OFF TEXT
def read_signoff(path):
    worst, total, gray, routed = {}, {}, {}, None
    section = "slack"
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number_, line in enumerate(lines[2:], 3):
        if line == "gray bus maximum delays":
            section = "gray"
        elif section == "gray" and line.startswith("  "):
            match = GRAY.match(line)
            if not match or match.group(1) not in GRAY_BUSES:
                raise ReportError(f"{path}:{number_}: cannot parse: {line}")
            bus = GRAY_BUSES[match.group(1)]
            value = float(match.group(3)) if match.group(3) else None
            if value is None or gray.get(bus, 0.0) is None:
                gray[bus] = None
            else:
                gray[bus] = min(gray.get(bus, value), value)
        elif WORST.match(line):
            _, _, corner, delay, value = WORST.match(line).groups()
            worst[(delay, corner)] = min(worst.get((delay, corner), float(value)), float(value))
        elif TOTAL.match(line):
            corner, delay, value = TOTAL.match(line).groups()
            total[(delay, corner)] = float(value)
        elif UNCONSTRAINED.match(line) and UNCONSTRAINED.match(line).group(1) != "asynchronous":
            raise ReportError(f"{path}:{number_}: {line}")
        elif line in ("every net routed", "unrouted nets", "not routed at this stage, so no router "
                      "DRC or routing check"):
            routed = line
        elif "slack" in line or "constrained" in line:
            raise ReportError(f"{path}:{number_}: cannot parse: {line}")
    for delay in ("max", "min"):
        for corner in CORNERS:
            for table, what in ((worst, "worst"), (total, "total negative")):
                if (delay, corner) not in table:
                    raise ReportError(f"{path}: no {what} {delay} slack at {corner}")
    if section != "gray":
        raise ReportError(f"{path}: no gray bus section")
    if routed is None:
        raise ReportError(f"{path}: no routing section")
    return worst, total, gray, routed


# ONE SAVED SET
def read_set(folder, record):
    stage = record["stage"]
    metrics_path = os.path.join(folder, "metrics", STAGE_METRICS[stage])
    metrics = read_json(metrics_path)
    prefix = METRIC_PREFIX[stage] + "__design__instance__"
    row = {key: number(metrics, prefix + name, metrics_path) for key, name in (
        ("cells", "count__stdcell"), ("macros", "count__macros"), ("area", "area"),
        ("utilization", "utilization"))}
    row["worst"], row["total"], row["gray"], row["routed"] = read_signoff(
        os.path.join(folder, "signoff.txt"))

    row["drc"] = None
    if stage == "final":
        route_path = os.path.join(folder, "metrics", "5_2_route.json")
        count = number(read_json(route_path), "detailedroute__route__drc_errors", route_path)
        with open(os.path.join(folder, "5_route_drc.rpt"), errors="replace") as handle:
            listed = sum(1 for line in handle if line.lstrip().startswith("violation type:"))
        if listed != count:
            raise ReportError(f"{folder}: DRC report lists {listed}, route metrics count {count}")
        row["drc"] = int(count)

    seconds, peak, unfinished, failed = 0.0, 0, [], []
    with open(os.path.join(folder, "steps.txt")) as handle:
        for line in handle.read().splitlines()[2:]:
            match = STEP.match(line)
            if not match:
                raise ReportError(f"{folder}/steps.txt: cannot parse: {line}")
            if match.group(2):
                seconds += float(match.group(2))
                peak = max(peak, int(match.group(3)))
                if match.group(4):
                    failed.append(match.group(1))
            elif line.endswith("unfinished"):
                unfinished.append(match.group(1))
    row["seconds"], row["peak"] = seconds, peak
    row["unfinished"], row["failed"] = unfinished, failed
    return row


# SOURCE OF EACH ROW
def unit_row(name, work, scratch):
    """The committed set, or the build folder's results where its sign-off
    text is newer than the set."""
    folder = os.path.join(LAYOUT, name)
    record = read_record(folder)
    build_text = os.path.join(work, f"{name}_final.txt")
    if os.path.isfile(build_text):
        built = datetime.datetime.fromtimestamp(os.path.getmtime(build_text), datetime.timezone.utc)
        saved = None if record is None else datetime.datetime.strptime(
            record["date"], "%Y-%m-%dT%H:%M:%SZ").replace(tzinfo=datetime.timezone.utc)
        if saved is None or built > saved:
            folder = os.path.join(scratch, name)
            save(name, "final", work, folder, strict=False)
            record = dict(read_record(folder), source="build folder")
    if record is None:
        raise ReportError(f"no saved set in syn/layout/{name} and no final sign-off text in the "
                          "build folder")
    record.setdefault("source", "saved")
    return record, read_set(folder, record)


def slack_pair(row, delay, corner):
    return f"{row['worst'][(delay, corner)]:.1f}/{row['total'][(delay, corner)]:.1f}"


def main():
    parser = argparse.ArgumentParser(description="Sign-off table of the layout units.")
    parser.add_argument("--work", required=True, help="flow work folder (WORK_HOME)")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    work = os.path.abspath(args.work)

    header = ["unit", "nickname", "stage", "setup WC", "setup BC", "hold WC", "hold BC",
              "gray bus max delay", "cells", "macros", "area um2", "util %", "DRC", "run time",
              "peak MB", "hash", "source"]
    table, notes, status = [header], [], 0
    with tempfile.TemporaryDirectory() as scratch:
        for name in args.units:
            try:
                record, row = unit_row(name, work, scratch)
                tree = unit_hash(name, work)
            except (ReportError, StageError, HashError, OSError, KeyError, ValueError) as error:
                notes.append(f"{name}: FAIL, {error}")
                status = 2
                continue
            gray = " ".join(f"{bus}={'missing' if value is None else f'{value:.1f}'}"
                            for bus, value in sorted(row["gray"].items()))
            seconds = int(row["seconds"])
            table.append([
                name, record.get("nickname", "?"), record["stage"],
                slack_pair(row, "max", "WC"), slack_pair(row, "max", "BC"),
                slack_pair(row, "min", "WC"), slack_pair(row, "min", "BC"), gray or "-",
                str(row["cells"]), str(row["macros"]), f"{row['area']:.1f}",
                f"{100 * row['utilization']:.1f}", "-" if row["drc"] is None else str(row["drc"]),
                f"{seconds // 3600}:{seconds // 60 % 60:02d}:{seconds % 60:02d}", str(row["peak"]),
                record["hash"] + ("" if record["hash"] == tree else " stale"), record["source"]])
            unmet = []
            if min(row["worst"].values()) < 0:
                unmet.append("negative slack")
            if any(value is None or value < 0 for value in row["gray"].values()):
                unmet.append("a gray bus check missing or negative")
            if row["drc"]:
                unmet.append(f"{row['drc']} router DRC violations")
            if record["stage"] != "final" or row["routed"] != "every net routed":
                unmet.append(f"stopped at {record['stage']}, {row['routed']}")
            if row["unfinished"]:
                unmet.append(f"unfinished step {' '.join(row['unfinished'])}")
            if row["failed"]:
                unmet.append(f"failed step {' '.join(row['failed'])}")
            if record["hash"] != tree:
                unmet.append(f"stale, the tree's hash is {tree}")
            if unmet:
                notes.append(f"{name}: sign-off not met, {'; '.join(unmet)}")
                status = max(status, 1)
            empty = record.get("empty block cells", "none")
            if empty != "none":
                notes.append(f"{name}: the GDS leaves the cells of {empty} empty, because only "
                             "their abstracts were in the build folder")

    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    print("slacks in ps as worst/total negative, gray bus slacks worst over both corners")
    for line in table:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    for note in notes:
        print(note)
    return status


if __name__ == "__main__":
    sys.exit(main())
