from bisect import bisect_right
from typing import NamedTuple

# WINDOWS
ENABLE_WINDOW = 32  # core cycles after a stop marker in which an enable may still be on its way
RESTART_WINDOW = 32  # core cycles after a restart in which groups may go untraced
MARKER_SLACK = 8  # a marker's cycle is moved back by the decision latency
PROBLEMS_SHOWN = 10

GROUP_CODES = "ADN"
ENABLE_CODES = "EXW"


class Change(NamedTuple):
    cycle: int
    enabled: bool
    window_end: float


class Verdict(NamedTuple):
    judged: bool
    problems: list
    groups: int
    windowed: int
    enables: int
    followed: int
    largest_lag: int


def split(decisions):
    """Decisions of the ingress, and the enable changes that the bench logged.

    Each E or X line is a change, and a W line closes the window of every
    change before it that is still open. A change whose window the log
    never closes stays open to the end.
    """
    ingress = [(cycle, code) for cycle, code in decisions if code not in ENABLE_CODES]
    enables = []
    open_from = 0
    for cycle, code in decisions:
        if code == "W":
            for index in range(open_from, len(enables)):
                enables[index] = enables[index]._replace(window_end=cycle)
            open_from = len(enables)
        elif code in "EX":
            enables.append(Change(cycle, code == "E", float("inf")))
    return ingress, enables


def _stop_markers(ingress, enables, problems):
    """Pair every disable with its stop marker, or with a core reset after it.

    Returns the cycle at which each disable was closed, keyed by its index in
    enables, so that a later enable can be timed from there.
    """
    disables = [index for index in range(1, len(enables))
                if enables[index - 1].enabled and not enables[index].enabled]
    closed = {}
    open_disables = []
    position = 0
    for cycle, code in ingress:
        if code not in "SR":
            continue
        while (position < len(disables)
               and enables[disables[position]].cycle <= cycle + MARKER_SLACK):
            open_disables.append(disables[position])
            position += 1
        if code == "S":
            if open_disables:
                closed[open_disables.pop(0)] = cycle
            else:
                problems.append(f"stop marker at cycle {cycle} with no disable before it")
        else:
            for index in open_disables:
                closed[index] = cycle
            open_disables = []
    open_disables += disables[position:]
    for index in open_disables:
        problems.append(f"disable at cycle {enables[index].cycle} got no stop marker")
    return closed


def judge(decisions):
    """Check each group's traced decision against the enable the bench set.

    A group is traced (admitted or dropped) when the hart was enabled at its
    presentation and not traced (N) when it was disabled. Either is legal
    from a change to the end of its window as the bench logged it, where an
    enable that follows a disable also waits ENABLE_WINDOW cycles after that
    disable's stop marker, and within RESTART_WINDOW cycles after a
    core-domain restart.
    """
    ingress, enables = split(decisions)
    if not enables:
        return Verdict(False, [], 0, 0, 0, 0, 0)
    problems = []
    if not any(code == "W" for _, code in decisions):
        problems.append("enable changes logged without the end of their windows")
    closed = _stop_markers(ingress, enables, problems)

    starts = []
    ends = []
    for index, change in enumerate(enables):
        previous_close = closed.get(index - 1) if index else None
        start = change.cycle
        end = change.window_end
        if previous_close is not None and previous_close > start:
            start = previous_close
            end = max(end, previous_close + ENABLE_WINDOW)
        starts.append(start)
        ends.append(end)
    change_cycles = [change.cycle for change in enables]
    restarts = [cycle for cycle, code in ingress if code == "R"]

    groups = 0
    windowed = 0
    first_traced = {}
    for cycle, code in ingress:
        if code not in GROUP_CODES:
            continue
        groups += 1
        index = bisect_right(change_cycles, cycle) - 1
        if index < 0:
            windowed += 1
            continue
        enabled = enables[index].enabled
        if enabled and code != "N":
            first_traced.setdefault(index, cycle)
        if cycle <= ends[index]:
            windowed += 1
            continue
        restart = bisect_right(restarts, cycle) - 1
        if enabled and code == "N" and restart >= 0 and cycle <= restarts[restart] + RESTART_WINDOW:
            windowed += 1
            continue
        if enabled and code == "N":
            problems.append(f"group of cycle {cycle} not traced, but the hart was enabled "
                            f"at cycle {enables[index].cycle}")
        elif not enabled and code != "N":
            problems.append(f"group of cycle {cycle} {'admitted' if code == 'A' else 'dropped'}, "
                            f"but the hart was disabled at cycle {enables[index].cycle}")

    if len(problems) > PROBLEMS_SHOWN:
        problems = problems[:PROBLEMS_SHOWN] + [
            f"{len(problems) - PROBLEMS_SHOWN} more decisions against the enable"]

    lags = [cycle - starts[index] for index, cycle in first_traced.items()]
    enabled_spans = sum(1 for change in enables if change.enabled)
    return Verdict(True, problems, groups, windowed, enabled_spans, len(lags),
                   max(lags, default=0))


def describe(verdict):
    if not verdict.judged:
        return "enable not logged, so traced decisions not judged"
    text = (f"traced decisions of {verdict.groups} groups judged against the enable, "
            f"{verdict.windowed} inside a window, {verdict.followed} of {verdict.enables} "
            "enables followed by a traced group")
    if verdict.followed:
        text += f", at most {verdict.largest_lag} cycles later"
    return text
