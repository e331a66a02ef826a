#!/usr/bin/env python3
"""Place-and-route table of make pnr runs, one row per run folder."""

import argparse
import pathlib
import re
import sys

from reports import (ELAPSED, EXIT_STATUS, NUMBER, RESIDENT, ReportError, read_endpoints,
                     read_text)

DRC_ENTRY = re.compile(r"^\s*violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs: .*|bbox = .*)$")
DRC_TOTAL = re.compile(r"Number of violations = (\d+)\.")
ANTENNA = re.compile(r"Found (\d+) (net|pin) violations\.")
DESIGN_FIGURE = re.compile(rf"^(die_area|core_area|design_area|utilization) ({NUMBER})$")
DESIGN_COUNT = re.compile(r"^(cells) (\d+)$|^macro (\S+) (\d+)$")
FLOW_ERROR = re.compile(
    r"^(\[ERROR [A-Z]+-\d+\].*|Error: .*|.*\*\*\* .*Error.*|(?:timeout|env): .*)$", re.M)
COMMAND = re.compile(r'^\s*Command being timed: "(.*)"\s*$', re.M)
SIGNAL = re.compile(r"^\s*Command terminated by signal (\d+)\s*$", re.M)
TIME_LIMIT = re.compile(r"^timeout (\S+) ")
ASSIGNMENT = re.compile(r"(?:^| )([A-Z][A-Z0-9_]*)=")
STEP_LOG = re.compile(r"^(\d+_(?:\d+_)?[a-z_]+?)(?:\.tmp)?\.log$")
STEP_TIME = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.", re.M)
ROUTER_MEMORY = re.compile(r"(?:memory|peak) = ([\d.]+) \(MB\)")

# variables that every layout run passes to the flow, as against the settings of one run
FLOW_VARIABLES = {"MAKEFLAGS", "TMPDIR", "DESIGN_CONFIG", "WORK_HOME", "DESIGN_NAME",
                  "VERILOG_TOP_PARAMS", "SDC_FILE", "NUM_CORES", "POST_GLOBAL_ROUTE_TCL"}
STAGES = (("1", "synthesis"), ("2", "floorplan"), ("3", "placement"), ("4", "CTS"),
          ("5_1", "global routing"), ("5_2", "detailed routing"), ("5_3", "fill cells"),
          ("6", "final report"))
TIMED_OUT = 124
ROUTE_STEP = "5_2_route"
GRT_STEP = "5_1_grt"
COLUMNS = ("Run", "Tree", "Make target", "Setup slack at WC", "Hold slack at BC",
           "Failing setup and hold endpoints", "DRC", "Antenna", "Cells",
           "Core area and utilization", "Wall time", "Peak memory", "Result")


def seconds(hours, minutes, rest):
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)


def timing(path):
    """Worst slack, failing and all endpoints of one endpoint report."""
    worst, failing = {}, set()
    for name, slack, fails in read_endpoints(path):
        worst[name] = min(slack, worst.get(name, slack))
        if fails:
            failing.add(name)
    if not worst:
        raise ReportError(f"{path} holds no endpoint")
    if failing != {name for name, slack in worst.items() if slack < 0}:
        raise ReportError(f"{path}: the failing endpoints differ from those with negative slack")
    return {"wns": min(worst.values()), "failing": len(failing), "endpoints": len(worst)}


def route_checks(reports, logs):
    """Violations of the router's report, which must match its last count, and the antenna
    violations of the check after routing."""
    report = reports / "5_route_drc.rpt"
    count = 0
    for line in read_text(report).splitlines():
        if DRC_ENTRY.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"unparsed line in {report}: {line.strip()[:80]}")
    log_path = logs / f"{ROUTE_STEP}.log"
    log = read_text(log_path)
    totals = DRC_TOTAL.findall(log)
    if not totals:
        raise ReportError(f"no violation count in {log_path}")
    if int(totals[-1]) != count:
        raise ReportError(f"{report} lists {count} violations, the router counted {totals[-1]}")
    antenna = {kind: int(number) for number, kind in ANTENNA.findall(log)[-2:]}
    if set(antenna) != {"net", "pin"}:
        raise ReportError(f"no antenna check after routing in {log_path}")
    return count, antenna["net"] + antenna["pin"]


def design(path):
    figures = {}
    for line in read_text(path).splitlines():
        figure, count = DESIGN_FIGURE.match(line), DESIGN_COUNT.match(line)
        if figure:
            figures[figure.group(1)] = float(figure.group(2))
        elif count and count.group(1):
            figures["cells"] = int(count.group(2))
        elif not count:
            raise ReportError(f"unparsed line in {path}: {line[:80]}")
    missing = {"die_area", "core_area", "design_area", "utilization", "cells"} - set(figures)
    if missing:
        raise ReportError(f"{path} gives no {sorted(missing)[0]}")
    return figures


def launch(run):
    """Wall time, peak memory in KiB, exit status or signal and command of the flow, from the
    output of time -v, or None while the flow runs or after its launch was killed."""
    path = run / "time.txt"
    if not path.exists() or not path.read_text(errors="replace").strip():
        return None
    text = read_text(path)
    elapsed, resident = ELAPSED.search(text), RESIDENT.search(text)
    status, signal, command = EXIT_STATUS.search(text), SIGNAL.search(text), COMMAND.search(text)
    if not elapsed or not resident or not command or not (status or signal):
        raise ReportError(f"no elapsed time, peak memory, command or exit status in {path}")
    parts = elapsed.group(1).split(":")
    return {"elapsed": seconds(*([None] * (3 - len(parts)) + parts)),
            "resident": int(resident.group(1)),
            "status": int(status.group(1)) if status else None,
            "signal": int(signal.group(1)) if signal else None,
            "command": command.group(1)}


def command_settings(command):
    """Variables of the flow command, split at each NAME= because values hold spaces."""
    starts = [match.start(1) for match in ASSIGNMENT.finditer(command)]
    settings = {}
    for start, end in zip(starts, starts[1:] + [len(command)]):
        name, _, value = command[start:end].strip().partition("=")
        settings[name] = value
    return settings


def step_logs(logs):
    """Step names in flow order, each with its log files, finished or not."""
    steps = {}
    for path in sorted(logs.iterdir()) if logs else []:
        match = STEP_LOG.match(path.name)
        if match:
            steps.setdefault(match.group(1), []).append(path)
    return dict(sorted(steps.items()))


def step_figures(steps):
    """Sum of the step times and the largest peak memory in KiB of the step logs. The router's
    own figures count as well, because time -v misses a router that was stopped."""
    total, peak = 0.0, 0
    for paths in steps.values():
        for path in paths:
            text = read_text(path)
            for hours, minutes, rest, memory in STEP_TIME.findall(text):
                total += seconds(hours, minutes, rest)
                peak = max(peak, int(memory))
            for memory in ROUTER_MEMORY.findall(text):
                peak = max(peak, int(float(memory) * 1024))
    return total, peak


def stop_reason(timed, limit, run):
    if timed is None:
        return "no run time recorded, so the flow is running or its launch was killed"
    if timed["signal"] is not None:
        return f"killed by signal {timed['signal']}"
    if timed["status"] == TIMED_OUT:
        return f"time limit of {limit} reached"
    errors = FLOW_ERROR.findall(read_text(run / "flow.log"))
    # the tool's own error line says more than the make lines after it
    errors = [line for line in errors if line.startswith("[ERROR")] or errors
    reason = errors[-1].strip().rstrip(".") if errors else "no error line in the flow log"
    return f"status {timed['status']}, {reason}"


def duration(total):
    minutes = round(total / 60)
    return f"{minutes // 60} h {minutes % 60} min" if minutes >= 60 else f"{minutes} min"


def run_name(run, settings):
    """Run, parameters and the settings of this run alone."""
    words = settings.get("VERILOG_TOP_PARAMS", "").split()
    size = " ".join(f"{key}={value}" for key, value in zip(words[::2], words[1::2]))
    extra = " ".join(f"{key}={value}" for key, value in settings.items()
                     if key not in FLOW_VARIABLES)
    return f"`{run.name}`, {size or 'default parameters'}" + (f", {extra}" if extra else "")


def make_target(run, settings, stop, limit):
    words = [f"make pnr UNIT={run.name}"]
    if stop:
        words.append("PNR_STOP=grt")
    if "NUM_CORES" in settings:
        words.append(f"PNR_CORES={settings['NUM_CORES']}")
    if limit:
        words.append(f"PNR_TIMEOUT={limit}")
    return f"`{' '.join(words)}`"


def wall_time(timed, steps_time):
    if timed is None:
        return "not recorded"
    # a run resumed from a later step spent more time in its steps than its last launch
    if steps_time > timed["elapsed"] + 60:
        return f"{duration(steps_time)} of flow steps"
    return duration(timed["elapsed"])


def read_run(run):
    """One row of the table for one run folder."""
    if not run.is_dir():
        raise ReportError(f"no run folder {run}")
    timed = launch(run)
    command = timed["command"] if timed else ""
    stop = command.endswith(" grt")
    settings = command_settings(command.removesuffix(" grt"))
    limit = TIME_LIMIT.match(command)
    limit = limit.group(1) if limit else None
    bases = sorted(run.glob("logs/asap7/*/base"))
    if len(bases) > 1:
        raise ReportError(f"{run} holds {len(bases)} log folders, expected one")
    logs = bases[0] if bases else None
    steps = step_logs(logs)
    finished = timed is not None and timed["status"] == 0 and timed["signal"] is None
    if not steps:
        reason = "" if finished else f", {stop_reason(timed, limit, run)}"
        raise ReportError(f"{run} holds no step log of the flow{reason}")

    # a launch that is running or was killed has written only the tree it started from
    tree = read_text(run / ("tree.txt" if timed else "flow_tree.txt")).strip()
    name = run_name(run, settings) if timed else f"`{run.name}`, parameters not recorded"
    steps_time, steps_peak = step_figures(steps)
    peak = max(timed["resident"] if timed else 0, steps_peak) / 1048576
    head = [name, tree, make_target(run, settings, stop, limit)]
    tail = [wall_time(timed, steps_time), f"{peak:.1f} GiB"]

    if not finished:
        step = list(steps)[-1]
        stage = next((label for prefix, label in reversed(STAGES)
                      if step.startswith(prefix + "_")), "unknown stage")
        result = f"not finished, {stop_reason(timed, limit, run)}, in {step} ({stage})"
        return head + ["not reached"] * 2 + ["-"] * 5 + tail + [result], False

    reports = run / "reports" / "asap7" / logs.parent.name / "base"
    if stop:
        # the reports of pnr_report.tcl were written on the global route
        if list(steps)[-1] != GRT_STEP or not (logs / f"{GRT_STEP}.log").exists():
            raise ReportError(f"{run} was stopped after global routing but its last step log is "
                              f"{list(steps)[-1]}")
        drc, antenna = "not routed", "not routed"
    else:
        drc, antenna = route_checks(reports, logs)
    figures = design(reports / "layout" / "design.txt")
    setup, hold, setup_fast, hold_slow = (timing(reports / "layout" / report) for report in (
        "setup_WC.txt", "hold_BC.txt", "setup_BC.txt", "hold_WC.txt"))
    if setup["endpoints"] == hold["endpoints"]:
        failing = f"{setup['failing']:,} and {hold['failing']:,} of {setup['endpoints']:,}"
    else:
        failing = (f"{setup['failing']:,} of {setup['endpoints']:,} and "
                   f"{hold['failing']:,} of {hold['endpoints']:,}")
    if stop:
        result = "stopped after global routing"
    elif drc or antenna or any(check["failing"] for check in (setup, hold, setup_fast,
                                                              hold_slow)):
        result = "not met"
    else:
        result = "met"
    return head + [f"{setup['wns']:+.1f} ps", f"{hold['wns']:+.1f} ps", failing, str(drc),
                   str(antenna), f"{figures['cells']:,}",
                   f"{figures['core_area']:,.0f} um2, {figures['utilization']:.1f} %"] + \
        tail + [result], True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", type=pathlib.Path, help="WORK_HOME of each run")
    args = parser.parse_args()

    print("| " + " | ".join(COLUMNS) + " |")
    print("|" + "---|" * len(COLUMNS))
    failed = False
    for run in args.runs:
        try:
            row, finished = read_run(run)
        except ReportError as error:
            print(f"pnr report: {run.name}: {error}", file=sys.stderr)
            row, finished = [f"`{run.name}`"] + ["-"] * (len(COLUMNS) - 2) + ["error"], False
        print("| " + " | ".join(row) + " |")
        failed = failed or not finished
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
