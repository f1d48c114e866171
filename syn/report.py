#!/usr/bin/env python3
import collections
import json
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
# Pre-placement slack keeps 10% of the 15.625 ns period for wires.
WIRE_MARGIN = 1.5625
UNIT_LINE = re.compile(
    r"unit (\S+) endpoints (\d+) setup (\S+) hold (\S+) setup_failing (\d+) hold_failing (\d+)"
    r" untimed (\d+)$")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text()


def number(text):
    return None if text == "none" else float(text)


def parse_sta(text, name):
    """Totals, unit lines and path blocks of one corner."""
    if "end_report" not in text:
        raise Missing(f"{name} stops before its end (tool error or time-out)")
    totals, units, paths = {}, {}, {}
    block = None
    for line in text.splitlines():
        if block is not None:
            if line == "end_path":
                block = None
            else:
                paths[block].append(line)
            continue
        if line.startswith("begin_path "):
            block = line.split(" ", 1)[1]
            paths[block] = []
        elif match := re.match(r"(setup|hold)_(wns|tns) (\S+)$", line):
            totals[f"{match[1]}_{match[2]}"] = float(match[3])
        elif match := UNIT_LINE.match(line):
            units[match[1]] = {
                "endpoints": int(match[2]),
                "setup": number(match[3]),
                "hold": number(match[4]),
                "setup_failing": int(match[5]),
                "hold_failing": int(match[6]),
                "untimed": int(match[7]),
            }
        elif line.startswith("unit "):
            raise Missing(f"{name}: unparsed line '{line}'")
    for key in ("setup_wns", "setup_tns", "hold_wns", "hold_tns"):
        if key not in totals:
            raise Missing(f"{name} has no {key}")
    if "reg2reg" not in paths:
        raise Missing(f"{name} has no register-to-register path")
    return totals, units, paths


def summarize_path(lines):
    """Start, end, slack and the logic between them."""
    start = end = slack = None
    cells = collections.Counter()
    nets = []
    for line in lines:
        if match := re.match(r"Startpoint: (\S+)", line):
            start = match[1]
        elif match := re.match(r"Endpoint: (\S+)", line):
            end = match[1]
        elif match := re.match(r"\s+(-?[\d.]+)\s+slack", line):
            slack = float(match[1])
        elif match := re.search(r"\S+/[A-Z_0-9]+ \((sg13g2_\w+?)(_\d+)?\)$", line):
            if re.search(r"[\d.]+ [\^v] \S+/(X|Y|Q|Q_N) ", line):
                cells[match[1].removeprefix("sg13g2_")] += 1
        elif match := re.match(r"\s+(\S+) \(net\)$", line):
            if not match[1].rsplit("/", 1)[-1].startswith("_"):
                nets.append(match[1])
    if start is None or end is None or slack is None:
        raise Missing("a path report has no start, end or slack")
    gates = [(cell, count) for cell, count in cells.most_common() if not cell.startswith("df")]
    levels = sum(count for _, count in gates)
    logic = ", ".join(f"{count} {cell}" for cell, count in gates[:8])
    if len(gates) > 8:
        logic += f" and {sum(count for _, count in gates[8:])} others"
    return start, end, slack, levels, logic, nets


def unit_areas(stat):
    """Own cells, area and flop area per unit, with the areas of kept children taken out."""
    modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
    paths = {name: name.split("$", 1)[-1] for name in modules}
    own = {name: [data["num_cells"], data["area"], data.get("sequential_area", 0.0)]
           for name, data in modules.items()}
    for name, path in paths.items():
        parents = [other for other, prefix in paths.items() if path.startswith(prefix + ".")]
        if parents:
            parent = max(parents, key=lambda other: len(paths[other]))
            own[parent][1] -= modules[name]["area"]
            own[parent][2] -= modules[name].get("sequential_area", 0.0)
    units = collections.defaultdict(lambda: [0, 0.0, 0.0])
    for name, (cells, area, flops) in own.items():
        unit = units[name.split("$")[0]]
        unit[0] += cells
        unit[1] += area
        unit[2] += flops
    return units


def main():
    work = pathlib.Path(sys.argv[1])
    failures = []
    out = []

    log = read(work / "yosys.log")
    if "End of script." not in log:
        failures.append("yosys did not finish")
    memory = re.search(r"inferred memories: (\d+)", log)
    if memory is None:
        raise Missing("yosys log has no memory check")
    if int(memory[1]):
        failures.append(f"{memory[1]} inferred memories")
    tables = re.search(r"constant tables: (\d+)", log)
    if tables is None:
        raise Missing("yosys log has no constant table count")
    check = re.search(r"Found and reported (\d+) problems", read(work / "check.txt"))
    if check is None:
        raise Missing("check.txt has no problem count")
    if int(check[1]):
        failures.append(f"netlist check reports {check[1]} problems (see {work}/check.txt)")
    stat = json.loads(read(work / "stat.json"))
    top = next(name.lstrip("\\") for name in stat["modules"] if "$" not in name)
    areas = unit_areas(stat)

    corners = {corner: parse_sta(read(work / f"sta_{corner}.txt"), f"sta_{corner}.txt")
               for corner in CORNERS}
    slow_totals, slow_units, slow_paths = corners["slow"]
    fast_totals, fast_units, _ = corners["fast"]
    for unit in areas:
        if areas[unit][2] > 1.0 and unit not in slow_units:
            failures.append(f"no timing line for unit {unit}")
    for corner in CORNERS:
        totals, units, _ = corners[corner]
        if abs(totals["setup_wns"]) > 1e6 or abs(totals["hold_wns"]) > 1e6:
            failures.append(f"no constrained path at the {corner} corner")
        for unit, line in units.items():
            if line["untimed"]:
                failures.append(f"{line['untimed']} endpoints of {unit} have no timed path"
                                f" at the {corner} corner")

    out.append(f"Synthesis and timing of {top}, IHP SG13G2 stdcell, clock 15.625 ns (64 MHz)")
    out.append("Pre-placement view: no parasitics, no wire load model, ideal clock.")
    out.append(f"Inferred memories: {memory[1]}. Constant case tables mapped to logic: {tables[1]}.")
    out.append("")
    out.append(f"{'unit':16} {'cells':>8} {'area um2':>11} {'setup slow':>11} "
               f"{'fails':>6} {'hold fast':>10} {'fails':>6}")
    for unit in sorted(set(areas) | set(slow_units)):
        cells, area, _ = areas.get(unit, (0, 0.0, 0.0))
        slow = slow_units.get(unit, {})
        fast = fast_units.get(unit, {})
        setup = slow.get("setup")
        hold = fast.get("hold")
        out.append(f"{unit:16} {cells:8d} {area:11.0f} "
                   f"{'-' if setup is None else f'{setup:.3f}':>11} {slow.get('setup_failing', 0):6d} "
                   f"{'-' if hold is None else f'{hold:.3f}':>10} {fast.get('hold_failing', 0):6d}")
    out.append(f"{'total':16} {stat['design']['num_cells']:8d} {stat['design']['area']:11.0f}")
    out.append("")

    out.append(f"{'corner':8} {'setup WNS':>10} {'setup TNS':>11} {'hold WNS':>10} {'hold TNS':>10}")
    for corner in CORNERS:
        totals = corners[corner][0]
        out.append(f"{corner:8} {totals['setup_wns']:10.3f} {totals['setup_tns']:11.3f} "
                   f"{totals['hold_wns']:10.3f} {totals['hold_tns']:10.3f}")
        if totals["setup_wns"] < 0:
            failures.append(f"negative setup slack at the {corner} corner")
        elif totals["setup_wns"] < WIRE_MARGIN:
            failures.append(f"setup slack {totals['setup_wns']:.3f} ns at the {corner} corner is"
                            f" below the {WIRE_MARGIN:.2f} ns kept for wires before placement")
        if totals["hold_wns"] < 0:
            failures.append(f"negative hold slack at the {corner} corner")
    out.append("")

    out.append("Worst setup path per unit at the slow corner (ns):")
    for name in sorted(slow_paths, key=lambda name: (name == "reg2reg", name)):
        start, end, slack, levels, logic, nets = summarize_path(slow_paths[name])
        label = "register to register" if name == "reg2reg" else name.removeprefix("unit ")
        out.append(f"  {label}: slack {slack:.3f}, {levels} cells on the path")
        out.append(f"    from {start}")
        out.append(f"    to   {end}")
        nets = [net for net in dict.fromkeys(nets) if net not in (start, end)]
        if nets:
            out.append(f"    through {', '.join(nets)}")
        out.append(f"    logic {logic}" if logic else "    no logic on the path")
    out.append("")
    out.append("Full path reports are in " + ", ".join(
        str(work / f"sta_{corner}.txt") for corner in CORNERS) + ".")

    out.append("result: " + ("FAIL" if failures else "PASS"))
    out.extend(f"  {failure}" for failure in failures)
    text = "\n".join(out) + "\n"
    (work / "report.txt").write_text(text)
    print(text, end="")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Missing, json.JSONDecodeError, StopIteration, KeyError) as error:
        print(f"result: FAIL ({error})")
        sys.exit(1)
