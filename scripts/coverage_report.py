#!/usr/bin/env python3
import argparse
import csv
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def parse_points(path):
    """Return {(file, line, column, type, comment): count}, taking the best instance of each point."""
    points = {}
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, start=1):
            if text.startswith("#") or not text.strip():
                continue
            match = POINT.match(text)
            if not match:
                sys.exit("%s:%d: unparsed coverage line" % (path, number))
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    name, value = item.split("\x02", 1)
                    fields[name] = value
            source = fields.get("f", "")
            if os.path.isabs(source):
                source = os.path.relpath(source, ROOT)
            key = (source, int(fields.get("l", "0")), fields.get("n", ""), fields.get("t", ""), fields.get("o", ""))
            points[key] = max(points.get(key, 0), int(match.group(2)))
    return points


def read_waivers(path):
    waivers = []
    with open(path, newline="") as handle:
        for row in csv.DictReader(line for line in handle if not line.startswith("#")):
            if not row.get("reason", "").strip():
                sys.exit("%s: waiver of %s:%s has no reason" % (path, row.get("file"), row.get("lines")))
            first, _, last = row["lines"].partition("-")
            waivers.append((row["file"], int(first), int(last or first), row["type"]))
    return waivers


def waived(waivers, source, line, kind):
    return any(source == file and first <= line <= last and kind in (types, "all")
               for file, first, last, types in waivers)


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point summary of merged Verilator coverage.")
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--root", default="rtl/", help="source folder that the percentages cover")
    parser.add_argument("--exclude", action="append", default=[], help="source folder left out, with its reason")
    parser.add_argument("--min", type=float, default=90.0, help="lowest passing line and branch percentage")
    parser.add_argument("--waivers", help="CSV of file, lines, type (line, branch, user or all) and reason")
    args = parser.parse_args()

    points = parse_points(args.data)
    waivers = read_waivers(args.waivers) if args.waivers else []

    # SOURCE POINTS
    totals = {}
    excluded = 0
    for (source, line, _, kind, _), count in points.items():
        if not source.startswith(args.root) or kind not in ("line", "branch"):
            continue
        if any(source.startswith(folder) for folder in args.exclude):
            continue
        if waived(waivers, source, line, kind):
            excluded += 1
            continue
        entry = totals.setdefault(source, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        entry[kind][0] += 1 if count else 0

    if not totals:
        sys.exit("no line or branch coverage points under %s in %s" % (args.root, args.data))

    print("%-44s %18s %18s" % ("file", "lines", "branches"))
    sums = {"line": [0, 0], "branch": [0, 0]}
    for source in sorted(totals):
        cells = []
        for kind in ("line", "branch"):
            hit, total = totals[source][kind]
            sums[kind][0] += hit
            sums[kind][1] += total
            cells.append("%6d/%-6d %3.0f%%" % (hit, total, 100.0 * hit / total) if total else "%18s" % "-")
        print("%-44s %s %s" % (source, cells[0], cells[1]))

    failed = False
    for kind in ("line", "branch"):
        hit, total = sums[kind]
        percent = 100.0 * hit / total if total else 0.0
        verdict = "pass" if total and percent >= args.min else "FAIL"
        failed |= verdict == "FAIL"
        print("%s coverage of %s: %d of %d points, %.1f%% (target %.0f%%) %s"
              % (kind, args.root, hit, total, percent, args.min, verdict))
    print("waived points: %d" % excluded)
    for folder in args.exclude:
        print("left out: %s" % folder)

    # COVER POINTS
    user = [(key, count) for key, count in points.items() if key[3] == "user"]
    missed = [key for key, count in user if not count and not waived(waivers, key[0], key[1], "user")]
    print("cover points: %d, missed %d" % (len(user), len(missed)))
    for source, line, _, _, comment in sorted(missed):
        print("  missed %s:%d %s" % (source, line, comment))
    failed |= bool(missed)

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
