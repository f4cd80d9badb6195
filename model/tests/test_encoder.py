import pytest

from helpers import block, check_stream, driven, names, packets, syncs, trap
from sbt.config import Config
from sbt.encoder import (CONTEXT, ENABLE, OVERFLOW, PERIODIC, RESTART, START, Encoder,
                         ModelError, encode_driven)
from sbt.isa import (KIND_BRANCH, KIND_CALL, KIND_IJUMP, KIND_JUMP, KIND_RETURN, KIND_SWAP,
                     KIND_XRET)

BASE = 0x80000000


def config(**fields):
    settings = dict(va=48, bmap=32, jtc=0, ras=0, sync_per=4096, priv=0xF)
    settings.update(fields)
    return Config(**settings)


# PACKET LAYOUT
def test_enable_sync_and_stop_bytes():
    model = Encoder(config())
    model.group([block(BASE)], cycle=5, timebase=0x1234)
    model.stop_marker(6)
    code = config().code.to_bytes(2, "little")
    sync = (bytes([0x15]) + code + bytes([3]) + bytes([0, 0, 0, 0x80, 0, 0]) + bytes(4)
            + (0x1234).to_bytes(8, "little"))
    assert bytes(model.stream.data) == sync + bytes([0x08, 0x04]) + bytes(32 - 24)
    assert model.stream.entries == {0}


def test_trap_bytes_and_reference():
    model = Encoder(config())
    model.group([block(BASE), trap(BASE + 4, BASE + 0x100, priv=3, context=7, cause=8),
                 block(BASE + 0x100, KIND_XRET, target=BASE + 0x110, context=7)],
                cycle=1, timebase=9)
    found = packets(model.stream)
    assert [name for name, _ in found] == ["SYNC", "TRAP", "ADDR"]
    body = found[1][1]
    code = config().code.to_bytes(2, "little")
    assert body == (bytes([0x06, 0x08, 0x04]) + code + bytes([3])
                    + (BASE + 0x100).to_bytes(6, "little") + (7).to_bytes(4, "little")
                    + (9).to_bytes(8, "little"))
    assert len(body) == 17 + 1 + 6
    assert found[2][1] == bytes([0x03, 0x10])


# SYNC REASONS
def test_reason_restart_beats_overflow_and_enable():
    model = Encoder(config())
    model.restart(0)
    model.overflow_marker(0)
    model.group([block(BASE)], 1, 1)
    assert [reason for _, reason, _ in syncs(model.stream)] == [RESTART]


def test_reason_overflow_beats_enable():
    model = Encoder(config())
    model.overflow_marker(0)
    model.group([block(BASE)], 1, 1)
    assert [reason for _, reason, _ in syncs(model.stream)] == [OVERFLOW]


def test_reason_start_beats_periodic_and_cancels_it():
    model = Encoder(config(sync_per=16, jtc=0, priv=0b1000))
    model.group([block(BASE)], 0, 0)
    for cycle in range(1, 9):
        model.group([block(BASE, KIND_IJUMP, target=BASE + 0x100 * cycle)] * 2, cycle, cycle)
    assert model.periodic_due is not None
    model.group([block(BASE, priv=0)], 9, 9)
    model.group([block(BASE)], 10, 10)
    model.group([block(BASE)], 11, 11)
    model.group([block(BASE)], 12, 12)
    reasons = [reason for _, reason, _ in syncs(model.stream)]
    assert reasons == [ENABLE, START]
    assert model.periodic_due is None


def test_reason_periodic_beats_context():
    model = Encoder(config(sync_per=16))
    model.group([block(BASE)], 0, 0)
    for cycle in range(1, 9):
        model.group([block(BASE, KIND_IJUMP, target=BASE + 0x100 * cycle)] * 2, cycle, cycle)
    model.group([block(BASE)], 9, 9)
    model.group([block(BASE)], 10, 10)
    model.group([block(BASE, context=5)], 11, 11)
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 0), (PERIODIC, 11)]


def test_context_sync_is_not_aligned():
    model = Encoder(config())
    model.group([block(BASE), block(BASE + 4, context=3)], 0, 0)
    found = syncs(model.stream)
    assert [reason for _, reason, _ in found] == [ENABLE, CONTEXT]
    assert found[1][0] == 22
    assert model.stream.entries == {0}


def test_trap_covers_context_change():
    model = Encoder(config())
    model.group([block(BASE), trap(BASE + 4, BASE + 0x100, context=9),
                 block(BASE + 0x100, context=9)], 0, 0)
    assert names(model.stream) == ["SYNC", "TRAP"]


# PERIODIC LAG
def test_periodic_lag_counts_admitted_groups_only():
    jumps = [block(BASE, KIND_IJUMP, target=BASE + 0x40 * number) for number in range(2)]
    plain = [block(BASE + 0x80)]
    script = ["A"] + ["A"] * 8 + ["D", "A", "D", "D", "A", "D", "A", "A"]
    groups_of_records = [plain] + [jumps] * 8 + [plain] * 8
    groups, decisions = driven(groups_of_records, script)
    model = encode_driven(groups, decisions, config(sync_per=16, jtc=0))
    # Two packets a group after the enable SYNC, so C reaches 16 after admitted group 9
    # (cycle 8). The SYNC is due at admitted group 12, which is presented at cycle 15.
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 0), (PERIODIC, 15)]
    check_stream(model.stream)


def test_periodic_sync_resets_counter():
    model = Encoder(config(sync_per=16, jtc=0))
    model.group([block(BASE)], 0, 0)
    cycle = 1
    while len(syncs(model.stream)) < 3:
        model.group([block(BASE, KIND_IJUMP, target=BASE + 0x40 * (cycle % 2))] * 2, cycle,
                    cycle)
        cycle += 1
    found = syncs(model.stream)
    assert [reason for _, reason, _ in found] == [ENABLE, PERIODIC, PERIODIC]
    # C is 2 after the SYNC's own group, reaches 16 seven groups later, plus the lag.
    assert found[2][2] - found[1][2] == 7 + 3


def test_long_jump_count_schedules_periodic_sync():
    model = Encoder(config(sync_per=65536))
    model.group([block(BASE)], 0, 0)
    jumps = [block(BASE, KIND_JUMP, target=BASE)] * 4
    cycle = 1
    while model.periodic_due is None:
        model.group(jumps, cycle, cycle)
        cycle += 1
    assert model.jcount == 0xFF00
    for _ in range(3):
        model.group(jumps, cycle, cycle)
        cycle += 1
    found = packets(model.stream)
    assert [name for name, _ in found] == ["SYNC", "JCOUNT", "SYNC"]
    assert found[1][1] == bytes([0x09]) + (0xFF00 + 8).to_bytes(2, "little")
    assert found[2][1][0] >> 4 == PERIODIC


# JUMP-TARGET CACHE
def test_cache_second_lookup_hits_first_insert():
    model = Encoder(config(jtc=4))
    target = BASE + 0x500
    model.group([block(BASE), block(BASE + 4, KIND_IJUMP, target=target),
                 block(target, KIND_IJUMP, target=target)], 0, 0)
    assert names(model.stream) == ["SYNC", "ADDR", "JTC"]
    assert packets(model.stream)[2][1] == bytes([0x04])


def test_cache_second_lookup_misses_entry_the_first_evicted():
    model = Encoder(config(jtc=4))
    targets = [BASE + 0x100 * number for number in range(1, 6)]
    model.group([block(BASE)], 0, 0)
    for cycle, target in enumerate(targets[:4], 1):
        model.group([block(BASE, KIND_IJUMP, target=target)], cycle, cycle)
    assert model.cache == targets[:4]
    model.group([block(BASE, KIND_IJUMP, target=targets[4]),
                 block(BASE, KIND_IJUMP, target=targets[0])], 5, 5)
    model.group([block(BASE, KIND_IJUMP, target=targets[2])], 6, 6)
    assert names(model.stream)[-3:] == ["ADDR", "ADDR", "JTC"]
    assert model.cache == [targets[4], targets[0], targets[2], targets[3]]
    assert packets(model.stream)[-1][1] == bytes([0x04 | 2 << 4])


def test_cache_serves_indirect_calls_not_returns():
    model = Encoder(config(jtc=4, ras=0))
    target = BASE + 0x300
    model.group([block(BASE), block(BASE, KIND_RETURN, target=target)], 0, 0)
    model.group([block(BASE, KIND_RETURN, target=target)], 1, 1)
    assert names(model.stream) == ["SYNC", "ADDR", "ADDR"]
    assert model.cache == [None] * 4


def test_cache_cleared_at_sync_and_trap():
    model = Encoder(config(jtc=4))
    target = BASE + 0x300
    model.group([block(BASE), block(BASE, KIND_IJUMP, target=target),
                 trap(target, BASE + 0x800)], 0, 0)
    model.group([block(BASE + 0x800, KIND_IJUMP, target=target)], 1, 1)
    assert names(model.stream) == ["SYNC", "ADDR", "TRAP", "ADDR"]


# RETURN STACK
def test_return_stack_overwrites_oldest():
    model = Encoder(config(ras=2))
    calls = [block(BASE + 0x10 * number, KIND_CALL, target=BASE + 0x400) for number in range(3)]
    model.group([block(BASE)] + calls, 0, 0)
    assert model.ras == [BASE + 0x14, BASE + 0x24]
    model.group([block(BASE + 0x400, KIND_RETURN, target=BASE + 0x24),
                 block(BASE + 0x400, KIND_RETURN, target=BASE + 0x14),
                 block(BASE + 0x400, KIND_RETURN, target=BASE + 0x04)], 1, 1)
    model.stop_marker(2)
    found = packets(model.stream)
    assert [name for name, _ in found] == ["SYNC", "ADDR", "PMAP", "STOP"]
    assert found[2][1] == bytes([0x02 | 0b11 << 4, 2])


def test_return_stack_miss_sends_zero_bit_and_address():
    model = Encoder(config(ras=4))
    model.group([block(BASE, KIND_CALL, target=BASE + 0x400),
                 block(BASE + 0x400, KIND_RETURN, target=BASE + 0x900)], 0, 0)
    model.stop_marker(1)
    assert names(model.stream) == ["SYNC", "ADDR", "PMAP", "STOP"]
    assert packets(model.stream)[2][1] == bytes([0x02, 1])


def test_swap_pops_then_pushes():
    model = Encoder(config(ras=4))
    model.group([block(BASE, KIND_CALL, target=BASE + 0x400),
                 block(BASE + 0x400, KIND_SWAP, target=BASE + 4)], 0, 0)
    assert model.ras == [BASE + 0x404]


def test_depth_zero_makes_every_return_an_address():
    model = Encoder(config(ras=0))
    model.group([block(BASE, KIND_CALL, target=BASE + 0x400),
                 block(BASE + 0x400, KIND_RETURN, target=BASE + 4)], 0, 0)
    assert names(model.stream) == ["SYNC", "ADDR"]


# MAP FILLING
def test_map_fills_mid_group_at_small_bmap():
    model = Encoder(config(bmap=1))
    model.group([block(BASE, KIND_BRANCH, taken=1, target=BASE + 8)] * 3, 0, 0)
    assert names(model.stream) == ["SYNC", "MAP", "MAP", "MAP"]
    assert [body for _, body in packets(model.stream)[1:]] == [b"\x11"] * 3


# FILTER
def test_filter_stop_and_start():
    model = Encoder(config(priv=0b0001))
    model.group([block(BASE, priv=0), block(BASE + 4, KIND_BRANCH, taken=0, priv=0),
                 trap(BASE + 8, BASE + 0x800, priv=3)], 0, 0)
    model.group([block(BASE + 0x800, KIND_XRET, target=BASE + 0xC, priv=3),
                 block(BASE + 0xC, priv=0)], 1, 1)
    found = packets(model.stream)
    assert [name for name, _ in found] == ["SYNC", "PMAP", "STOP", "SYNC"]
    assert found[2][1] == bytes([0x08, 0x08])
    assert [reason for _, reason, _ in syncs(model.stream)] == [ENABLE, START]
    check_stream(model.stream)


# MARKERS
def test_overflow_marker_with_open_trace():
    model = Encoder(config())
    model.group([block(BASE, KIND_BRANCH, taken=1, target=BASE + 0x40),
                 block(BASE + 0x40, KIND_JUMP, target=BASE + 0x80)], 0, 0)
    model.overflow_marker(1)
    model.group([block(BASE + 0x200)], 2, 2)
    found = packets(model.stream)
    assert [name for name, _ in found] == ["SYNC", "PMAP", "JCOUNT", "OVF", "SYNC"]
    assert found[3][1] == bytes([0x27, 0x80, 0x00])
    assert syncs(model.stream)[1][1] == OVERFLOW
    check_stream(model.stream)


def test_overflow_marker_without_open_trace_sends_nothing():
    model = Encoder(config(priv=0b0001))
    model.group([block(BASE, priv=3)], 0, 0)
    model.overflow_marker(1)
    assert names(model.stream) == []


def test_stop_marker_pads_and_disables():
    model = Encoder(config())
    model.group([block(BASE)], 0, 0)
    model.stop_marker(1)
    assert len(model.stream.data) % 16 == 0
    model.group([block(BASE + 0x100)], 2, 2)
    assert [reason for _, reason, _ in syncs(model.stream)] == [ENABLE, ENABLE]
    check_stream(model.stream)


def test_restart_starts_a_new_stream():
    groups, decisions = driven([[block(BASE)], [block(BASE + 4)], [block(BASE + 8)]],
                               ["A", "RA", "A"])
    model = encode_driven(groups, decisions, config())
    assert len(model.epochs) == 2
    assert [reason for _, reason, _ in syncs(model.epochs[1])] == [RESTART]
    assert model.epochs[1].packets[0].offset == 0
    assert model.output() == bytes(model.epochs[0].data[:16] + model.epochs[1].data)


# DECISION LOG
@pytest.mark.parametrize("script", [["AS"], ["DO"], ["AR"]])
def test_decisions_out_of_order_refused(script):
    groups, decisions = driven([[block(BASE)]], script)
    with pytest.raises(ModelError):
        encode_driven(groups, decisions, config())


def test_untraced_group_waits_for_stop_marker():
    groups, decisions = driven([[block(BASE)], [block(BASE + 0x40)], [block(BASE + 0x80)]],
                               ["A", "N", "N", "S"])
    model = encode_driven(groups, decisions, config())
    assert names(model.stream) == ["SYNC", "STOP"]
    assert packets(model.stream)[1][1] == bytes([0x08, 0x04])


def test_group_without_decision_refused():
    groups, decisions = driven([[block(BASE)], [block(BASE)]], ["A", "A"])
    with pytest.raises(ModelError):
        encode_driven(groups, decisions[:1], config())


@pytest.mark.parametrize("group", [
    [block(BASE, count=5), block(BASE, count=4)],
    [block(BASE, KIND_IJUMP, target=BASE)] * 3,
    [block(BASE, count=0)],
    [trap(BASE, BASE + 0x100)._replace(count=1)],
])
def test_illegal_group_refused(group):
    groups, decisions = driven([group], ["A"])
    with pytest.raises(ModelError):
        encode_driven(groups, decisions, config())
