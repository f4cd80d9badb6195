from sbt import bounds

GROUP_PACKETS = 20
GROUP_BYTES = 184
RECORD_PACKETS = 5
RECORD_BYTES = 46
TRAP_RECORD_BYTES = 41
MARKER_PACKETS = 3
MARKER_BYTES = 17
DATA_MARKER_PACKETS = 4
DATA_MARKER_BYTES = 22


def test_largest_record():
    for bmap in (1, 4, 5, 31, 32):
        packets, size, trap_size = bounds.largest_record(bmap)
        assert packets <= RECORD_PACKETS
        assert size <= RECORD_BYTES
        assert trap_size <= TRAP_RECORD_BYTES


def test_largest_marker_group():
    packets, size = bounds.largest_marker()
    assert (packets, size) == (MARKER_PACKETS, MARKER_BYTES)


def test_largest_group(capsys):
    results = [bounds.largest_group(bmap) for bmap in range(1, 33)]
    top_packets = max(results, key=lambda result: result.packets)
    top_bytes = max(results, key=lambda result: result.bytes)
    top_padded = max(results, key=lambda result: result.padded)
    with capsys.disabled():
        print(f"\nlargest group: {top_packets.packets} packets at BMAP {top_packets.bmap} "
              f"({', '.join(top_packets.packets_group)})")
        print(f"largest group: {top_bytes.bytes} bytes at BMAP {top_bytes.bmap} "
              f"({', '.join(top_bytes.bytes_group)})")
        print(f"largest group with 15 PAD bytes an aligned SYNC: {top_padded.padded} bytes "
              f"({', '.join(top_padded.padded_group)})")
    assert top_packets.packets <= GROUP_PACKETS
    assert top_bytes.bytes <= GROUP_BYTES


def test_largest_marker_group_with_data_trace():
    packets, size = bounds.largest_marker(True)
    assert (packets, size) == (DATA_MARKER_PACKETS, DATA_MARKER_BYTES)


def test_largest_group_with_data_trace_at_a_short_map():
    # The whole search takes minutes. BMAP 2 holds the most packets.
    result = bounds.largest_group(2, True)
    assert result.packets == 18 and result.bytes == 174
    assert result.packets_group[1:] == ("branch+context+1 loads",) * 3 + ("ijump+context+1 loads",)
