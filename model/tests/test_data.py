import pytest

from conftest import ROOT, program_names, real_program
from helpers import block, check_stream, driven, packets, trap
from sbt import compare, config as config_module, decoder, elf, encoder, records
from sbt.config import Config
from sbt.encoder import (DADDR, DMAP, DPMAP, OVF, STOP, SYNC, TRAP, data_address_packet,
                         dmap_packet, dpmap_packet)
from sbt.isa import KIND_BRANCH, LOAD, NOT_MEMORY, STORE, memory_kind
from sbt.records import GROUP_MEMORY, Memory, canonical_groups
from synthetic import A0, LOW_BASE, ZERO, Assembler, write_elf

NOMINAL = Config(va=48, bmap=32, jtc=16, ras=32, sync_per=4096)
BOTH = NOMINAL._replace(data_mode=3, data_table=16)
DATA_SETTINGS = ((3, 16), (1, 0), (2, 4), (3, 8))


def loads(start, *addresses, count=None, kind=0, target=0, taken=0, priv=3, store=0):
    """One block whose first instructions are memory instructions at the addresses."""
    count = count or max(1, len(addresses))
    record = block(start, kind=kind, target=target, taken=taken, count=count, size=4 * count,
                   priv=priv)
    return record._replace(memory=tuple(Memory(4 * index, store, address)
                                        for index, address in enumerate(addresses)))


def data_packets(stream):
    return [(name, body) for name, body in packets(stream) if name in ("DMAP", "DPMAP", "DADDR")]


def encode(records_list, settings):
    model = encoder.encode_commit_records(records_list, settings)
    check_stream(model.stream)
    return model


# PACKET BODIES
def test_data_packet_bodies():
    assert dmap_packet(0x0ABCDEF) == bytes([0xFA, 0xDE, 0xBC, 0x0A])
    assert dpmap_packet(0b1011, 4) == bytes([0xBB, 0x04])
    assert dpmap_packet(0x3FF, 10) == bytes([0xFB, 0xEA, 0x07])
    assert dpmap_packet((1 << 27) - 1, 27) == bytes([0xFB, 0xFB, 0xFF, 0xFF, 0x0F])
    assert data_address_packet(0x1000, 0x0FF0, 48) == bytes([0x0C, 0x10])
    assert data_address_packet(0x0FFF, 0x1000, 48) == bytes([0x0C, 0xFF])
    assert data_address_packet(0x1080, 0x1000, 48) == bytes([0x2C, 0x80, 0x00])


def test_sync_config_word_and_data_byte():
    assert NOMINAL.code >> 15 == 0 and NOMINAL.data_code is None
    settings = NOMINAL._replace(data_mode=2, data_table=8)
    assert settings.code == NOMINAL.code | 0x8000
    assert settings.data_code == 0x0A
    model = encode([loads(LOW_BASE, store=1)], settings)
    sync = model.stream.data[:17 + settings.address_bytes]
    assert sync[1] | sync[2] << 8 == settings.code and sync[3] == 0x0A
    assert decoder.packet_length(sync, 0, None) == 17 + settings.address_bytes
    loaded, _ = decoder.contents_config(sync, 1)
    assert (loaded.data_mode, loaded.data_table) == (2, 8)


def test_data_mode_off_leaves_the_stream_alone():
    program = [loads(LOW_BASE + 16 * index, 0x2000 + 8 * index) for index in range(40)]
    bare = [record._replace(memory=()) for record in program]
    assert encode(program, NOMINAL).output() == encode(bare, NOMINAL).output()


# CLASSIFIER
@pytest.mark.parametrize("word, kind", [
    (0x0002B283, LOAD),  # ld t0, 0(t0)
    (0x0002A303, LOAD),  # lw t1, 0(t0)
    (0x0002B007, LOAD),  # fld f0, 0(t0)
    (0x02028007, LOAD),  # vle8.v v0, (t0)
    (0x1002A2AF, LOAD),  # lr.w t0, (t0)
    (0x0002B023, STORE),  # sd zero, 0(t0)
    (0x0002B027, STORE),  # fsd f0, 0(t0)
    (0x02028027, STORE),  # vse8.v v0, (t0)
    (0x1862A2AF, STORE),  # sc.w t0, t1, (t0)
    (0x0062B2AF, STORE),  # amoadd.d t0, t1, (t0)
    (0x4398, LOAD),  # c.lw a4, 0(a5)
    (0x6398, LOAD),  # c.ld a4, 0(a5)
    (0x6502, LOAD),  # c.ldsp a0, 0(sp)
    (0xC398, STORE),  # c.sw a4, 0(a5)
    (0xE022, STORE),  # c.sdsp s0, 0(sp)
    (0x0000006F, NOT_MEMORY),  # jal
    (0x00A50513, NOT_MEMORY),  # addi
    (0x0000000F, NOT_MEMORY),  # fence
    (0x0505, NOT_MEMORY),  # c.addi
    (0x0800, NOT_MEMORY),  # c.addi4spn
])
def test_memory_classifier(word, kind):
    assert memory_kind(word) == kind


# STRIDE TABLE
def test_hits_misses_and_strides():
    settings = NOMINAL._replace(data_mode=1, data_table=4)
    model = encode([loads(LOW_BASE, 0x1000), loads(LOW_BASE, 0x1008), loads(LOW_BASE, 0x1010),
                    loads(LOW_BASE, 0x1018), loads(LOW_BASE, 0x1000)], settings)
    # miss against 0, miss against the entry, two hits, then a miss of -0x18
    assert data_packets(model.stream) == [
        ("DADDR", bytes([0x2C, 0x00, 0x10])), ("DADDR", bytes([0x0C, 0x08])),
        ("DADDR", bytes([0x0C, 0xE8])), ("DPMAP", bytes([0xCB, 0x05]))]


def test_stride_out_of_range_becomes_zero():
    settings = NOMINAL._replace(data_mode=3, data_table=4)
    model = encode([loads(LOW_BASE, 0x1000), loads(LOW_BASE, 0x9000), loads(LOW_BASE, 0x9000),
                    loads(LOW_BASE, 0x1000), loads(LOW_BASE, -0x7000 & ((1 << 64) - 1))],
                   settings)
    # +0x8000 does not fit, so 0x9000 then hits with stride 0. -0x8000 fits and hits.
    assert data_packets(model.stream) == [
        ("DADDR", bytes([0x2C, 0x00, 0x10])), ("DADDR", bytes([0x4C, 0x00, 0x80, 0x00])),
        ("DADDR", bytes([0x2C, 0x00, 0x80])), ("DPMAP", bytes([0x4B, 0x25]))]


def test_entries_are_chosen_by_instruction_address():
    settings = NOMINAL._replace(data_mode=1, data_table=4)
    # 0x..04 and 0x..14 share entry 2 at a shift of 1, 0x..08 takes entry 0
    model = encode([loads(LOW_BASE + 4, 0x1000), loads(LOW_BASE + 8, 0x5000),
                    loads(LOW_BASE + 0x14, 0x1000)], settings)
    assert [body for _, body in data_packets(model.stream)] == [
        bytes([0x2C, 0x00, 0x10]), bytes([0x2C, 0x00, 0x40]), bytes([0x0B | 0x40, 0x03])]


def test_table_size_zero_sends_every_address_against_the_previous():
    settings = NOMINAL._replace(data_mode=3, data_table=0)
    model = encode([loads(LOW_BASE, 0x1000, 0x1000, 0x0FF8)], settings)
    assert data_packets(model.stream) == [
        ("DADDR", bytes([0x2C, 0x00, 0x10])), ("DADDR", bytes([0x0C, 0x00])),
        ("DADDR", bytes([0x0C, 0xF8]))]


@pytest.mark.parametrize("mode, expected", [(1, [0x1000]), (2, [0x2000]), (3, [0x1000, 0x2000])])
def test_mode_selects_loads_or_stores(mode, expected):
    record = loads(LOW_BASE, 0x1000, 0x2000)
    record = record._replace(memory=(record.memory[0], record.memory[1]._replace(store=1)))
    model = encode([record], NOMINAL._replace(data_mode=mode, data_table=0))
    found = []
    previous = 0
    for _, body in data_packets(model.stream):
        previous = encoder.expand(0, len(body) - 1, int.from_bytes(body[1:], "little"),
                                  previous, 48)
        found.append(previous)
    assert found == expected


# VA WIDTHS
@pytest.mark.parametrize("va, length", [(39, 5), (48, 6), (57, 8), (64, 8)])
def test_upper_half_address_at_each_va(va, length):
    address = ((1 << 64) - (1 << (va - 1))) | 0x40
    settings = NOMINAL._replace(va=va, data_mode=1, data_table=0)
    model = encode([loads(LOW_BASE, address)], settings)
    (name, body), = data_packets(model.stream)
    assert len(body) == 1 + length and body[0] == DADDR | (length - 1) << 5
    assert encoder.expand(0, length, int.from_bytes(body[1:], "little"), 0, va) == address
    # a non-canonical address is sent by its low VA bits
    raw = address ^ (1 << 63) if va < 64 else address
    assert data_packets(encode([loads(LOW_BASE, raw)], settings).stream)[0][1] == body


# DATA MAP
def test_data_map_fills_in_the_middle_of_a_group():
    settings = NOMINAL._replace(data_mode=1, data_table=16)
    start = LOW_BASE + 0x100
    warm = [loads(start, 0x1000, 0x2000)]
    warm += [loads(start, 0x1000 + 8 * step, 0x2000 + 8 * step) for step in range(1, 13)]
    model = encoder.Encoder(settings)
    for record in warm:
        model.group([record])
    assert model.data_count == 28 - 2
    model.group([loads(start, 0x3000, 0x1070, 0x7000, count=4)])
    tail = packets(model.stream)[-4:]
    # bits 26 and 27 fill the map, and the DADDR of the bit-27 miss follows it
    assert [name for name, _ in tail] == ["DADDR", "DMAP", "DADDR", "DADDR"]
    assert tail[1][1] == bytes([0x0A, 0xFF, 0xFF, 0x3F])
    assert model.data_count == 1


# BARRIERS
def _r36_image(tmp_path):
    code = Assembler(LOW_BASE)
    code.ld(A0, A0, 0)
    code.addi(A0, A0, 1)
    code.addi(A0, A0, 1)
    body, _ = code.code()
    write_elf(tmp_path / "r36.elf", [(LOW_BASE, body)], LOW_BASE)
    return elf.Image(tmp_path / "r36.elf")


@pytest.mark.parametrize("table", [0, 16])
def test_stop_then_start_sync_clears_the_table(tmp_path, table):
    settings = NOMINAL._replace(priv=0b1000, data_mode=1, data_table=table)
    program = [loads(LOW_BASE, 0x1000), block(LOW_BASE + 4, priv=0),
               loads(LOW_BASE, 0x1008), block(LOW_BASE + 4)]
    model = encode(program, settings)
    names = [name for name, _ in packets(model.stream)]
    assert names.count("STOP") == 2 and names.count("SYNC") == 2
    daddrs = [body for name, body in packets(model.stream) if name == "DADDR"]
    assert daddrs == [bytes([0x2C, 0x00, 0x10]), bytes([0x2C, 0x08, 0x10])]
    result = decoder.decode(_r36_image(tmp_path), model.output())
    assert result.errors == []
    assert [item[1] for items in result.addresses for item in items] == [0x1000, 0x1008]


def test_every_barrier_flushes_the_data_map_first():
    settings = NOMINAL._replace(data_mode=1, data_table=16)
    program = [loads(LOW_BASE, 0x1000), trap(LOW_BASE + 4, LOW_BASE + 0x40),
               loads(LOW_BASE + 0x40, 0x1000), block(LOW_BASE + 0x44, priv=0)]
    model = encoder.encode_commit_records(program, settings._replace(priv=0b1000))
    names = [name for name, _ in packets(model.stream)]
    assert names == ["SYNC", "DADDR", "DPMAP", "TRAP", "DADDR", "DPMAP", "STOP"]
    # the TRAP cleared the table, so the second access is against 0, not the entry
    assert packets(model.stream)[4][1] == bytes([0x2C, 0x00, 0x10])


def test_overflow_closes_the_interval_and_items_count_as_packets():
    settings = NOMINAL._replace(data_mode=1, data_table=4, sync_per=16)
    groups, decisions = driven([[loads(LOW_BASE, 0x1000)], [loads(LOW_BASE, 0x1000)],
                                [loads(LOW_BASE, 0x1000)]], ["A", "OD", "A"])
    model = encoder.encode_driven(groups, decisions, settings)
    names = [name for name, _ in packets(model.stream)]
    assert names == ["SYNC", "DADDR", "DPMAP", "OVF", "SYNC", "DADDR"]
    plain = encoder.Encoder(settings)
    for _ in range(4):
        plain.group([loads(LOW_BASE, 0x1000, 0x1000, 0x1000, 0x1000, count=4)])
    assert plain.counter == 16 and plain.periodic_due is not None


# RECORD FORMATS
def test_retire_and_group_logs_carry_memory_records(tmp_path):
    first = loads(LOW_BASE, 0x1000, 0x2000, count=3)
    second = block(LOW_BASE + 12, kind=KIND_BRANCH, taken=1, target=LOW_BASE)
    third = loads(LOW_BASE, 0xFFFFFFFFFFFFFFF8, store=1)
    path = tmp_path / "retire.txt"
    with path.open("w") as handle:
        records.write_retire([first, second, third], handle)
    text = path.read_text().splitlines()
    assert text[1:3] == ["M 0 0 0000000000001000", "M 4 0 0000000000002000"]
    assert records.read_retire(path) == [first, second, third]

    group_path = tmp_path / "groups.txt"
    groups = [records.Group(5, 0x20, [first, second, third])]
    with group_path.open("w") as handle:
        records.write_groups(groups, handle)
    lines = group_path.read_text().splitlines()
    assert lines[4:] == ["M 0 0 0 0000000000001000", "M 0 4 0 0000000000002000",
                         "M 2 0 1 fffffffffffffff8"]
    assert records.read_groups(group_path) == groups


def test_group_log_refuses_bad_memory_records(tmp_path):
    path = tmp_path / "groups.txt"
    path.write_text("G 0 0\nR 0000000080000000 1 4 0 0 0000000000000000 3 00000000 00\n"
                    "M 1 0 0 0000000000001000\n")
    with pytest.raises(records.FormatError):
        records.read_groups(path)
    path.write_text("G 0 0\nR 0000000080000000 8 32 0 0 0000000000000000 3 00000000 00\n"
                    + "M 0 0 0 0000000000001000\n" * 5)
    with pytest.raises(records.FormatError):
        records.read_groups(path)


def test_commit_log_addresses(tmp_path):
    path = tmp_path / "log.commits"
    path.write_text(
        "core   0: 3 0x0000000080000000 (0x00000297) x5  0x0000000080000000\n"
        "core   0: 3 0x0000000080000004 (0x0002b283) x5  0x0000000000000007 "
        "mem 0x0000000080000000\n"
        "core   0: 3 0x0000000080000008 (0x0062b2af) x5  0x0000000000000000 "
        "mem 0x0000000000000007 mem 0x0000000000000007 0x0000000000000001\n"
        "core   0: 3 0x000000008000000c (0x02028027)\n"
        "core   0: 3 0x0000000080000010 (0x0000c398) mem 0x0000000000000020 0x00000001\n"
        "core   0: 3 0x0000000080000012 (0x00000297) x5  0x0000000080000012\n")
    entries, addresses = records.read_commit_log(path)
    assert addresses == [None, 0x80000000, 0x7, 0x0, 0x20, None]
    retired = records.retire_records(entries, None, addresses)
    assert [item for record in retired for item in record.memory] == [
        Memory(4, 0, 0x80000000), Memory(8, 1, 0x7), Memory(12, 1, 0x0), Memory(16, 1, 0x20)]
    assert records.read_commits(path) == entries


def test_blocks_and_groups_hold_at_most_four_memory_records():
    program = real_program("recur_tree")
    entries, addresses = records.read_commit_log(program.commits_path)
    retired = records.retire_records(entries, program.image, addresses)
    assert max(len(record.memory) for record in retired) == GROUP_MEMORY
    for group in canonical_groups(retired):
        assert sum(len(record.memory) for record in group) <= GROUP_MEMORY


# COMPARE
def _interval_model():
    settings = NOMINAL._replace(data_mode=3, data_table=0, jtc=0)
    program = []
    for step in range(12):
        program.append(loads(LOW_BASE + 0x100 * step, 0x4000 + 0x2000 * step, count=1,
                             kind=4, target=LOW_BASE + 0x100 * (step + 1)))
        program.append(loads(LOW_BASE + 0x100 * (step + 1), 0x9000 + 0x3000 * step))
    program.append(trap(LOW_BASE + 0x2000, LOW_BASE + 0x3000))
    program.append(loads(LOW_BASE + 0x3000, 0x100))
    model = encode(program, settings)
    return settings, model


def _moved(stream, packet, before):
    """The stream with packet moved in front of the packet before."""
    data = bytearray(stream.data)
    body = data[packet.offset:packet.offset + packet.length]
    del data[packet.offset:packet.offset + packet.length]
    data[before.offset:before.offset] = body
    return bytes(data)


def test_compare_accepts_data_packets_moved_inside_an_interval():
    _, model = _interval_model()
    stream = model.stream
    kinds = [packet for packet in stream.packets]
    daddr = next(packet for index, packet in enumerate(kinds)
                 if packet.type == DADDR and kinds[index - 1].type == encoder.ADDR
                 and kinds[index - 2].type == DADDR)
    earlier = kinds[kinds.index(daddr) - 1]
    observed = _moved(stream, daddr, earlier)
    assert observed != bytes(stream.data)
    result = compare.compare_stream(model.epochs, observed, sorted(
        frame * 16 for frame in stream.entries))
    assert result.ok, result.problems

    # data packets swapped among themselves are wrong
    first = next(packet for index, packet in enumerate(kinds)
                 if packet.type == DADDR and kinds[index + 1].type == DADDR)
    second = kinds[kinds.index(first) + 1]
    swapped = bytearray(stream.data)
    swapped[first.offset:second.offset + second.length] = (
        stream.data[second.offset:second.offset + second.length]
        + stream.data[first.offset + first.length:second.offset]
        + stream.data[first.offset:first.offset + first.length])
    result = compare.compare_stream(model.epochs, bytes(swapped), sorted(
        frame * 16 for frame in stream.entries))
    assert not result.ok and "interval" in result.problems[0]


def test_compare_rejects_a_data_packet_moved_across_a_barrier():
    _, model = _interval_model()
    stream = model.stream
    barrier = next(packet for packet in stream.packets if packet.type == TRAP)
    ahead = [packet for packet in stream.packets
             if packet.type == DADDR and packet.offset < barrier.offset][-1]
    data = bytearray(stream.data)
    body = data[ahead.offset:ahead.offset + ahead.length]
    data[barrier.offset + barrier.length:barrier.offset + barrier.length] = body
    del data[ahead.offset:ahead.offset + ahead.length]
    result = compare.compare_stream(model.epochs, bytes(data), sorted(
        frame * 16 for frame in stream.entries))
    assert not result.ok
    assert f"byte offset {barrier.offset - ahead.length}" in result.problems[0]


def test_compare_without_data_trace_stays_byte_exact():
    settings = NOMINAL._replace(jtc=0)
    program = [block(LOW_BASE + 0x100 * step, kind=KIND_BRANCH, taken=1,
                     target=LOW_BASE + 0x100 * (step + 1)) for step in range(3)]
    program += [block(LOW_BASE + 0x300, kind=4, target=LOW_BASE + 0x1000),
                block(LOW_BASE + 0x1000, kind=4, target=LOW_BASE + 0x2000)]
    model = encode(program, settings)
    assert not model.stream.data_trace
    sync = model.stream.packets[0]
    data = bytearray(model.stream.data)
    tail = sync.offset + sync.length
    moved = data[:tail] + data[tail + 1:] + data[tail:tail + 1]
    result = compare.compare_stream(model.epochs, bytes(moved), [0])
    assert not result.ok and "interval" not in result.problems[0]


# ROUND TRIPS
def data_round_trip(program, settings):
    entries, addresses = records.read_commit_log(program.commits_path)
    retired = records.retire_records(entries, program.image, addresses)
    model = encode(retired, settings)
    result = decoder.decode(program.image, model.output())
    assert result.errors == []
    assert [pc for segment in result.segments for pc in segment] == program.pcs
    ok, checked, message = decoder.check_segments(result.segments, program.pcs, False,
                                                  result.addresses, addresses)
    assert ok, message
    decoded = sum(len(items) for items in result.addresses)
    assert decoded == sum(1 for address, (_, _, word) in zip(addresses, entries)
                          if address is not None and settings.traces(memory_kind(word)))


@pytest.mark.parametrize("mode, table", DATA_SETTINGS, ids=lambda value: str(value))
@pytest.mark.parametrize("name", program_names())
def test_program_data_round_trip(name, mode, table):
    data_round_trip(real_program(name), BOTH._replace(data_mode=mode, data_table=table))


@pytest.mark.parametrize("va", [39, 57, 64])
def test_program_data_round_trip_at_each_va(va):
    settings = BOTH._replace(va=va, bmap=7, sync_per=16, data_table=4)
    data_round_trip(real_program("sort_merge"), settings)


def test_decoder_reports_a_wrong_address(tmp_path):
    program = real_program("sort_quick")
    entries, addresses = records.read_commit_log(program.commits_path)
    retired = records.retire_records(entries, program.image, addresses)
    result = decoder.decode(program.image, encode(retired, BOTH).output())
    changed = list(addresses)
    index = next(index for index, address in enumerate(changed) if address is not None)
    changed[index] += 8
    ok, _, message = decoder.check_segments(result.segments, program.pcs, False,
                                            result.addresses, changed)
    assert not ok and f"log line {index + 1}" in message


# COMMIT LOG CHECK
def _chase_image(tmp_path):
    code = Assembler(LOW_BASE)
    code.label("loop")
    code.ld(A0, A0, 0)
    code.bne(A0, ZERO, "loop")
    body, _ = code.code()
    write_elf(tmp_path / "chase.elf", [(LOW_BASE, body)], LOW_BASE)
    return elf.Image(tmp_path / "chase.elf")


@pytest.mark.parametrize("table", [0, 4])
def test_check_places_a_segment_by_its_addresses_after_a_gap(tmp_path, table):
    # Every pass of the loop has the same PCs, so only the addresses tell
    # which pass the segment after the overflow begins with.
    nodes = [0x1000 * (index + 1) for index in range(6)]
    passes = [loads(LOW_BASE, node, count=2, kind=KIND_BRANCH, target=LOW_BASE, taken=1)
              for node in nodes[:-1]]
    passes.append(loads(LOW_BASE, nodes[-1], count=2, kind=KIND_BRANCH))
    settings = NOMINAL._replace(data_mode=1, data_table=table)
    groups, decisions = driven([[record] for record in passes],
                               ["A", "A", "OD", "D", "A", "A", "S"])
    model = encoder.encode_driven(groups, decisions, settings)
    result = decoder.decode(_chase_image(tmp_path), model.output())
    assert result.errors == [] and result.gaps[0] == "overflow"

    log_pcs = [LOW_BASE, LOW_BASE + 4] * len(nodes)
    log_addresses = [address for node in nodes for address in (node, None)]
    segments = [segment for segment in result.segments if segment]
    addresses = [items for segment, items in zip(result.segments, result.addresses) if segment]
    assert [[item[1] for item in items] for items in addresses] == [nodes[:2], nodes[4:]]
    ok, checked, message = decoder.check_segments(segments, log_pcs, False, addresses,
                                                  log_addresses)
    assert ok and checked == 8, message

    # a wrapped image whose oldest entry point is the overflow SYNC
    ok, _, message = decoder.check_segments(segments[1:], log_pcs, False, addresses[1:],
                                            log_addresses)
    assert ok, message

    changed = list(log_addresses)
    changed[10] += 8
    ok, _, message = decoder.check_segments(segments, log_pcs, False, addresses, changed)
    assert not ok and "decoded data address 0x6000" in message and "log line 11" in message
