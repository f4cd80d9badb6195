#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import tempfile

# UNITS
# The macro of the miter that compares a flop of the unit, the files that
# elaborate it, and the flops on the timestamp's path, which the miter
# compares under their own condition. Every name listed here must be found.
UNITS = [
    ("SBT_M085_FRONT", "sbt_frontend",
     ["sbt_frontend.v", "sbt_ingress.v", "sbt_filter.v", "sbt_sync.v", "sbt_sync_count.v", "sbt_ras.v",
      "sbt_bmap.v", "sbt_items.v"],
     {"u_sync.sbt_syn_time_s5", "u_sync.sbt_syn_time_s6", "u_sync_count.sbt_syn_time_s7", "bp_data"}),
    ("SBT_M085_QUEUE", "sbt_bq", ["sbt_bq.v", "sbt_ram_rf.v", "fakeregfile_64x64.v"],
     {"sbt_bq_push_data_q"}),
]
FLOPS = "t:$dff t:$adff t:$aldff t:$dffe t:$adffe t:$aldffe t:$sdff t:$sdffe t:$dffsr t:$dlatch"


def flop_outputs(top, files, include, workdir):
    listing = os.path.join(workdir, top + ".txt")
    script = "\n".join([
        "read_slang -I {} --blackboxed-module fakeregfile_64x64 {} --top {}".format(include, " ".join(files), top),
        "hierarchy -top " + top,
        "proc",
        "flatten",
        "opt_clean",
        "select -set flops " + FLOPS,
        "tee -q -o {} select -list @flops %x:+[Q] @flops %d".format(listing),
    ])
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit("sbt_frontend_m085_pairs: yosys failed on {}\n{}".format(top, result.stderr))
    names = []
    with open(listing) as handle:
        for line in handle:
            line = line.strip()
            if not line:
                continue
            if not line.startswith(top + "/"):
                sys.exit("sbt_frontend_m085_pairs: unexpected line: " + line)
            names.append(line[len(top) + 1:])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True, help="folder that holds the unit files")
    parser.add_argument("--include", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines = []
    with tempfile.TemporaryDirectory() as workdir:
        for macro, top, files, own_condition in UNITS:
            names = flop_outputs(top, [os.path.join(args.rtl, name) for name in files], args.include, workdir)
            missing = own_condition - set(names)
            if missing:
                sys.exit("sbt_frontend_m085_pairs: {} has no flop {}".format(top, ", ".join(sorted(missing))))
            compared = sorted(set(names) - own_condition)
            bad = [name for name in compared if "$" in name or " " in name]
            if bad:
                sys.exit("sbt_frontend_m085_pairs: internal flop names in {}: {}".format(top, ", ".join(bad)))
            if not compared:
                sys.exit("sbt_frontend_m085_pairs: no flops found in " + top)
            lines += ["`{}({})".format(macro, name) for name in compared]
            print("sbt_frontend_m085_pairs: {} flops of {} compared, {} under their own condition".format(
                len(compared), top, len(own_condition)))

    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
