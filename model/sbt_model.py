#!/usr/bin/env python3
import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from sbt import bounds, compare, config, decisions, decoder, elf, encoder, records, sink  # noqa: E402

EXIT_MISMATCH = 1
EXIT_USAGE = 2


def _count(number, noun):
    if number == 1:
        return f"{number} {noun}"
    return f"{number} {noun}{'es' if noun.endswith('s') else 's'}"


def _write_binary(data, path):
    if path:
        with open(path, "wb") as handle:
            handle.write(data)
    else:
        sys.stdout.buffer.write(data)


def _commit_records(path, elf_path):
    entries, addresses = records.read_commit_log(path)
    if not entries:
        raise records.FormatError(f"{path}: no commit lines")
    image = elf.Image(elf_path) if elf_path else None
    return entries, records.retire_records(entries, image, addresses)


# COMMANDS
def command_encode(args):
    cfg = config.load(args.cfg)
    if args.commits:
        if args.records or args.decisions:
            raise SystemExit("encode takes --commits or --records with --decisions, not both")
        entries, retired = _commit_records(args.commits, args.elf)
        model = encoder.encode_commit_records(retired, cfg)
        size = len(model.output())
        print(f"{len(entries)} instructions, {size} bytes, {8 * size / len(entries):.3f} bits "
              "per instruction", file=sys.stderr)
    else:
        if not (args.records and args.decisions):
            raise SystemExit("encode needs --commits, or --records and --decisions")
        model = encoder.encode_driven(records.read_groups(args.records),
                                      records.read_decisions(args.decisions), cfg)
        problems = model.enable_verdict.problems + model.drop_problems
        for problem in problems:
            print(f"error: {problem}", file=sys.stderr)
        if problems:
            return EXIT_MISMATCH
    _write_binary(model.output(), args.output)
    if args.triggers:
        with open(args.triggers, "w") as handle:
            records.write_triggers(model.triggers, handle)
    return 0


def command_retire(args):
    _, retired = _commit_records(args.commits, args.elf)
    if args.output:
        with open(args.output, "w") as handle:
            records.write_retire(retired, handle)
    else:
        records.write_retire(retired, sys.stdout)
    return 0


def _window_refused(args):
    if args.iptr is not None and (args.wptr is None or not args.full):
        print("error: --iptr describes a system-memory window that stopped on an error "
              "response, so it needs --wptr and --full", file=sys.stderr)
        return True
    return False


def _regain_report(result, limit):
    """Summary lines of the regain distances, and the overflow gaps beyond limit.

    A gap still open at the end of the stream fails only when the packets
    after it already exceed the limit.
    """
    lines = []
    late = []
    for reason in sorted({regain.reason for regain in result.regains}):
        found = [regain for regain in result.regains if regain.reason == reason]
        closed = [regain for regain in found if regain.closed_by]
        text = f"regain after {reason}: {len(found)} gap{'s' if len(found) > 1 else ''}"
        if closed:
            worst = max(closed, key=lambda regain: regain.distance)
            where = worst.position + worst.distance - 1
            text += (f", exact PC at most {_count(worst.distance, 'packet')} after the gap "
                     f"({worst.closed_by}, packet {where} of the hart)")
        if len(closed) < len(found):
            text += f", {len(found) - len(closed)} open at the end of the stream"
        if reason == "overflow" and limit is not None:
            text += f", limit {limit} packets (SYNC_PER)"
        lines.append(text)
        if reason != "overflow" or limit is None:
            continue
        for regain in found:
            if regain.distance > limit or (not regain.closed_by and regain.distance >= limit):
                late.append(f"overflow gap after packet {regain.position}: no exact PC within "
                            f"{limit} packets (SYNC_PER), "
                            + (f"{regain.closed_by} after {regain.distance}" if regain.closed_by
                               else f"still open {regain.distance} packets later at the end"))
    return lines, late


def _outside_note(result, args):
    outside = [message for message in result.errors if message.startswith("no code at ")]
    if not outside:
        return None
    source = "the stream" if args.stream else f"hart {args.hart} of the sink"
    return (f"note: {len(outside)} of the decode errors are addresses outside the code of "
            f"{args.elf} (first {outside[0].split()[3]}), as when {source} came from another "
            "program or from synthetic groups")


def command_decode(args):
    # A wrapped system-memory image that stopped on an error response is both
    # wrapped and cut, so decode takes the two options together.
    if _window_refused(args):
        return EXIT_USAGE
    limit = config.load(args.cfg).sync_per if args.cfg else None
    image = elf.Image(args.elf)
    with open(args.trace, "rb") as handle:
        trace = handle.read()
    entries = None
    if args.stream:
        result = decoder.decode(image, trace, full=args.full)
    else:
        data, entries = sink.hart_stream(trace, args.hart, args.wptr, args.iptr)
        result = decoder.decode(image, data, entries, wrapped=args.wptr is not None,
                                full=args.full)
    undecodable = not args.stream and args.wptr is not None and not entries

    for message in result.errors:
        print(f"decode error: {message}", file=sys.stderr)
    note = _outside_note(result, args)
    if note:
        print(note, file=sys.stderr)
    where = "" if args.stream else f", hart {args.hart}"
    segments = [segment for segment in result.segments if segment]
    addresses = [items for segment, items in zip(result.segments, result.addresses) if segment]
    total = sum(len(segment) for segment in segments)
    regain_lines, late = _regain_report(result, limit)

    if not args.check:
        out = sys.stdout
        for number, segment in enumerate(segments):
            if number:
                out.write("gap\n")
            out.write("".join(f"{pc:016x}\n" for pc in segment))
        print(f"{total} PCs in {_count(len(segments), 'segment')}, "
              f"{_count(len(result.gaps), 'gap')} "
              f"({', '.join(result.gaps) or 'none'})", file=sys.stderr)
        for line in regain_lines + [f"FAIL: {problem}" for problem in late]:
            print(line, file=sys.stderr)
        return EXIT_MISMATCH if result.errors or late else 0

    if undecodable:
        print(f"PASS: hart {args.hart} has no entry point after the oldest segment, "
              "so there is no decodable data and 0 PCs are checked")
        return 0
    log_entries, log_addresses = records.read_commit_log(args.check)
    log_pcs = [pc for _, pc, _ in log_entries]
    ok, checked, message = decoder.check_segments(segments, log_pcs, args.full, addresses,
                                                  log_addresses)
    items = sum(len(found) for found in addresses)
    gaps = ", ".join(result.gaps) or "none"
    for line in regain_lines:
        print(line)
    for problem in late:
        print(f"FAIL: {problem}")
    if ok and not result.errors and not late:
        data = f" and {_count(items, 'data address')}" if items else ""
        print(f"PASS: {checked} PCs{data} checked in {_count(len(segments), 'segment')} against "
              f"{_count(len(log_pcs), 'log line')}, {_count(len(result.gaps), 'gap')} "
              f"({gaps}){where}")
        return 0
    if ok and not result.errors:
        return EXIT_MISMATCH
    print(f"FAIL: {message or 'decode errors'}; {checked} PCs matched before it, "
          f"{_count(len(result.gaps), 'gap')} ({gaps}){where}")
    return EXIT_MISMATCH


def command_compare(args):
    if _window_refused(args):
        return EXIT_USAGE
    cfg = config.load(args.cfg)
    pending = False
    for earlier_records, earlier_decisions, earlier_cfg in args.earlier or []:
        pending = encoder.encode_driven(records.read_groups(earlier_records),
                                        records.read_decisions(earlier_decisions),
                                        config.load(earlier_cfg), pending).pending_restart
    model = encoder.encode_driven(records.read_groups(args.records),
                                  records.read_decisions(args.decisions), cfg, pending)
    with open(args.trace, "rb") as handle:
        image = handle.read()
    windows, across = [], None
    if args.edges:
        windows, across = compare.edge_windows(model.epochs, records.read_edges(args.edges))
    result = compare.compare_sink(model, image, args.hart, args.wptr, args.full, args.iptr)
    pulses = []
    if args.triggers:
        observed = records.read_triggers(args.triggers)
        pulses = compare.compare_triggers(model.triggers, observed)
    verdict = model.enable_verdict
    decided = verdict.problems + model.drop_problems[:decisions.PROBLEMS_SHOWN]
    if windows or not result.ok or pulses or decided:
        for problem in windows + decided + result.problems + pulses:
            print(f"FAIL: hart {args.hart}, {problem}")
        return EXIT_MISMATCH

    checked = f"{result.bytes_checked} bytes and {result.stamps_checked} timestamps"
    if across is not None:
        checked += (f" (held to the logged timebase edges, {across} of the windows across a "
                    "stop of clk_core)")
    if args.triggers:
        checked += f" and {len(model.triggers)} trigger pulses"
    if result.undecodable:
        held = "it has no frames in the image"
        if result.bytes_checked and args.full:
            held = f"its {checked} match the model, placed {_placement(result)}"
        elif result.bytes_checked:
            held = f"its {checked} match the end of the model's stream"
        print(f"PASS: hart {args.hart} has no entry point after the oldest segment, so there "
              f"is no decodable data, and {held}")
    else:
        placed = (f", placed {_placement(result)}" if args.wptr is not None and result.places
                  else "")
        stopped = (f", and the sink stopped {result.unwritten} bytes before the end of the "
                   "model's stream" if args.full else "")
        print(f"PASS: hart {args.hart}, {checked} match the model{placed}{stopped}")
    print(f"PASS: hart {args.hart}, {decisions.describe(verdict)}")
    return 0


def _placement(result):
    if result.by_end:
        return "by the end of the model's stream"
    if result.places == 1:
        return "at the only place that fits"
    return f"at the latest of {result.places} places that fit"


def _geometric_mean(values):
    return math.exp(sum(math.log(value) for value in values) / len(values))


def command_stats(args):
    cfg = config.load(args.cfg)
    rates = []
    logs = []
    print(f"{'program':<16} {'instructions':>12} {'bytes':>8} {'bits/instr':>10}")
    for path in args.commits:
        entries, retired = _commit_records(path, None)
        size = len(encoder.encode_commit_records(retired, cfg).output())
        rate = 8 * size / len(entries)
        rates.append(rate)
        name = os.path.splitext(os.path.basename(path))[0]
        logs.append((name, retired, size))
        print(f"{name:<16} {len(entries):>12} {size:>8} {rate:>10.3f}")
    print(f"{'geometric mean':<16} {'':>12} {'':>8} {_geometric_mean(rates):>10.3f}")

    # The cost of data trace is the growth of the whole stream, SYNC bytes and
    # earlier periodic syncs included, over the same log without it.
    tables = (16, 0)
    print("\ndata trace of loads and stores, stream bits per traced memory instruction")
    print(f"{'program':<16} {'accesses':>12} " + " ".join(f"{f'table {size}':>10}"
                                                      for size in tables))
    costs = {size: [] for size in tables}
    for name, retired, size in logs:
        accesses = sum(len(record.memory) for record in retired)
        if not accesses:
            print(f"{name:<16} {accesses:>12} " + " ".join(f"{'-':>10}" for _ in tables))
            continue
        row = []
        for table in tables:
            settings = cfg._replace(data_mode=config.DATA_BOTH, data_table=table)
            grown = len(encoder.encode_commit_records(retired, settings).output()) - size
            costs[table].append(8 * grown / accesses)
            row.append(f"{costs[table][-1]:>10.3f}")
        print(f"{name:<16} {accesses:>12} " + " ".join(row))
    if all(costs.values()):
        print(f"{'geometric mean':<16} {'':>12} "
              + " ".join(f"{_geometric_mean(costs[table]):>10.3f}" for table in tables))
    return 0


def command_sink(args):
    streams = []
    for path in args.streams:
        with open(path, "rb") as handle:
            data = handle.read()
        streams.append((data, decoder.entry_frames(data)))
    weights = args.weights or None
    if weights and len(weights) != len(streams):
        raise SystemExit("give one weight per stream")
    image = sink.build_image(streams, weights)
    if args.size:
        image, wptr = sink.wrap_image(image, args.size)
        print(f"wptr {wptr}", file=sys.stderr)
    _write_binary(image, args.output)
    return 0


def command_largest(args):
    print(f"{'BMAP':>4} {'packets':>7} {'bytes':>5} {'with PAD':>8}")
    results = []
    for bmap in range(1, 33):
        result = bounds.largest_group(bmap, args.data)
        results.append(result)
        print(f"{result.bmap:>4} {result.packets:>7} {result.bytes:>5} {result.padded:>8}",
              flush=True)
    top_packets = max(results, key=lambda result: result.packets)
    top_bytes = max(results, key=lambda result: result.bytes)
    top_padded = max(results, key=lambda result: result.padded)
    marker_packets, marker_bytes = bounds.largest_marker(args.data)
    print(f"most packets {top_packets.packets} at BMAP {top_packets.bmap}: "
          f"{', '.join(top_packets.packets_group)}")
    print(f"most bytes {top_bytes.bytes} at BMAP {top_bytes.bmap}: "
          f"{', '.join(top_bytes.bytes_group)}")
    print(f"most bytes with 15 PAD bytes an aligned SYNC {top_padded.padded} at BMAP "
          f"{top_padded.bmap}: {', '.join(top_padded.padded_group)}")
    print(f"marker group {marker_packets} packets, {marker_bytes} bytes")
    return 0


def _parser():
    parser = argparse.ArgumentParser(
        description="Reference model of the Sabang-TE encoder, decoder and sink.")
    commands = parser.add_subparsers(dest="command", required=True)

    encode = commands.add_parser(
        "encode", help="encode a commit log or the groups the testbench drove",
        description="Write one hart's byte stream. With --commits the log is cut into "
                    "records and grouped canonically, the hart is enabled before the first "
                    "group and a stop marker with flush follows the last. With --records "
                    "and --decisions the driven groups are encoded as the ingress decided.")
    encode.add_argument("--commits", help="Spike commit log")
    encode.add_argument("--elf", help="program image, to tell ebreak from ecall at a trap")
    encode.add_argument("--records", help="records file of the driven groups")
    encode.add_argument("--decisions", help="ingress decision log")
    encode.add_argument("--cfg", required=True, help="hart configuration (JSON)")
    encode.add_argument("-o", "--output", help="output file, stdout when absent")
    encode.add_argument("--triggers", metavar="FILE",
                        help="write the cycle of every group that matched a trigger comparator")
    encode.set_defaults(run=command_encode)

    retire = commands.add_parser(
        "retire", help="write the retire records of a commit log",
        description="Write one R line per retire record, in program order.")
    retire.add_argument("--commits", required=True, help="Spike commit log")
    retire.add_argument("--elf", help="program image, to tell ebreak from ecall at a trap")
    retire.add_argument("-o", "--output", help="output file, stdout when absent")
    retire.set_defaults(run=command_retire)

    decode = commands.add_parser(
        "decode", help="decode a sink image or a raw stream",
        description="Print the retired PCs, one a line with 'gap' between segments, or "
                    "with --check compare them with a commit log. Every segment must be a "
                    "contiguous run of the log, and the segments must be in log order.")
    decode.add_argument("--elf", required=True, help="program image")
    decode.add_argument("--trace", required=True, help="sink image, or a stream with --stream")
    decode.add_argument("--check", metavar="COMMITS", help="commit log to compare against")
    decode.add_argument("--hart", type=int, default=0, help="hart to decode (default 0)")
    decode.add_argument("--wptr", type=lambda text: int(text, 0),
                        help="offset of the oldest segment of a wrapped image, or SINK_WPTR "
                             "with --iptr")
    decode.add_argument("--iptr", type=lambda text: int(text, 0),
                        help="SINK_IPTR of a system-memory window that stopped on an error "
                             "response, which is then read from the first segment at or after "
                             "it up to SINK_WPTR")
    decode.add_argument("--stream", action="store_true", help="the trace is one hart's stream")
    decode.add_argument("--full", action="store_true",
                        help="the sink stopped full, so the stream may end at any frame and "
                             "the end of the image is a gap")
    decode.add_argument("--cfg", help="hart configuration (JSON), whose SYNC_PER bounds the "
                                      "packets from an overflow gap to the exact PC")
    decode.set_defaults(run=command_decode)

    comparison = commands.add_parser(
        "compare", help="compare a hart's stream in a sink image with the model",
        description="Byte-for-byte compare with the timestamps of SYNC and TRAP masked. "
                    "Every timestamp must lie within 8 counts of its group's timebase, or "
                    "with --edges within the counts of its window, and timestamps must never "
                    "decrease.")
    comparison.add_argument("--records", required=True, help="records file of the driven groups")
    comparison.add_argument("--decisions", required=True, help="ingress decision log")
    comparison.add_argument("--cfg", required=True, help="hart configuration (JSON)")
    comparison.add_argument("--trace", required=True, help="sink image")
    comparison.add_argument("--hart", type=int, default=0, help="hart to compare (default 0)")
    comparison.add_argument("--wptr", type=lambda text: int(text, 0),
                            help="offset of the oldest segment of a wrapped image, or "
                                 "SINK_WPTR with --iptr")
    comparison.add_argument("--iptr", type=lambda text: int(text, 0),
                            help="SINK_IPTR of a system-memory window that stopped on an error "
                                 "response, which is then read from the first segment at or "
                                 "after it up to SINK_WPTR")
    comparison.add_argument("--full", action="store_true",
                            help="the sink stopped full or on an error, so the stream may end "
                                 "at any frame of the model's stream, and with --wptr it may "
                                 "also begin at any frame")
    comparison.add_argument("--triggers", metavar="FILE",
                            help="cycles in which the hart's trigger was seen high, which must "
                                 f"be the model's trigger groups plus {compare.TRIGGER_LATENCY}")
    comparison.add_argument("--edges", metavar="FILE",
                            help="count of time_gray at the rising edges of clk_core, which "
                                 "holds each timestamp to the counts from "
                                 f"{compare.STAMP_EDGES_BEFORE} edges before its group was "
                                 f"presented to {compare.DECIDE_EDGES} edges after it")
    comparison.add_argument("--earlier", nargs=3, action="append",
                            metavar=("RECORDS", "DECISIONS", "CFG"),
                            help="records, decisions and configuration of a session that a "
                                 "fabric reset ended, oldest first, whose pending restart "
                                 "carries into the compared session")
    comparison.set_defaults(run=command_compare)

    stats = commands.add_parser(
        "stats", help="bits per retired instruction of commit logs",
        description="Encode each log with canonical grouping and print stream bits per "
                    "retired instruction and the geometric mean, then the stream bits that "
                    "data trace of loads and stores adds per traced memory instruction, with "
                    "a table of 16 entries and without one.")
    stats.add_argument("--cfg", required=True, help="hart configuration (JSON)")
    stats.add_argument("commits", nargs="+", help="commit logs")
    stats.set_defaults(run=command_stats)

    builder = commands.add_parser(
        "sink", help="build a sink image from per-hart streams",
        description="Funnel streams (hart 0 first) into segments by weighted round robin, "
                    "flag the frames that begin with an aligned SYNC and close the last "
                    "segment with filler frames.")
    builder.add_argument("--streams", nargs="+", required=True, help="per-hart streams")
    builder.add_argument("--weights", nargs="+", type=int, help="funnel weight of each hart")
    builder.add_argument("--size", type=int, help="wrap into a circular buffer of this size "
                                                  "and print its wptr")
    builder.add_argument("-o", "--output", help="output file, stdout when absent")
    builder.set_defaults(run=command_sink)

    largest = commands.add_parser(
        "largest", help="search for the largest legal group",
        description="Search every lane kind and barrier for BMAP 1 to 32 at VA 64.")
    largest.add_argument("--data", action="store_true",
                         help="trace loads and stores with a table of 16 entries, and give "
                              "each traced block up to the group's four memory records")
    largest.set_defaults(run=command_largest)
    return parser


def main(argv=None):
    args = _parser().parse_args(argv)
    try:
        return args.run(args)
    except (OSError, records.FormatError, config.ConfigError, encoder.ModelError,
            decoder.DecodeError, elf.ElfError, sink.SinkError) as error:
        print(f"error: {error}", file=sys.stderr)
        return EXIT_USAGE


if __name__ == "__main__":
    sys.exit(main())
