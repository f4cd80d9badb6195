import random

import pytest

from conftest import ROUND_TRIP_CONFIGS, real_program
from helpers import check_stream
from sbt import compare, decoder, encoder, sink
from sbt.encoder import FRAME_BYTES
from sbt.records import Group
from test_sink import sink_stream


def random_groups(records, generator):
    """Regroup records as a core might, within the limits of the retire interface."""
    groups = []
    index = 0
    while index < len(records):
        limit = generator.randint(1, 4)
        group = []
        instructions = 0
        uninferable = 0
        while index < len(records) and len(group) < limit:
            record = records[index]
            extra = 1 if record.kind >= 4 else 0
            if instructions + record.count > 8 or uninferable + extra > 2:
                break
            group.append(record)
            instructions += record.count
            uninferable += extra
            index += 1
        groups.append(group)
    return groups


def random_decisions(grouped, generator):
    groups = []
    decisions = []
    cycle = 0
    state = "on"
    remaining = 0
    for records in grouped:
        cycle += generator.randint(1, 3)
        codes = ""
        if state == "on":
            draw = generator.random()
            if draw < 0.02:
                decisions.append((cycle, "S"))
                cycle += 1
                state, remaining = "off", generator.randint(0, 6)
            elif draw < 0.04:
                state, remaining = "drop", generator.randint(1, 6)
            elif draw < 0.05:
                decisions.append((cycle, "R"))
                cycle += 1
        if state == "off":
            codes = "N"
            remaining -= 1
            if remaining < 0:
                state, codes = "on", "A"
        elif state == "drop":
            remaining -= 1
            codes = "D" if remaining > 0 else "OD"
            if remaining <= 0:
                state = "on"
        else:
            codes = "A"
        for code in codes:
            decisions.append((cycle, code))
        groups.append(Group(cycle, cycle, records))
    decisions.append((cycle + 1, "S"))
    return groups, decisions


def random_model(program, config, generator):
    groups, decisions = random_decisions(random_groups(program.records, generator), generator)
    model = encoder.encode_driven(groups, decisions, config)
    for epoch in model.epochs:
        check_stream(epoch)
    assert len(model.epochs[-1].data) % FRAME_BYTES == 0
    return model


def random_run(program, config, generator):
    model = random_model(program, config, generator)
    data, entries = sink_stream(model)
    image = sink.build_image([(data, entries)])
    assert compare.compare_sink(model, image, 0).ok
    stream, offsets = sink.hart_stream(image, 0)
    result = decoder.decode(program.image, stream, offsets)
    assert result.errors == []
    ok, _, message = decoder.check_segments(result.segments, program.pcs)
    assert ok, message


@pytest.mark.parametrize("seed", range(8))
def test_random_grouping_and_decisions(synthetic, seed):
    generator = random.Random(seed)
    program = synthetic[sorted(synthetic)[seed % len(synthetic)]]
    config = ROUND_TRIP_CONFIGS[seed % len(ROUND_TRIP_CONFIGS)]
    if seed % 3 == 2:
        program = synthetic["syscall"]
        config = config._replace(priv=generator.choice((0b0001, 0b1000)))
    random_run(program, config, generator)


@pytest.mark.parametrize("name, seed", [("interp_table", 1), ("sys_counter", 2)])
def test_random_decisions_program(name, seed):
    random_run(real_program(name), ROUND_TRIP_CONFIGS[seed], random.Random(seed))


def decodes(program, image, wptr=None, full=False):
    data, entries = sink.hart_stream(image, 0, wptr)
    result = decoder.decode(program.image, data, entries, wptr is not None, full)
    assert result.errors == []
    ok, _, message = decoder.check_segments(result.segments, program.pcs, allow_empty=True)
    assert ok, message
    return entries


@pytest.mark.parametrize("seed", range(4))
def test_random_stopped_and_wrapped_sinks(synthetic, seed):
    generator = random.Random(100 + seed)
    program = synthetic[sorted(synthetic)[seed]]
    config = ROUND_TRIP_CONFIGS[seed]._replace(sync_per=16)
    model = random_model(program, config, generator)
    image = sink.build_image([sink_stream(model)])
    segments = len(image) // sink.SEGMENT_BYTES

    for count in sorted(generator.sample(range(segments), min(segments, 6))):
        stopped = image[:count * sink.SEGMENT_BYTES]
        assert compare.compare_sink(model, stopped, 0, full=True).ok
        decodes(program, stopped, full=True)

    for count in sorted(generator.sample(range(1, segments), min(segments - 1, 6))):
        wrapped, wptr = sink.wrap_image(image, count * sink.SEGMENT_BYTES)
        result = compare.compare_sink(model, wrapped, 0, wptr)
        assert result.ok, f"{count} segments: {result.problems}"
        assert decodes(program, wrapped, wptr) or result.undecodable
