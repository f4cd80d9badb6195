#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), ".."))
MACRO_BLACKBOXES = "syn/sbt_macros_bb.v"

# Each layout unit, and each netlist of make synth, with the flow config
# that selects it. A hardened block's config is the one the parent's block
# rule reads.
UNITS = {
    "enc_front": ("syn/blocks/sbt_frontend/config.mk", []),
    "enc_data": ("syn/blocks/sbt_enc_data/config.mk", []),
    "enc_back": ("syn/blocks/sbt_enc_back/config.mk", []),
    "fabric": ("syn/config.mk", ["SBT_UNIT=fabric"]),
    "encoder_flat": ("syn/config.mk", ["SBT_UNIT=encoder_flat"]),
    "shell": ("syn/config.mk", ["SBT_UNIT=shell"]),
    "top2": ("syn/blocks/config.mk", []),
}

# Every variable that the config itself sets, printed after make has read
# it. MAKEFLAGS is left out because it holds this rule.
PRINT_RULE = ("sbt-inputs: ; @printf '%s\\n' 'MAKEFILE_LIST=$(MAKEFILE_LIST)' "
              "$(foreach v,$(filter-out MAKEFLAGS,$(sort $(.VARIABLES))),"
              "$(if $(filter file override,$(origin $(v))),'$(v)=$(strip $($(v)))'))")


class HashError(Exception):
    pass


def config_variables(config, arguments, work):
    command = ["make", "--no-print-directory", "-s", "-C", ROOT, "-f", config,
               f"--eval={PRINT_RULE}", f"DESIGN_CONFIG={os.path.join(ROOT, config)}",
               f"WORK_HOME={work}", *arguments, "sbt-inputs"]
    # A calling make's flags (a dry run among them) must not reach this one.
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    result = subprocess.run(command, capture_output=True, text=True, env=environment)
    if result.returncode:
        raise HashError(f"make cannot read {config}: {result.stderr.strip()}")
    variables = {}
    for line in result.stdout.splitlines():
        name, _, value = line.partition("=")
        variables[name] = value.split()
    for name in ("DESIGN_NAME", "DESIGN_NICKNAME", "FLOW_VARIANT", "PLATFORM", "VERILOG_FILES"):
        if not variables.get(name):
            raise HashError(f"{config} sets no {name}")
    return variables


def inside(path, folder):
    return os.path.commonpath([path, folder]) == folder


# FILES THE CONFIG READS
# Makefiles, scripts and file lists named by the config's own variables.
# Verilog sources and the files they include are left to the hierarchy
# below, and anything in the build folder is a product.
def config_files(variables, work):
    files = set()
    for words in variables.values():
        for word in words:
            path = os.path.normpath(os.path.join(ROOT, word))
            if not inside(path, ROOT) or inside(path, work):
                continue
            if os.path.isfile(path) and not path.endswith((".v", ".sv", ".vh", ".svh")):
                files.add(path)
    return files


# INCLUDED FILES
# Every file that a source of the hierarchy includes, and every file those
# include, found in the config's include folders. An include that no
# folder holds fails the hash, so a file the unit reads is never left out.
INCLUDE_LINE = re.compile(r'^\s*`include\s+"([^"]+)"', re.MULTILINE)


def included_files(sources, variables):
    folders = [os.path.normpath(os.path.join(ROOT, folder))
               for folder in variables.get("VERILOG_INCLUDE_DIRS", [])]
    found, pending = set(), list(sources)
    while pending:
        with open(pending.pop(), errors="replace") as handle:
            names = INCLUDE_LINE.findall(handle.read())
        for name in names:
            paths = [os.path.join(folder, name) for folder in folders
                     if os.path.isfile(os.path.join(folder, name))]
            if not paths:
                raise HashError(f"no include folder holds {name}")
            if paths[0] not in found:
                found.add(paths[0])
                pending.append(paths[0])
    return found


# RTL OF THE HIERARCHY
# slang elaborates the unit as the flow's synthesis does, with the blocks
# and macros as blackboxes. Elaborated modules are named after their
# instance path, so the name before the first $ is the RTL module, and
# each module has a file of its own name.
def hierarchy_files(variables):
    top = variables["DESIGN_NAME"][0]
    arguments = ["-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions",
                 "--top", top, os.path.join(ROOT, MACRO_BLACKBOXES)]
    arguments += [f"-I{folder}" for folder in variables.get("VERILOG_INCLUDE_DIRS", [])]
    arguments += variables["VERILOG_FILES"]
    params = variables.get("VERILOG_TOP_PARAMS", [])
    arguments += [f"-G{key}={value}" for key, value in zip(params[::2], params[1::2])]
    for block in variables.get("SYNTH_BLACKBOXES", []):
        arguments += ["--blackboxed-module", block]
    with tempfile.TemporaryDirectory() as scratch:
        listing = os.path.join(scratch, "modules.txt")
        script = (f"read_slang {' '.join(arguments)}; hierarchy -top {top}; "
                  f"tee -q -o {listing} select -list-mod")
        result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
        if result.returncode or not os.path.isfile(listing):
            raise HashError(f"yosys cannot elaborate {top}: {result.stdout[-2000:]}{result.stderr}")
        with open(listing) as handle:
            modules = {line.strip().split("$")[0] for line in handle if line.strip()}
    by_name = {os.path.splitext(os.path.basename(path))[0]: path
               for path in variables["VERILOG_FILES"]}
    missing = sorted(modules - set(by_name))
    if missing:
        raise HashError(f"no file named after module {', '.join(missing)}")
    return {by_name[module] for module in modules}


def file_digest(path):
    with open(path, "rb") as handle:
        return hashlib.sha256(handle.read()).hexdigest()


def unit_inputs(unit, work, seen=()):
    """The lines that the unit's hash is taken over: one per file read,
    and one per hardened block with that block's own hash."""
    if unit not in UNITS or unit in seen:
        raise HashError(f"unknown unit {unit}")
    config, arguments = UNITS[unit]
    variables = config_variables(config, arguments, work)
    sources = hierarchy_files(variables)
    files = config_files(variables, work) | sources | included_files(sources, variables)
    lines = [f"{file_digest(path)}  {os.path.relpath(path, ROOT)}" for path in sorted(files)]
    for block in variables.get("BLOCKS", []):
        block_config = os.path.join(os.path.dirname(config), block, "config.mk")
        names = [name for name, (each, _) in UNITS.items() if each == block_config]
        if len(names) != 1:
            raise HashError(f"block {block} has no unit with config {block_config}")
        lines.append(f"{unit_hash(names[0], work, seen + (unit,))}  block {names[0]}")
    return lines


def unit_folder(unit, work):
    """The unit's folder under results, logs, reports and objects of the flow."""
    config, arguments = UNITS[unit]
    variables = config_variables(config, arguments, work)
    return "/".join(variables[name][0] for name in ("PLATFORM", "DESIGN_NICKNAME", "FLOW_VARIANT"))


def digest_lines(lines):
    return hashlib.sha256("".join(line + "\n" for line in lines).encode()).hexdigest()[:16]


def unit_hash(unit, work, seen=()):
    return digest_lines(unit_inputs(unit, work, seen))


def main():
    parser = argparse.ArgumentParser(description="Hash of what a layout unit reads.")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "syn"),
                        help="flow work folder (WORK_HOME)")
    parser.add_argument("--list", action="store_true", help="also list the files hashed")
    parser.add_argument("--folder", action="store_true", help="print the unit's flow folder instead")
    parser.add_argument("unit", choices=sorted(UNITS))
    args = parser.parse_args()
    work = os.path.abspath(args.work)
    try:
        if args.folder:
            print(unit_folder(args.unit, work))
            return 0
        lines = unit_inputs(args.unit, work)
    except HashError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    if args.list:
        print("\n".join(lines))
    print(digest_lines(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
