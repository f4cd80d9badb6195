import json
import subprocess
import sys

import pytest

from conftest import TESTS
from sbt import encoder, records, sink
from test_sink import drive, sink_stream

SCRIPT = TESTS.parent / "sbt_model.py"
NOMINAL = {"va": 48, "bmap": 32, "jtc": 16, "ras": 32, "sync_per": 4096, "priv": 15}


def run(*arguments):
    return subprocess.run([sys.executable, str(SCRIPT), *map(str, arguments)],
                          capture_output=True, timeout=120)


@pytest.fixture(scope="module")
def cfg(tmp_path_factory):
    path = tmp_path_factory.mktemp("cfg") / "nominal.json"
    path.write_text(json.dumps(NOMINAL))
    return path


@pytest.mark.parametrize("command", ["encode", "retire", "decode", "compare", "stats", "sink",
                                     "largest"])
def test_help(command):
    assert run(command, "--help").returncode == 0


def test_retire_lines(synthetic, tmp_path):
    program = synthetic["syscall"]
    out = tmp_path / "syscall.retire"
    assert run("retire", "--commits", program.commits_path, "-o", out).returncode == 0
    assert records.read_retire(out) == program.records


def test_encode_and_check(synthetic, cfg, tmp_path):
    program = synthetic["calls"]
    stream = tmp_path / "calls.pkt"
    assert run("encode", "--commits", program.commits_path, "--cfg", cfg,
               "-o", stream).returncode == 0
    model = encoder.encode_commit_records(program.records, encoder.Config(**NOMINAL))
    assert stream.read_bytes() == model.output()

    passed = run("decode", "--elf", program.elf_path, "--trace", stream, "--stream",
                 "--check", program.commits_path)
    assert passed.returncode == 0
    assert f"PASS: {len(program.pcs)} PCs checked".encode() in passed.stdout

    other = synthetic["dispatch"]
    failed = run("decode", "--elf", program.elf_path, "--trace", stream, "--stream",
                 "--check", other.commits_path)
    assert failed.returncode == 1
    assert b"FAIL" in failed.stdout

    listed = run("decode", "--elf", program.elf_path, "--trace", stream, "--stream")
    assert listed.stdout.split() == [f"{pc:016x}".encode() for pc in program.pcs]


def test_driven_compare_and_sink_decode(synthetic, cfg, tmp_path):
    program = synthetic["dispatch"]
    groups, decisions = drive(program, 1)
    records_path = tmp_path / "dispatch.records"
    decisions_path = tmp_path / "dispatch.decisions"
    with open(records_path, "w") as handle:
        records.write_groups(groups, handle)
    with open(decisions_path, "w") as handle:
        records.write_decisions(decisions, handle)
    stream = tmp_path / "dispatch.pkt"
    assert run("encode", "--records", records_path, "--decisions", decisions_path,
               "--cfg", cfg, "-o", stream).returncode == 0
    model = encoder.encode_driven(groups, decisions, encoder.Config(**NOMINAL))
    assert stream.read_bytes() == model.output()

    other = tmp_path / "calls.pkt"
    run("encode", "--commits", synthetic["calls"].commits_path, "--cfg", cfg, "-o", other)
    image = tmp_path / "sink.bin"
    assert run("sink", "--streams", other, stream, "-o", image).returncode == 0
    assert image.read_bytes() == sink.build_image(
        [sink_stream(encoder.encode_commit_records(synthetic["calls"].records,
                                                   encoder.Config(**NOMINAL))),
         sink_stream(model)])

    checked = run("decode", "--elf", program.elf_path, "--trace", image, "--hart", 1,
                  "--check", program.commits_path)
    assert checked.returncode == 0 and b"overflow" in checked.stdout

    arguments = ["compare", "--records", records_path, "--decisions", decisions_path,
                 "--cfg", cfg, "--trace", image, "--hart", 1]
    passed = run(*arguments)
    assert passed.returncode == 0 and b"PASS" in passed.stdout

    damaged = bytearray(image.read_bytes())
    damaged[16 * 3 + 5] ^= 0xFF
    image.write_bytes(bytes(damaged))
    failed = run(*arguments)
    assert failed.returncode == 1 and b"byte offset" in failed.stdout


def test_wrapped_sink_decode(synthetic, tmp_path):
    program = synthetic["calls"]
    small = tmp_path / "small.json"
    small.write_text(json.dumps(dict(NOMINAL, bmap=1, jtc=0, ras=0, sync_per=16)))
    stream = tmp_path / "calls.pkt"
    run("encode", "--commits", program.commits_path, "--cfg", small, "-o", stream)
    image = tmp_path / "wrapped.bin"
    made = run("sink", "--streams", stream, "--size", 2048, "-o", image)
    assert made.returncode == 0
    wptr = int(made.stderr.split()[-1])
    checked = run("decode", "--elf", program.elf_path, "--trace", image, "--wptr", wptr,
                  "--check", program.commits_path)
    assert checked.returncode == 0, checked.stdout
    assert b"wrapped image start" in checked.stdout


def test_stats(synthetic, cfg):
    result = run("stats", "--cfg", cfg, synthetic["calls"].commits_path,
                 synthetic["syscall"].commits_path)
    assert result.returncode == 0
    lines = result.stdout.decode().splitlines()
    assert lines[1].split()[0] == "calls" and lines[3].startswith("geometric mean")
    assert lines[5].startswith("data trace") and lines[7].split()[:2] == ["calls", "0"]


def test_bad_config_refused(synthetic, tmp_path):
    bad = tmp_path / "bad.json"
    bad.write_text(json.dumps(dict(NOMINAL, va=40)))
    result = run("encode", "--commits", synthetic["calls"].commits_path, "--cfg", bad)
    assert result.returncode == 2 and b"va 40" in result.stderr


def driven_files(program, hart, directory):
    groups, decisions = drive(program, hart)
    records_path = directory / f"{program.name}.records"
    decisions_path = directory / f"{program.name}.decisions"
    with open(records_path, "w") as handle:
        records.write_groups(groups, handle)
    with open(decisions_path, "w") as handle:
        records.write_decisions(decisions, handle)
    return records_path, decisions_path, encoder.encode_driven(groups, decisions,
                                                               encoder.Config(**NOMINAL))


def test_full_sink_options(synthetic, cfg, tmp_path):
    program = synthetic["dispatch"]
    records_path, decisions_path, model = driven_files(program, 1, tmp_path)
    other = encoder.encode_commit_records(synthetic["calls"].records, encoder.Config(**NOMINAL))
    image = sink.build_image([sink_stream(other), sink_stream(model)])
    stopped = tmp_path / "stopped.bin"
    stopped.write_bytes(image[:len(image) // 2 // sink.SEGMENT_BYTES * sink.SEGMENT_BYTES])

    compare_arguments = ["compare", "--records", records_path, "--decisions", decisions_path,
                         "--cfg", cfg, "--trace", stopped, "--hart", 1]
    passed = run(*compare_arguments, "--full")
    assert passed.returncode == 0 and b"stopped" in passed.stdout, passed.stdout
    assert run(*compare_arguments).returncode == 1

    decode_arguments = ["decode", "--elf", program.elf_path, "--trace", stopped, "--hart", 1,
                        "--check", program.commits_path]
    checked = run(*decode_arguments, "--full")
    assert checked.returncode == 0 and b"end of image" in checked.stdout, checked.stdout
    assert run(*decode_arguments).returncode == 1

    both = run(*compare_arguments, "--full", "--wptr", 0)
    assert both.returncode == 0 and b"only place that fits" in both.stdout, both.stdout
    assert run(*decode_arguments, "--full", "--wptr", 0).returncode == 0

    for options in (["--iptr", 256], ["--iptr", 256, "--wptr", 0], ["--iptr", 256, "--full"]):
        for command in (compare_arguments, decode_arguments):
            refused = run(*command, *options)
            assert refused.returncode == 2 and b"needs --wptr and --full" in refused.stderr


def test_wrapped_hart_without_entry_point(synthetic, cfg, tmp_path):
    program = synthetic["far"]
    records_path, decisions_path, model = driven_files(program, 0, tmp_path)
    small = encoder.Config(**dict(NOMINAL, bmap=1, jtc=0, ras=0, sync_per=16))
    other = encoder.encode_commit_records(synthetic["calls"].records, small)
    image = sink.build_image([sink_stream(other), sink_stream(model)], [3, 0])
    for size in range(sink.SEGMENT_BYTES, len(image), sink.SEGMENT_BYTES):
        wrapped, wptr = sink.wrap_image(image, size)
        data, entries = sink.hart_stream(wrapped, 1, wptr)
        if data and not entries:
            break
    else:
        raise AssertionError("no buffer size leaves hart 1 frames without an entry point")
    trace = tmp_path / "wrapped.bin"
    trace.write_bytes(wrapped)

    compared = run("compare", "--records", records_path, "--decisions", decisions_path,
                   "--cfg", cfg, "--trace", trace, "--hart", 1, "--wptr", wptr)
    assert compared.returncode == 0 and b"no decodable data" in compared.stdout, compared.stdout
    checked = run("decode", "--elf", program.elf_path, "--trace", trace, "--hart", 1,
                  "--wptr", wptr, "--check", program.commits_path)
    assert checked.returncode == 0 and b"0 PCs" in checked.stdout, checked.stdout
