#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import tempfile

# FRONT END
# Files that elaborate the unit, and the macro of the miter that compares one
# flop in both copies.
TOP = "sbt_frontend"
FILES = ["sbt_frontend.v", "sbt_ingress.v", "sbt_filter.v", "sbt_sync.v", "sbt_sync_count.v", "sbt_ras.v",
         "sbt_bmap.v", "sbt_items.v"]
MACRO = "SBT_ITEMS_PAIR"
FLOPS = "t:$dff t:$adff t:$aldff t:$dffe t:$adffe t:$aldffe t:$sdff t:$sdffe t:$dffsr t:$dlatch"
MEMORIES = "t:$mem t:$mem_v2"


def elaborate(files, include, workdir):
    flop_list = os.path.join(workdir, "flops.txt")
    memory_list = os.path.join(workdir, "memories.txt")
    script = "\n".join([
        "read_slang -I {} {} --top {}".format(include, " ".join(files), TOP),
        "hierarchy -top " + TOP,
        "proc",
        "flatten",
        "opt_clean",
        "select -set flops " + FLOPS,
        "tee -q -o {} select -list @flops %x:+[Q] @flops %d".format(flop_list),
        "tee -q -o {} select -list {}".format(memory_list, MEMORIES),
    ])
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("sbt_items_m116_m118_pairs: yosys failed\n" + result.stderr)
    with open(memory_list) as handle:
        if handle.read().strip():
            sys.exit("sbt_items_m116_m118_pairs: the front end holds a memory, which the list cannot compare")
    names = []
    with open(flop_list) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            if not line.startswith(TOP + "/"):
                sys.exit("sbt_items_m116_m118_pairs: unexpected line: " + line)
            names.append(line[len(TOP) + 1:])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="folder that holds the unit files")
    parser.add_argument("--include", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--own", nargs="*", default=[], help="flops that the miter compares under their own condition")
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as workdir:
        names = elaborate([os.path.join(args.rtl, name) for name in FILES], args.include, workdir)

    own = set(args.own)
    missing = own - set(names)
    if missing:
        sys.exit("sbt_items_m116_m118_pairs: no flop " + ", ".join(sorted(missing)))
    compared = sorted(set(names) - own)
    bad = [name for name in compared if "$" in name or " " in name]
    if bad:
        sys.exit("sbt_items_m116_m118_pairs: internal flop names: " + ", ".join(bad))

    with open(args.out, "w") as handle:
        handle.write("".join("`{}({})\n".format(MACRO, name) for name in compared))
    print("sbt_items_m116_m118_pairs: {} flops compared, {} under their own condition".format(len(compared), len(own)))


if __name__ == "__main__":
    main()
