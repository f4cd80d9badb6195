import random

import pytest

from conftest import ROOT
from sbt import config as config_module
from sbt import encoder
from sbt.config import Config
from sbt.encoder import canonical, compress, expand, jcount_packet, map_packet, pmap_packet
from sbt.isa import MASK64, sign_extend

VA_WIDTHS = (39, 48, 57, 64)


def reference_length(value):
    """Fewest whole bytes whose sign extension from bit 8L-1 gives the value back."""
    for length in range(1, 9):
        if sign_extend(value, 8 * length) == value:
            return length
    raise AssertionError(value)


# ADDRESS COMPRESSION
@pytest.mark.parametrize("value, length", [
    (0, 1), (1, 1), (0x7F, 1), (0x80, 2), (-1, 1), (-0x80, 1), (-0x81, 2),
    (0x7FFF, 2), (0x8000, 3), (1 << 38, 5), (-(1 << 38), 5), ((1 << 63) - 1, 8), (-(1 << 63), 8),
])
def test_trimmed_length_sign_runs(value, length):
    assert encoder.trimmed_length(value) == length
    assert reference_length(value) == length


def test_trimmed_length_random():
    generator = random.Random(3)
    for _ in range(20000):
        bits = generator.randrange(1, 65)
        value = sign_extend(generator.getrandbits(bits), bits)
        assert encoder.trimmed_length(value) == reference_length(value)


@pytest.mark.parametrize("va", VA_WIDTHS)
def test_compress_round_trip_and_choice(va):
    generator = random.Random(va)
    mask = (1 << va) - 1
    for _ in range(5000):
        reference = canonical(generator.getrandbits(64), va)
        span = generator.choice((8, 16, 30, va - 1, va))
        target = canonical(reference + sign_extend(generator.getrandbits(span), span), va)
        if generator.random() < 0.2:
            target = canonical(reference ^ generator.getrandbits(span), va)
        form, length, payload = compress(target, reference, va)
        delta = reference_length(sign_extend((target - reference) & mask, va))
        xor = reference_length(sign_extend((target ^ reference) & mask, va))
        assert length == min(delta, xor)
        assert form == (1 if xor < delta else 0)
        assert payload < 1 << 8 * length
        assert expand(form, length, payload, reference, va) == target


def test_tie_sends_delta():
    form, length, payload = compress(0x80000001, 0x80000000, 48)
    assert (form, length, payload) == (0, 1, 0x01)


def test_xor_wins_when_shorter():
    reference = 0x1234
    target = ~reference & MASK64
    form, length, payload = compress(target, reference, 64)
    assert (form, length, payload) == (1, 1, 0xFF)
    assert encoder.address_packet(encoder.ADDR, target, reference, 64) == bytes([0x13, 0xFF])


def test_sv48_crossing_into_upper_half():
    reference = 0x00007FFFFFFFF000
    target = 0xFFFF800000000000
    assert compress(target, reference, 48) == (0, 2, 0x1000)
    assert encoder.address_packet(encoder.ADDR, target, reference, 48) == bytes([0x23, 0x00,
                                                                                  0x10])


def test_sv39_user_jump_to_upper_half():
    reference = 0x0000000080000100
    target = 0xFFFFFFFFC0000000
    form, length, payload = compress(target, reference, 39)
    assert length == 5
    assert expand(form, length, payload, reference, 39) == target


@pytest.mark.parametrize("va", (39, 48, 57))
def test_non_canonical_target_reported_by_low_bits(va):
    raw = 1 << (va - 1)
    assert canonical(raw, va) == (MASK64 << (va - 1)) & MASK64
    form, length, payload = compress(canonical(raw, va), 0x1000, va)
    assert expand(form, length, payload, 0x1000, va) == canonical(raw, va)


def test_delta_wraps_modulo_va():
    reference = canonical((1 << 38) - 4, 39)
    target = canonical(1 << 38, 39)
    form, length, payload = compress(target, reference, 39)
    assert (form, length, payload) == (0, 1, 4)
    assert expand(form, length, payload, reference, 39) == 0xFFFFFFC000000000


# MAP PACKETS
def map_bit(packet, index):
    if index < 4:
        return (packet[0] >> (4 + index)) & 1
    index -= 4
    return (packet[1 + index // 8] >> (index % 8)) & 1


def pmap_bit(packet, index):
    if index < 4:
        return (packet[0] >> (4 + index)) & 1
    if index < 7:
        return (packet[1] >> (5 + index - 4)) & 1
    index -= 7
    return (packet[2 + index // 8] >> (index % 8)) & 1


@pytest.mark.parametrize("bmap", range(1, 33))
def test_map_packing(bmap):
    generator = random.Random(bmap)
    bits = generator.getrandbits(bmap)
    packet = map_packet(bits, bmap)
    assert len(packet) == 1 + max(0, -(-(bmap - 4) // 8))
    assert packet[0] & 0xF == 0x1
    for index in range(bmap):
        assert map_bit(packet, index) == (bits >> index) & 1
    assert int.from_bytes(packet, "little") >> 4 >> bmap == 0


@pytest.mark.parametrize("count", range(1, 32))
def test_partial_map_packing(count):
    bits = random.Random(count).getrandbits(count)
    packet = pmap_packet(bits, count)
    assert len(packet) == 2 + max(0, -(-(count - 7) // 8))
    assert packet[0] & 0xF == 0x2
    assert packet[1] & 0x1F == count
    for index in range(count):
        assert pmap_bit(packet, index) == (bits >> index) & 1
    for index in range(count, 4 + 3 + 8 * (len(packet) - 2)):
        assert pmap_bit(packet, index) == 0


# JUMP COUNT
@pytest.mark.parametrize("count, body", [
    (1, b"\x19"), (15, b"\xf9"), (16, b"\x09\x10\x00"), (0xFF00, b"\x09\x00\xff"),
    (65535, b"\x09\xff\xff"),
])
def test_jump_count_forms(count, body):
    assert jcount_packet(count) == body


def test_jump_count_above_limit_refused():
    with pytest.raises(OverflowError):
        jcount_packet(65536)


# CONFIG FIELD
def test_config_field():
    config = Config(va=48, bmap=32, jtc=16, ras=32, sync_per=4096)
    assert config.code == 1 | 31 << 2 | 3 << 7 | 32 << 9
    assert config_module.from_code(config.code)._replace(sync_per=4096) == config


@pytest.mark.parametrize("field, value", [
    ("va", 40), ("bmap", 0), ("bmap", 33), ("jtc", 2), ("ras", 33), ("sync_per", 15),
    ("sync_per", 65537), ("priv", 16),
])
def test_config_range(field, value):
    with pytest.raises(config_module.ConfigError):
        config_module.check(Config()._replace(**{field: value}))


def test_testbench_configs_load():
    paths = sorted((ROOT / "dv" / "tests" / "cases" / "cfg").glob("*.json"))
    assert paths
    for path in paths:
        config_module.load(path)
