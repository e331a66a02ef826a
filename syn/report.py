#!/usr/bin/env python3
"""Summarize a synthesis run: cells by unit, area, macros, slow-corner timing."""

import argparse
import pathlib
import re
import sys

from reports import (CELL_LINE, MACRO, NUMBER, ReportError, read_endpoints, read_json,
                     read_paths, read_run_time, read_slack, read_text, section)

COUNT_LINE = re.compile(rf"^\s*(\d+)\s+({NUMBER}|-)\s+(\S+)\s*$")
TOP_AREA = re.compile(r"Chip area for top module '[^']*':\s*([\d.]+)")
MODULE_AREA = re.compile(r"Chip area for module '\\?([^']*)':\s*([\d.]+)")
PIN_SUFFIX = re.compile(r"(\$_[A-Z0-9_]+_)?/[A-Z]+$")
INDEX = re.compile(r"\[\d+\]")
FOLD = ("dlp_cnu_lane",)
MACRO_BITS = 4096
PERIOD = 3125


def read_stat(path, top):
    """Local cell count and area of every kept module, and the totals by cell type.

    In the design hierarchy section of the yosys stat report, the top module carries the totals
    and every other module its own cells without its submodules."""
    text = read_text(path)
    # a module without kept units below it has no hierarchy section
    if "=== design hierarchy ===" not in text:
        count, area, cells = read_unit_stat(path, top, {})
        return {top: (count, area)}, (count, area), cells
    body = section(text, "design hierarchy")

    entries = []
    index = 0
    while index < len(body) and not COUNT_LINE.match(body[index]):
        index += 1
    while index < len(body) and COUNT_LINE.match(body[index]):
        count, area, name = COUNT_LINE.match(body[index]).groups()
        if area == "-":
            raise ReportError(f"no area for module {name}, a liberty file is missing")
        entries.append((name, int(count), float(area)))
        index += 1
    if not entries or entries[0][0] != top:
        raise ReportError(f"the design hierarchy section does not start with {top}")

    match = TOP_AREA.search(text)
    if not match:
        raise ReportError("no chip area line for the top module")
    total_area = float(match.group(1))
    total_count = entries[0][1]

    cells = {}
    for line in body[index:]:
        if line.strip().endswith("submodules"):
            break
        if CELL_LINE.match(line):
            count, area, name = CELL_LINE.match(line).groups()
            cells[name] = (int(count), float(area))
    if not cells:
        raise ReportError("no cell totals in the design hierarchy section")

    # the hierarchy section rounds large areas, the module sections do not
    areas = {name: float(area) for name, area in MODULE_AREA.findall(text)}
    missing = [name for name, _, _ in entries[1:] if name not in areas]
    if missing:
        raise ReportError(f"no chip area line for module {missing[0]}")
    local = {name: (count, areas[name]) for name, count, _ in entries[1:]}
    local[top] = (total_count - sum(count for count, _ in local.values()),
                  total_area - sum(area for _, area in local.values()))
    if local[top][0] < 0:
        raise ReportError("module counts exceed the top total, the section layout has changed")
    return local, (total_count, total_area), cells


def unit_table(local, top, fold):
    """Cells and area per kept module. Modules whose name starts with one of the fold prefixes
    are counted in the nearest listed module above them. Module names carry the instance path
    after '$'."""
    paths = {}
    for name, figures in local.items():
        if name == top:
            paths[""] = (top, figures)
            continue
        base, _, path = name.partition("$")
        prefix = f"{top}."
        if not path.startswith(prefix):
            raise ReportError(f"module {name} has no instance path below {top}")
        paths[path[len(prefix):]] = (base, figures)

    listed = sorted(path for path, (base, _) in paths.items()
                    if path == "" or not base.startswith(fold))
    rows = {path: list(paths[path][1]) for path in listed}
    for path, (base, (count, area)) in paths.items():
        if path in rows:
            continue
        owner = max((other for other in listed if path.startswith(other + ".")),
                    key=len, default="")
        rows[owner][0] += count
        rows[owner][1] += area
    return [(path or top, paths[path][0], rows[path][0], rows[path][1]) for path in listed]


def register(pin):
    """A path end without its pin, the flop type suffix and any bit or instance index."""
    return INDEX.sub("[*]", PIN_SUFFIX.sub("", pin))


def distinct(paths, count):
    """The worst path of each start and end register pair, worst first."""
    seen = set()
    kept = []
    for path in sorted(paths):
        key = (register(path[1]), register(path[2]))
        if key not in seen:
            seen.add(key)
            kept.append(path)
    return kept[:count]


def flop_arrays(path, limit):
    """Arrays with a write port above the macro limit, which must sit on macros instead."""
    data = read_json(path)
    found = []
    tables = 0
    for module, info in data.get("modules", {}).items():
        for name, cell in info.get("cells", {}).items():
            if not cell.get("type", "").startswith("$mem"):
                continue
            parameters = cell.get("parameters", {})
            try:
                bits = int(parameters["SIZE"], 2) * int(parameters["WIDTH"], 2)
                writes = int(parameters["WR_PORTS"], 2)
            except (KeyError, ValueError):
                raise ReportError(f"unreadable memory {name} in {module}") from None
            if writes == 0:
                tables += 1
            elif bits > limit:
                found.append(f"{module} {name} ({bits} bits)")
    return found, tables


BOX_LINE = re.compile(r"^\s*(\d+)\s+-\s+(\S+)\s*$")


def read_unit_stat(path, module, blackboxes):
    """Cell count, area and cells by type of a netlist of one module, without its black boxes."""
    text = read_text(path)
    body = section(text, module)
    index = next((i for i, line in enumerate(body) if re.match(rf"^\s*\d+\s+\S+\s+cells$", line)),
                 None)
    if index is None:
        raise ReportError(f"no cell count for {module} in {path}")
    total = int(body[index].split()[0])
    cells, boxes = {}, {}
    for line in body[index + 1:]:
        if not line.strip():
            break
        if CELL_LINE.match(line):
            count, area, name = CELL_LINE.match(line).groups()
            cells[name] = (int(count), float(area))
        elif BOX_LINE.match(line):
            count, name = BOX_LINE.match(line).groups()
            boxes[name] = int(count)
        else:
            raise ReportError(f"unparsed cell line in {path}: {line.strip()[:80]}")
    if boxes != blackboxes:
        raise ReportError(f"{path}: cells without area {boxes}, expected the black boxes "
                          f"{blackboxes}")
    count = total - sum(boxes.values())
    if sum(number for number, _ in cells.values()) != count:
        raise ReportError(f"{path}: the cell types do not add up to the cell count")
    areas = dict(MODULE_AREA.findall(text))
    if module not in areas:
        raise ReportError(f"no chip area line for {module} in {path}")
    return count, float(areas[module]), cells


def read_stitched(link_path, linked_cells, macro_bits):
    """Figures of every run of a linked design, and its totals with each run counted once per
    instance. The totals by cell type must equal the cells of the linked netlist."""
    link = read_json(link_path)
    rows, cells, large_arrays = [], {}, []
    tables = 0
    for name, run in link["runs"].items():
        count, area, run_cells = read_unit_stat(pathlib.Path(run["stat"]), run["module"],
                                                run["blackboxes"])
        run_arrays, run_tables = flop_arrays(pathlib.Path(run["memories"]), macro_bits)
        large_arrays += [f"{name}: {array}" for array in run_arrays]
        tables += run_tables * run["instances"]
        for cell, (number, cell_area) in run_cells.items():
            old = cells.get(cell, (0, 0.0))
            cells[cell] = (old[0] + number * run["instances"],
                           old[1] + cell_area * run["instances"])
        run_macros = {cell: number for cell, (number, _) in run_cells.items() if MACRO.match(cell)}
        rows.append((name, run["instances"], count, area,
                     read_run_time(pathlib.Path(run["time"]))[:2], run_macros))
    totals = (sum(row[1] * row[2] for row in rows), sum(row[1] * row[3] for row in rows))

    linked = {}
    for line in read_text(linked_cells).splitlines():
        words = line.split()
        if len(words) != 2 or not words[1].isdigit():
            raise ReportError(f"unparsed line in {linked_cells}: {line[:80]}")
        linked[words[0]] = int(words[1])
    expected = {cell: number for cell, (number, _) in cells.items()}
    if linked != expected:
        differ = sorted(set(linked) | set(expected),
                        key=lambda cell: -abs(linked.get(cell, 0) - expected.get(cell, 0)))[0]
        raise ReportError(f"the linked design has {linked.get(differ, 0)} {differ}, the unit "
                          f"netlists give {expected.get(differ, 0)}")
    return rows, totals, cells, large_arrays, tables


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", type=pathlib.Path, help="stat report of a single run")
    parser.add_argument("--sta", required=True, type=pathlib.Path)
    parser.add_argument("--top", default="dlp_top")
    parser.add_argument("--memories", type=pathlib.Path,
                        help="memory dump written by the flow before mapping")
    parser.add_argument("--link", type=pathlib.Path,
                        help="runs of a design linked from unit netlists, instead of --stat")
    parser.add_argument("--linked-cells", type=pathlib.Path,
                        help="cells by type of the linked design as loaded for timing")
    parser.add_argument("--sta-time", type=pathlib.Path, help="time -v output of the timing run")
    parser.add_argument("--margin", type=float,
                        help="also list the endpoints with less slack than this, in ps")
    parser.add_argument("--run-time", type=pathlib.Path, help="time -v output of the flow")
    args = parser.parse_args()

    if not (args.link and args.linked_cells) and not (args.stat and args.memories):
        parser.error("give --stat and --memories, or --link and --linked-cells")

    try:
        if args.link:
            runs, totals, cells, large_arrays, tables = read_stitched(
                args.link, args.linked_cells, MACRO_BITS)
        else:
            large_arrays, tables = flop_arrays(args.memories, MACRO_BITS)
            local, totals, cells = read_stat(args.stat, args.top)
            units = unit_table(local, args.top, FOLD)
        wns = read_slack(args.sta / "wns.txt")
        tns = read_slack(args.sta / "tns.txt")
        worst = distinct(read_paths(args.sta / "paths.json"), 10)
        internal = distinct(read_paths(args.sta / "internal.json"), 10)
        failing = [end for end in read_endpoints(args.sta / "failing.txt") if end[2]]
        setup = args.sta / "check_setup.txt"
        setup_issues = [line for line in read_text(setup).splitlines() if line.strip()]
        near = None
        if args.margin is not None:
            near = read_paths(args.sta / "margin.json", allow_empty=True)
            if any(slack >= args.margin for slack, _, _, _ in near):
                raise ReportError("margin.json holds a path above the margin, its unit differs")
        run_time = read_run_time(args.run_time)[:2] if args.run_time else None
        sta_time = read_run_time(args.sta_time)[:2] if args.sta_time else None
    except ReportError as error:
        print(f"synth report: {error}", file=sys.stderr)
        return 1

    macros = {name: figures for name, figures in cells.items() if MACRO.match(name)}
    macro_area = sum(area for _, area in macros.values())

    if args.link:
        print("Cells by unit netlist, each without the units it instantiates")
        print(f"  {'netlist':<20} {'instances':>9} {'cells each':>10} {'um2 each':>10} "
              f"{'cells':>10} {'area um2':>11}  {'flow time':>10} {'peak GiB':>8}")
        for name, instances, count, area, (elapsed, resident), _ in runs:
            print(f"  {name:<20} {instances:>9} {count:>10} {area:>10.1f} "
                  f"{instances * count:>10} {instances * area:>11.1f}  {elapsed:>10} "
                  f"{resident / 1048576:>8.1f}")
        print(f"  {'total':<20} {'':>9} {'':>10} {'':>10} {totals[0]:>10} {totals[1]:>11.1f}")
        print(f"  the linked design holds the same {totals[0]} cells, type by type")
        print()
        print("Macros by unit netlist, counted in its cells above")
        holders = [(name, instances, run_macros) for name, instances, _, _, _, run_macros in runs
                   if run_macros]
        if not holders:
            print("  none")
        for name, instances, run_macros in holders:
            types = ", ".join(f"{number} {cell}" for cell, number in sorted(run_macros.items()))
            print(f"  {name:<20} {instances:>9}  {types}")
    else:
        print("Cells by unit (kept modules, each without the units listed below it)")
        print(f"  {'instance':<40} {'module':<16} {'cells':>10} {'area um2':>12}")
        for path, base, count, area in units:
            print(f"  {path:<40} {base:<16} {count:>10} {area:>12.1f}")
        print(f"  {'total':<40} {'':<16} {totals[0]:>10} {totals[1]:>12.1f}")
    print()
    print(f"Area: {totals[1]:.1f} um2, of which macros {macro_area:.1f} um2 and standard "
          f"cells {totals[1] - macro_area:.1f} um2")
    print()
    print("Macros by type")
    if not macros:
        print("  none")
    for name, (count, area) in sorted(macros.items()):
        print(f"  {name:<24} {count:>6} {area:>12.1f} um2")
    print()
    print(f"Slow corner, clock period {PERIOD} ps")
    print(f"  WNS {wns:.1f} ps")
    print(f"  TNS {tns:.1f} ps")
    print(f"  failing endpoints {len(failing)}")
    if setup_issues:
        print(f"  check_setup reports {len(setup_issues)} lines, see {setup}")
    print()
    print(f"Read-only tables mapped to logic: {tables}")
    for array in large_arrays:
        print(f"  array with a write port above {MACRO_BITS} bits kept in flops: {array}")
    print()
    print("Ten worst paths, one per pair of start and end registers (indices shown as [*])")
    print(f"  {'slack ps':>9} {'arrival ps':>10}  start -> end")
    for slack, start, end, arrival in worst:
        print(f"  {slack:>9.1f} {arrival:>10.1f}  {start} -> {end}")
    print()
    print("Ten worst paths from flop to flop")
    print(f"  {'slack ps':>9} {'arrival ps':>10}  start -> end")
    for slack, start, end, arrival in internal:
        print(f"  {slack:>9.1f} {arrival:>10.1f}  {start} -> {end}")
    if near is not None:
        pairs = distinct(near, len(near))
        print()
        print(f"Endpoints with less than {args.margin:.0f} ps of slack: {len(near)}, "
              f"in {len(pairs)} pairs of start and end registers")
        for slack, start, end, arrival in pairs:
            print(f"  {slack:>9.1f} {arrival:>10.1f}  {start} -> {end}")
    if run_time:
        print()
        print(f"Flow run time {run_time[0]}, peak memory {run_time[1] / 1048576:.1f} GiB")
    if sta_time:
        print()
        print(f"Timing run time {sta_time[0]}, peak memory {sta_time[1] / 1048576:.1f} GiB")
    if large_arrays:
        print(f"synth report: {len(large_arrays)} arrays above {MACRO_BITS} bits are not "
              "on macros", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
