#!/usr/bin/env python3
import argparse
import json
import os
import random
import re
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                                "model"))
from sbt import config as model_config  # noqa: E402
from sbt import encoder as model_encoder  # noqa: E402
from sbt import records as model_records  # noqa: E402

MODEL_FIELDS = ("va", "bmap", "jtc", "ras", "sync_per", "priv")
DATA_FIELDS = ("data_mode", "data_table")
BENCH_FIELDS = ("stall_en", "stall_limit", "ovf_space", "cmp_random", "cfg_random",
                "context_phase", "core_half_ps", "fabric_half_ps", "max_cycles",
                "group_instructions", "data_random")
DEFAULTS = {"va": 64, "bmap": 32, "jtc": 0, "ras": 0, "sync_per": 4096, "priv": 0xF,
            "stall_en": 0, "stall_limit": 1024, "ovf_space": 32, "cmp_random": 0,
            "cfg_random": 0, "context_phase": 0, "core_half_ps": 833, "fabric_half_ps": 1250,
            "max_cycles": 0, "data_mode": 0, "data_table": 0, "group_instructions": 0,
            "data_random": 0}
RUN_FIELDS = ("sync_per", "stall_limit", "ovf_space", "context_phase", "core_half_ps",
              "fabric_half_ps")
COMPARATOR_FIELDS = tuple(model_config.COMPARATOR_FIELDS)
NAMES = {"cmp_action": model_config.ACTIONS, "ctx_action": model_config.ACTIONS,
         "range_mode": model_config.RANGES}

# Context IDs that the bench gives its context phases, phase k first
CONTEXT_IDS = (0x00001000, 0x00002011, 0x00003022, 0x80004033)

# @N picks the first block at or after record N of the hart's retire trace
# that covers at least BLOCK_BYTES bytes, /k the k-th block after it, and a
# signed byte offset follows.
BLOCK_REFERENCE = re.compile(r"^@(\d+)(?:/(\d+))?(?:([+-])(0x[0-9a-fA-F]+|\d+))?$")
BLOCK_BYTES = 8

# &name is the address of a symbol of the hart's ELF file, &name/end the
# address after it, and a signed byte offset follows.
SYMBOL_REFERENCE = re.compile(r"^&([A-Za-z_][A-Za-z0-9_.]*)(/end)?(?:([+-])(0x[0-9a-fA-F]+|\d+))?$")
MASK64 = (1 << 64) - 1
RANDOM_DRAWS = 100

# Configuration sweep. Each end of a range is drawn with this share, so a
# handful of seeds reaches both.
VA_WIDTHS = (39, 48, 57, 64)
CACHE_SIZES = (0, 4, 8, 16)
BMAP_RANGE = (1, 32)
RAS_RANGE = (0, 32)
SYNC_PER_RANGE = (16, 65536)
END_SHARE = 0.25
PRIV_ALL = 0xF
PRIV_DRAWS = 20
COMPARATOR_SEEDS = 0.4
COMPARATOR_HARTS = 0.5
CONTEXT_PHASES = (0, 0, 150, 400, 900)
DATA_MODES = (0, 1, 2, 3)
DATA_TABLES = (0, 4, 8, 16)


class SettingError(Exception):
    pass


def data_cfg(fields):
    if fields["data_mode"] not in DATA_MODES:
        raise SettingError(f"data_mode {fields['data_mode']} is not 0 to 3")
    if fields["data_table"] not in DATA_TABLES:
        raise SettingError(f"data_table {fields['data_table']} is not 0, 4, 8 or 16")
    return fields["data_mode"] | fields["data_table"] << 2


def hart_cfg(fields):
    return (fields["va"] | fields["bmap"] << 7 | fields["jtc"] << 13 | fields["ras"] << 18
            | fields["priv"] << 24 | fields["stall_en"] << 28)


# TRACE REFERENCES
def load_trace(path, limit):
    found = model_records.read_retire(path)
    return found[:limit] if limit else found


def block_address(text, trace):
    match = BLOCK_REFERENCE.match(text)
    if not match:
        raise SettingError(f"{text} is not a block reference")
    first, later, sign, offset = match.groups()
    index = int(first)
    while index < len(trace) and (trace[index].kind == model_records.KIND_TRAP
                                  or trace[index].size < BLOCK_BYTES):
        index += 1
    for _ in range(int(later or 0)):
        index += 1
        while index < len(trace) and trace[index].kind == model_records.KIND_TRAP:
            index += 1
    if index >= len(trace):
        raise SettingError(f"{text}: no such block in the {len(trace)} records driven")
    step = int(offset, 0) if offset else 0
    return (trace[index].start + (-step if sign == "-" else step)) & MASK64


def elf_symbols(path):
    """Start and size of every sized symbol of a 64-bit little-endian ELF file."""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:5] != b"\x7fELF\x02":
        raise SettingError(f"{path} is not a 64-bit ELF file")
    section_offset, = struct.unpack_from("<Q", data, 0x28)
    entry_size, count = struct.unpack_from("<HH", data, 0x3A)
    sections = [struct.unpack_from("<IIQQQQIIQQ", data, section_offset + entry_size * index)
                for index in range(count)]
    found = {}
    for section in sections:
        if section[1] != 2:
            continue
        names = sections[section[6]]
        for offset in range(section[4], section[4] + section[5], 24):
            name, _, _, _, value, size = struct.unpack_from("<IBBHQQ", data, offset)
            start = names[4] + name
            text = data[start:data.index(b"\0", start)].decode()
            if text and size:
                found[text] = (value, size)
    return found


def symbol_address(text, elf):
    match = SYMBOL_REFERENCE.match(text)
    if not match:
        raise SettingError(f"{text} is not a symbol reference")
    if elf is None:
        raise SettingError(f"{text} needs a program")
    name, end, sign, offset = match.groups()
    symbols = elf_symbols(elf)
    if name not in symbols:
        raise SettingError(f"{text}: no sized symbol {name} in {elf}")
    value, size = symbols[name]
    step = int(offset, 0) if offset else 0
    return (value + (size if end else 0) + (-step if sign == "-" else step)) & MASK64


# SETTINGS
def value_of(name, text, trace, elf=None):
    if isinstance(text, int) and not isinstance(text, bool):
        return text
    if not isinstance(text, str):
        raise SettingError(f"{name} value {text!r} is not a number")
    if name in NAMES and text in NAMES[name]:
        return NAMES[name][text]
    if name == "cmp_addr" and text.startswith("@"):
        if trace is None:
            raise SettingError(f"{name} value {text} needs a program")
        return block_address(text, trace)
    if name == "cmp_addr" and text.startswith("&"):
        return symbol_address(text, elf)
    try:
        return int(text, 0)
    except ValueError:
        raise SettingError(f"{name} value {text!r} is not known") from None


def apply_setting(fields, setting, hart, trace, elf=None):
    key, _, text = setting.partition("=")
    target, _, key = key.rpartition(".")
    if target and int(target) != hart:
        return
    key, _, index = key.partition(":")
    if key in COMPARATOR_FIELDS:
        count = model_config.COMPARATOR_FIELDS[key][0]
        if not index.isdigit() or int(index) >= count:
            raise SettingError(f"{setting}: give {key}:<0 to {count - 1}>")
        fields[key][int(index)] = value_of(key, text, trace, elf)
    elif key in DEFAULTS and not index:
        fields[key] = int(text, 0)
    else:
        raise SettingError(f"unknown setting {setting}")


def random_comparators(fields, trace, generator):
    """Comparator settings drawn around the blocks that the hart will retire."""
    blocks = [record for record in trace if record.kind != model_records.KIND_TRAP]

    def address():
        record = generator.choice(blocks)
        return (record.start + generator.randrange(record.size)) & MASK64

    actions = list(model_config.ACTIONS.values())
    addresses = [address() for _ in range(4)]
    chosen = [generator.choice(actions) for _ in range(4)]
    modes = []
    for pair in range(model_config.PAIRS):
        mode = generator.choice((0, 0, 1, 2, 3))
        if mode:
            low, high = sorted(addresses[2 * pair:2 * pair + 2])
            if generator.random() < 0.1:
                low, high = high, low
            addresses[2 * pair:2 * pair + 2] = [low, high + generator.randrange(64)]
            chosen[2 * pair + 1] = model_config.ACTION_OFF
        modes.append(mode)
    fields["cmp_addr"] = addresses
    fields["cmp_action"] = chosen
    fields["range_mode"] = modes
    fields["ctx_value"] = [generator.choice(CONTEXT_IDS) for _ in range(2)]
    fields["ctx_mask"] = [generator.choice((0, 0x1, 0x2, 0x3, 0xFFFFFFFF)) for _ in range(2)]
    fields["ctx_action"] = [generator.choice((0, 0) + tuple(actions[1:])) for _ in range(2)]


# CONFIGURATION SWEEP
def end_heavy(generator, low, high):
    pick = generator.random()
    if pick < END_SHARE:
        return low
    if pick < 2 * END_SHARE:
        return high
    return generator.randint(low, high)


def sweep_sync_per(generator):
    """Any period the register takes, spread evenly over its exponent."""
    low, high = SYNC_PER_RANGE
    pick = generator.random()
    if pick < END_SHARE:
        return low
    if pick < 2 * END_SHARE:
        return high
    exponent = generator.uniform(low.bit_length() - 1, high.bit_length() - 1)
    return min(high, max(low, round(2 ** exponent)))


def sweep_block(seed, harts, progs):
    """The draws shared by every hart: programs, SYNC_PER, context phase, comparators."""
    generator = random.Random(f"cfg_random.{seed}")
    if len(set(progs)) < harts:
        raise SettingError(f"cfg_random needs {harts} different programs, the test gives "
                           f"{len(set(progs))}")
    return {"progs": generator.sample(sorted(set(progs)), harts),
            "sync_per": sweep_sync_per(generator),
            "context_phase": generator.choice(CONTEXT_PHASES),
            "comparators": generator.random() < COMPARATOR_SEEDS}


def sweep_hart(fields, block, seed, hart, trace):
    """Draw one hart's configuration into fields, keeping a filter that traces a block."""
    generator = random.Random(f"cfg_random.{seed}.{hart}")
    fields["sync_per"] = block["sync_per"]
    fields["context_phase"] = block["context_phase"]
    fields["va"] = generator.choice(VA_WIDTHS)
    fields["bmap"] = end_heavy(generator, *BMAP_RANGE)
    fields["jtc"] = generator.choice(CACHE_SIZES)
    fields["ras"] = end_heavy(generator, *RAS_RANGE)
    if not trace:
        raise SettingError("cfg_random needs a program")
    driven = contexts_of(trace, fields["context_phase"])

    fields["priv"] = PRIV_ALL
    if generator.random() >= 0.5:
        for _ in range(PRIV_DRAWS):
            fields["priv"] = generator.randint(1, PRIV_ALL - 1)
            if traces_anything(model_config_of(fields), driven):
                break
        else:
            fields["priv"] = PRIV_ALL

    # A hart keeps its comparators only when some draw still traces a block.
    if block["comparators"] and generator.random() < COMPARATOR_HARTS:
        for _ in range(RANDOM_DRAWS):
            random_comparators(fields, trace, generator)
            if traces_anything(model_config_of(fields), driven):
                return True
        for key in COMPARATOR_FIELDS:
            fields[key] = list(getattr(model_config.Config(), key))
    return False


def sweep_data(fields, seed, hart):
    """Data mode and table size, from a draw of their own so that the other
    draws of a seed stay as they were."""
    generator = random.Random(f"cfg_random.{seed}.{hart}.data")
    fields["data_mode"] = generator.choice(DATA_MODES)
    fields["data_table"] = generator.choice(DATA_TABLES)


def sweep_line(hart, prog, fields, comparators):
    return (f"cfg_random hart {hart}: {prog}, VA {fields['va']}, BMAP {fields['bmap']}, "
            f"JTC {fields['jtc']}, RAS {fields['ras']}, PRIV 0x{fields['priv']:x}, "
            f"data mode {fields['data_mode']}, data table {fields['data_table']}, "
            f"comparators {'on' if comparators else 'off'}")


def contexts_of(trace, phase):
    if not phase:
        return trace
    return [record._replace(context=CONTEXT_IDS[index // phase % len(CONTEXT_IDS)])
            for index, record in enumerate(trace)]


def model_config_of(fields):
    settings = {key: fields[key] for key in MODEL_FIELDS}
    settings.update({key: fields[key] for key in DATA_FIELDS
                     if key in model_config.Config._fields})
    settings.update({key: tuple(fields[key]) for key in COMPARATOR_FIELDS})
    try:
        return model_config.check(model_config.Config(**settings))
    except model_config.ConfigError as error:
        raise SettingError(str(error)) from None


def traces_anything(settings, trace):
    return bool(model_encoder.encode_commit_records(trace, settings).output())


def model_json(fields):
    """The hart's configuration for the model, with comparators only where they are set."""
    result = {key: fields[key] for key in MODEL_FIELDS}
    if fields["data_mode"] or fields["data_table"]:
        result.update({key: fields[key] for key in DATA_FIELDS})
    default = model_config.Config()
    for key in COMPARATOR_FIELDS:
        if tuple(fields[key]) == getattr(default, key):
            continue
        if key in NAMES:
            names = {code: text for text, code in NAMES[key].items()}
            result[key] = [names[value] for value in fields[key]]
        else:
            result[key] = [f"0x{value:x}" for value in fields[key]]
    return result


def comparator_plusargs(hart, fields, settings):
    found = [f"+cmp_addr{hart}_{index}={value:016x}"
             for index, value in enumerate(fields["cmp_addr"])]
    for index in range(model_config.CONTEXT_COMPARATORS):
        found.append(f"+ctx_value{hart}_{index}={fields['ctx_value'][index]:08x}")
        found.append(f"+ctx_mask{hart}_{index}={fields['ctx_mask'][index]:08x}")
    found.append(f"+cmp_ctrl{hart}={settings.cmp_ctrl:04x}")
    return found


def main():
    parser = argparse.ArgumentParser(
        description="Merge a test's configurations and print the simulation plusargs.")
    parser.add_argument("--harts", type=int, required=True)
    parser.add_argument("--cfg-dir", required=True)
    parser.add_argument("--cfg", nargs="+", required=True,
                        help="configuration names, one a hart, the last one repeated")
    parser.add_argument("--set", nargs="*", default=[],
                        help="key=value for every hart, or H.key=value for hart H, with "
                             "key:index for one comparator")
    parser.add_argument("--progs", nargs="*", default=[],
                        help="program names, one a hart, the last one repeated")
    parser.add_argument("--prog-dir", default="build/prog")
    parser.add_argument("--retire-dir", required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--seed", type=int, default=1, help="seed of the random draws")
    parser.add_argument("--max-records", type=int, default=0,
                        help="records each hart drives, 0 for the whole trace")
    args = parser.parse_args()

    plusargs = []
    comparators = []
    problems = []
    programmed = False
    traces = {}
    block = None
    if any(setting.partition("=")[0] == "cfg_random" and setting.partition("=")[2] not in ("", "0")
           for setting in args.set):
        try:
            block = sweep_block(args.seed, args.harts, args.progs)
        except SettingError as error:
            sys.exit(f"cfg_random: {error}")
        print(f"cfg_random seed {args.seed}: SYNC_PER {block['sync_per']}, context phase "
              f"{block['context_phase']}, comparators "
              f"{'drawn' if block['comparators'] else 'off'}", file=sys.stderr)
    for hart in range(args.harts):
        name = args.cfg[min(hart, len(args.cfg) - 1)]
        path = os.path.join(args.cfg_dir, name + ".json")
        fields = dict(DEFAULTS)
        fields.update({key: list(value) for key, value in model_config.Config()._asdict().items()
                       if key in COMPARATOR_FIELDS})
        trace = None
        files = {}
        if args.progs:
            prog = args.progs[min(hart, len(args.progs) - 1)]
            if block:
                prog = block["progs"][hart]
            files = {"retire": os.path.join(args.retire_dir, prog + ".rt"),
                     "elf": os.path.join(args.prog_dir, prog + ".elf"),
                     "commits": os.path.join(args.prog_dir, prog + ".commits")}
            try:
                if prog not in traces:
                    traces[prog] = load_trace(files["retire"], args.max_records)
                trace = traces[prog]
            except (OSError, model_records.FormatError) as error:
                problems.append(f"hart {hart}: {error}")

        try:
            with open(path) as handle:
                loaded = json.load(handle)
            for key, value in loaded.items():
                if key in COMPARATOR_FIELDS:
                    fields[key] = [value_of(key, item, trace, files.get("elf")) for item in value]
                else:
                    fields[key] = value
            for setting in args.set:
                apply_setting(fields, setting, hart, trace, files.get("elf"))
            if block:
                drawn = sweep_hart(fields, block, args.seed, hart, trace)
                if fields["data_random"]:
                    sweep_data(fields, args.seed, hart)
                print(sweep_line(hart, prog, fields, drawn), file=sys.stderr)
            if fields["cmp_random"]:
                if not trace:
                    raise SettingError("cmp_random needs a program")
                generator = random.Random(f"{args.seed}.{hart}")
                driven = contexts_of(trace, fields["context_phase"])
                # A draw that traces nothing leaves nothing to decode.
                for _ in range(RANDOM_DRAWS):
                    random_comparators(fields, trace, generator)
                    if traces_anything(model_config_of(fields), driven):
                        break
                else:
                    raise SettingError(f"no random draw in {RANDOM_DRAWS} traces a block")
            settings = model_config_of(fields)
            data_cfg(fields)
        except (OSError, ValueError, SettingError) as error:
            problems.append(f"hart {hart}, configuration {path}: {error}")
            continue

        model_path = os.path.join(args.out_dir, f"cfg{hart}.json")
        with open(model_path, "w") as handle:
            json.dump(model_json(fields), handle)
            handle.write("\n")
        plusargs.append(f"+cfg_hart{hart}={hart_cfg(fields):08x}")
        if data_cfg(fields):
            plusargs.append(f"+cfg_data{hart}={data_cfg(fields):02x}")
        if fields["group_instructions"]:
            plusargs.append(f"+group_instructions{hart}={fields['group_instructions']}")
        plusargs.append(f"+cfg_json{hart}={model_path}")
        comparators += comparator_plusargs(hart, fields, settings)
        programmed |= any(tuple(fields[key]) != getattr(model_config.Config(), key)
                          for key in COMPARATOR_FIELDS)
        if hart == 0:
            plusargs += [f"+{key}={fields[key]}" for key in RUN_FIELDS]
            # The bench keeps its own watchdog limit unless a test sets one.
            if fields["max_cycles"]:
                plusargs.append(f"+max_cycles={fields['max_cycles']}")

        for key, file_path in files.items():
            if not os.path.isfile(file_path):
                problems.append(f"hart {hart}: {file_path} is missing")
            plusargs.append(f"+{key}{hart}={file_path}")

    if problems:
        sys.exit("\n".join(problems))
    # Comparator registers are written only when a hart uses them.
    if programmed:
        plusargs += ["+cmp_program=1"] + comparators
    print(" ".join(plusargs))


if __name__ == "__main__":
    main()
