#!/usr/bin/env python3
import argparse
import csv
import glob
import hashlib
import io
import itertools
import os
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
DEFAULT_TABLE = "dv/mutants/mutants.csv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "status", "note"]
TABLE_COMMENT = "# Deliberate test bugs. Each row is applied only to a copy of rtl/ in the build folder."

# Rows in these states are accepted when they survive.
ACCEPTED_SURVIVORS = ("equivalent", "waived")

# BUILD FOLDERS
# The programs and tools always go to build/ (dv/progs.mk), and the retire
# traces to the build folder of the checkout. None depends on the RTL, so
# every copy links them.
SHARED_BUILD = (("build", "prog"), ("build", "tools"), (None, "tb/retire"))


def build_dir():
    """Return the checkout's build folder, from BUILD_DIR as the Makefile exports it."""
    path = os.environ.get("BUILD_DIR") or "build"
    return os.path.normpath(os.path.join(ROOT, path))


def work_dir():
    return os.path.join(build_dir(), "mutants")

# OPERATORS
OPERATORS = [
    "eq_to_ne",
    "ne_to_eq",
    "and_to_or",
    "or_to_and",
    "xor_to_or",
    "add_to_sub",
    "sub_to_add",
    "lt_to_le",
    "le_to_lt",
    "gt_to_ge",
    "ge_to_gt",
    "shift_swap",
    "invert_condition",
    "drop_not",
    "constant_off_by_one",
    "drop_reset_assignment",
]

BINARY_SWAPS = {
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

CONTROL_WORDS = {
    "valid", "ready", "enable", "en", "state", "stall", "flush", "full", "empty",
    "req", "grant", "ack", "busy", "idle", "credit", "credits", "sel", "start",
    "stop", "wrap", "err", "error", "drop", "mark", "clear", "restart", "last",
    "first", "done", "pending", "hold", "push", "pop", "hit", "miss", "admit",
    "accept", "issue", "fire", "load", "we", "wen", "ren", "ce", "kill",
}

DECLARATION_START = re.compile(
    r"^(module|endmodule|input|output|inout|reg|integer|genvar|localparam|parameter|"
    r"function|endfunction|task|endtask|generate|endgenerate|begin|end|endcase|else|"
    r"default|initial|always|`)\b"
)
SKIP_TEXT = re.compile(r"\$(display|write|error|fatal|warning|info|finish|stop)|\bassert\b|verilator|synopsys")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*\w*rst\w*\s*\)")
SIZED_DECIMAL = re.compile(r"\b(\d+)'d(\d+)\b")
ASSIGN_LHS = re.compile(
    r"^(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?([A-Za-z_]\w*)(?:\s*\[[^\]]*\])*\s*(?:<=|=)(?!=)"
)


def split_comment(text):
    index = text.find("//")
    if index < 0:
        return text, ""
    return text[:index], text[index:]


def in_range_select(code, position):
    # Bounds of a part select set a width, so a fault there only breaks the build.
    opened = code.rfind("[", 0, position)
    if opened < 0 or code.rfind("]", 0, position) > opened:
        return False
    closed = code.find("]", position)
    return closed >= 0 and ":" in code[opened:closed]


def paren_depth(code, position):
    depth = 0
    for char in code[:position]:
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
    return depth


def nonblocking_sites(code):
    # The first depth-0 <= of a statement is an assignment, not a compare.
    sites = set()
    for match in re.finditer(r" <= ", code):
        if paren_depth(code, match.start()) == 0:
            sites.add(match.start())
    return sites


def condition_span(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                return start + 1, index
    return None


def operator_sites(operator, code, in_reset):
    """Return (start, end, replacement) edits that the operator can make in code."""
    sites = []
    if operator in BINARY_SWAPS:
        for old, new in BINARY_SWAPS[operator]:
            for match in re.finditer(re.escape(old), code):
                if not in_range_select(code, match.start()):
                    sites.append((match.start(), match.end(), new))
    elif operator == "le_to_lt":
        assignment_sites = nonblocking_sites(code)
        for match in re.finditer(r" <= ", code):
            if match.start() not in assignment_sites:
                sites.append((match.start(), match.end(), " < "))
    elif operator == "invert_condition":
        span = condition_span(code)
        if span and "rst" not in code[span[0]:span[1]]:
            sites.append((span[0], span[1], "!(" + code[span[0]:span[1]] + ")"))
    elif operator == "drop_not":
        for match in re.finditer(r"!(?!=)(?=[A-Za-z_(])", code):
            following = code[match.end():]
            if re.match(r"\w*rst", following):
                continue
            sites.append((match.start(), match.end(), ""))
    elif operator == "constant_off_by_one":
        for match in SIZED_DECIMAL.finditer(code):
            width, value = int(match.group(1)), int(match.group(2))
            changed = value + 1 if value + 1 < (1 << width) else value - 1
            sites.append((match.start(), match.end(), "%d'd%d" % (width, changed)))
        for match in re.finditer(r"\b1'b([01])\b", code):
            sites.append((match.start(), match.end(), "1'b%d" % (1 - int(match.group(1)))))
    elif operator == "drop_reset_assignment":
        if in_reset and ASSIGN_LHS.match(code.strip()):
            sites.append((0, len(code), ""))
    return sites


def stable_index(count, *parts):
    digest = hashlib.sha256("\0".join(str(p) for p in parts).encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


def line_class(code):
    stripped = code.strip()
    if re.search(r"\b(if|case|casez|casex)\b", stripped):
        return "control"
    match = ASSIGN_LHS.match(stripped)
    if match:
        tokens = match.group(1).lower().split("_")
        if any(token in CONTROL_WORDS for token in tokens) or "state" in match.group(1).lower():
            return "control"
    return "data"


def candidate_lines(path):
    """Yield (line number, stripped text, code, in_reset) for lines that may carry a fault."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    in_block_comment = False
    reset_depth = None
    for number, text in enumerate(lines, start=1):
        raw = text
        if in_block_comment:
            if "*/" not in raw:
                continue
            raw = raw[raw.index("*/") + 2:]
            in_block_comment = False
        raw = re.sub(r"/\*.*?\*/", "", raw)
        if "/*" in raw:
            raw = raw[:raw.index("/*")]
            in_block_comment = True
        code, _ = split_comment(raw)
        stripped = code.strip()

        in_reset = reset_depth is not None
        if reset_depth is not None:
            for keyword in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if keyword == "begin" else -1
                if reset_depth == 0:
                    reset_depth = None
                    break
        if RESET_IF.search(code) and re.search(r"\bbegin\b", code):
            reset_depth = 1

        if not stripped or SKIP_TEXT.search(text) or "/*" in text or "*/" in text:
            continue
        if DECLARATION_START.match(stripped) and "=" not in stripped:
            continue
        if re.match(r"^(localparam|parameter|input|output|inout)\b", stripped):
            continue
        # A changed loop header hangs elaboration instead of making a logic fault.
        if re.match(r"^for\s*\(", stripped):
            continue
        yield number, text.strip(), code, in_reset


def mutations_for(code, in_reset):
    """Return the code without indentation and the sites of each operator that applies."""
    body = code.strip()
    result = {}
    for operator in OPERATORS:
        sites = operator_sites(operator, body, in_reset)
        if sites:
            result[operator] = sites
    return body, result


def choose_edit(edits, seed, path, text):
    operators = [operator for operator in OPERATORS if operator in edits]
    operator = operators[stable_index(len(operators), seed, path, text, "operator")]
    sites = edits[operator]
    start, end, replacement = sites[stable_index(len(sites), seed, path, text, "site")]
    return operator, start, end, replacement


def apply_edit(text, body, edit):
    operator, start, end, replacement = edit
    if operator == "drop_reset_assignment":
        return ""
    mutated = body[:start] + replacement + body[end:]
    return text.replace(body, mutated, 1)


# TABLE
def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, newline="") as handle:
        content = [line for line in handle if not line.startswith("#")]
    for row in csv.DictReader(content):
        rows.append(row)
    return rows


def write_table(path, rows):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({key: row.get(key, "") for key in COLUMNS})
    with open(path, "w", newline="") as handle:
        handle.write(TABLE_COMMENT + "\n")
        handle.write(buffer.getvalue())


def next_id(rows):
    numbers = [int(row["id"][1:]) for row in rows if re.match(r"^M\d+$", row["id"])]
    return max(numbers, default=0) + 1


# DRAW
def random_source(path, seed, size=1 << 20):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as handle:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(("%s:%d" % (seed, counter)).encode()).digest()
            handle.write(block)
            written += len(block)
            counter += 1


def shuf_pick(keys, count, source, list_path):
    if count <= 0 or not keys:
        return []
    with open(list_path, "w") as handle:
        handle.write("\n".join(keys) + "\n")
    output = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source, list_path],
        check=True, capture_output=True, text=True,
    ).stdout
    return [line for line in output.split("\n") if line]


def command_draw(args):
    table = os.path.join(ROOT, args.table)
    rows = read_table(table)
    files = []
    for pattern in args.files:
        files.extend(sorted(os.path.relpath(p, ROOT) for p in glob.glob(os.path.join(ROOT, pattern))))
    files = sorted(set(f for f in files if f.endswith(".v")))
    if not files:
        sys.exit("draw: no RTL file matches %s" % " ".join(args.files))

    taken = {(row["file"], row["old"]) for row in rows}
    candidates = {"control": {}, "data": {}}
    for path in files:
        for number, text, code, in_reset in candidate_lines(path):
            if (path, text) in taken:
                continue
            body, edits = mutations_for(code, in_reset)
            if not edits:
                continue
            key = "%s:%d" % (path, number)
            candidates[line_class(code)][key] = (path, number, text, body, edits)

    work = os.path.join(work_dir(), "draw")
    source = os.path.join(work, "random_%s_%s.bin" % (args.unit, args.seed))
    random_source(source, "%s:%s" % (args.seed, args.unit))

    want_control = (args.count + 1) // 2
    want_data = args.count // 2
    have_control = len(candidates["control"])
    have_data = len(candidates["data"])
    if have_control < want_control:
        want_data += want_control - have_control
        want_control = have_control
    if have_data < want_data:
        want_control = min(have_control, want_control + want_data - have_data)
        want_data = have_data
    if want_control + want_data < args.count:
        print("draw: only %d candidate lines for %d rows" % (want_control + want_data, args.count))

    picked = []
    for kind, want in (("control", want_control), ("data", want_data)):
        keys = sorted(candidates[kind], key=lambda k: (k.split(":")[0], int(k.split(":")[1])))
        chosen = shuf_pick(keys, want, source, os.path.join(work, "%s_%s.txt" % (args.unit, kind)))
        picked.extend((kind, candidates[kind][key]) for key in chosen)

    number = next_id(rows)
    added = []
    for kind, (path, line, text, body, edits) in picked:
        edit = choose_edit(edits, args.seed, path, text)
        row = {
            "id": "M%03d" % number,
            "unit": args.unit,
            "file": path,
            "line": str(line),
            "old": text,
            "new": apply_edit(text, body, edit),
            "operator": edit[0],
            "class": kind,
            "test": args.test,
            "status": "new",
            "note": "",
        }
        added.append(row)
        number += 1

    if args.dry_run:
        write_rows(sys.stdout, added)
        return 0
    write_table(table, rows + added)
    print("draw: %d rows added to %s" % (len(added), args.table))
    write_rows(sys.stdout, added)
    return 0


def write_rows(stream, rows):
    writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow(row)


# RUN
def locate(row, root):
    """Return the current line number of a row's old text, or None when the line is gone."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    recorded = int(row["line"])
    if 0 < recorded <= len(lines) and lines[recorded - 1].strip() == row["old"]:
        return recorded
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda n: abs(n - recorded))


def make_copy(copy_dir, row=None, line=None):
    # A copy builds in its own build/, whatever BUILD_DIR of the checkout is.
    if os.path.exists(copy_dir):
        shutil.rmtree(copy_dir)
    os.makedirs(copy_dir)
    skipped = {"rtl", "build", ".git"}
    relative = os.path.relpath(build_dir(), ROOT)
    if not relative.startswith(os.pardir):
        skipped.add(relative.split(os.sep)[0])
    for entry in os.listdir(ROOT):
        if entry in skipped:
            continue
        os.symlink(os.path.join(ROOT, entry), os.path.join(copy_dir, entry))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy_dir, "rtl"), symlinks=True)
    os.makedirs(os.path.join(copy_dir, "build"))
    for base, name in SHARED_BUILD:
        shared = os.path.join(os.path.join(ROOT, base) if base else build_dir(), name)
        if os.path.isdir(shared):
            link = os.path.join(copy_dir, "build", name)
            os.makedirs(os.path.dirname(link), exist_ok=True)
            os.symlink(shared, link)
    if row is None:
        return
    path = os.path.join(copy_dir, row["file"])
    text = mutated_text(path, row, line)
    with open(path, "w") as handle:
        handle.write(text)


def mutated_text(path, row, line):
    with open(path) as handle:
        lines = handle.read().split("\n")
    original = lines[line - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[line - 1] = indent + row["new"] if row["new"] else ""
    return "\n".join(lines)


BUILD_ERROR = re.compile(
    r"^%Error: Exiting due to|^%Error(-\w+)?: [^\s:]+:\d+:\d+: |^\S+:\d+: syntax error|I give up\.",
    re.MULTILINE,
)


class JobSlots:
    """Slots of the calling make's job server, so that the workers share its -j count.

    A worker takes a slot for each job and gives it back afterwards. The first
    worker runs on the slot that make gave this script, so it takes none.
    """

    def __init__(self):
        self.read_fd = None
        self.write_fd = None
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[len("fifo:"):], os.O_RDWR)
            else:
                read_fd, write_fd = (int(fd) for fd in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError) as error:
            print("run: job server %s not usable (%s), so --jobs alone sets the count" % (auth, error),
                  flush=True)
            self.read_fd = self.write_fd = None

    def take(self, free):
        if free or self.read_fd is None:
            return None
        while True:
            try:
                token = os.read(self.read_fd, 1)
            except InterruptedError:
                continue
            if token:
                return token

    def give(self, token):
        if token is not None:
            os.write(self.write_fd, token)


def run_test(copy_dir, test, timeout, log_path, make_args=()):
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    environment["BUILD_DIR"] = "build"
    command = ["make", "--no-print-directory", "-C", copy_dir] + test.split() + list(make_args)
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
    elapsed = time.time() - start
    with open(log_path, errors="replace") as log:
        text = log.read()
    return code, timed_out, elapsed, text


def command_run(args):
    table = os.path.join(ROOT, args.table)
    rows = read_table(table)
    selected = [row for row in rows
                if (not args.unit or row["unit"] in args.unit) and (not args.id or row["id"] in args.id)]
    if not selected:
        print("run: no mutant selected from %s" % args.table, file=sys.stderr)
        return 1

    work = work_dir()
    logs = os.path.join(work, "logs")
    os.makedirs(logs, exist_ok=True)

    # Every test must pass on the unchanged RTL before its mutants mean anything.
    budgets = {}
    failed_baseline = set()

    def accept_baseline(test, elapsed, source):
        budgets[test] = max(args.min_timeout, args.timeout_factor * elapsed)
        print("baseline %-32s pass in %.0f s%s, mutant time-out %.0f s" % (test, elapsed, source, budgets[test]),
              flush=True)

    def baseline(test):
        tag = re.sub(r"\W+", "_", test)
        copy_dir = os.path.join(work, "baseline_" + tag)
        make_copy(copy_dir)
        log_path = os.path.join(logs, "baseline_%s.log" % tag)
        code, timed_out, elapsed, _ = run_test(copy_dir, test, args.baseline_timeout, log_path, args.make_args)
        if not args.keep:
            shutil.rmtree(copy_dir)
        if code != 0:
            failed_baseline.add(test)
            print("baseline %-32s FAIL (%s), see %s" % (test, "time-out" if timed_out else "exit %s" % code,
                                                       os.path.relpath(log_path, ROOT)), flush=True)
        else:
            accept_baseline(test, elapsed, "")
        return elapsed

    # A test that the calling make has just run on the checkout leaves a
    # result file, NAME.pass with its seconds or NAME.fail, and is not run
    # again on an unchanged copy. Its build and run are the same as those of
    # a copy, because a copy differs from the checkout only in its RTL.
    shared = {}
    if args.baseline_results:
        for test in sorted({row["test"] for row in selected}):
            tag = re.sub(r"\W+", "_", test)
            passed = os.path.join(args.baseline_results, tag + ".pass")
            failed = os.path.join(args.baseline_results, tag + ".fail")
            if os.path.exists(passed):
                with open(passed) as handle:
                    shared[test] = float(handle.read().split()[0])
                accept_baseline(test, shared[test], " (shared)")
            elif os.path.exists(failed):
                failed_baseline.add(test)
                print("baseline %-32s FAIL (shared), see %s" % (test, os.path.relpath(failed, ROOT)), flush=True)
                shared[test] = 0.0

    def mutant(row):
        line = locate(row, ROOT)
        start = time.time()
        if row["test"] in failed_baseline:
            status = "no-baseline"
        elif line is None:
            status = "gone"
        else:
            copy_dir = os.path.join(work, row["id"])
            make_copy(copy_dir, row, line)
            log_path = os.path.join(logs, "%s.log" % row["id"])
            code, timed_out, _, text = run_test(copy_dir, row["test"], budgets[row["test"]], log_path,
                                                args.make_args)
            if timed_out:
                status = "timeout"
            elif code == 0:
                status = "survived"
            elif BUILD_ERROR.search(text):
                status = "build-error"
            else:
                status = "killed"
            if not args.keep:
                shutil.rmtree(copy_dir)
        elapsed = time.time() - start
        print("%-5s %-8s %-22s %-12s %5.0f s  %s:%s" % (row["id"], row["unit"], row["operator"], status,
                                                        elapsed, row["file"], line or row["line"]), flush=True)
        return row, line, status, elapsed

    # One pool runs both kinds of job. The baselines still to run go first,
    # top-level tests ahead, and the mutants of a test are queued as soon as
    # its baseline is known, the slowest test first, so that the longest
    # runs start early and a long baseline does not hold back the quick ones.
    tests = sorted({row["test"] for row in selected} - set(shared),
                   key=lambda test: (not test.startswith("tb"), test))
    ready = queue.PriorityQueue()
    lock = threading.Lock()
    order = itertools.count()
    pending = [0]
    results = []
    slots = JobSlots()

    def put(priority, job):
        with lock:
            pending[0] += 1
        ready.put((priority, next(order), job))

    def worker(index):
        while True:
            _, _, job = ready.get()
            if job is None:
                return
            kind, item = job
            token = None
            try:
                token = slots.take(free=index == 0)
                if kind == "baseline":
                    elapsed = baseline(item)
                    for row in selected:
                        if row["test"] == item:
                            put(-elapsed, ("mutant", row))
                else:
                    outcome = mutant(item)
                    with lock:
                        results.append(outcome)
            except Exception as error:
                print("%s %s: %s" % (kind, item if kind == "baseline" else item["id"], error), flush=True)
                if kind == "baseline":
                    # Its mutants are still queued, so that each is reported as no-baseline.
                    failed_baseline.add(item)
                    for row in selected:
                        if row["test"] == item:
                            put(0.0, ("mutant", row))
                else:
                    with lock:
                        results.append((item, None, "error", 0.0))
            finally:
                slots.give(token)
            with lock:
                pending[0] -= 1
                finished = pending[0] == 0
            if finished:
                for _ in range(args.jobs):
                    ready.put((float("inf"), next(order), None))

    for rank, test in enumerate(tests):
        put(-1e9 + rank, ("baseline", test))
    for row in selected:
        if row["test"] in shared:
            put(-shared[row["test"]], ("mutant", row))
    threads = [threading.Thread(target=worker, args=(index,)) for index in range(args.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    position = {row["id"]: index for index, row in enumerate(selected)}
    results.sort(key=lambda outcome: position[outcome[0]["id"]])

    with open(os.path.join(work, "results.csv"), "w", newline="") as handle:
        writer = csv.writer(handle, lineterminator="\n")
        writer.writerow(["id", "unit", "test", "result", "seconds", "line"])
        for row, line, status, elapsed in results:
            writer.writerow([row["id"], row["unit"], row["test"], status, "%.0f" % elapsed, line or ""])

    # A row that the table already lists as a survivor is a known issue of
    # the README. It is run and reported, but only a change of its result
    # fails the run.
    known = [row for row, _, status, _ in results if status == "survived" and row["status"] == "survived"]
    bad = [(row, status) for row, _, status, _ in results
           if status != "killed" and not (status == "survived" and row["status"] in ACCEPTED_SURVIVORS)
           and row not in known]
    killed = sum(1 for _, _, status, _ in results if status == "killed")
    for row in known:
        print("known survivor %s (%s), listed in the known issues" % (row["id"], row["unit"]))
    print("mutants: %d run, %d killed, %d known survivors, %d not accepted" % (len(results), killed, len(known),
                                                                            len(bad)))

    if args.record:
        by_id = {row["id"]: (status, line) for row, line, status, _ in results}
        for row in rows:
            if row["id"] in by_id:
                status, line = by_id[row["id"]]
                if line:
                    row["line"] = str(line)
                if status == "no-baseline":
                    continue
                if not (status == "survived" and row["status"] in ACCEPTED_SURVIVORS):
                    row["status"] = status
        write_table(table, rows)
    return 1 if bad else 0


def command_check(args):
    rows = read_table(os.path.join(ROOT, args.table))
    problems = 0
    for row in rows:
        missing = [key for key in COLUMNS[:10] if key != "new" and not row.get(key)]
        line = locate(row, ROOT)
        if missing:
            print("%s: empty %s" % (row["id"], ", ".join(missing)))
            problems += 1
        if line is None:
            print("%s: line gone from %s" % (row["id"], row["file"]))
            problems += 1
        elif line != int(row["line"]):
            print("%s: moved from line %s to %d" % (row["id"], row["line"], line))
        if row["status"] in ("build-error", "gone"):
            print("%s: recorded as %s, so it leaves the table with prune" % (row["id"], row["status"]))
            problems += 1
        if row["status"] in ACCEPTED_SURVIVORS and not row["note"]:
            print("%s: %s without a reason in note" % (row["id"], row["status"]))
            problems += 1
    waived = sum(1 for row in rows if row["status"] == "waived")
    if waived > 2:
        print("%d waived rows, at most 2 are allowed" % waived)
        problems += 1
    print("check: %d rows, %d problems" % (len(rows), problems))
    return 1 if problems else 0


def command_prune(args):
    table = os.path.join(ROOT, args.table)
    rows = read_table(table)
    kept = []
    for row in rows:
        gone = locate(row, ROOT) is None
        if row["status"] == "build-error" or gone:
            print("prune: %s leaves the table (%s)" % (row["id"], "line gone" if gone else "does not build"))
        else:
            kept.append(row)
    write_table(table, kept)
    return 0


def command_apply(args):
    rows = [row for row in read_table(os.path.join(ROOT, args.table)) if row["id"] == args.id]
    if not rows:
        sys.exit("apply: no row %s in %s" % (args.id, args.table))
    row = rows[0]
    line = locate(row, ROOT)
    if line is None:
        sys.exit("apply: the line of %s is gone from %s" % (row["id"], row["file"]))
    os.makedirs(args.out, exist_ok=True)
    target = os.path.join(args.out, os.path.basename(row["file"]))
    with open(target, "w") as handle:
        handle.write(mutated_text(os.path.join(ROOT, row["file"]), row, line))
    print("apply: %s at %s:%d written to %s" % (row["id"], row["file"], line, target))
    return 0


def main():
    parser = argparse.ArgumentParser(description="One-line RTL fault table and runner.")
    common = argparse.ArgumentParser(add_help=False)
    common.add_argument("--table", default=DEFAULT_TABLE)
    commands = parser.add_subparsers(dest="command", required=True)

    draw = commands.add_parser("draw", parents=[common], help="append new rows drawn with shuf")
    draw.add_argument("--unit", required=True)
    draw.add_argument("--count", type=int, required=True)
    draw.add_argument("--files", nargs="+", required=True, help="RTL file globs of the unit")
    draw.add_argument("--test", required=True, help="make target and variables that catch the fault")
    draw.add_argument("--seed", default="1")
    draw.add_argument("--dry-run", action="store_true", help="print the rows without adding them")

    run = commands.add_parser("run", parents=[common], help="apply each row to a copy and run its test")
    run.add_argument("--unit", action="append")
    run.add_argument("--id", action="append")
    run.add_argument("--record", action="store_true", help="write the results into the status column")
    run.add_argument("--keep", action="store_true", help="keep the copies")
    run.add_argument("--min-timeout", type=float, default=120.0)
    run.add_argument("--timeout-factor", type=float, default=4.0)
    run.add_argument("--baseline-timeout", type=float, default=1800.0)
    run.add_argument("--jobs", type=int, default=1, help="mutants run side by side")
    run.add_argument("--make-args", nargs="*", default=[], help="variables added to each copy's make command")
    run.add_argument("--baseline-results", help="folder of NAME.pass and NAME.fail files of tests already run")

    apply = commands.add_parser("apply", parents=[common], help="write the mutated file of one row")
    apply.add_argument("--id", required=True)
    apply.add_argument("--out", required=True, help="folder that takes the mutated file")

    commands.add_parser("check", parents=[common], help="check that every row still applies")
    commands.add_parser("prune", parents=[common], help="drop rows that do not build or whose line is gone")

    args = parser.parse_args()
    handler = {"draw": command_draw, "run": command_run, "apply": command_apply, "check": command_check,
               "prune": command_prune}
    return handler[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
