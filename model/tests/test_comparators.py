import csv
import json
import random

import pytest

from conftest import ROOT, real_program
from helpers import block, check_stream, driven, names, packets, syncs, trap
from sbt import bounds, compare, decoder, encoder, records, sink
from sbt import config as config_module
from sbt.config import (ACTION_OFF, ACTION_START, ACTION_STOP, ACTION_TRIGGER, RANGE_ENTRY,
                        RANGE_EXCLUDE, RANGE_INCLUDE, RANGE_SINGLE, Config, ConfigError)
from sbt.encoder import (CONTEXT, ENABLE, OVERFLOW, START, Encoder, canonical,
                         encode_commit_records, encode_driven)
from sbt.isa import KIND_BRANCH, KIND_JUMP, KIND_TRAP, KIND_XRET, MASK64
from sbt.records import canonical_groups
from synthetic import HIGH_BASE
from test_random import random_decisions, random_groups
from test_sink import sink_stream

BASE = 0x80000000
CFG_DIR = ROOT / "dv" / "tests" / "cases" / "cfg"
REGISTER_TABLE = ROOT / "include" / "sbt_regs.csv"
SV39_ALIAS = (1 << 39) - 1  # low VA bits of an upper-half Sv39 address


def config(cmp=None, ctx=None, ranges=(RANGE_SINGLE, RANGE_SINGLE), **fields):
    """cmp maps a comparator to (address, action), ctx to (value, mask, action)."""
    settings = dict(va=48, bmap=32, jtc=0, ras=0, sync_per=4096, priv=0xF)
    settings.update(fields)
    addresses = [0] * 4
    actions = [ACTION_OFF] * 4
    for index, (address, action) in (cmp or {}).items():
        addresses[index] = address
        actions[index] = action
    values = [0] * 2
    masks = [0] * 2
    context_actions = [ACTION_OFF] * 2
    for index, (value, mask, action) in (ctx or {}).items():
        values[index] = value
        masks[index] = mask
        context_actions[index] = action
    return config_module.check(Config(
        cmp_addr=tuple(addresses), cmp_action=tuple(actions), ctx_value=tuple(values),
        ctx_mask=tuple(masks), ctx_action=tuple(context_actions), range_mode=tuple(ranges),
        **settings))


def run(settings, groups_of_records, stop=True):
    model = Encoder(settings)
    for cycle, group in enumerate(groups_of_records):
        model.group(group, cycle, cycle)
    if stop:
        model.stop_marker(len(groups_of_records))
    check_stream(model.stream)
    return model


def first(stream, name):
    return next(body for found, body in packets(stream) if found == name)


def sync_address(body, settings):
    size = settings.address_bytes
    return canonical(int.from_bytes(body[4:4 + size], "little"), settings.va)


def timeline(stream):
    """(type name, cycle) of every packet but PAD."""
    return [(encoder.PACKET_NAMES[packet.type], packet.cycle) for packet in stream.packets
            if packet.type != encoder.PAD]


def stop_address(body, reference, settings):
    header = body[0]
    return encoder.expand((header >> 4) & 1, (header >> 5) + 1,
                          int.from_bytes(body[1:], "little"), reference, settings.va)


# REFERENCE
class Reference:
    """Which blocks are traced and which groups pulse the trigger, from the interface text."""

    def __init__(self, settings):
        self.settings = settings
        va = settings.va
        self.addresses = [canonical(address, va) for address in settings.cmp_addr]
        self.session = False
        self.state = True
        self.previous = None
        self.triggers = []

    def _in_range(self, pair, address):
        return self.addresses[2 * pair] <= address < self.addresses[2 * pair + 1]

    def _filters(self, record):
        settings = self.settings
        if not (settings.priv >> record.priv) & 1:
            return False
        address = record.target if record.kind == KIND_TRAP else record.start
        address = canonical(address, settings.va)
        modes = settings.range_mode
        if any(mode == RANGE_EXCLUDE and self._in_range(pair, address)
               for pair, mode in enumerate(modes)):
            return False
        includes = [pair for pair, mode in enumerate(modes) if mode == RANGE_INCLUDE]
        return not includes or any(self._in_range(pair, address) for pair in includes)

    def _actions(self, record):
        settings = self.settings
        if record.kind == KIND_TRAP:
            return []
        start = canonical(record.start, settings.va)
        found = []
        for index in range(4):
            if settings.range_mode[index // 2] == RANGE_SINGLE:
                address = self.addresses[index]
                if start <= address < start + record.size:
                    found.append(settings.cmp_action[index])
        for index in range(2):
            if (record.context & settings.ctx_mask[index]) == \
                    (settings.ctx_value[index] & settings.ctx_mask[index]):
                found.append(settings.ctx_action[index])
        for pair in range(2):
            if settings.range_mode[pair] != RANGE_SINGLE:
                now = self._in_range(pair, start)
                before = self.previous is not None and self._in_range(pair, self.previous)
                if now and not before:
                    found.append(settings.cmp_action[2 * pair])
        self.previous = start
        return found

    def enable(self):
        if not self.session:
            settings = self.settings
            armed = [action for index, action in enumerate(settings.cmp_action)
                     if settings.range_mode[index // 2] == RANGE_SINGLE or index % 2 == 0]
            self.state = ACTION_START not in armed + list(settings.ctx_action)
            self.previous = None
            self.session = True

    def disable(self):
        self.session = False

    def group(self, cycle, group_records):
        """Traced flag of every record. The group may be admitted or dropped."""
        self.enable()
        traced = []
        pulse = False
        for record in group_records:
            actions = self._actions(record)
            if ACTION_START in actions:
                self.state = True
            traced.append(self.state and self._filters(record))
            if ACTION_STOP in actions:
                self.state = False
            pulse = pulse or ACTION_TRIGGER in actions
        if pulse:
            self.triggers.append(cycle)
        return traced


def commit_reference(program, settings):
    """PCs of the traced blocks and the trigger cycles under canonical grouping."""
    reference = Reference(settings)
    pcs = []
    position = 0
    for cycle, group in enumerate(canonical_groups(program.records)):
        for record, traced in zip(group, reference.group(cycle, group)):
            if traced:
                pcs += program.pcs[position:position + record.count]
            position += record.count
    return pcs, reference.triggers


def decoded_pcs(program, model):
    result = decoder.decode(program.image, model.output(),
                            [frame * encoder.FRAME_BYTES for frame in model.stream.entries])
    assert result.errors == []
    return result, [pc for segment in result.segments for pc in segment]


# ACTIONS
def test_start_waits_for_its_block():
    settings = config(cmp={0: (BASE + 0x28, ACTION_START)})
    model = run(settings, [[block(BASE), block(BASE + 4)], [block(BASE + 0x20, size=12, count=3)],
                           [block(BASE + 0x2C)]])
    found = syncs(model.stream)
    assert [(reason, cycle) for _, reason, cycle in found] == [(ENABLE, 1)]
    assert sync_address(first(model.stream, "SYNC"), settings) == BASE + 0x20
    assert names(model.stream) == ["SYNC", "STOP"]


def test_second_start_has_reason_start():
    settings = config(cmp={0: (BASE + 0x100, ACTION_START), 1: (BASE + 0x200, ACTION_STOP)})
    model = run(settings, [[block(BASE + 0x100)], [block(BASE + 0x200)], [block(BASE + 0x300)],
                           [block(BASE + 0x100)]])
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 0), (START, 3)]
    assert names(model.stream) == ["SYNC", "STOP", "SYNC", "STOP"]


def test_stop_traces_its_block_and_stops_after_it():
    settings = config(cmp={2: (BASE + 0x108, ACTION_STOP)})
    model = run(settings, [[block(BASE + 0x100, size=4)],
                           [block(BASE + 0x104, size=12, count=3)],
                           [block(BASE + 0x110), block(BASE + 0x114)]], stop=False)
    assert names(model.stream) == ["SYNC", "STOP"]
    stop = model.stream.packets[-1]
    assert stop.cycle == 2
    assert stop_address(first(model.stream, "STOP"), BASE + 0x100, settings) == BASE + 0x110


def test_stop_address_follows_a_direct_jump():
    settings = config(cmp={0: (BASE + 0x104, ACTION_STOP)})
    model = run(settings, [[block(BASE + 0x100), block(BASE + 0x104, KIND_JUMP,
                                                       target=BASE + 0x400)],
                           [block(BASE + 0x400)]], stop=False)
    assert names(model.stream) == ["SYNC", "JCOUNT", "STOP"]
    assert stop_address(first(model.stream, "STOP"), BASE + 0x100, settings) == BASE + 0x400


def test_trigger_pulses_once_a_group_and_leaves_the_stream():
    groups = [[block(BASE), block(BASE + 0x40)], [block(BASE + 0x80)],
              [block(BASE + 0x40), block(BASE + 0x44), block(BASE + 0x40)]]
    plain = run(config(), groups)
    settings = config(cmp={0: (BASE + 0x40, ACTION_TRIGGER), 3: (BASE + 0x42, ACTION_TRIGGER)})
    model = run(settings, groups)
    assert model.triggers == [0, 2]
    assert model.output() == plain.output()


def test_off_comparators_change_nothing():
    groups = [[block(BASE)], [block(BASE + 0x40)], [block(BASE + 0x80, context=3)]]
    plain = run(config(), groups)
    settings = config(cmp={index: (BASE + 0x40, ACTION_OFF) for index in range(4)},
                      ctx={index: (3, 0xFFFFFFFF, ACTION_OFF) for index in range(2)})
    model = run(settings, groups)
    assert model.output() == plain.output()
    assert model.triggers == []


def test_context_comparator_matches_under_mask():
    settings = config(ctx={0: (0x25, 0x0F, ACTION_TRIGGER), 1: (0x7, 0xFF, ACTION_START)})
    model = run(settings, [[block(BASE, context=0x15)], [block(BASE + 4, context=0x16)],
                           [block(BASE + 8, context=0x07)], [block(BASE + 12, context=0x35)]])
    assert model.triggers == [0, 3]
    found = syncs(model.stream)
    assert [(reason, cycle) for _, reason, cycle in found] == [(ENABLE, 2), (CONTEXT, 3)]


def test_context_mask_of_zero_matches_every_block():
    settings = config(ctx={1: (0xDEAD, 0, ACTION_TRIGGER)})
    model = run(settings, [[block(BASE, context=cycle)] for cycle in range(5)])
    assert model.triggers == list(range(5))


def test_address_in_the_middle_of_a_block():
    for offset, hit in ((0, True), (6, True), (0x1F, True), (0x20, False), (-1, False)):
        settings = config(cmp={1: (BASE + 0x100 + offset, ACTION_TRIGGER)})
        model = run(settings, [[block(BASE + 0x100, size=0x20, count=8)]])
        assert model.triggers == ([0] if hit else []), offset


def test_address_match_does_not_wrap_at_the_top():
    top = MASK64 - 3
    settings = config(va=64, cmp={0: (top + 2, ACTION_TRIGGER), 1: (0, ACTION_TRIGGER)})
    model = run(settings, [[block(top, size=4)], [block(0x10, size=4)]])
    assert model.triggers == [0]


# RANGES
STRADDLE = [[block(BASE + 0xF0)], [block(BASE + 0xFC, size=8, count=2)],
            [block(BASE + 0x104)], [block(BASE + 0x1FC, size=8, count=2)],
            [block(BASE + 0x204)], [block(BASE + 0x180)]]


def traced_blocks(settings, groups_of_records):
    reference = Reference(settings)
    return [traced for cycle, group in enumerate(groups_of_records)
            for traced in reference.group(cycle, group)]


def test_include_range_judges_the_block_start():
    settings = config(cmp={0: (BASE + 0x100, ACTION_OFF), 1: (BASE + 0x200, ACTION_OFF)},
                      ranges=(RANGE_INCLUDE, RANGE_SINGLE))
    model = run(settings, STRADDLE)
    # The block that runs into the range from below is not traced, and the
    # block that starts inside and runs past the top is.
    assert traced_blocks(settings, STRADDLE) == [False, False, True, True, False, True]
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 2), (START, 5)]
    assert [packet.cycle for packet in model.stream.packets
            if packet.type == encoder.STOP] == [4, 6]
    stop = first(model.stream, "STOP")
    assert stop_address(stop, BASE + 0x104, settings) == BASE + 0x204


def test_exclude_range_judges_the_block_start():
    settings = config(cmp={2: (BASE + 0x100, ACTION_OFF), 3: (BASE + 0x200, ACTION_OFF)},
                      ranges=(RANGE_SINGLE, RANGE_EXCLUDE))
    model = run(settings, STRADDLE)
    assert traced_blocks(settings, STRADDLE) == [True, True, False, False, True, False]
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 0), (START, 4)]
    stop = first(model.stream, "STOP")
    assert stop_address(stop, BASE + 0xF0, settings) == BASE + 0x104


def test_include_and_exclude_combine():
    settings = config(cmp={0: (BASE + 0x100, ACTION_OFF), 1: (BASE + 0x400, ACTION_OFF),
                           2: (BASE + 0x200, ACTION_OFF), 3: (BASE + 0x300, ACTION_OFF)},
                      ranges=(RANGE_INCLUDE, RANGE_EXCLUDE))
    groups = [[block(BASE + 0x150)], [block(BASE + 0x250)], [block(BASE + 0x350)],
              [block(BASE + 0x450)]]
    model = run(settings, groups)
    assert traced_blocks(settings, groups) == [True, False, True, False]
    assert names(model.stream) == ["SYNC", "STOP", "SYNC", "STOP"]


def test_two_include_ranges_pass_either():
    settings = config(cmp={0: (BASE + 0x100, ACTION_OFF), 1: (BASE + 0x200, ACTION_OFF),
                           2: (BASE + 0x300, ACTION_OFF), 3: (BASE + 0x400, ACTION_OFF)},
                      ranges=(RANGE_INCLUDE, RANGE_INCLUDE))
    groups = [[block(BASE + 0x150), block(BASE + 0x250), block(BASE + 0x350)]]
    model = run(settings, groups)
    assert traced_blocks(settings, groups) == [True, False, True]
    assert names(model.stream) == ["SYNC", "STOP", "SYNC", "STOP"]


def test_empty_include_range_traces_nothing():
    settings = config(cmp={0: (BASE + 0x200, ACTION_OFF), 1: (BASE + 0x100, ACTION_OFF)},
                      ranges=(RANGE_INCLUDE, RANGE_SINGLE))
    model = run(settings, [[block(BASE + 0x100)], [block(BASE + 0x180)], [block(BASE + 0x200)]])
    assert model.output() == b""


def test_range_acts_on_entry():
    settings = config(cmp={0: (BASE + 0x100, ACTION_TRIGGER), 1: (BASE + 0x200, ACTION_OFF)},
                      ranges=(RANGE_ENTRY, RANGE_SINGLE))
    model = run(settings, STRADDLE + [[block(BASE + 0x100), block(BASE + 0x300),
                                       block(BASE + 0x110)]])
    # Entries at cycles 2 and 5, then twice in the last group, which pulses once.
    assert model.triggers == [2, 5, 6]
    assert model.output() == run(config(), STRADDLE + [[block(BASE + 0x100), block(BASE + 0x300),
                                                        block(BASE + 0x110)]]).output()


def test_first_block_of_a_session_can_enter():
    settings = config(cmp={2: (BASE, ACTION_TRIGGER), 3: (BASE + 0x100, ACTION_OFF)},
                      ranges=(RANGE_SINGLE, RANGE_ENTRY))
    groups = [[block(BASE + 0x10)], [block(BASE + 0x20)]]
    model = Encoder(settings)
    model.group(groups[0], 0, 0)
    model.group(groups[1], 1, 1)
    model.stop_marker(2)
    model.group(groups[1], 3, 3)
    assert model.triggers == [0, 3]


def test_range_entry_skips_trap_records():
    settings = config(cmp={0: (BASE + 0x100, ACTION_TRIGGER), 1: (BASE + 0x200, ACTION_OFF)},
                      ranges=(RANGE_ENTRY, RANGE_SINGLE))
    model = run(settings, [[block(BASE + 0x100), trap(BASE + 0x104, BASE + 0x180)],
                           [block(BASE + 0x180)]])
    assert model.triggers == [0]


def test_include_range_with_a_start_on_entry():
    settings = config(cmp={0: (BASE + 0x100, ACTION_START), 1: (BASE + 0x200, ACTION_OFF),
                           2: (BASE + 0x104, ACTION_STOP)},
                      ranges=(RANGE_INCLUDE, RANGE_SINGLE))
    groups = [[block(BASE + 0x40)], [block(BASE + 0x100)], [block(BASE + 0x104)],
              [block(BASE + 0x108)], [block(BASE + 0x40)], [block(BASE + 0x110)]]
    model = run(settings, groups)
    assert traced_blocks(settings, groups) == [False, True, True, False, False, True]
    assert timeline(model.stream) == [("SYNC", 1), ("STOP", 3), ("SYNC", 5), ("STOP", 6)]
    assert [reason for _, reason, _ in syncs(model.stream)] == [ENABLE, START]


def test_trap_is_judged_by_its_handler():
    settings = config(cmp={0: (BASE, ACTION_OFF), 1: (BASE + 0x1000, ACTION_OFF)},
                      ranges=(RANGE_INCLUDE, RANGE_SINGLE))
    kernel = 0x90000000
    model = run(settings, [[block(BASE + 0x10), trap(BASE + 0x14, kernel)],
                           [block(kernel, KIND_XRET, target=BASE + 0x18)],
                           [block(BASE + 0x18)]])
    assert names(model.stream) == ["SYNC", "STOP", "SYNC", "STOP"]
    assert stop_address(first(model.stream, "STOP"), BASE + 0x10, settings) == BASE + 0x14
    model = run(settings, [[block(BASE + 0x10), trap(BASE + 0x14, BASE + 0x800)],
                           [block(BASE + 0x800)]])
    assert names(model.stream) == ["SYNC", "TRAP", "STOP"]


# START AND STOP TOGETHER
def test_start_and_stop_on_one_block_trace_it():
    settings = config(cmp={0: (BASE + 0x104, ACTION_START), 1: (BASE + 0x10C, ACTION_STOP)})
    model = run(settings, [[block(BASE + 0x100)], [block(BASE + 0x104, KIND_BRANCH, taken=1,
                                                         target=BASE + 0x200, size=12, count=3)],
                           [block(BASE + 0x200)]], stop=False)
    assert names(model.stream) == ["SYNC", "PMAP", "STOP"]
    assert sync_address(first(model.stream, "SYNC"), settings) == BASE + 0x104
    assert stop_address(first(model.stream, "STOP"), BASE + 0x104, settings) == BASE + 0x200
    assert model.stream.packets[-1].cycle == 2


def test_start_and_stop_on_one_block_while_on():
    settings = config(cmp={0: (BASE + 0x104, ACTION_START), 1: (BASE + 0x104, ACTION_STOP),
                           2: (BASE + 0x100, ACTION_START)})
    model = run(settings, [[block(BASE + 0x100), block(BASE + 0x104), block(BASE + 0x108)]],
                stop=False)
    assert names(model.stream) == ["SYNC", "STOP"]
    assert stop_address(first(model.stream, "STOP"), BASE + 0x100, settings) == BASE + 0x108


def test_stop_then_start_on_the_next_block_goes_on():
    settings = config(cmp={0: (BASE + 0x104, ACTION_STOP), 1: (BASE + 0x108, ACTION_START)})
    model = run(settings, [[block(BASE + 0x100)],
                           [block(BASE + 0x104), block(BASE + 0x108), block(BASE + 0x10C)]],
                stop=False)
    assert names(model.stream) == ["SYNC"]


def test_stop_and_start_two_lanes_apart():
    settings = config(cmp={0: (BASE + 0x104, ACTION_STOP), 1: (BASE + 0x10C, ACTION_START)},
                      ctx={0: (0, 0, ACTION_START)})
    model = run(settings, [[block(BASE + 0x100)],
                           [block(BASE + 0x104), block(BASE + 0x108), block(BASE + 0x10C)]],
                stop=False)
    # The context comparator starts every block, so the stop block is traced
    # and lane 1 is traced again at once.
    assert names(model.stream) == ["SYNC"]
    settings = config(cmp={0: (BASE + 0x104, ACTION_STOP), 1: (BASE + 0x10C, ACTION_START)})
    model = run(settings, [[block(BASE + 0x10C)],
                           [block(BASE + 0x104), block(BASE + 0x108), block(BASE + 0x10C)]],
                stop=False)
    assert timeline(model.stream) == [("SYNC", 0), ("STOP", 1), ("SYNC", 1)]
    assert [reason for _, reason, _ in syncs(model.stream)] == [ENABLE, START]
    assert stop_address(first(model.stream, "STOP"), BASE + 0x10C, settings) == BASE + 0x108


def test_start_then_stop_in_one_group():
    settings = config(cmp={0: (BASE + 0x104, ACTION_START), 1: (BASE + 0x10C, ACTION_STOP)})
    model = run(settings, [[block(BASE + 0x100), block(BASE + 0x104), block(BASE + 0x108),
                            block(BASE + 0x10C)], [block(BASE + 0x110)]], stop=False)
    assert timeline(model.stream) == [("SYNC", 0), ("STOP", 1)]
    assert stop_address(first(model.stream, "STOP"), BASE + 0x104, settings) == BASE + 0x110


def test_initial_state_follows_the_start_action():
    assert run(config(cmp={3: (BASE + 0x1000, ACTION_START)}), [[block(BASE)]]).output() == b""
    assert names(run(config(cmp={3: (BASE + 0x1000, ACTION_STOP)}),
                     [[block(BASE)]]).stream) == ["SYNC", "STOP"]
    ranged = config(cmp={2: (BASE + 0x1000, ACTION_START), 3: (BASE + 0x2000, ACTION_OFF)},
                    ranges=(RANGE_SINGLE, RANGE_ENTRY))
    assert run(ranged, [[block(BASE)]]).output() == b""


# DROPPED GROUPS
STOP_AT = BASE + 0x140
START_AT = BASE + 0x180


def drop_config():
    return config(cmp={0: (START_AT, ACTION_START), 1: (STOP_AT, ACTION_STOP),
                       2: (BASE + 0x1C0, ACTION_TRIGGER)})


def test_stop_in_a_dropped_group_follows_the_ovf():
    settings = drop_config()
    groups, decisions = driven([[block(START_AT)], [block(BASE + 0x100)], [block(STOP_AT)],
                                [block(BASE + 0x100)], [block(BASE + 0x100)],
                                [block(START_AT)]], ["A", "A", "D", "D", "OD", "A"])
    model = encode_driven(groups, decisions, settings)
    assert names(model.stream) == ["SYNC", "OVF", "STOP", "SYNC"]
    ovf = first(model.stream, "OVF")
    stop = first(model.stream, "STOP")
    assert ovf[1:] == stop[1:] and ovf[0] & 0xF0 == stop[0] & 0xF0
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 0), (START, 5)]
    check_stream(model.stream)


def test_stop_on_the_last_admitted_block_follows_the_ovf():
    settings = drop_config()
    groups, decisions = driven([[block(START_AT)], [block(STOP_AT)], [block(BASE + 0x100)],
                                [block(BASE + 0x100)], [block(BASE + 0x100)]],
                               ["A", "A", "D", "OD", "A"])
    model = encode_driven(groups, decisions, settings)
    assert names(model.stream) == ["SYNC", "OVF", "STOP"]
    assert stop_address(first(model.stream, "STOP"), START_AT, settings) == STOP_AT + 4


def test_start_in_a_dropped_group_takes_the_overflow_sync():
    settings = drop_config()
    groups, decisions = driven([[block(BASE + 0x100)], [block(START_AT)], [block(BASE + 0x100)],
                                [block(BASE + 0x104)]], ["A", "D", "OD", "A"])
    model = encode_driven(groups, decisions, settings)
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [(OVERFLOW, 3)]
    assert "OVF" not in names(model.stream)


def test_stop_and_start_in_one_drop_keep_the_trace():
    settings = drop_config()
    groups, decisions = driven([[block(START_AT)], [block(STOP_AT)], [block(START_AT)],
                                [block(BASE + 0x100)], [block(BASE + 0x104)]],
                               ["A", "D", "D", "OD", "A"])
    model = encode_driven(groups, decisions, settings)
    assert names(model.stream) == ["SYNC", "OVF", "SYNC"]
    assert [reason for _, reason, _ in syncs(model.stream)] == [ENABLE, OVERFLOW]


def test_group_dropped_in_the_marker_cycle_is_judged_after_it():
    settings = drop_config()
    groups, decisions = driven([[block(START_AT)], [block(BASE + 0x100)], [block(STOP_AT)],
                                [block(BASE + 0x100)], [block(START_AT)]],
                               ["A", "D", "OD", "A", "A"])
    model = encode_driven(groups, decisions, settings)
    # The OVF closed the trace before the stop was judged, so no STOP follows
    # it, and the start keeps the overflow reason.
    assert names(model.stream) == ["SYNC", "OVF", "SYNC"]
    assert [(reason, cycle) for _, reason, cycle in syncs(model.stream)] == [
        (ENABLE, 0), (OVERFLOW, 4)]


def test_disable_after_a_dropped_stop():
    settings = drop_config()
    groups, decisions = driven([[block(START_AT)], [block(STOP_AT)], [block(BASE + 0x100)]],
                               ["A", "D", "OS", "N"])
    model = encode_driven(groups, decisions, settings)
    assert names(model.stream) == ["SYNC", "OVF", "STOP"]
    check_stream(model.stream)


def test_triggers_in_dropped_groups_only_while_enabled():
    settings = drop_config()
    trigger = [block(BASE + 0x1C0)]
    groups, decisions = driven([trigger] * 6, ["N", "A", "D", "OD", "S", "N"])
    model = encode_driven(groups, decisions, settings)
    assert model.triggers == [1, 2, 3]


def test_restart_sets_the_state_again():
    settings = drop_config()
    groups, decisions = driven([[block(START_AT)], [block(BASE + 0x100)], [block(START_AT)]],
                               ["A", "RA", "A"])
    model = encode_driven(groups, decisions, settings)
    assert [names(epoch) for epoch in model.epochs] == [["SYNC"], ["SYNC"]]
    assert model.epochs[1].packets[0].cycle == 2


def test_overflow_marker_with_its_stop_is_the_largest_marker():
    packets_most = 0
    bytes_most = 0
    for _, state in bounds._initial_states(32):
        if not state.open:
            continue
        state.session = True
        state.trace_on = False
        state.overflow_marker(0)
        found = [packet for packet in state.stream.packets if packet.type != encoder.PAD]
        assert [packet.type for packet in found][-2:] == [encoder.OVF, encoder.STOP]
        packets_most = max(packets_most, len(found))
        bytes_most = max(bytes_most, sum(packet.length for packet in found))
    assert (packets_most, bytes_most) == (4, 26)


# SV39 UPPER HALF
def test_sv39_comparator_matches_in_the_upper_half():
    high = 0xFFFFFFC000001000
    for written in (high, high & SV39_ALIAS):
        settings = config(va=39, cmp={0: (written + 8, ACTION_TRIGGER),
                                      2: (written, ACTION_OFF), 3: (written + 0x100, ACTION_OFF)},
                          ranges=(RANGE_SINGLE, RANGE_INCLUDE))
        model = run(settings, [[block(0x80000000)], [block(high, size=16, count=4)],
                               [block(high & SV39_ALIAS, size=16, count=4)]])
        assert model.triggers == [1, 2]
        assert [cycle for _, _, cycle in syncs(model.stream)] == [1]
        assert names(model.stream) == ["SYNC", "STOP"]


def test_sv39_upper_range_round_trip(synthetic):
    program = synthetic["far"]
    settings = config(va=39, bmap=7, jtc=4, ras=1,
                      cmp={0: (HIGH_BASE, ACTION_TRIGGER),
                           1: ((HIGH_BASE + 0x1000) & SV39_ALIAS, ACTION_OFF)},
                      ranges=(RANGE_INCLUDE, RANGE_SINGLE))
    model = encode_commit_records(program.records, settings)
    check_stream(model.stream)
    expected, triggers = commit_reference(program, settings)
    assert expected and all(pc >= HIGH_BASE for pc in expected)
    _, found = decoded_pcs(program, model)
    assert found == expected
    assert model.triggers == triggers and len(triggers) == 120


# CONFIGURATION AND REGISTERS
def test_configuration_json(tmp_path):
    path = tmp_path / "cmp.json"
    path.write_text(json.dumps({
        "va": 39, "bmap": 32, "jtc": 16, "ras": 32, "sync_per": 4096,
        "cmp_addr": ["0xffffffffc0000000", "0x7fc0001000", 0, 16],
        "cmp_action": ["trigger", "off", "stop", 1],
        "ctx_value": ["0x12", 0], "ctx_mask": [255, "0"], "ctx_action": ["start", "off"],
        "range_mode": ["include", "single"]}))
    loaded = config_module.load(path)
    assert loaded.cmp_addr == (0xFFFFFFFFC0000000, 0x7FC0001000, 0, 16)
    assert loaded.cmp_action == (ACTION_TRIGGER, ACTION_OFF, ACTION_STOP, ACTION_START)
    assert loaded.ctx_action == (ACTION_START, ACTION_OFF)
    assert loaded.cmp_ctrl == 0x3 | 2 << 4 | 1 << 6 | 1 << 8 | RANGE_INCLUDE << 12
    assert config_module.from_cmp_ctrl(Config(), loaded.cmp_ctrl)._replace(
        cmp_addr=loaded.cmp_addr, ctx_value=loaded.ctx_value, ctx_mask=loaded.ctx_mask,
        va=39, jtc=16, ras=32) == loaded


@pytest.mark.parametrize("field, value", [
    ("cmp_addr", [0, 0, 0]), ("cmp_addr", [1 << 64, 0, 0, 0]), ("cmp_addr", [-1, 0, 0, 0]),
    ("cmp_action", ["go", "off", "off", "off"]), ("cmp_action", [4, 0, 0, 0]),
    ("ctx_value", [1 << 32, 0]), ("ctx_mask", "0"), ("ctx_action", [True, 0]),
    ("range_mode", ["both", "single"]), ("range_mode", [0, 4]),
])
def test_configuration_refusals(tmp_path, field, value):
    path = tmp_path / "bad.json"
    path.write_text(json.dumps({"va": 48, "bmap": 32, "jtc": 0, "ras": 0, "sync_per": 4096,
                                field: value}))
    with pytest.raises(ConfigError):
        config_module.load(path)


@pytest.mark.parametrize("pair, mode", [(0, RANGE_ENTRY), (0, RANGE_INCLUDE), (1, RANGE_EXCLUDE)])
def test_high_comparator_of_a_range_has_no_action(pair, mode):
    with pytest.raises(ConfigError):
        config(cmp={2 * pair + 1: (BASE, ACTION_TRIGGER)},
               ranges=tuple(mode if index == pair else RANGE_SINGLE for index in range(2)))
    config(cmp={2 * pair: (BASE, ACTION_TRIGGER)},
           ranges=tuple(mode if index == pair else RANGE_SINGLE for index in range(2)))


def register_rows():
    with REGISTER_TABLE.open(newline="") as handle:
        return list(csv.DictReader(handle))


def test_control_word_matches_the_register_table():
    fields = {row["field"]: (int(row["lsb"]), int(row["width"]))
              for row in register_rows() if row["register"] == "CMP_CTRL"}
    assert fields == {"ADDR0": (0, 2), "ADDR1": (2, 2), "ADDR2": (4, 2), "ADDR3": (6, 2),
                      "CTX0": (8, 2), "CTX1": (10, 2), "RANGE01": (12, 2), "RANGE23": (14, 2)}
    for name, (lsb, _) in fields.items():
        word = 1 << lsb
        settings = config_module.from_cmp_ctrl(Config(), word)
        assert settings.cmp_ctrl == word, name


def test_register_map_has_no_overlap():
    words = {}
    for row in register_rows():
        offset = int(row["offset"], 0)
        for index in range(int(row["count"])):
            address = offset + index * int(row["stride"])
            owner = words.setdefault(address, row["register"])
            assert owner == row["register"], f"{row['register']} meets {owner} at {address:#x}"
    assert max(words) < 0x1000 and all(address % 4 == 0 for address in words)
    harts = [[address for address, name in words.items() if name.startswith("CMP_")
              and (address - 0x200) // 64 == hart] for hart in range(8)]
    assert all(len(block_words) == 13 for block_words in harts)


def test_existing_configurations_keep_their_streams():
    for path in sorted(CFG_DIR.glob("*.json")):
        loaded = config_module.load(path)
        if path.stem.startswith("cmp_") or loaded.data_mode:
            continue
        default = Config()
        assert (loaded.cmp_action, loaded.ctx_action, loaded.range_mode) == (
            default.cmp_action, default.ctx_action, default.range_mode), path.name


@pytest.mark.parametrize("cfg, name", [
    ("cmp_trigger", "sort_quick"), ("cmp_upper", "sv39_upper"),
    ("cmp_startstop", "sys_write"), ("cmp_startstop", "interp_switch"),
    ("cmp_exclude", "sys_counter"),
])
def test_configuration_files_round_trip(cfg, name):
    settings = config_module.load(CFG_DIR / f"{cfg}.json")
    program = real_program(name)
    model = encode_commit_records(program.records, settings)
    check_stream(model.stream)
    expected, triggers = commit_reference(program, settings)
    _, found = decoded_pcs(program, model)
    assert found == expected
    assert model.triggers == triggers
    assert expected


def test_trigger_file_round_trip(tmp_path):
    path = tmp_path / "triggers.txt"
    with path.open("w") as handle:
        records.write_triggers([3, 7, 8], handle)
    assert records.read_triggers(path) == [3, 7, 8]


# RANDOM SETTINGS
def random_settings(program, generator, va):
    blocks = [record for record in program.records if record.count]

    def address():
        record = generator.choice(blocks)
        return (record.start + generator.randrange(record.size)) & MASK64

    addresses = [address() for _ in range(4)]
    actions = [generator.choice((ACTION_OFF, ACTION_START, ACTION_STOP, ACTION_TRIGGER))
               for _ in range(4)]
    modes = []
    for pair in range(2):
        mode = generator.choice((RANGE_SINGLE, RANGE_SINGLE, RANGE_ENTRY, RANGE_INCLUDE,
                                 RANGE_EXCLUDE))
        if mode != RANGE_SINGLE:
            low, high = sorted(addresses[2 * pair:2 * pair + 2])
            if generator.random() < 0.1:
                low, high = high, low
            addresses[2 * pair:2 * pair + 2] = [low, high + generator.randrange(64)]
            actions[2 * pair + 1] = ACTION_OFF
        modes.append(mode)
    contexts = [generator.choice(((0, 0), (1, 1), (0, 0xFFFFFFFF)))
                + (generator.choice((ACTION_OFF, ACTION_OFF, ACTION_START, ACTION_STOP,
                                     ACTION_TRIGGER)),)
                for _ in range(2)]
    return config(va=va, bmap=generator.choice((1, 7, 32)), jtc=generator.choice((0, 4, 16)),
                  ras=generator.choice((0, 1, 32)), sync_per=generator.choice((16, 4096)),
                  priv=generator.choice((0xF, 0xF, 0b1000, 0b0001)),
                  cmp={index: (addresses[index], actions[index]) for index in range(4)},
                  ctx={index: contexts[index] for index in range(2)}, ranges=tuple(modes))


def va_for(program):
    return 39 if any(pc >= HIGH_BASE for pc in program.pcs[:2000]) else 48


@pytest.mark.parametrize("seed", range(12))
def test_random_settings_commit_log(synthetic, seed):
    generator = random.Random(7000 + seed)
    program = synthetic[sorted(synthetic)[seed % len(synthetic)]]
    settings = random_settings(program, generator, va_for(program))
    model = encode_commit_records(program.records, settings)
    check_stream(model.stream)
    expected, triggers = commit_reference(program, settings)
    _, found = decoded_pcs(program, model)
    assert found == expected, settings
    assert model.triggers == triggers


@pytest.mark.parametrize("seed", range(12))
def test_random_settings_driven(synthetic, seed):
    generator = random.Random(9000 + seed)
    program = synthetic[sorted(synthetic)[seed % len(synthetic)]]
    settings = random_settings(program, generator, va_for(program))
    groups, decisions = random_decisions(random_groups(program.records, generator), generator)
    decisions = [decision for decision in decisions if decision[1] != "R"]

    reference = Reference(settings)
    traced_instructions = 0
    lookup = {group.cycle: group for group in groups}
    for cycle, code in decisions:
        if code == "S":
            reference.disable()
        elif code in "AD":
            flags = reference.group(cycle, lookup[cycle].records)
            if code == "A":
                traced_instructions += sum(record.count for record, traced
                                           in zip(lookup[cycle].records, flags) if traced)

    model = encode_driven(groups, decisions, settings)
    check_stream(model.stream)
    assert model.triggers == reference.triggers
    image = sink.build_image([sink_stream(model)])
    assert compare.compare_sink(model, image, 0).ok
    stream, offsets = sink.hart_stream(image, 0)
    result = decoder.decode(program.image, stream, offsets)
    assert result.errors == []
    ok, checked, message = decoder.check_segments(result.segments, program.pcs, allow_empty=True)
    assert ok, message
    assert checked == traced_instructions


@pytest.mark.parametrize("name, seed", [("sys_counter", 1), ("interp_table", 2)])
def test_random_settings_program(name, seed):
    generator = random.Random(seed)
    program = real_program(name)
    settings = random_settings(program, generator, 48)
    model = encode_commit_records(program.records, settings)
    expected, triggers = commit_reference(program, settings)
    _, found = decoded_pcs(program, model)
    assert found == expected
    assert model.triggers == triggers
