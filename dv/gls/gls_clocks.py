#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[\w$]+)\s*\((.*?)\);",
                      re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()\s]+)\s*\)")
INPUT = re.compile(r"^\s*input\s+(?:wire\s+)?(?:\[[^]]*\]\s*)?([\w$]+)\s*;", re.MULTILINE)
# Buffers and inverters pass the clock on from A to Y, and a clock gate
# from CLK to GCLK. Every other pin below is a clock sink.
PASS = re.compile(r"^(BUF|INV|HB|CKINV)")
GATE = re.compile(r"^ICG")
SINK_PINS = {"CLK", "clk", "rclk", "wclk"}


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


def levels(path):
    """Cells between each clock input and its sinks, as {input: {levels: sinks}}."""
    with open_text(path) as handle:
        text = handle.read()
    inputs = set(INPUT.findall(text))
    driver = {}
    sinks = []
    for cell, _, ports in INSTANCE.findall(text):
        pins = {pin: net.strip() for pin, net in PIN.findall(ports)}
        if PASS.match(cell) and "A" in pins and "Y" in pins:
            driver[pins["Y"]] = pins["A"]
        elif GATE.match(cell) and "CLK" in pins and "GCLK" in pins:
            driver[pins["GCLK"]] = pins["CLK"]
        else:
            sinks += [net for pin, net in pins.items() if pin in SINK_PINS]
    found = {}
    for net in sinks:
        depth = 0
        while net in driver and depth <= len(driver):
            net = driver[net]
            depth += 1
        if net in inputs:
            found.setdefault(net, {}).setdefault(depth, 0)
            found[net][depth] += 1
    return found


def main():
    parser = argparse.ArgumentParser(
        description="Print how many buffer, inverter and clock gate levels lie between each "
        "clock input of the netlists and its flop and macro clock pins.")
    parser.add_argument("--netlist", nargs="+", required=True, help="NAME=PATH of each netlist")
    args = parser.parse_args()

    spread = {}
    for entry in args.netlist:
        name, _, path = entry.partition("=")
        found = levels(path)
        if not found:
            sys.exit(f"error: no clock sink traced to an input of {path}")
        for clock, counts in sorted(found.items()):
            low, high = min(counts), max(counts)
            sinks = sum(counts.values())
            span = f"{low}" if low == high else f"{low} to {high}"
            print(f"{name}: {clock} reaches {sinks} clock pins through {span} levels")
            spread.setdefault(clock, set()).update(counts)
    uneven = sorted(clock for clock, depths in spread.items() if len(depths) > 1)
    if uneven:
        print("clock levels differ on " + ", ".join(uneven) + ". The buffers have no delay, "
              "so each edge reaches every level before the first flop output changes.")


if __name__ == "__main__":
    main()
