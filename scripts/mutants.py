#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import glob
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
BUILD = os.path.normpath(os.path.join(ROOT, os.environ.get("BUILD_DIR") or "build"))
WORK = os.path.join(BUILD, "mutants")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "status", "note"]
TABLE_COMMENT = ("# Deliberate test bugs, drawn by scripts/mutants.py draw, with the status and note of each row"
                 " set from its runs. Each row is applied only to a copy of rtl/ in the build folder.")
ACCEPTED = ("equivalent", "waived")
TIMEOUT_FACTOR, TIMEOUT_MIN, BASELINE_TIMEOUT = 4.0, 600.0, 1800.0  # seconds

# The programs and tools always go to build/ (dv/progs.mk), and the retire
# traces to the checkout's build folder. None depends on the RTL, so every
# copy links them.
SHARED_BUILD = ((os.path.join(ROOT, "build", "prog"), "prog"), (os.path.join(ROOT, "build", "tools"), "tools"),
                (os.path.join(BUILD, "tb", "retire"), "tb/retire"))
BUILD_ERROR = re.compile(r"^%Error: Exiting due to|^%Error(-\w+)?: [^\s:]+:\d+:\d+: "
                         r"|^\S+:\d+: syntax error|I give up\.", re.MULTILINE)

# OPERATORS
# The order is fixed, because a row's operator is picked by its index.
OPERATORS = ["eq_to_ne", "ne_to_eq", "and_to_or", "or_to_and", "xor_to_or", "add_to_sub", "sub_to_add",
             "lt_to_le", "le_to_lt", "gt_to_ge", "ge_to_gt", "shift_swap", "invert_condition", "drop_not",
             "constant_off_by_one", "drop_reset_assignment"]
SWAPS = {
    "eq_to_ne": [(" == ", " != ")],
    "ne_to_eq": [(" != ", " == ")],
    "and_to_or": [(" && ", " || "), (" & ", " | ")],
    "or_to_and": [(" || ", " && "), (" | ", " & ")],
    "xor_to_or": [(" ^ ", " | ")],
    "add_to_sub": [(" + ", " - ")],
    "sub_to_add": [(" - ", " + ")],
    "lt_to_le": [(" < ", " <= ")],
    "gt_to_ge": [(" > ", " >= ")],
    "ge_to_gt": [(" >= ", " > ")],
    "shift_swap": [(" << ", " >> "), (" >> ", " << ")],
}
CONTROL_WORDS = set("valid ready enable en state stall flush full empty req grant ack busy idle credit credits "
                    "sel start stop wrap err error drop mark clear restart last first done pending hold push pop "
                    "hit miss admit accept issue fire load we wen ren ce kill".split())
DECLARATION = re.compile(r"^(module|endmodule|input|output|inout|reg|integer|genvar|localparam|parameter|"
                         r"function|endfunction|task|endtask|generate|endgenerate|begin|end|endcase|else|"
                         r"default|initial|always|`)\b")
SKIP_TEXT = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop)|\bassert\b|verilator|synopsys")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)")
ASSIGN_LHS = re.compile(r"^(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)"
                        r"(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)")


def in_range_select(code, position):
    # Bounds of a part select set a width, so a fault there only breaks the build.
    opened = code.rfind("[", 0, position)
    if opened < 0 or code.rfind("]", 0, position) > opened:
        return False
    closed = code.find("]", position)
    return closed >= 0 and ":" in code[opened:closed]


def operator_sites(operator, code, in_reset):
    """(start, end, replacement) edits that the operator can make in code."""
    if operator in SWAPS:
        return [(match.start(), match.end(), new) for old, new in SWAPS[operator]
                for match in re.finditer(re.escape(old), code) if not in_range_select(code, match.start())]
    if operator == "le_to_lt":
        # The first <= outside parentheses is a nonblocking assignment.
        return [(match.start(), match.end(), " < ") for match in re.finditer(r" <= ", code)
                if code.count("(", 0, match.start()) != code.count(")", 0, match.start())]
    if operator == "invert_condition":
        match, depth = re.search(r"\bif\s*\(", code), 0
        for index in range(match.end() - 1, len(code)) if match else ():
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                condition = code[match.end():index]
                return [] if "rst" in condition else [(match.end(), index, "!(" + condition + ")")]
        return []
    if operator == "drop_not":
        return [(match.start(), match.end(), "") for match in re.finditer(r"!(?!=)(?=[A-Za-z_(])", code)
                if not re.match(r"\w*rst", code[match.end():])]
    if operator == "constant_off_by_one":
        sites = []
        for match in re.finditer(r"\b(\d+)'d(\d+)\b", code):
            width, value = int(match.group(1)), int(match.group(2))
            sites.append((match.start(), match.end(),
                          "%d'd%d" % (width, value + 1 if value + 1 < (1 << width) else value - 1)))
        for match in re.finditer(r"\b1'b([01])\b", code):
            sites.append((match.start(), match.end(), "1'b%d" % (1 - int(match.group(1)))))
        return sites
    return [(0, len(code), "")] if in_reset and ASSIGN_LHS.match(code.strip()) else []


def stable_index(count, *parts):
    digest = hashlib.sha256("\0".join(str(part) for part in parts).encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def line_class(code):
    match = ASSIGN_LHS.match(code.strip())
    name = match.group(1).lower() if match else ""
    control = set(name.split("_")) & CONTROL_WORDS or "state" in name or re.search(r"\b(if|case|casez|casex)\b", code)
    return "control" if control else "data"


def candidate_lines(path):
    """(line number, text, code, in_reset) of the lines that may carry a fault."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    in_comment, reset_depth = False, None
    for number, text in enumerate(lines, start=1):
        raw = text
        if in_comment:
            if "*/" not in raw:
                continue
            raw, in_comment = raw[raw.index("*/") + 2:], False
        raw = re.sub(r"/\*.*?\*/", "", raw)
        if "/*" in raw:
            raw, in_comment = raw[:raw.index("/*")], True
        code = raw.split("//", 1)[0]
        stripped = code.strip()

        # reset branch
        in_reset = reset_depth is not None
        if in_reset:
            for keyword in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if keyword == "begin" else -1
                if reset_depth == 0:
                    reset_depth = None
                    break
        if RESET_IF.search(code) and re.search(r"\bbegin\b", code):
            reset_depth = 1

        # A changed loop header hangs elaboration instead of making a logic fault.
        if (not stripped or SKIP_TEXT.search(text) or "/*" in text or "*/" in text
                or (DECLARATION.match(stripped) and "=" not in stripped)
                or re.match(r"^(localparam|parameter|input|output|inout)\b|^for\s*\(", stripped)):
            continue
        yield number, text.strip(), code, in_reset


# TABLE
def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(line for line in handle if not line.startswith("#")))


def write_rows(stream, rows):
    writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    writer.writerows({key: row.get(key, "") for key in COLUMNS} for row in rows)


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        handle.write(TABLE_COMMENT + "\n")
        write_rows(handle, rows)


def locate(row):
    """The row's line number now, the nearest match of its old text, or None when it is gone."""
    path = os.path.join(ROOT, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = [text.strip() for text in handle.read().split("\n")]
    recorded = int(row["line"])
    if 0 < recorded <= len(lines) and lines[recorded - 1] == row["old"]:
        return recorded
    matches = [index + 1 for index, text in enumerate(lines) if text == row["old"]]
    return min(matches, key=lambda number: abs(number - recorded)) if matches else None


def write_mutant(source, target, row, line):
    with open(source) as handle:
        lines = handle.read().split("\n")
    original = lines[line - 1]
    lines[line - 1] = original[:len(original) - len(original.lstrip())] + row["new"] if row["new"] else ""
    with open(target, "w") as handle:
        handle.write("\n".join(lines))


# DRAW
def changed_lines(revision, path):
    """Line numbers of path that git diff shows added or changed since revision."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "--no-ext-diff", "-U0", revision, "--", path],
                          capture_output=True, text=True)
    if diff.returncode:
        sys.exit("draw: git diff against %s failed: %s" % (revision, diff.stderr.strip()))
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff.stdout, re.MULTILINE):
        start = int(match.group(1))
        lines.update(range(start, start + int(match.group(2) or 1)))
    return lines


def command_draw(args):
    rows = read_table(args.table)
    files = sorted({os.path.relpath(path, ROOT) for pattern in args.files
                    for path in glob.glob(os.path.join(ROOT, pattern)) if path.endswith(".v")})
    if not files:
        sys.exit("draw: no RTL file matches %s" % " ".join(args.files))
    taken = {(row["file"], row["old"]) for row in rows}
    candidates = {"control": {}, "data": {}}
    for path in files:
        changed = changed_lines(args.changed_since, path) if args.changed_since else None
        for number, text, code, in_reset in candidate_lines(path):
            if changed is not None and number not in changed:
                continue
            body = code.strip()
            edits = {operator: sites for operator in OPERATORS
                     if (sites := operator_sites(operator, body, in_reset))}
            if edits and (path, text) not in taken:
                candidates[line_class(code)][(path, number)] = (text, body, edits)

    # Half the rows from each class, the other class making up a shortfall.
    control, data = (args.count + 1) // 2, args.count // 2
    have_control, have_data = len(candidates["control"]), len(candidates["data"])
    if have_control < control:
        control, data = have_control, data + control - have_control
    if have_data < data:
        control, data = min(have_control, control + data - have_data), have_data
    if control + data < args.count:
        print("draw: only %d candidate lines for %d rows" % (control + data, args.count))

    # shuf picks the lines from a random source made from the seed and unit.
    work = os.path.join(WORK, "draw")
    os.makedirs(work, exist_ok=True)
    source = os.path.join(work, "random_%s_%s.bin" % (args.unit, args.seed))
    with open(source, "wb") as handle:
        for counter in range((1 << 20) // 32):
            handle.write(hashlib.sha256(("%s:%s:%d" % (args.seed, args.unit, counter)).encode()).digest())
    number = max([int(row["id"][1:]) for row in rows if re.match(r"^M\d+$", row["id"])], default=0) + 1
    added = []
    for kind, count in (("control", control), ("data", data)):
        keys = sorted(candidates[kind])
        if count <= 0 or not keys:
            continue
        listing = os.path.join(work, "%s_%s.txt" % (args.unit, kind))
        with open(listing, "w") as handle:
            handle.write("".join("%s:%d\n" % key for key in keys))
        picked = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source, listing],
                                check=True, capture_output=True, text=True).stdout.split()
        for key in picked:
            path, line = key.rsplit(":", 1)
            text, body, edits = candidates[kind][(path, int(line))]
            operator = list(edits)[stable_index(len(edits), args.seed, path, text, "operator")]
            sites = edits[operator]
            start, end, replacement = sites[stable_index(len(sites), args.seed, path, text, "site")]
            new = "" if operator == "drop_reset_assignment" else \
                text.replace(body, body[:start] + replacement + body[end:], 1)
            added.append({"id": "M%03d" % number, "unit": args.unit, "file": path, "line": line, "old": text,
                          "new": new, "operator": operator, "class": kind, "test": args.test, "status": "new"})
            number += 1
    write_table(args.table, rows + added)
    print("draw: %d rows added to %s" % (len(added), args.table))
    write_rows(sys.stdout, added)
    return 0


# RUN
class JobSlots:
    """Slots of the calling make's job server. The script holds one slot of
    its own, and every further job takes one from make."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        self.own = threading.Lock()
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        try:
            if match and match.group(1).startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(match.group(1)[5:], os.O_RDWR)
            elif match:
                self.read_fd, self.write_fd = (int(fd) for fd in match.group(1).split(","))
                os.fstat(self.read_fd)
                os.fstat(self.write_fd)
        except (OSError, ValueError) as error:
            print("run: job server %s not usable (%s), so --jobs alone sets the count" % (match.group(1), error))
            self.read_fd = self.write_fd = None

    def take(self):
        if self.read_fd is None or self.own.acquire(blocking=False):
            return None
        token = b""
        while not token:
            token = os.read(self.read_fd, 1)
        return token

    def give(self, token):
        if token:
            os.write(self.write_fd, token)
        elif self.read_fd is not None:
            self.own.release()


def make_copy(folder, row=None, line=None):
    """A copy of rtl/, with every other top-level entry linked, that builds in its own build/."""
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, "build"))
    skipped = {"rtl", "build", ".git", os.path.relpath(BUILD, ROOT).split(os.sep)[0]}
    for entry in sorted(set(os.listdir(ROOT)) - skipped):
        os.symlink(os.path.join(ROOT, entry), os.path.join(folder, entry))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"), symlinks=True)
    for shared, name in SHARED_BUILD:
        if os.path.isdir(shared):
            os.makedirs(os.path.dirname(os.path.join(folder, "build", name)), exist_ok=True)
            os.symlink(shared, os.path.join(folder, "build", name))
    if row:
        write_mutant(os.path.join(folder, row["file"]), os.path.join(folder, row["file"]), row, line)


def run_test(folder, test, timeout, log_path, make_args):
    """Exit status of the test, or None after the wall-clock limit, and its processor time."""
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    environment["BUILD_DIR"] = "build"
    command = ["make", "--no-print-directory", "-C", folder, *test.split(), *make_args]
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
    expired = []
    timer = threading.Timer(timeout, lambda: expired.append(os.killpg(process.pid, signal.SIGKILL)))
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    return None if expired else process.returncode, usage.ru_utime + usage.ru_stime


def bench_written(folder, since):
    """Whether the copy's build wrote an executable, which a failed compile or link does not."""
    return any(os.path.isfile(path) and os.access(path, os.X_OK) and os.path.getmtime(path) >= since
               for parent, _, names in os.walk(os.path.join(folder, "build"))
               for path in (os.path.join(parent, name) for name in names))


def command_run(args):
    rows = read_table(args.table)
    selected = [row for row in rows if not args.id or row["id"] in args.id]
    if not selected:
        print("run: no mutant selected from %s" % args.table, file=sys.stderr)
        return 1
    problems = ["%s is %s without a reason in note" % (row["id"], row["status"])
                for row in rows if row["status"] in ACCEPTED and not row["note"]]
    waived = sum(row["status"] == "waived" for row in rows)
    problems += ["%d rows are waived, at most 2 may be" % waived] if waived > 2 else []
    for problem in problems:
        print("table: " + problem)
    logs = os.path.join(WORK, "logs")
    os.makedirs(logs, exist_ok=True)
    slots, lock, futures = JobSlots(), threading.Lock(), []
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    budgets, failed, results = {}, set(), {}

    def launch(job, value):
        def on_slot():
            token = slots.take()
            try:
                job(value)
            except Exception as error:
                print("run: %s" % error, flush=True)
            finally:
                slots.give(token)
        futures.append(pool.submit(on_slot))

    def settle(test, seconds, origin, error=None, log_path=None):
        if error:
            failed.add(test)
            print("baseline %-32s FAIL (%s), see %s" % (test, error, os.path.relpath(log_path, ROOT)), flush=True)
        else:
            budgets[test] = max(TIMEOUT_MIN, TIMEOUT_FACTOR * seconds)
            print("baseline %-32s pass in %.0f s%s, mutant time-out %.0f s" % (
                test, seconds, origin, budgets[test]), flush=True)

    def mutant(row):
        start, line, cpu = time.time(), locate(row), 0.0
        if row["test"] in failed:
            status = "no-baseline"
        elif line is None:
            status = "gone"
        else:
            folder, log_path = os.path.join(WORK, row["id"]), os.path.join(logs, row["id"] + ".log")
            make_copy(folder, row, line)
            code, cpu = run_test(folder, row["test"], budgets[row["test"]], log_path, args.make_args)
            with open(log_path, errors="replace") as handle:
                built = not BUILD_ERROR.search(handle.read()) and bench_written(folder, start)
            status = "timeout" if code is None else "survived" if code == 0 else "killed" if built \
                else "build-error"
            shutil.rmtree(folder)
        print("%-5s %-8s %-22s %-12s %5.0f s %5.0f s cpu  %s:%s" % (
            row["id"], row["unit"], row["operator"], status, time.time() - start, cpu, row["file"],
            line or row["line"]), flush=True)
        results[row["id"]] = (status, line, time.time() - start, cpu)

    # Tests that start with the same make target share one unchanged copy.
    # The first builds the bench there and the others then run side by side.
    # Each test queues its mutants once its own result is known.
    def baselines(chain):
        folder = os.path.join(WORK, "baseline_" + re.sub(r"\W+", "_", chain[0].split()[0]))
        users = [len(chain)]

        def baseline(test):
            log_path = os.path.join(logs, "baseline_%s.log" % re.sub(r"\W+", "_", test))
            start, code = time.time(), "error"
            try:
                code, _ = run_test(folder, test, BASELINE_TIMEOUT, log_path, args.make_args)
            finally:
                error = None if code == 0 else "time-out" if code is None else "exit %s" % code
                settle(test, time.time() - start, "", error, log_path)
                for row in selected:
                    if row["test"] == test:
                        launch(mutant, row)
                with lock:
                    users[0] -= 1
                    if users[0] == 0:
                        shutil.rmtree(folder, ignore_errors=True)

        make_copy(folder)
        baseline(chain[0])
        for test in chain[1:]:
            launch(baseline, test)

    # A test that the calling make has just run on the checkout left
    # NAME.pass with its seconds, or NAME.fail, and needs no unchanged copy.
    # Top-level baselines start first, and then the mutants of the slowest
    # shared tests.
    chains = {}
    for test in sorted({row["test"] for row in selected}):
        result = os.path.join(args.baseline_results or "", re.sub(r"\W+", "_", test))
        if args.baseline_results and os.path.exists(result + ".pass"):
            with open(result + ".pass") as handle:
                settle(test, float(handle.read().split()[0]), " (shared)")
        elif args.baseline_results and os.path.exists(result + ".fail"):
            settle(test, 0, "", "shared", result + ".fail")
        else:
            chains.setdefault(test.split()[0], []).append(test)
    for target in sorted(chains, key=lambda target: (not target.startswith("tb"), target)):
        launch(baselines, sorted(chains[target], key=lambda test: -sum(row["test"] == test for row in selected)))
    own = [test for chain in chains.values() for test in chain]
    for row in sorted(selected, key=lambda row: -budgets.get(row["test"], 0)):
        if row["test"] not in own:
            launch(mutant, row)

    # Only a running job launches another, so no job can start once every listed one is done.
    while not all(future.done() for future in futures):
        concurrent.futures.wait(list(futures))
    pool.shutdown()

    # REPORT
    # A row that the table lists as a survivor, or as equivalent or waived,
    # fails the run when its result changes, a kill included, because a
    # killed row is then neither equivalent nor waived. Any other row fails
    # it unless it is killed.
    kinds = {}
    with open(os.path.join(WORK, "results.csv"), "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "test", "result", "seconds", "cpu", "line"])
        for row in selected:
            status, line, seconds, cpu = results.setdefault(row["id"], ("error", None, 0.0, 0.0))
            writer.writerow([row["id"], row["unit"], row["test"], status, "%.0f" % seconds, "%.0f" % cpu, line or ""])
            known = status == "survived" and row["status"] in ACCEPTED + ("survived",)
            killed = status == "killed" and row["status"] not in ACCEPTED + ("survived",)
            kinds[row["id"]] = row["status"] if known else "killed" if killed else "other"
            if known and row["status"] == "survived":
                print("known survivor %s (%s), listed in the known issues" % (row["id"], row["unit"]))
            elif kinds[row["id"]] == "other":
                print("not accepted %s (%s): %s, the table says %s" % (row["id"], row["unit"], status, row["status"]))
    counts = [list(kinds.values()).count(name) for name in ("killed", "equivalent", "waived", "survived", "other")]
    print("mutants: %d rows, %d killed, %d equivalent, %d waived, %d survived, %d other" % (len(selected), *counts))
    if args.record:
        for row in selected:
            status, line = results[row["id"]][:2]
            row["line"] = str(line) if line else row["line"]
            if status != "no-baseline" and not (status == "survived" and row["status"] in ACCEPTED):
                row["status"] = status
        write_table(args.table, rows)
    return 1 if counts[-1] or problems else 0


def command_prune(args):
    kept = []
    for row in read_table(args.table):
        gone = locate(row) is None
        if gone or row["status"] == "build-error":
            print("prune: %s leaves the table (%s)" % (row["id"], "line gone" if gone else "does not build"))
        else:
            kept.append(row)
    write_table(args.table, kept)
    return 0


def command_apply(args):
    rows = [row for row in read_table(args.table) if row["id"] == args.id]
    if not rows:
        sys.exit("apply: no row %s in %s" % (args.id, args.table))
    line = locate(rows[0])
    if line is None:
        sys.exit("apply: the line of %s is gone from %s" % (args.id, rows[0]["file"]))
    os.makedirs(args.out, exist_ok=True)
    target = os.path.join(args.out, os.path.basename(rows[0]["file"]))
    write_mutant(os.path.join(ROOT, rows[0]["file"]), target, rows[0], line)
    print("apply: %s at %s:%d written to %s" % (args.id, rows[0]["file"], line, target))
    return 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL fault table and runner.")
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--table", default="dv/mutants/mutants.csv")
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", parents=[common], help="append rows drawn with shuf")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--files", nargs="+", required=True, help="RTL file globs of the unit")
    draw.add_argument("--test", required=True, help="make target and variables that catch the fault")
    draw.add_argument("--seed", default="1")
    draw.add_argument("--changed-since", metavar="REV", help="only lines added or changed since git revision REV")

    run = commands.add_parser("run", parents=[common], help="apply each row to a copy and run its test")
    run.add_argument("--id", action="append", help="run only this row, repeatable")
    run.add_argument("--record", action="store_true", help="write the results into the status column")
    run.add_argument("--jobs", type=int, default=1, help="copies built and run side by side")
    run.add_argument("--make-args", nargs="*", default=[], help="variables added to each copy's make command")
    run.add_argument("--baseline-results", help="folder of NAME.pass and NAME.fail of tests already run")

    apply = commands.add_parser("apply", parents=[common], help="write the mutated file of one row")
    apply.add_argument("--id", required=True)
    apply.add_argument("--out", required=True, help="folder that takes the mutated file")

    commands.add_parser("prune", parents=[common], help="drop rows that do not build or whose line is gone")
    args = parser.parse_args()
    args.table = os.path.join(ROOT, args.table)
    return {"draw": command_draw, "run": command_run, "apply": command_apply, "prune": command_prune}[
        args.command](args)


if __name__ == "__main__":
    sys.exit(main())
