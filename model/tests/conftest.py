import functools
import os
import pathlib
import re
import sys

import pytest

TESTS = pathlib.Path(__file__).resolve().parent
ROOT = TESTS.parents[1]
sys.path.insert(0, str(TESTS.parent))
sys.path.insert(0, str(TESTS))

from sbt import elf, records  # noqa: E402
from sbt.config import Config  # noqa: E402

import programs  # noqa: E402

PROG_DIR = pathlib.Path(os.environ.get("SBT_PROG_DIR", ROOT / "build" / "prog"))
PROGS_MK = ROOT / "dv" / "progs.mk"

# Every value of every field appears at least once.
ROUND_TRIP_CONFIGS = (
    Config(va=39, bmap=1, jtc=0, ras=0, sync_per=16),
    Config(va=48, bmap=7, jtc=4, ras=1, sync_per=4096),
    Config(va=57, bmap=32, jtc=8, ras=32, sync_per=65536),
    Config(va=64, bmap=7, jtc=16, ras=32, sync_per=16),
    Config(va=48, bmap=32, jtc=16, ras=32, sync_per=4096),
    Config(va=64, bmap=1, jtc=8, ras=1, sync_per=4096),
    Config(va=39, bmap=32, jtc=16, ras=0, sync_per=65536),
)


def config_id(config):
    return f"va{config.va}-bmap{config.bmap}-jtc{config.jtc}-ras{config.ras}-per{config.sync_per}"


def program_names():
    """ALL_PROGS of dv/progs.mk, with MEASURED_PROGS expanded."""
    text = PROGS_MK.read_text() if PROGS_MK.exists() else ""
    measured = re.search(r"^MEASURED_PROGS\s*:?=\s*(.*)$", text, re.M)
    every = re.search(r"^ALL_PROGS\s*:?=\s*(.*)$", text, re.M)
    if not measured or not every:
        return ["progs.mk-not-readable"]
    names = every.group(1).replace("$(MEASURED_PROGS)", measured.group(1)).split()
    return names


def measured_names():
    text = PROGS_MK.read_text() if PROGS_MK.exists() else ""
    measured = re.search(r"^MEASURED_PROGS\s*:?=\s*(.*)$", text, re.M)
    return measured.group(1).split() if measured else ["progs.mk-not-readable"]


class Program:
    def __init__(self, name, elf_path, commits_path):
        self.name = name
        self.elf_path = elf_path
        self.commits_path = commits_path
        self.entries = records.read_commits(commits_path)
        self.image = elf.Image(elf_path)
        self.records = records.retire_records(self.entries, self.image)
        self.pcs = [pc for _, pc, _ in self.entries]


@functools.lru_cache(maxsize=None)
def real_program(name):
    elf_path = PROG_DIR / f"{name}.elf"
    commits_path = PROG_DIR / f"{name}.commits"
    missing = [str(path) for path in (elf_path, commits_path) if not path.exists()]
    if missing:
        pytest.fail(f"missing {', '.join(missing)}; build them with "
                    "make -f dv/progs.mk progs commits", pytrace=False)
    return Program(name, elf_path, commits_path)


@pytest.fixture(scope="session")
def synthetic(tmp_path_factory):
    directory = tmp_path_factory.mktemp("synthetic")
    built = {}
    for name in programs.PROGRAMS:
        elf_path, commits_path = programs.build(name, directory)
        built[name] = Program(name, elf_path, commits_path)
    return built
