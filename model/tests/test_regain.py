import json
import random

import pytest

from conftest import ROUND_TRIP_CONFIGS
from helpers import driven
from sbt import decoder, encoder, records, sink
from sbt.config import Config
from sbt.encoder import FRAME_BYTES, JTC, OVF, SYNC
from test_cli import run
from test_random import random_model
from test_sink import drive, restart_cut, sink_stream

CONFIG = Config(va=64, bmap=7, jtc=4, ras=1, sync_per=16)


def overflow_regains(result):
    return [regain for regain in result.regains if regain.reason == "overflow"]


def after_first_overflow(data):
    return next(offset + length for offset, length, packet_type in decoder.scan_packets(data)
                if packet_type == OVF)


def with_cache_hits(data, count):
    """The stream with count JTC packets between its first OVF and the SYNC after it.

    The decoder has no position there, so it reads them without taking a
    target, and only the regain distance grows.
    """
    offset = after_first_overflow(data)
    return data[:offset] + bytes([JTC]) * count + data[offset:]


# DISTANCES
def test_overflow_regained_at_next_sync(synthetic):
    program = synthetic["dispatch"]
    groups, decisions = drive(program, 1)
    model = encoder.encode_driven(groups, decisions, CONFIG)
    result = decoder.decode(program.image, model.output())
    assert result.errors == []
    regains = overflow_regains(result)
    assert len(regains) == 1
    assert regains[0].distance == 1
    assert regains[0].closed_by == "SYNC overflow"
    data = model.output()
    kinds = [packet_type for _, _, packet_type in decoder.scan_packets(data)]
    assert kinds[regains[0].position - 1] == OVF
    assert kinds[regains[0].position] == SYNC


def test_flush_during_drop(synthetic):
    program = synthetic["calls"]
    grouped = records.canonical_groups(program.records)
    groups, decisions = driven(grouped[:12], ["A"] * 8 + ["D", "D", "OSD", "N"])
    result = decoder.decode(program.image,
                            encoder.encode_driven(groups, decisions, CONFIG).output())
    assert result.gaps == ["overflow"]
    assert [(regain.distance, regain.closed_by) for regain in result.regains] == [(0, "")]

    groups, decisions = driven(grouped[:14], ["A"] * 8 + ["D", "D", "OSD", "N", "A", "A"])
    result = decoder.decode(program.image,
                            encoder.encode_driven(groups, decisions, CONFIG).output())
    assert [(regain.distance, regain.closed_by) for regain in overflow_regains(result)] == \
        [(1, "SYNC enable")]


def test_restart_regained_at_its_sync(synthetic):
    program = synthetic["syscall"]
    groups, decisions = drive(program, 2)
    model = encoder.encode_driven(groups, decisions, CONFIG)
    data, frames = sink_stream(model, restart_cut(model.epochs[0]))
    result = decoder.decode(program.image, data, [frame * FRAME_BYTES for frame in frames])
    assert result.errors == []
    assert [(regain.reason, regain.distance, regain.closed_by) for regain in result.regains] == [
        ("packet cut at an entry point", 1, "SYNC restart"), ("restart", 1, "SYNC restart")]


def test_late_sync_counts_every_packet(synthetic):
    program = synthetic["dispatch"]
    groups, decisions = drive(program, 1)
    data = with_cache_hits(encoder.encode_driven(groups, decisions, CONFIG).output(), 20)
    result = decoder.decode(program.image, data)
    assert [regain.distance for regain in overflow_regains(result)] == [21]


def test_random_drops_regain_within_sync_period(synthetic):
    gaps = 0
    for seed in range(6):
        generator = random.Random(300 + seed)
        program = synthetic[sorted(synthetic)[seed % len(synthetic)]]
        config = ROUND_TRIP_CONFIGS[seed % len(ROUND_TRIP_CONFIGS)]
        model = random_model(program, config, generator)
        data, entries = sink.hart_stream(sink.build_image([sink_stream(model)]), 0)
        result = decoder.decode(program.image, data, entries)
        assert result.errors == []
        for regain in overflow_regains(result):
            assert regain.closed_by, f"seed {seed}: gap after packet {regain.position} stays open"
            assert regain.distance <= config.sync_per
            gaps += 1
    assert gaps > 0


# COMMAND LINE
@pytest.fixture(scope="module")
def short_period(tmp_path_factory):
    path = tmp_path_factory.mktemp("regain") / "short.json"
    path.write_text(json.dumps(CONFIG._asdict()))
    return path


@pytest.mark.parametrize("hits, passes", [(15, True), (16, False)])
def test_decode_holds_overflow_gap_to_sync_period(synthetic, short_period, tmp_path, hits,
                                                  passes):
    program = synthetic["dispatch"]
    groups, decisions = drive(program, 1)
    stream = tmp_path / "late.pkt"
    stream.write_bytes(with_cache_hits(
        encoder.encode_driven(groups, decisions, CONFIG).output(), hits))
    window = program.commits_path

    checked = run("decode", "--elf", program.elf_path, "--trace", stream, "--stream",
                  "--check", window, "--cfg", short_period)
    limit = CONFIG.sync_per
    assert f"regain after overflow: 1 gap, exact PC at most {hits + 1} packets".encode() \
        in checked.stdout
    if passes:
        assert checked.returncode == 0, checked.stdout
    else:
        assert checked.returncode == 1
        assert f"no exact PC within {limit} packets".encode() in checked.stdout

    unchecked = run("decode", "--elf", program.elf_path, "--trace", stream, "--stream",
                    "--check", window)
    assert unchecked.returncode == 0, unchecked.stdout



@pytest.mark.parametrize("hits, passes", [(15, True), (16, False)])
def test_decode_holds_open_gap_at_the_end(synthetic, short_period, tmp_path, hits, passes):
    program = synthetic["dispatch"]
    groups, decisions = drive(program, 1)
    data = with_cache_hits(encoder.encode_driven(groups, decisions, CONFIG).output(), hits)
    stream = tmp_path / "open.pkt"
    stream.write_bytes(data[:after_first_overflow(data) + hits])

    checked = run("decode", "--elf", program.elf_path, "--trace", stream, "--stream",
                  "--check", program.commits_path, "--cfg", short_period)
    assert b"1 open at the end of the stream" in checked.stdout
    assert checked.returncode == (0 if passes else 1), checked.stdout
