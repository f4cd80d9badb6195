#!/usr/bin/env python3
import argparse
import json
import os
import sys

MODEL_FIELDS = ("va", "bmap", "jtc", "ras", "sync_per", "priv")
BENCH_FIELDS = ("stall_en", "stall_limit", "ovf_space")
DEFAULTS = {"va": 64, "bmap": 32, "jtc": 0, "ras": 0, "sync_per": 4096, "priv": 0xF,
            "stall_en": 0, "stall_limit": 1024, "ovf_space": 32}


def hart_cfg(fields):
    return (fields["va"] | fields["bmap"] << 7 | fields["jtc"] << 13 | fields["ras"] << 18
            | fields["priv"] << 24 | fields["stall_en"] << 28)


def main():
    parser = argparse.ArgumentParser(
        description="Merge a test's configurations and print the simulation plusargs.")
    parser.add_argument("--harts", type=int, required=True)
    parser.add_argument("--cfg-dir", required=True)
    parser.add_argument("--cfg", nargs="+", required=True,
                        help="configuration names, one a hart, the last one repeated")
    parser.add_argument("--set", nargs="*", default=[],
                        help="key=value for every hart, or H.key=value for hart H")
    parser.add_argument("--progs", nargs="*", default=[],
                        help="program names, one a hart, the last one repeated")
    parser.add_argument("--prog-dir", default="build/prog")
    parser.add_argument("--retire-dir", required=True)
    parser.add_argument("--out-dir", required=True)
    args = parser.parse_args()

    plusargs = []
    problems = []
    for hart in range(args.harts):
        name = args.cfg[min(hart, len(args.cfg) - 1)]
        path = os.path.join(args.cfg_dir, name + ".json")
        fields = dict(DEFAULTS)
        try:
            with open(path) as handle:
                fields.update(json.load(handle))
        except (OSError, ValueError) as error:
            problems.append(f"configuration {path}: {error}")
            continue

        for setting in args.set:
            key, _, value = setting.partition("=")
            target, _, key = key.rpartition(".")
            if target and int(target) != hart:
                continue
            if key not in DEFAULTS:
                problems.append(f"unknown setting {setting}")
                continue
            fields[key] = int(value, 0)

        model_path = os.path.join(args.out_dir, f"cfg{hart}.json")
        with open(model_path, "w") as handle:
            json.dump({key: fields[key] for key in MODEL_FIELDS}, handle)
            handle.write("\n")
        plusargs.append(f"+cfg_hart{hart}={hart_cfg(fields):08x}")
        plusargs.append(f"+cfg_json{hart}={model_path}")
        if hart == 0:
            plusargs += [f"+{key}={fields[key]}" for key in ("sync_per", "stall_limit", "ovf_space")]

        if args.progs:
            prog = args.progs[min(hart, len(args.progs) - 1)]
            files = {"retire": os.path.join(args.retire_dir, prog + ".rt"),
                     "elf": os.path.join(args.prog_dir, prog + ".elf"),
                     "commits": os.path.join(args.prog_dir, prog + ".commits")}
            for key, path in files.items():
                if not os.path.isfile(path):
                    problems.append(f"hart {hart}: {path} is missing")
                plusargs.append(f"+{key}{hart}={path}")

    if problems:
        sys.exit("\n".join(problems))
    print(" ".join(plusargs))


if __name__ == "__main__":
    main()
