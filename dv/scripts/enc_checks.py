#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from sbt import config, decoder, encoder, isa, records, sink  # noqa: E402

SITUATIONS = ("periodic_target", "return_trap", "overflow_sync", "context_sync",
              "two_barriers", "three_barriers", "four_barriers", "three_compressions",
              "four_items")


class TracingEncoder(encoder.Encoder):
    """The model's encoder, with a log of what each admitted group sent."""

    current = None

    def __init__(self, cfg):
        super().__init__(cfg)
        TracingEncoder.current = self
        self.events = []
        self.previous = None
        self.counts = dict.fromkeys(SITUATIONS, 0)

    def group(self, group_records, cycle=0, timebase=0):
        self.events = []
        super().group(group_records, cycle, timebase)
        self._classify()

    def record(self, record):
        super().record(record)
        if record.kind != isa.KIND_TRAP:
            self.previous = record

    def _sync(self, start, priv, context, reason):
        fall_through = self.previous is not None and _falls_into(self.previous, start)
        self.events.append(("SYNC", reason, fall_through))
        super()._sync(start, priv, context, reason)

    def _trap(self, epc, handler, priv, context, cause):
        self.events.append(("TRAP", None, None))
        super()._trap(epc, handler, priv, context, cause)

    def _close(self, packet_type):
        self.events.append((encoder.PACKET_NAMES[packet_type], None, None))
        super()._close(packet_type)

    def _target(self, target, cacheable):
        hit = bool(cacheable and self.cache and target in self.cache)
        self.events.append(("JTC" if hit else "ADDR", None, None))
        super()._target(target, cacheable)

    def _return(self, target):
        hit = bool(self.ras) and self.ras[-1] == target
        self.events.append(("RETURN", hit, None))
        super()._return(target)

    # SITUATIONS
    def _classify(self):
        names = [event[0] for event in self.events]
        barriers = sum(name in ("SYNC", "TRAP", "STOP") for name in names)
        compressions = sum(name in ("ADDR", "TRAP", "STOP") for name in names)
        items = compressions + sum(name in ("SYNC", "JTC") for name in names)
        counts = self.counts
        counts["two_barriers"] += barriers >= 2
        counts["three_barriers"] += barriers >= 3
        counts["four_barriers"] += barriers >= 4
        counts["three_compressions"] += compressions >= 3
        counts["four_items"] += items >= 4

        for index, (name, detail, fall_through) in enumerate(self.events):
            later = names[index + 1:]
            if name == "SYNC" and detail == encoder.PERIODIC and fall_through \
                    and ("ADDR" in later or "JTC" in later):
                counts["periodic_target"] += 1
            if name == "SYNC" and detail == encoder.OVERFLOW:
                counts["overflow_sync"] += 1
            if name == "SYNC" and detail == encoder.CONTEXT:
                counts["context_sync"] += 1
            if name == "RETURN" and detail and "TRAP" in later:
                counts["return_trap"] += 1


def _falls_into(record, start):
    no_transfer = record.kind == isa.KIND_NONE or (record.kind == isa.KIND_BRANCH
                                                   and not record.taken)
    return no_transfer and (record.start + record.size) & isa.MASK64 == start


def traced(record, cfg):
    return (cfg.priv >> record.priv) & 1


def read_listing(path):
    segments = [[]]
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line == "gap":
                segments.append([])
            elif len(line) == 16:
                try:
                    segments[-1].append(int(line, 16))
                except ValueError:
                    pass
    return [segment for segment in segments if segment]


# CHECKS
def check_drops(groups, decisions, states, cfg, problems):
    """No overflow may begin at a group that neither traces a record nor closes the trace."""
    # The group presented with an overflow marker is dropped as part of the
    # recovery, not as the start of a new overflow.
    dropping = False
    marker_cycle = None
    index = 0
    episodes = 0
    for cycle, code in decisions:
        if code in "OR":
            dropping = False
            marker_cycle = cycle
        if code not in "ADN":
            continue
        group = groups[index]
        was_open = states[index]
        index += 1
        if code == "D" and not dropping and cycle != marker_cycle:
            episodes += 1
            if not was_open and not any(traced(record, cfg) for record in group.records):
                problems.append(f"an overflow began at the group of cycle {cycle}, which traces "
                                f"nothing while the trace is off")
        if code == "D" and cycle != marker_cycle:
            dropping = True
    return episodes


def resume_points(groups, decisions, cfg):
    """First traced block after the last of each run of overflow markers."""
    points = []
    index = 0
    waiting = None
    for cycle, code in decisions:
        if code in "OSR":
            waiting = cycle if code == "O" else None
            continue
        group = groups[index]
        index += 1
        if waiting is not None and code == "A":
            for record in group.records:
                if record.kind != isa.KIND_TRAP and traced(record, cfg):
                    points.append((waiting, record.start))
                    waiting = None
                    break
    return points


def check_listing(groups, decisions, cfg, listing, problems):
    segments = read_listing(listing)
    decoded = sum(len(segment) for segment in segments)
    expected = 0
    index = 0
    for _, code in decisions:
        if code not in "ADN":
            continue
        if code == "A":
            expected += sum(record.count for record in groups[index].records
                            if record.kind != isa.KIND_TRAP and traced(record, cfg))
        index += 1
    if decoded != expected:
        problems.append(f"{decoded} PCs decoded, but the admitted groups trace {expected}")

    starts = [segment[0] for segment in segments]
    position = 0
    points = resume_points(groups, decisions, cfg)
    for cycle, address in points:
        try:
            position = starts.index(address, position) + 1
        except ValueError:
            problems.append(f"no decoded segment starts at 0x{address:x}, the first traced "
                            f"block after the overflow marker of cycle {cycle}")
    return decoded, len(points)


def check_barriers(groups, decisions, cfg, trace, problems):
    """Every SYNC and TRAP carries a traced privilege, and every SYNC a traced block."""
    starts = set()
    index = 0
    for _, code in decisions:
        if code not in "ADN":
            continue
        if code == "A":
            starts.update(record.start & ((1 << cfg.va) - 1) for record in groups[index].records
                          if record.kind != isa.KIND_TRAP and traced(record, cfg))
        index += 1

    with open(trace, "rb") as handle:
        data, _ = sink.hart_stream(handle.read(), 0)
    syncs = 0
    for offset, _, packet_type in decoder.scan_packets(data):
        if packet_type == encoder.SYNC:
            contents = offset + 1
        elif packet_type == encoder.TRAP:
            contents = offset + 3 + (data[offset] >> 5)
        else:
            continue
        code = data[contents] | data[contents + 1] << 8
        width = config.from_code(code).address_bytes
        priv = data[contents + 2] & 3
        if not (cfg.priv >> priv) & 1:
            problems.append(f"{encoder.PACKET_NAMES[packet_type]} at offset {offset} carries "
                            f"privilege {priv}, which the filter does not trace")
        if packet_type == encoder.SYNC:
            syncs += 1
            address = int.from_bytes(data[contents + 3:contents + 3 + width], "little")
            if address & ((1 << cfg.va) - 1) not in starts:
                problems.append(f"SYNC at offset {offset} is at 0x{address:x}, which starts no "
                                f"traced block")
    return syncs


def main():
    parser = argparse.ArgumentParser(
        description="Checks of one hart's run beyond the byte compare: the decoded PC count, "
                    "the PC after each overflow, where SYNCs land, where drops begin, and how "
                    "often the directed situations occurred.")
    parser.add_argument("--records", required=True, help="drive log of the hart")
    parser.add_argument("--decisions", required=True, help="ingress decision log")
    parser.add_argument("--cfg", required=True, help="hart configuration (JSON)")
    parser.add_argument("--trace", required=True, help="sink image")
    parser.add_argument("--listing", help="output of the model's decode")
    parser.add_argument("--need", nargs="*", default=[], metavar="SITUATION=COUNT",
                        help=f"fewest groups of a situation, one of {', '.join(SITUATIONS)}")
    args = parser.parse_args()

    cfg = config.load(args.cfg)
    groups = records.read_groups(args.records)
    decisions = records.read_decisions(args.decisions)
    # The model's driven encode builds its encoder and checks every group
    # through these two module names, so both are swapped for this run.
    saved = encoder.Encoder
    encoder.Encoder = TracingEncoder
    states = []
    original = encoder.check_group

    def noting(group_records, cycle):
        original(group_records, cycle)
        states.append(TracingEncoder.current.open)

    encoder.check_group = noting
    try:
        model = encoder.encode_driven(groups, decisions, cfg)
    finally:
        encoder.Encoder = saved
        encoder.check_group = original

    problems = []
    episodes = check_drops(groups, decisions, states, cfg, problems)
    syncs = check_barriers(groups, decisions, cfg, args.trace, problems)
    summary = [f"{episodes} overflows", f"{syncs} SYNCs on traced blocks"]
    if args.listing:
        decoded, resumed = check_listing(groups, decisions, cfg, args.listing, problems)
        summary += [f"{decoded} PCs decoded", f"{resumed} recoveries held to their PC"]

    counts = model.counts
    for need in args.need:
        name, _, count = need.partition("=")
        if name not in counts:
            problems.append(f"unknown situation {name}")
        elif counts[name] < int(count):
            problems.append(f"{counts[name]} groups of {name}, fewer than {count}")
    summary.append(", ".join(f"{name} {value}" for name, value in counts.items()))

    print("; ".join(summary))
    for problem in problems:
        print(f"FAIL: {problem}")
    if problems:
        return 1
    print("PASS: every check held")
    return 0


if __name__ == "__main__":
    sys.exit(main())
