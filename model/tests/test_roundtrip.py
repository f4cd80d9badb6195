import math

import pytest

import programs
from conftest import ROUND_TRIP_CONFIGS, config_id, measured_names, program_names, real_program
from helpers import block, check_stream, trap
from sbt import decoder, elf, encoder
from sbt.config import Config
from sbt.isa import KIND_JUMP
from sbt.records import canonical_groups
from synthetic import A0, LOW_BASE, ZERO, Assembler, write_elf

FILTERS = (0b0001, 0b1000)
TARGET_BITS_PER_INSTRUCTION = 0.8
NOMINAL = Config(va=48, bmap=32, jtc=16, ras=32, sync_per=4096)


def round_trip(program, config):
    model = encoder.encode_commit_records(program.records, config)
    check_stream(model.stream)
    result = decoder.decode(program.image, model.output())
    assert result.errors == []
    assert [pc for segment in result.segments for pc in segment] == program.pcs
    assert result.gaps == ["stop"]


def filtered_round_trip(program, priv):
    model = encoder.encode_commit_records(program.records, NOMINAL._replace(priv=priv))
    check_stream(model.stream)
    result = decoder.decode(program.image, model.output())
    assert result.errors == []
    expected = [pc for line_priv, pc, _ in program.entries if (priv >> line_priv) & 1]
    assert [pc for segment in result.segments for pc in segment] == expected
    if expected:
        ok, checked, message = decoder.check_segments(result.segments, program.pcs)
        assert ok, message
        assert checked == len(expected)


# SYNTHETIC LOGS
@pytest.mark.parametrize("config", ROUND_TRIP_CONFIGS, ids=config_id)
@pytest.mark.parametrize("name", sorted(programs.PROGRAMS))
def test_synthetic_round_trip(synthetic, name, config):
    round_trip(synthetic[name], config)


@pytest.mark.parametrize("priv", FILTERS)
@pytest.mark.parametrize("name", ["syscall", "calls"])
def test_synthetic_filtered_round_trip(synthetic, name, priv):
    filtered_round_trip(synthetic[name], priv)


def test_direct_jump_wait_loop_is_exact(tmp_path):
    code = Assembler(LOW_BASE)
    code.label("spin")
    code.jal(ZERO, "spin")
    code.label("handler")
    code.addi(A0, A0, 1)
    code.addi(A0, A0, 1)
    body, _ = code.code()
    write_elf(tmp_path / "spin.elf", [(LOW_BASE, body)], LOW_BASE)
    handler = code.labels["handler"]

    spins = 70000
    records = [block(LOW_BASE, KIND_JUMP, target=LOW_BASE)] * spins
    records += [trap(LOW_BASE, handler, cause=0x47), block(handler, count=2, size=8)]
    model = encoder.encode_commit_records(records, NOMINAL._replace(sync_per=65536))
    reasons = [model.stream.data[packet.offset] >> 4 for packet in model.stream.packets
               if packet.type == encoder.SYNC]
    assert reasons == [encoder.ENABLE, encoder.PERIODIC]
    result = decoder.decode(elf.Image(tmp_path / "spin.elf"), model.output())
    assert result.errors == []
    assert [pc for segment in result.segments for pc in segment] == \
        [LOW_BASE] * spins + [handler, handler + 4]


def test_canonical_grouping_limits(synthetic):
    for program in synthetic.values():
        for group in canonical_groups(program.records):
            assert 1 <= len(group) <= 4
            assert sum(record.count for record in group) <= 8
            assert sum(1 for record in group if record.kind >= 4) <= 2


# PROGRAMS OF THE TESTBENCH
@pytest.mark.parametrize("config", ROUND_TRIP_CONFIGS, ids=config_id)
@pytest.mark.parametrize("name", program_names())
def test_program_round_trip(name, config):
    round_trip(real_program(name), config)


@pytest.mark.parametrize("priv", FILTERS)
@pytest.mark.parametrize("name", program_names())
def test_program_filtered_round_trip(name, priv):
    filtered_round_trip(real_program(name), priv)


def test_bits_per_instruction_target():
    names = measured_names()
    assert len(names) >= 8
    rates = []
    for name in names:
        program = real_program(name)
        size = len(encoder.encode_commit_records(program.records, NOMINAL).output())
        rates.append(8 * size / len(program.pcs))
    mean = math.exp(sum(math.log(rate) for rate in rates) / len(rates))
    assert mean <= TARGET_BITS_PER_INSTRUCTION
