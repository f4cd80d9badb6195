from helpers import block, driven, syncs
from sbt import decisions, encoder
from sbt.config import Config
from sbt.encoder import encode_driven


def log(*lines):
    return [(int(cycle), code) for cycle, code in (line.split() for line in lines)]


def test_traced_while_enabled_passes():
    verdict = decisions.judge(log("0 X", "0 W", "100 E", "90 N", "120 A", "132 W", "200 A",
                                  "300 X", "310 A", "340 S", "340 W", "400 N"))
    assert verdict.judged and not verdict.problems
    assert verdict.largest_lag == 20


def test_enable_that_never_arrives_fails():
    verdict = decisions.judge(log("0 X", "0 W", "100 E", "120 N", "132 W", "200 N", "300 X",
                                  "320 S", "332 W"))
    assert any("not traced" in problem for problem in verdict.problems)


def test_group_traced_while_disabled_fails():
    verdict = decisions.judge(log("0 X", "0 W", "50 A"))
    assert any("disabled" in problem for problem in verdict.problems)


def test_window_follows_the_bench():
    slow = log("0 X", "0 W", "100 E", "300 N", "500 W", "520 A", "600 X", "620 S", "900 W")
    assert not decisions.judge(slow).problems
    late = log("0 X", "0 W", "100 E", "300 N", "500 W", "520 N", "600 X", "620 S", "900 W")
    assert decisions.judge(late).problems


def test_disable_needs_stop_marker():
    verdict = decisions.judge(log("0 X", "0 W", "100 E", "132 W", "200 A", "300 X", "332 W",
                                  "400 N"))
    assert any("no stop marker" in problem for problem in verdict.problems)


def test_enable_waits_for_previous_stop_marker():
    verdict = decisions.judge(log("0 E", "0 W", "10 A", "100 X", "110 E", "142 W", "200 N",
                                  "300 S", "320 A"))
    assert not verdict.problems


def test_restart_window():
    verdict = decisions.judge(log("0 E", "0 W", "10 A", "500 R", "510 N", "540 A"))
    assert not verdict.problems
    late = decisions.judge(log("0 E", "0 W", "10 A", "500 R", "510 N", "600 N"))
    assert late.problems


def test_window_ends_must_be_logged():
    verdict = decisions.judge(log("0 X", "100 E", "200 A"))
    assert any("windows" in problem for problem in verdict.problems)


def test_without_enable_lines_nothing_is_judged():
    verdict = decisions.judge(log("10 A", "20 N"))
    assert not verdict.judged


# DROPS WITHOUT DEMAND
def drop_problems(codes, priv):
    groups, log_lines = driven([[block(0x1000, priv=priv)]] * 4, codes)
    settings = dict(va=48, bmap=32, jtc=0, ras=0, sync_per=4096, priv=0x1)
    return encode_driven(groups, log_lines, Config(**settings)).drop_problems


def test_drop_of_a_filtered_group_fails():
    assert drop_problems(["A", "D", "D", "OD"], priv=3)


def test_drop_in_the_marker_cycle_is_legal():
    assert not drop_problems(["A", "A", "A", "OD"], priv=3)


def test_drop_of_a_traced_group_is_legal():
    assert not drop_problems(["A", "D", "D", "OD"], priv=0)


# RESTART ACROSS A FABRIC RESET
def test_restart_carries_over_an_empty_session():
    settings = dict(va=48, bmap=32, jtc=0, ras=0, sync_per=4096)
    empty_range = Config(cmp_addr=(0x1100, 0x1000, 0, 0), range_mode=(2, 0), **settings)
    first, first_log = driven([[block(0x1000)]] * 3, ["R", "A", "A", "A"])
    earlier = encode_driven(first, first_log, empty_range)
    assert not earlier.output() and earlier.pending_restart

    second, second_log = driven([[block(0x1000)]] * 2, ["A", "A"])
    carried = encode_driven(second, second_log, Config(**settings), earlier.pending_restart)
    assert [reason for _, reason, _ in syncs(carried.stream)] == [encoder.RESTART]
    fresh = encode_driven(second, second_log, Config(**settings))
    assert [reason for _, reason, _ in syncs(fresh.stream)] == [encoder.ENABLE]


def test_restart_taken_in_the_first_session_is_not_carried():
    settings = dict(va=48, bmap=32, jtc=0, ras=0, sync_per=4096)
    first, first_log = driven([[block(0x1000)]] * 2, ["R", "A", "A"])
    assert not encode_driven(first, first_log, Config(**settings)).pending_restart
