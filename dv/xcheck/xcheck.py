#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
from dataclasses import dataclass, field

SAMPLE_RATE = 10**12  # one VCD tick of 1 ps per sample
FRAC_SCALE = 256
TIMEOUT_SECONDS = 60
JOBS = 2

# TOLERANCE
# Decoded values must match exactly. A position (the first and last bit sample
# of a model field against the start and end sample of sigrok's annotation)
# may differ by the bit period of the frame plus 2 samples, because sigrok
# places its samples by its own timing and its annotation boundaries are not
# the model's decision samples.
SLACK_SAMPLES = 2

UART_PARITY = {0: "none", 1: "even", 2: "odd", 3: "one", 4: "zero"}
MODEL_UART_ERRORS = {"UART_PARITY_ERR": "parity", "UART_FRAME_ERR": "frame", "UART_BREAK": "frame"}
SIGROK_UART_ERRORS = {"Parity error": "parity", "Frame error": "frame"}
DATA_FIELDS = {"UART_DATA", "SPI_WORD"}
CHECKED_ELSEWHERE = {"UART_PARITY"}  # sigrok reports only its check, compared as an error
ANNOTATION = re.compile(r"^(\d+)-(\d+) (uart|spi)-1: (.+)$")


@dataclass
class Item:
    kind: str
    value: int
    first: int
    last: int


@dataclass
class Frame:
    index: int
    first: int
    end: int
    bit_period: float
    flags: set
    sent: list
    model: list = field(default_factory=list)
    model_errors: list = field(default_factory=list)
    sigrok: list = field(default_factory=list)
    sigrok_errors: list = field(default_factory=list)


@dataclass
class Case:
    name: str
    settings: dict
    frames: list
    fields: list
    errors: list


def read_case(path):
    settings = {}
    frames = []
    fields = []
    errors = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "case":
            name = words[1]
            settings = dict(zip(words[2::2], words[3::2]))
        elif words[0] == "frame":
            flags = set(words[5].split(",")) - {"-", ""}
            sent = [] if words[6] == "-" else words[6].split(",")
            frames.append(Frame(int(words[1]), int(words[2]), int(words[3]), float(words[4]),
                                flags, sent))
        elif words[0] in ("field", "error"):
            item = Item(words[1], int(words[4], 16), int(words[5]), int(words[6]))
            (fields if words[0] == "field" else errors).append(item)
        else:
            raise ValueError(f"{path.name}: unknown line '{line}'")
    return Case(name, settings, frames, fields, errors)


def sigrok_command(case, vcd):
    settings = case.settings
    if settings["proto"] == "uart":
        baudrate = round(SAMPLE_RATE * FRAC_SCALE / int(settings["period_fixed"]))
        decoder = (f"uart:rx=data:baudrate={baudrate}:data_bits={settings['data_bits']}"
                   f":parity={UART_PARITY[int(settings['parity'])]}"
                   f":invert_rx={'yes' if settings['invert'] == '1' else 'no'}:format=dec")
        annotations = "uart=rx-data:rx-parity-err:rx-warnings"
    else:
        decoder = (f"spi:clk=clk:mosi=data:cs=cs:cpol={settings['cpol']}:cpha={settings['cpha']}"
                   f":bitorder={'msb-first' if settings['msb_first'] == '1' else 'lsb-first'}"
                   f":wordsize={settings['word_bits']}"
                   f":cs_polarity={'active-high' if settings['cs_high'] == '1' else 'active-low'}")
        annotations = "spi=mosi-data"
    return ["sigrok-cli", "-i", str(vcd), "-I", "vcd", "-P", decoder, "-A", annotations,
            "--protocol-decoder-samplenum"]


def frame_of(frames, sample):
    owner = frames[0]
    for frame in frames:
        if frame.first <= sample:
            owner = frame
    return owner


def parse_sigrok(case, output):
    proto = case.settings["proto"]
    for line in output.splitlines():
        match = ANNOTATION.match(line)
        if not match:
            raise ValueError(f"unparsed sigrok line '{line}'")
        start, end, text = int(match.group(1)), int(match.group(2)), match.group(4).strip()
        frame = frame_of(case.frames, start)
        if proto == "uart" and text in SIGROK_UART_ERRORS:
            frame.sigrok_errors.append(Item(SIGROK_UART_ERRORS[text], 1, start, end))
        elif proto == "uart" and text.isdigit():
            frame.sigrok.append(Item("data", int(text), start, end))
        elif proto == "spi" and re.fullmatch(r"[0-9A-F]+", text):
            frame.sigrok.append(Item("data", int(text, 16), start, end))
        else:
            raise ValueError(f"unexpected sigrok annotation '{line}'")


def describe(item):
    return f"0x{item.value:x} at {item.first}..{item.last}"


def compare_frame(case, frame):
    problems = []
    limit = frame.bit_period + SLACK_SAMPLES

    # decoded values and positions
    if len(frame.model) != len(frame.sigrok):
        problems.append(f"count: model {len(frame.model)}, sigrok {len(frame.sigrok)}")
    for model, sigrok in zip(frame.model, frame.sigrok):
        if model.value != sigrok.value:
            problems.append(f"value: model {describe(model)}, sigrok {describe(sigrok)}")
        elif abs(model.first - sigrok.first) > limit or abs(model.last - sigrok.last) > limit:
            problems.append(f"position beyond {limit:.1f}: model {describe(model)}, "
                            f"sigrok {describe(sigrok)}")
    sent = [int(value, 16 if case.settings["proto"] == "spi" else 10) for value in frame.sent]
    if sent != [model.value for model in frame.model]:
        problems.append(f"model values {[hex(m.value) for m in frame.model]} differ from the "
                        f"stream {[hex(v) for v in sent]}")

    # errors
    if case.settings["proto"] == "uart":
        model_kinds = [MODEL_UART_ERRORS.get(error.kind, error.kind) for error in frame.model_errors]
        sigrok_kinds = [error.kind for error in frame.sigrok_errors]
        if model_kinds != sigrok_kinds:
            problems.append(f"errors: model {model_kinds}, sigrok {sigrok_kinds}")
        for model, sigrok in zip(frame.model_errors, frame.sigrok_errors):
            if abs(model.first - sigrok.first) > limit or abs(model.last - sigrok.last) > limit:
                problems.append(f"{sigrok.kind} error position beyond {limit:.1f}: model "
                                f"{model.first}, sigrok {sigrok.first}..{sigrok.last}")
        expected = sorted({"parity_err": "parity", "frame_err": "frame"}[flag]
                          for flag in frame.flags)
        if sorted(model_kinds) != expected:
            problems.append(f"model errors {model_kinds}, stream has {expected}")
    else:
        # sigrok drops a word cut by the select without a note, so the
        # model's abort is checked against the stream only
        expected = ["SPI_CS_ABORT"] if "cut" in frame.flags else []
        model_kinds = [error.kind for error in frame.model_errors]
        if model_kinds != expected:
            problems.append(f"model errors {model_kinds}, stream has {expected}")
    return problems


def run_case(directory, name):
    log = directory / f"{name}.log"
    vcd = directory / f"{name}.vcd"
    case = read_case(log)
    if not case.frames:
        raise ValueError("no frames in the case log")
    for item in case.fields:
        if item.kind in DATA_FIELDS:
            frame_of(case.frames, item.first).model.append(item)
        elif item.kind not in CHECKED_ELSEWHERE:
            frame_of(case.frames, item.first).model_errors.append(item)
    for item in case.errors:
        frame_of(case.frames, item.first).model_errors.append(item)

    result = subprocess.run(sigrok_command(case, vcd), capture_output=True, text=True,
                            timeout=TIMEOUT_SECONDS)
    if result.returncode != 0:
        raise RuntimeError(f"sigrok-cli exit {result.returncode}: {result.stderr.strip()}")
    parse_sigrok(case, result.stdout)

    failures = []
    for frame in case.frames:
        problems = compare_frame(case, frame)
        if problems:
            failures.append(f"FAIL {name} frame {frame.index} ({frame.first}..{frame.end}): "
                            + "; ".join(problems))
    return case, failures


def main():
    parser = argparse.ArgumentParser(description="Compare the model's field log with sigrok-cli")
    parser.add_argument("directory", type=pathlib.Path)
    arguments = parser.parse_args()

    manifest = [line.split() for line in
                (arguments.directory / "cases.txt").read_text().splitlines() if line.strip()]
    total = sum(int(frames) for _, frames in manifest)
    if total == 0:
        print("no frames to compare")
        print("0 passed, 1 failed")
        return 1
    if shutil.which("sigrok-cli") is None:
        print("sigrok-cli not found (Debian package sigrok-cli)")
        print(f"0 passed, {total} failed")
        return 1

    print(f"tolerance: values exact, positions within the bit period + {SLACK_SAMPLES} samples")
    passed = 0
    failed = 0
    settings_of_failures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=JOBS) as pool:
        jobs = {pool.submit(run_case, arguments.directory, name): (name, int(frames))
                for name, frames in manifest}
        for job in concurrent.futures.as_completed(jobs):
            name, frames = jobs[job]
            try:
                case, failures = job.result()
            except (OSError, ValueError, KeyError, IndexError, RuntimeError,
                    subprocess.TimeoutExpired) as error:
                print(f"FAIL {name}: {error}")
                failed += frames
                continue
            if len(case.frames) != frames:
                print(f"FAIL {name}: {len(case.frames)} frames logged, {frames} expected")
                failed += frames
                continue
            for line in failures:
                print(line)
            if failures:
                settings_of_failures[name] = case.settings
            failed += len(failures)
            passed += frames - len(failures)

    for name in sorted(settings_of_failures):
        settings = " ".join(f"{key} {value}" for key, value in settings_of_failures[name].items())
        print(f"settings {name}: {settings}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed == total else 1


if __name__ == "__main__":
    sys.exit(main())
