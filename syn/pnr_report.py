#!/usr/bin/env python3
import json
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
CELL_LIMIT = 40000
PLATFORM = "ihp-sg13g2"

CORNER_LINE = re.compile(r"corner (\S+) setup_wns (\S+) setup_tns (\S+) hold_wns (\S+) hold_tns (\S+)$")
NETS_LINE = re.compile(r"nets routed (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
DIE_LINE = re.compile(r"DIEAREA \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \) ;")
UNITS_LINE = re.compile(r"UNITS DISTANCE MICRONS (\d+) ;")
THREADS_LINE = re.compile(r"\[INFO ORD-0030\] Using (\d+) thread")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def metric(data, key, name):
    if key not in data:
        raise Missing(f"{name} has no {key}")
    return data[key]


def parse_corners(text, name):
    """Slack per corner, routed nets and the worst path blocks."""
    corners, nets, paths = {}, None, {}
    block = None
    ended = False
    for line in text.splitlines():
        if block is not None:
            if line == "end_path":
                block = None
            else:
                paths[block].append(line)
            continue
        if match := CORNER_LINE.match(line):
            corners[match[1]] = {key: float(value) for key, value in
                                 zip(("setup_wns", "setup_tns", "hold_wns", "hold_tns"),
                                     match.groups()[1:])}
        elif match := NETS_LINE.match(line):
            nets = (int(match[1]), int(match[2]))
        elif line.startswith("begin_path "):
            block = line.split(" ", 1)[1]
            paths[block] = []
        elif line.startswith("recovery_removal "):
            if line != "recovery_removal 1":
                raise Missing(f"{name}: recovery and removal checks are off")
        elif line == "end_report":
            ended = True
        elif line.strip():
            raise Missing(f"{name}: unparsed line '{line}'")
    if not ended:
        raise Missing(f"{name} stops before its end")
    for corner in CORNERS:
        if corner not in corners:
            raise Missing(f"{name} has no {corner} corner")
    if nets is None:
        raise Missing(f"{name} has no routed net count")
    return corners, nets, paths


def worst_path(lines):
    start = end = None
    for line in lines:
        if match := re.match(r"Startpoint: (\S+)", line):
            start = match[1]
        elif match := re.match(r"Endpoint: (\S+)", line):
            end = match[1]
    return start, end


def unit_result(root, unit):
    work = root / unit
    if not (work / "flow.status").is_file():
        raise Missing(f"the flow has not finished (see {work}/flow.log)")
    status = read(work / "flow.status").strip()
    seconds = int(read(work / "flow.seconds"))
    if status != "0":
        raise Missing(f"the flow stopped with status {status} (see {work}/flow.log)")
    reports = work / "reports" / PLATFORM / unit / "base"
    logs = work / "logs" / PLATFORM / unit / "base"
    results = work / "results" / PLATFORM / unit / "base"

    cells = None
    for line in read(reports / "synth_stat.txt").splitlines():
        if match := CELLS_LINE.match(line):
            cells = int(match[1])
    if cells is None:
        raise Missing(f"{reports}/synth_stat.txt has no cell count")

    threads = THREADS_LINE.search(read(logs / "5_2_route.log"))
    if threads is None:
        raise Missing(f"{logs}/5_2_route.log has no thread count")
    commit_file = work / "flow.commit"
    commit = commit_file.read_text().strip() if commit_file.is_file() else "-"

    route = json.loads(read(logs / "5_2_route.json"))
    drc = int(metric(route, "detailedroute__route__drc_errors", "5_2_route.json"))
    finish = json.loads(read(logs / "6_report.json"))
    placed = int(metric(finish, "finish__design__instance__count__stdcell", "6_report.json"))
    area = float(metric(finish, "finish__design__instance__area__stdcell", "6_report.json"))
    utilization = float(metric(finish, "finish__design__instance__utilization", "6_report.json"))

    definition = read(results / "6_final.def")
    die = DIE_LINE.search(definition)
    scale = UNITS_LINE.search(definition)
    if die is None or scale is None:
        raise Missing(f"{results}/6_final.def has no die area")
    width = (int(die[3]) - int(die[1])) / int(scale[1])
    height = (int(die[4]) - int(die[2])) / int(scale[1])

    name = f"{unit}/6_corners.rpt"
    corners, (routed, unrouted), paths = parse_corners(read(reports / "6_corners.rpt"), name)
    return {
        "cells": cells, "placed": placed, "area": area, "utilization": utilization, "width": width,
        "height": height, "corners": corners, "routed": routed, "unrouted": unrouted,
        "drc": drc, "seconds": seconds, "threads": int(threads[1]), "commit": commit, "paths": paths,
    }


def main():
    root = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("result: FAIL (no unit named)")
        return 1
    failures = []
    out = ["Layout of the small build, IHP SG13G2, clock 15.625 ns (64 MHz), corners slow and fast", ""]
    width = max(8, *(len(unit) for unit in units))
    out.append(f"{'unit':{width}} {'cells':>7} {'placed':>7} {'area um2':>9} {'util':>5} {'die um':>13} "
               f"{'setup slow':>10} {'setup fast':>10} {'hold slow':>9} {'hold fast':>9} "
               f"{'DRC':>5} {'unrouted':>8} {'minutes':>7} {'threads':>7} commit")
    results = {}
    for unit in units:
        try:
            result = unit_result(root, unit)
        except (Missing, json.JSONDecodeError, ValueError) as error:
            failures.append(f"{unit}: {error}")
            out.append(f"{unit:{width}} no result")
            continue
        results[unit] = result
        slack = result["corners"]
        out.append(f"{unit:{width}} {result['cells']:7d} {result['placed']:7d} {result['area']:9.0f} {result['utilization']:5.2f} "
                   f"{result['width']:6.1f}x{result['height']:<6.1f} "
                   f"{slack['slow']['setup_wns']:10.3f} {slack['fast']['setup_wns']:10.3f} "
                   f"{slack['slow']['hold_wns']:9.3f} {slack['fast']['hold_wns']:9.3f} "
                   f"{result['drc']:5d} {result['unrouted']:8d} {result['seconds'] / 60:7.1f} "
                   f"{result['threads']:7d} {result['commit']}")
        if result["cells"] > CELL_LIMIT:
            failures.append(f"{unit}: {result['cells']} cells after synthesis, over {CELL_LIMIT}")
        if result["drc"]:
            failures.append(f"{unit}: {result['drc']} router DRC violations")
        if result["unrouted"] or not result["routed"]:
            failures.append(f"{unit}: {result['unrouted']} of {result['routed'] + result['unrouted']}"
                            " nets unrouted")
        for corner in CORNERS:
            for kind, check in (("setup", "max"), ("hold", "min")):
                if slack[corner][f"{kind}_wns"] < 0:
                    start, end = worst_path(result["paths"].get(f"{corner} {check}", []))
                    failures.append(f"{unit}: {kind} slack {slack[corner][f'{kind}_wns']:.3f} ns at"
                                    f" the {corner} corner, from {start} to {end}")
    out.append("")
    out.append("Cells are counted after synthesis, placed cells, area and utilization in the final"
               " layout without fill cells, slack in ns with the final extracted parasitics. Threads are those"
               " of detailed routing, and the commit is that of the sources when the run started"
               " ('-' where it was not recorded).")
    out.append("result: " + ("FAIL" if failures else "PASS"))
    out.extend(f"  {failure}" for failure in failures)
    print("\n".join(out))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
