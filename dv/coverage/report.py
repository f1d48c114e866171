#!/usr/bin/env python3
# Usage: report.py DIR --suites "top-large top-small bitrec ..." [--exclusions FILE]

import argparse
import collections
import os
import re
import subprocess
import sys

BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
LINE_ARMS = {"block"}
POINT = re.compile(r"^C '(.*)' (\d+)$")
RTL_FILE = re.compile(r"(?:^|/)(rtl/[^/]+)$")


class ReportError(Exception):
    pass


# COVERAGE DATA
def parse_lines(text):
    """Line numbers of a point, from its S field (for example 117,119,126-131)."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise ValueError(text)
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    """Code points of rtl/ keyed by file, line, column and arm, and covergroup bins."""
    code = collections.defaultdict(int)
    spans = {}
    bins = collections.defaultdict(int)
    problems = []
    with open(path, encoding="utf-8", errors="strict") as data:
        for number, raw in enumerate(data, 1):
            raw = raw.rstrip("\n")
            if number == 1:
                if raw != "# SystemC::Coverage-3":
                    problems.append(f"{path}:1: not a Verilator coverage file")
                    break
                continue
            match = POINT.match(raw)
            if not match:
                problems.append(f"{path}:{number}: cannot parse: {raw[:120]!r}")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, separator, value = item.partition("\x02")
                if not separator:
                    problems.append(f"{path}:{number}: field without value: {item!r}")
                fields[key] = value
            count = int(match.group(2))
            kind = fields.get("t")
            if kind == "covergroup":
                name = fields.get("h")
                if not name:
                    problems.append(f"{path}:{number}: covergroup bin without a name")
                    continue
                bins[name.replace("__vlAnonCG_", "")] += count
                continue
            if kind not in ("line", "branch"):
                problems.append(f"{path}:{number}: unknown point type {kind!r}")
                continue
            source = RTL_FILE.search(fields.get("f", ""))
            if not source:
                continue
            arm = fields.get("o", "")
            if arm not in BRANCH_ARMS | LINE_ARMS:
                problems.append(f"{path}:{number}: unknown point kind {arm!r}")
                continue
            try:
                line = int(fields["l"])
                lines = parse_lines(fields["S"]) if "S" in fields else set()
            except (KeyError, ValueError):
                problems.append(f"{path}:{number}: bad line fields: {raw[:120]!r}")
                continue
            key = (source.group(1), line, fields.get("n", "0"), arm)
            code[key] += count
            spans.setdefault(key, set()).update(lines)
    if problems:
        raise ReportError("\n".join(problems))
    return code, spans, bins


# EXCLUSIONS
def read_exclusions(path):
    """Blocks of 'key: value' lines, separated by blank lines, each with a reason."""
    entries = []
    block = {}
    start = 0
    with open(path, encoding="utf-8") as text:
        numbered = list(enumerate(text.read().splitlines(), 1)) + [(0, "")]
    last = None
    for number, raw in numbered:
        line = raw.strip()
        if line.startswith("#"):
            continue
        if line and raw[0].isspace() and block and last == "reason":
            block["reason"] += " " + line
            continue
        if not line:
            if block:
                entries.append((start, block))
                block = {}
            continue
        key, separator, value = line.partition(":")
        key = key.strip()
        if not separator or key not in ("file", "lines", "from", "to", "arms", "reason"):
            raise ReportError(f"{path}:{number}: cannot parse: {raw!r}")
        if key in block:
            if key != "reason":
                raise ReportError(f"{path}:{number}: {key} given twice")
            block[key] += " " + value.strip()
            continue
        if not block:
            start = number
        block[key] = value.strip()
        last = key
    checked = []
    for start, block in entries:
        where = f"{path}:{start}"
        if not block.get("file") or not block.get("reason"):
            raise ReportError(f"{where}: an exclusion needs a file and a reason")
        if ("from" in block) != ("to" in block) or not ("lines" in block or "from" in block):
            raise ReportError(f"{where}: give lines, from and to, or all three")
        arms = set(block.get("arms", "").split())
        if arms - BRANCH_ARMS - LINE_ARMS:
            raise ReportError(f"{where}: unknown arms {' '.join(sorted(arms))}")
        try:
            patterns = {key: re.compile(block[key]) for key in ("lines", "from", "to") if key in block}
        except re.error as error:
            raise ReportError(f"{where}: bad pattern: {error}") from None
        checked.append({"where": where, "file": block["file"], "arms": arms,
                        "patterns": patterns, "reason": block["reason"]})
    return checked


def select_lines(entry, root):
    """Line numbers of the entry's file that the pattern or the range selects."""
    path = os.path.join(root, entry["file"])
    if not os.path.isfile(path):
        raise ReportError(f"{entry['where']}: no file {entry['file']}")
    with open(path, encoding="utf-8") as text:
        source = text.read().splitlines()
    selected = set(range(1, len(source) + 1))
    patterns = entry["patterns"]
    if "from" in patterns:
        selected = set()
        inside = False
        for number, line in enumerate(source, 1):
            if inside:
                selected.add(number)
                inside = not patterns["to"].search(line)
            elif patterns["from"].search(line):
                selected.add(number)
                inside = True
        if inside:
                selected.add(number)
                if number > min(selected) and patterns["to"].search(line) or \
                        patterns["to"].search(line) and not patterns["from"].search(line):
                    inside = False
        if inside:
            raise ReportError(f"{entry['where']}: range from {patterns['from'].pattern!r} has no end")
    if "lines" in patterns:
        selected = {n for n in selected if patterns["lines"].search(source[n - 1])}
    if not selected:
        raise ReportError(f"{entry['where']}: matches no line of {entry['file']}, so it is out of date")
    return selected


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dir")
    parser.add_argument("--suites", required=True)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--root", default=".")
    parser.add_argument("--min-lines", type=float, default=90.0)
    parser.add_argument("--min-branches", type=float, default=90.0)
    args = parser.parse_args()

    failures = []

    # Runs and their files
    listing = os.path.join(args.dir, "expected.list")
    if not os.path.isfile(listing):
        print(f"FAIL coverage: no {listing}, so no run wrote coverage")
        return 1
    with open(listing, encoding="utf-8") as text:
        expected = sorted({line.strip() for line in text if line.strip()})
    files = []
    for name in expected:
        path = os.path.join(args.dir, name)
        if os.path.isfile(path) and os.path.getsize(path) > 0:
            files.append(path)
        else:
            failures.append(f"missing coverage file {name} (the run ended before writing it)")
    for suite in args.suites.split():
        if not any(name.startswith(suite + "-") for name in expected):
            failures.append(f"no coverage file from suite {suite}")
    if not files:
        print("FAIL coverage: no coverage file")
        return 1

    merged = os.path.join(args.dir, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged] + files,
                            capture_output=True, text=True)
    if result.returncode != 0:
        print(f"FAIL coverage: verilator_coverage --write failed\n{result.stdout}{result.stderr}")
        return 1

    try:
        code, spans, bins = read_points(merged)
        exclusions = read_exclusions(args.exclusions)
        for entry in exclusions:
            entry["lines"] = select_lines(entry, args.root)
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"FAIL coverage: {error}")
        return 1

    # Exclusions
    excluded_points = set()
    dropped_lines = set()
    use = []
    for entry in exclusions:
        points = [key for key in code if key[0] == entry["file"] and key[1] in entry["lines"]
                  and (not entry["arms"] or key[3] in entry["arms"])]
        excluded_points.update(points)
        if not entry["arms"]:
            dropped_lines.update((entry["file"], line) for line in entry["lines"])
        use.append((entry, len(points)))

    # Lines and branches per file
    line_hits = {}
    for key, count in code.items():
        if key in excluded_points:
            continue
        for line in spans[key]:
            place = (key[0], line)
            if place not in dropped_lines:
                line_hits[place] = max(line_hits.get(place, 0), count)
    files_seen = sorted({key[0] for key in code})
    table = {name: [0, 0, 0, 0] for name in files_seen}
    for (name, _), count in line_hits.items():
        table[name][1] += 1
        table[name][0] += count > 0
    branches = [key for key in code if key[3] in BRANCH_ARMS and key not in excluded_points]
    for key in branches:
        table[key[0]][3] += 1
        table[key[0]][2] += code[key] > 0

    print(f"coverage of rtl/ from {len(files)} runs "
          f"({sum(name.startswith('top-') for name in expected)} top-level)")
    print(f"{'file':<28} {'lines':>15} {'branches':>15}")
    for name in files_seen:
        line_hit, line_total, branch_hit, branch_total = table[name]
        flag = "" if (percent(line_hit, line_total) >= args.min_lines
                      and percent(branch_hit, branch_total) >= args.min_branches) else "  below"
        print(f"{name:<28} {line_hit:>6}/{line_total:<5} {percent(line_hit, line_total):5.1f}% "
              f"{branch_hit:>6}/{branch_total:<5} {percent(branch_hit, branch_total):5.1f}%{flag}")
    totals = [sum(row[i] for row in table.values()) for i in range(4)]
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':<28} {totals[0]:>6}/{totals[1]:<5} {line_percent:5.1f}% "
          f"{totals[2]:>6}/{totals[3]:<5} {branch_percent:5.1f}%")
    if line_percent < args.min_lines:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.min_lines:g}%")
    if branch_percent < args.min_branches:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.min_branches:g}%")

    print(f"exclusions ({len(exclusions)} entries, {len(excluded_points)} points):")
    for entry, points in use:
        print(f"  {entry['where']}: {entry['file']}, {len(entry['lines'])} lines, {points} points")

    # Uncovered points, with the source line
    sources = {}
    uncovered = os.path.join(args.dir, "uncovered.txt")
    with open(uncovered, "w", encoding="utf-8") as out:
        for name, line in sorted(place for place, count in line_hits.items() if count == 0):
            text = sources.setdefault(name, open(os.path.join(args.root, name), encoding="utf-8")
                                      .read().splitlines())
            out.write(f"{name}:{line}: line: {text[line - 1].strip() if line <= len(text) else ''}\n")
        for key in sorted((key for key in branches if code[key] == 0), key=lambda k: (k[0], k[1])):
            text = sources.setdefault(key[0], open(os.path.join(args.root, key[0]), encoding="utf-8")
                                      .read().splitlines())
            out.write(f"{key[0]}:{key[1]}: branch {key[3]}: "
                      f"{text[key[1] - 1].strip() if key[1] <= len(text) else ''}\n")
    print(f"uncovered lines and branches: {uncovered}")

    # Covergroup bins
    print(f"covergroup bins ({len(bins)}):")
    if not bins:
        failures.append("no covergroup bin in the coverage files")
    for name in sorted(bins):
        print(f"  {name:<60} {bins[name]:>10}")
        if bins[name] == 0:
            failures.append(f"covergroup bin {name} has no hit")

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if not failures:
        print(f"PASS coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
              f"{len(bins)} covergroup bins hit")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
