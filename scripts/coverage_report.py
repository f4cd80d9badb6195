#!/usr/bin/env python3
import argparse
import csv
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")
WAIVER_TYPES = ("line", "branch", "user", "all")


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
            if not fields.get("f") or not fields.get("t"):
                sys.exit("%s:%d: coverage point without a file or a type" % (path, number))
            source = fields["f"]
            if os.path.isabs(source):
                source = os.path.relpath(source, ROOT)
            key = (source, int(fields.get("l", "0")), fields.get("n", ""), fields["t"], fields.get("o", ""))
            points[key] = max(points.get(key, 0), int(match.group(2)))
    return points


def read_waivers(path):
    waivers = []
    with open(path, newline="") as handle:
        rows = csv.DictReader(line for line in handle if not line.startswith("#"))
        for number, row in enumerate(rows, start=2):
            if not all(row.get(name) for name in ("file", "lines", "type")):
                sys.exit("%s: row %d needs file, lines and type" % (path, number))
            if not (row.get("reason") or "").strip():
                sys.exit("%s: waiver of %s:%s has no reason" % (path, row["file"], row["lines"]))
            if row["type"] not in WAIVER_TYPES:
                sys.exit("%s: waiver of %s:%s has unknown type %s" % (path, row["file"], row["lines"], row["type"]))
            first, _, last = row["lines"].partition("-")
            try:
                span = (1, sys.maxsize) if row["lines"] == "all" else (int(first), int(last or first))
            except ValueError:
                sys.exit("%s: waiver of %s has bad lines %s" % (path, row["file"], row["lines"]))
            waivers.append({"file": row["file"], "first": span[0], "last": span[1], "type": row["type"], "used": 0})
    return waivers


def waived(waivers, source, line, kind):
    hit = False
    for waiver in waivers:
        # A file name that ends in a slash waives the whole folder.
        same_file = source.startswith(waiver["file"]) if waiver["file"].endswith("/") else source == waiver["file"]
        if (same_file and waiver["first"] <= line <= waiver["last"]
                and waiver["type"] in (kind, "all")):
            waiver["used"] += 1
            hit = True
    return hit


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point summary of merged Verilator coverage.")
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--root", default="rtl/", help="source folder that the percentages cover")
    parser.add_argument("--min", type=float, default=90.0, help="lowest passing line and branch percentage")
    parser.add_argument("--waivers", help="CSV of file or folder/, lines (n, n-m or all), type (line, branch, user or all) and reason")
    parser.add_argument("--require-from", action="append", default=[],
                        help="checker source whose labelled cover points must all be present in the data")
    args = parser.parse_args()

    points = parse_points(args.data)
    waivers = read_waivers(args.waivers) if args.waivers else []

    # SOURCE POINTS
    totals = {}
    waived_count = {"line": 0, "branch": 0, "user": 0}
    for (source, line, _, kind, _), count in points.items():
        if not source.startswith(args.root) or kind not in ("line", "branch"):
            continue
        if waived(waivers, source, line, kind):
            waived_count[kind] += 1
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
    print("waived points: %d lines, %d branches" % (waived_count["line"], waived_count["branch"]))

    # COVER POINTS
    user = sorted((key, count) for key, count in points.items() if key[3] == "user")
    if not user:
        print("cover points: none in %s FAIL" % args.data)
        failed = True
    missed = 0
    for (source, line, _, _, name), count in user:
        if count:
            verdict = "hit"
        elif waived(waivers, source, line, "user"):
            verdict = "waived"
        else:
            verdict = "MISSED"
            missed += 1
        print("  %-7s %8d  %s:%d %s" % (verdict, count, source, line, name))
    print("cover points: %d, missed %d" % (len(user), missed))
    failed |= bool(missed)

    # A checker left out of the build would take its points with it, so the
    # labels of each required checker must all be found.
    for checker in args.require_from:
        with open(checker) as handle:
            text = handle.read()
        names = [match.group(1) for match in re.finditer(r"^\s*(\w+)\s*:\s*\n?\s*cover\s+property", text, re.M)]
        if not names:
            print("required cover points: none labelled in %s FAIL" % checker)
            failed = True
        for name in names:
            if not any(point[4] == name or point[4].endswith("." + name) for point, _ in user):
                print("  ABSENT  %s from %s" % (name, checker))
                failed = True
        print("required cover points of %s: %d" % (checker, len(names)))

    # A waiver that matches nothing has outlived its line, so it fails too.
    for waiver in waivers:
        if not waiver["used"]:
            print("stale waiver: %s:%d-%d %s matches no point" % (waiver["file"], waiver["first"], waiver["last"],
                                                                   waiver["type"]))
            failed = True

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
