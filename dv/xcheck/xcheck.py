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
# the model's decision samples. A LIN break and a LIN error are single
# samples in the model, which must lie inside sigrok's annotation widened by
# the same amount.
SLACK_SAMPLES = 2

UART_PARITY = {0: "none", 1: "even", 2: "odd", 3: "one", 4: "zero"}
MODEL_UART_ERRORS = {"UART_PARITY_ERR": "parity", "UART_FRAME_ERR": "frame", "UART_BREAK": "frame"}
SIGROK_UART_ERRORS = {"Parity error": "parity", "Frame error": "frame"}
DATA_FIELDS = {"UART_DATA", "SPI_WORD"}
CHECKED_ELSEWHERE = {"UART_PARITY"}  # sigrok reports only its check, compared as an error
ANNOTATION = re.compile(r"^(\d+)-(\d+) (uart|spi|i2c|can|lin)-1: (.+)$")
PROTOCOLS = ("uart", "spi", "i2c", "can", "lin")
TOKEN_PROTOCOLS = {"i2c", "can", "lin"}

# Field and error ids of the model log as tokens of the frame description.
# Events and errors are compared as a sample inside sigrok's annotation.
MODEL_TOKENS = {
    "I2C_START": "start", "I2C_RESTART": "restart", "I2C_STOP": "stop", "I2C_ACK": "ack",
    "I2C_DATA": "data", "BITRATE_ERR": "bitrate_err",
    "CAN_SOF": "sof", "CAN_RTR": "rtr", "CAN_SRR": "srr", "CAN_DLC": "dlc", "CAN_DATA": "data",
    "CAN_CRC": "crc", "CAN_ACK": "ack", "CAN_EOF": "eof", "CAN_CRC_ERR": "crc_err",
    "CAN_ACK_ERR": "ack_err", "CAN_STUFF_ERR": "stuff_err", "CAN_FORM_ERR": "form_err",
    "LIN_BREAK": "break", "LIN_SYNC": "sync", "LIN_PID": "pid", "LIN_DATA": "data",
    "LIN_CHECKSUM": "checksum", "LIN_PARITY_ERR": "parity_err",
    "LIN_CHECKSUM_ERR": "checksum_err", "LIN_SYNC_ERR": "sync_err", "LIN_FRAME_ERR": "frame_err",
}
POINT_KINDS = {"break", "parity_err", "checksum_err"}
# sigrok marks RTR and SRR at their own bit, and the model one or more bits
# later on the lane that the specification gives them, so only values count
VALUE_ONLY_KINDS = {"rtr", "srr"}
# sigrok's can decoder checks neither stuffing nor the CRC, and marks a NACK
# only as the ACK slot value
SIGROK_SILENT = {"crc_err", "stuff_err", "ack_err", "form_err"}
# a stuff error leaves sigrok decoding the rest of the frame out of step
STUFF_FRAME_KINDS = {"sof", "id", "rtr", "srr", "dlc", "stuff_err"}
CRC_FRAME_SKIP = {"ack", "eof"}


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
    model_tokens: list = field(default_factory=list)
    sigrok_tokens: list = field(default_factory=list)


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
    elif settings["proto"] == "i2c":
        decoder = "i2c:scl=clk:sda=data"
        annotations = ("i2c=start:repeat-start:stop:ack:nack:address-read:address-write"
                       ":data-read:data-write:warnings")
    elif settings["proto"] == "can":
        period = int(settings["period_fixed"]) / FRAC_SCALE
        point = 100.0 * int(settings["sample_fixed"]) / int(settings["period_fixed"])
        decoder = (f"can:can_rx=data:nominal_bitrate={round(SAMPLE_RATE / period)}"
                   f":sample_point={point:.1f}")
        annotations = "can=sof:id:full-id:ide:rtr:srr:dlc:data:crc-sequence:ack-slot:eof:warnings"
    elif settings["proto"] == "lin":
        baudrate = round(SAMPLE_RATE * FRAC_SCALE / int(settings["period_fixed"]))
        version = 2 if settings["enhanced"] == "1" else 1
        decoder = [f"uart:rx=data:baudrate={baudrate}:data_bits=8:parity=none", f"lin:version={version}"]
        annotations = "lin"
    else:
        decoder = (f"spi:clk=clk:mosi=data:cs=cs:cpol={settings['cpol']}:cpha={settings['cpha']}"
                   f":bitorder={'msb-first' if settings['msb_first'] == '1' else 'lsb-first'}"
                   f":wordsize={settings['word_bits']}"
                   f":cs_polarity={'active-high' if settings['cs_high'] == '1' else 'active-low'}")
        annotations = "spi=mosi-data"
    if isinstance(decoder, list):
        decoder = ",".join(decoder)
    return ["sigrok-cli", "-i", str(vcd), "-I", "vcd", "-P", decoder, "-A", annotations,
            "--protocol-decoder-samplenum"]


def frame_of(frames, sample):
    owner = frames[0]
    for frame in frames:
        if frame.first <= sample:
            owner = frame
    return owner


def token_item(text, first, last):
    """A token of the frame description, kind:value[:value], as an Item."""
    words = text.split(":")
    if len(words) == 1:
        value = None
    elif len(words) == 2:
        value = int(words[1], 16)
    else:
        value = (int(words[1], 16), int(words[2]))
    return Item(words[0], value, first, last)


def model_tokens(case):
    """The model log as tokens. An I2C address takes its R/W bit and a CAN
    identifier its IDE bit, which come as their own fields."""
    items = sorted(case.fields + case.errors, key=lambda item: item.first)
    tokens = []
    for index, item in enumerate(items):
        if item.kind in ("I2C_ADDR", "CAN_ID"):
            partner = "I2C_RW" if item.kind == "I2C_ADDR" else "CAN_IDE"
            bit = next((later.value for later in items[index + 1:] if later.kind == partner), -1)
            tokens.append(Item("addr" if item.kind == "I2C_ADDR" else "id", (item.value, bit),
                               item.first, item.last))
        elif item.kind in ("I2C_RW", "CAN_IDE"):
            continue
        elif item.kind in MODEL_TOKENS:
            kind = MODEL_TOKENS[item.kind]
            value = None if kind in ("start", "restart", "stop", "break", "sof") \
                or kind.endswith("_err") else item.value
            if kind == "eof" and item.value == 0x7F:
                value = None
            tokens.append(Item(kind, value, item.first, item.last))
        else:
            raise ValueError(f"model field {item.kind} has no token")
    return tokens


I2C_TEXT = {"Start": "start", "Start repeat": "restart", "Stop": "stop", "ACK": "ack", "NACK": "ack"}


def sigrok_token(proto, text, start, end):
    """One sigrok annotation as a token, or None for the I2C R/W bit, which
    the address annotation carries too."""
    if proto == "i2c":
        # the R/W bit is read from the address annotation
        if text in ("Read", "Write"):
            return None
        if text in I2C_TEXT:
            return Item(I2C_TEXT[text], 1 if text == "NACK" else (0 if text == "ACK" else None),
                        start, end)
        match = re.fullmatch(r"Address (read|write): ([0-9A-F]{2})", text)
        if match:
            return Item("addr", (int(match.group(2), 16), int(match.group(1) == "read")),
                        start, end)
        match = re.fullmatch(r"Data (read|write): ([0-9A-F]{2})", text)
        if match:
            return Item("data", int(match.group(2), 16), start, end)
    elif proto == "can":
        patterns = (
            (r"Start of frame", "sof", None),
            (r"Identifier: \d+ \(0x([0-9a-f]+)\)", "base_id", 16),
            (r"Full Identifier: \d+ \(0x([0-9a-f]+)\)", "full_id", 16),
            (r"Identifier extension bit: (standard|extended) frame", "ide", "ide"),
            (r"Remote transmission request: (data|remote) frame", "rtr", "rtr"),
            (r"Substitute remote request: (\d)", "srr", 10),
            (r"Data length code: (\d+)", "dlc", 10),
            (r"Data byte \d+: 0x([0-9a-f]+)", "data", 16),
            (r"CRC-15 sequence: 0x([0-9a-f]+)", "crc", 16),
            (r"ACK slot: (ACK|NACK)", "ack", "ack"),
            (r"End of frame", "eof", None),
        )
        for pattern, kind, base in patterns:
            match = re.fullmatch(pattern, text)
            if not match:
                continue
            if base is None:
                value = None
            elif base == "ide":
                value = int(match.group(1) == "extended")
            elif base == "rtr":
                value = int(match.group(1) == "remote")
            elif base == "ack":
                value = int(match.group(1) == "NACK")
            else:
                value = int(match.group(1), base)
            return Item(kind, value, start, end)
        return Item("warning", text, start, end)
    elif proto == "lin":
        if text == "Break condition":
            return Item("break", None, start, end)
        if text == "Sync":
            return Item("sync", 0x55, start, end)
        if text == "Sync is not 0x55":
            return Item("sync_err", None, start, end)
        match = re.fullmatch(r"ID: ([0-9A-F]{2}) Parity: (\d) \((ok|bad)\)", text)
        if match:
            return Item("pid", int(match.group(1), 16) | int(match.group(2)) << 6, start, end)
        if re.fullmatch(r"P != \d", text):
            return Item("parity_err", None, start, end)
        match = re.fullmatch(r"(Data|Checksum): 0x([0-9A-F]{2})", text)
        if match:
            return Item(match.group(1).lower(), int(match.group(2), 16), start, end)
        if text == "Checksum invalid":
            return Item("checksum_err", None, start, end)
        if text == "Error":
            return Item("warning", text, start, end)
    raise ValueError(f"unexpected sigrok annotation '{text}'")


def join_sigrok_tokens(proto, items):
    """Merges what sigrok reports in pieces: a 10-bit I2C address (prefix
    byte and second byte) and a CAN identifier with its IDE bit."""
    items = sorted(items, key=lambda item: (item.first, item.last))
    joined = []
    base = None
    index = 0
    while index < len(items):
        item = items[index]
        index += 1
        if proto == "i2c" and item.kind == "addr" and item.value[0] >> 2 == 0x1E:
            high = (item.value[0] & 3) << 8
            if item.value[1] == 0:
                second = next((later for later in items[index:] if later.kind == "data"), None)
                if second is None:
                    raise ValueError("10-bit address without its second byte")
                items.remove(second)
                joined.append(Item("addr", (high | second.value, 0), item.first, second.last))
            else:
                joined.append(Item("addr", (high, 1), item.first, item.last))
        elif item.kind == "base_id":
            base = item
        elif item.kind == "ide":
            if base is None:
                raise ValueError("IDE without an identifier")
            if item.value == 0:
                joined.append(Item("id", (base.value, 0), base.first, base.last))
        elif item.kind == "full_id":
            joined.append(Item("id", (item.value, 1), base.first if base else item.first,
                               item.last))
        else:
            joined.append(item)
    return joined


def parse_sigrok(case, output):
    proto = case.settings["proto"]
    if proto in TOKEN_PROTOCOLS:
        items = []
        for line in output.splitlines():
            match = ANNOTATION.match(line)
            if not match or match.group(3) != proto:
                raise ValueError(f"unparsed sigrok line '{line}'")
            item = sigrok_token(proto, match.group(4).strip(), int(match.group(1)),
                                int(match.group(2)))
            if item is not None:
                items.append(item)
        for item in join_sigrok_tokens(proto, items):
            if (item.first + item.last) // 2 >= case.frames[0].first:
                frame_of(case.frames, (item.first + item.last) // 2).sigrok_tokens.append(item)
        return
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


def by_kind(items, kinds):
    groups = {}
    for item in items:
        if kinds is None or item.kind in kinds:
            groups.setdefault(item.kind, []).append(item)
    return groups


def show_token(item):
    if item.value is None:
        return item.kind
    if isinstance(item.value, tuple):
        return f"{item.kind}:{item.value[0]:x}:{item.value[1]}"
    if isinstance(item.value, str):
        return f"{item.kind} '{item.value}'"
    return f"{item.kind}:{item.value:x}"


def compare_tokens(case, frame):
    problems = []
    limit = frame.bit_period + SLACK_SAMPLES
    stream = [token_item(text, frame.first, frame.end) for text in frame.sent]
    stuff = next((flag for flag in frame.flags if flag.startswith("stuff_err")), None)

    # model against the stream the generator meant to send
    kinds = STUFF_FRAME_KINDS if stuff else None
    model = by_kind(frame.model_tokens, kinds)
    sent = by_kind(stream, kinds)
    for kind in sorted(set(model) | set(sent)):
        got = [show_token(item) for item in model.get(kind, [])]
        want = [show_token(item) for item in sent.get(kind, [])]
        if got != want:
            problems.append(f"model {got} against the stream {want}")
    if stuff:
        sample = int(stuff.split("@")[1])
        for item in model.get("stuff_err", []):
            if abs(item.first - sample - frame.bit_period / 2) > limit:
                problems.append(f"stuff error at {item.first}, stream bit at {sample}")

    # model against sigrok, values exactly and positions within the tolerance
    kinds = set(model) - SIGROK_SILENT
    if "crc_err" in frame.flags:
        kinds -= CRC_FRAME_SKIP
    model = by_kind(frame.model_tokens, kinds)
    decoded = by_kind(frame.sigrok_tokens, kinds | {"warning"})
    if "warning" in decoded and not stuff:
        problems.append(f"sigrok warns {[item.value for item in decoded['warning']]}")
    for kind in sorted(kinds):
        ours = model.get(kind, [])
        theirs = decoded.get(kind, [])
        if [show_token(item) for item in ours] != [show_token(item) for item in theirs]:
            problems.append(f"model {[show_token(item) for item in ours]}, sigrok "
                            f"{[show_token(item) for item in theirs]}")
            continue
        for mine, other in zip(ours, theirs):
            if kind in VALUE_ONLY_KINDS:
                continue
            if kind in POINT_KINDS:
                bad = not (other.first - limit <= mine.first <= other.last + limit)
            else:
                bad = abs(mine.first - other.first) > limit or abs(mine.last - other.last) > limit
            if bad:
                problems.append(f"{kind} position beyond {limit:.1f}: model "
                                f"{mine.first}..{mine.last}, sigrok {other.first}..{other.last}")
    return problems


def run_case(directory, name):
    log = directory / f"{name}.log"
    vcd = directory / f"{name}.vcd"
    case = read_case(log)
    if not case.frames:
        raise ValueError("no frames in the case log")
    token_case = case.settings["proto"] in TOKEN_PROTOCOLS
    if token_case:
        # events before the first frame come from the reset level of the lines
        for item in model_tokens(case):
            if item.first >= case.frames[0].first:
                frame_of(case.frames, item.first).model_tokens.append(item)
    for item in case.fields if not token_case else []:
        if item.kind in DATA_FIELDS:
            frame_of(case.frames, item.first).model.append(item)
        elif item.kind not in CHECKED_ELSEWHERE:
            frame_of(case.frames, item.first).model_errors.append(item)
    for item in case.errors if not token_case else []:
        frame_of(case.frames, item.first).model_errors.append(item)

    result = subprocess.run(sigrok_command(case, vcd), capture_output=True, text=True,
                            timeout=TIMEOUT_SECONDS)
    if result.returncode != 0:
        raise RuntimeError(f"sigrok-cli exit {result.returncode}: {result.stderr.strip()}")
    parse_sigrok(case, result.stdout)

    failures = []
    for frame in case.frames:
        problems = compare_tokens(case, frame) if token_case else compare_frame(case, frame)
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

    # a decoder that sigrok-cli does not list fails every case that needs it
    listing = subprocess.run(["sigrok-cli", "-L"], capture_output=True, text=True,
                             timeout=TIMEOUT_SECONDS).stdout
    section = listing.split("Supported protocol decoders:")[-1] if \
        "Supported protocol decoders:" in listing else ""
    decoders = {line.split()[0] for line in section.splitlines() if line.startswith("  ")}
    missing = [proto for proto in PROTOCOLS if proto not in decoders]

    print(f"tolerance: values exact, positions within the bit period + {SLACK_SAMPLES} samples")
    passed = 0
    failed = 0
    compared = {proto: 0 for proto in PROTOCOLS}
    settings_of_failures = {}
    for name, frames in manifest:
        proto = name.split("_")[0]
        if proto in missing:
            print(f"FAIL {name}: sigrok-cli has no {proto} decoder")
            failed += int(frames)
    manifest = [(name, frames) for name, frames in manifest if name.split("_")[0] not in missing]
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
            compared[case.settings["proto"]] += frames

    for name in sorted(settings_of_failures):
        settings = " ".join(f"{key} {value}" for key, value in settings_of_failures[name].items())
        print(f"settings {name}: {settings}")
    print("frames compared: " + ", ".join(f"{proto} {compared[proto]}" for proto in PROTOCOLS))
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed == total else 1


if __name__ == "__main__":
    sys.exit(main())
