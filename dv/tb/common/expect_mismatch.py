#!/usr/bin/env python3
import argparse
import subprocess
import sys

MISMATCH = 1


def main():
    parser = argparse.ArgumentParser(
        description="Run model checks of a reading that must not pass, and pass when at least "
        "one of them reports a mismatch.")
    parser.add_argument("commands", help="file of model commands, one a line")
    args = parser.parse_args()

    with open(args.commands) as handle:
        commands = [line.split() for line in handle if line.strip()]
    if not commands:
        sys.exit("no commands")

    mismatches = 0
    broken = 0
    for command in commands:
        result = subprocess.run([sys.executable] + command, capture_output=True, text=True)
        last = (result.stdout.strip().splitlines() or [""])[-1]
        print(f"exit {result.returncode}: {' '.join(command)}\n  {last}")
        # A crash also exits with 1, so a mismatch must be reported as one.
        if result.returncode == MISMATCH and "FAIL:" in result.stdout:
            mismatches += 1
        elif result.returncode != 0:
            broken += 1
            print(result.stderr.strip())
    print(f"{mismatches} of {len(commands)} readings found wrong, {broken} could not run")
    if broken:
        return 2
    return 0 if mismatches else 1


if __name__ == "__main__":
    sys.exit(main())
