#!/usr/bin/env python3
"""Summarize layout runs of make pnr: timing after route at both corners, DRC, area, run time,
for a run stopped after global routing its timing on the global route, and for a run that
stopped early the step it reached."""

import argparse
import pathlib
import re
import sys

from reports import (ELAPSED, EXIT_STATUS, NUMBER, RESIDENT, ReportError, read_endpoints,
                     read_json, read_text)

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
STEP_LOG = re.compile(r"^(\d+_(?:\d+_)?[a-z_]+?)(\.tmp)?\.log$")
STEP_TIME = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                       r"Peak memory: (\d+)KB\.", re.M)
ROUTER_MEMORY = re.compile(r"(?:memory|peak) = ([\d.]+) \(MB\)")
ROUTER_PROGRESS = re.compile(r"^\[INFO DRT-0195\] Start (\d+)\w* optimization iteration\.$"
                             r"|^\s+Completing (\d+)% with (\d+) violations\.$"
                             r"|^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.$", re.M)
STITCH_DEFAULT = re.compile(r"^(PNR_CORES|PNR_TIMEOUT) \?= (\S+)$", re.M)
STOP_TARGET = re.compile(r" (grt)$")
GRT_SECTION = re.compile(r"^={20,}\n(.*)\n-{20,}\n", re.M)
GRT_FIGURES = {"report_tns": re.compile(rf"^tns max (-?{NUMBER})$"),
               "report_worst_slack": re.compile(rf"^worst slack max (-?{NUMBER})$"),
               "setup_violation_count": re.compile(r"^setup violation count (\d+)$"),
               "hold_violation_count": re.compile(r"^hold violation count (\d+)$"),
               "report_checks -path_delay min": re.compile(
                   r"^(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)$")}

# flow variables that every layout run passes, so they are not settings of the run
FLOW_VARIABLES = {"MAKEFLAGS", "TMPDIR", "DESIGN_CONFIG", "WORK_HOME", "DESIGN_NAME",
                  "VERILOG_TOP_PARAMS", "SDC_FILE", "NUM_CORES", "POST_GLOBAL_ROUTE_TCL"}
STAGES = (("1", "synthesis"), ("2", "floorplan"), ("3", "placement"), ("4", "CTS"),
          ("5_1", "global routing"), ("5_2", "detailed routing"), ("5_3", "fill cells"),
          ("6", "final report"))
TIMED_OUT = 124
ROUTE_STEP = "5_2_route"
GRT_STEP = "5_1_grt"
STOPPED = "stopped after global routing"
# the flow's report gives two decimals and the endpoint reports one
SLACK_TOLERANCE = 0.06
COLUMNS = ("Run", "Tree", "Make target", "Setup slack at WC", "Hold slack at BC",
           "Failing setup and hold endpoints", "DRC", "Antenna", "Cells",
           "Core area and utilization", "Wall time", "Peak memory", "Result")


def timing(path):
    """Worst slack, total negative slack, failing and all endpoints, and the five worst."""
    endpoints = read_endpoints(path)
    if not endpoints:
        raise ReportError(f"{path} holds no endpoint")
    worst = {}
    for name, slack, _ in endpoints:
        worst[name] = min(slack, worst.get(name, slack))
    failing = {name for name, _, fails in endpoints if fails}
    if failing != {name for name, slack in worst.items() if slack < 0}:
        raise ReportError(f"{path}: the failing endpoints differ from those with negative slack")
    ranked = sorted(worst.items(), key=lambda item: item[1])
    return {"wns": ranked[0][1], "tns": sum(min(slack, 0.0) for slack in worst.values()),
            "failing": len(failing), "endpoints": len(worst), "worst": ranked[:5]}


def last_count(pattern, text, path, what):
    found = pattern.findall(text)
    if not found:
        raise ReportError(f"no {what} in {path}")
    return found[-1]


def route_checks(reports, logs):
    """Design rule violations left by the router, checked against its own final count, and the
    antenna violations of the check after routing."""
    report = reports / "5_route_drc.rpt"
    count = 0
    for line in read_text(report).splitlines():
        if DRC_ENTRY.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            raise ReportError(f"unparsed line in {report}: {line.strip()[:80]}")
    log_path = logs / f"{ROUTE_STEP}.log"
    log = read_text(log_path)
    total = int(last_count(DRC_TOTAL, log, log_path, "violation count"))
    if total != count:
        raise ReportError(f"{report} lists {count} violations, the router counted {total}")
    antenna = {kind: int(number) for number, kind in ANTENNA.findall(log)[-2:]}
    if set(antenna) != {"net", "pin"}:
        raise ReportError(f"no antenna check after routing in {log_path}")
    return count, antenna


def grt_report(path):
    """Worst setup slack, setup TNS, worst hold slack and the failing endpoint counts of the
    flow's own report after global routing."""
    text = read_text(path)
    titles = GRT_SECTION.findall(text)
    bodies = GRT_SECTION.split(text)[2::2]
    figures = {}
    for name, pattern in GRT_FIGURES.items():
        title = f"global route {name}"
        if title not in titles:
            raise ReportError(f"{path} has no '{title}' section")
        found = [pattern.match(line.strip()) for line in bodies[titles.index(title)].splitlines()]
        found = [float(match.group(1)) for match in found if match]
        # report_checks gives the worst path of each path group
        if not found or (len(found) > 1 and not name.startswith("report_checks")):
            raise ReportError(f"cannot read the '{title}' section of {path}")
        figures[name] = min(found)
    return figures


def combined(first, second):
    """Worst slack of every endpoint over both corners, and the endpoints failing at either."""
    worst, failing = {}, set()
    for path in (first, second):
        for name, slack, fails in read_endpoints(path):
            worst[name] = min(slack, worst.get(name, slack))
            if fails:
                failing.add(name)
    return worst, failing


def check_grt(logs, reports, layout, figures):
    """The endpoint reports written after global routing must agree with the flow's own report
    and metrics of that step, which time both corners together."""
    flow = grt_report(reports / "5_global_route.rpt")
    setup, setup_failing = combined(layout / "setup_WC.txt", layout / "setup_BC.txt")
    hold, hold_failing = combined(layout / "hold_WC.txt", layout / "hold_BC.txt")
    tns = sum(min(slack, 0.0) for slack in setup.values())
    pairs = (("worst setup slack", flow["report_worst_slack"], min(setup.values()),
              SLACK_TOLERANCE),
             ("setup TNS", flow["report_tns"], tns, SLACK_TOLERANCE * (1 + len(setup))),
             ("worst hold slack", flow["report_checks -path_delay min"], min(hold.values()),
              SLACK_TOLERANCE),
             ("failing setup endpoints", flow["setup_violation_count"], len(setup_failing), 0),
             ("failing hold endpoints", flow["hold_violation_count"], len(hold_failing), 0))
    for what, expected, found, tolerance in pairs:
        if abs(expected - found) > tolerance:
            raise ReportError(f"{layout}: {what} {found:g} differs from {expected:g} in the "
                              f"flow's global-route report")
    metrics = read_json(logs / f"{GRT_STEP}.json")
    core = metrics.get("globalroute__design__core__area")
    if core is None or abs(core - figures["core_area"]) > 0.1:
        raise ReportError(f"{layout}: core area {figures['core_area']} differs from {core} in the "
                          f"metrics of {GRT_STEP}")


def design(path):
    figures, macros = {}, {}
    for line in read_text(path).splitlines():
        figure, count = DESIGN_FIGURE.match(line), DESIGN_COUNT.match(line)
        if figure:
            figures[figure.group(1)] = float(figure.group(2))
        elif count and count.group(1):
            figures["cells"] = int(count.group(2))
        elif count:
            macros[count.group(3)] = int(count.group(4))
        else:
            raise ReportError(f"unparsed line in {path}: {line[:80]}")
    missing = {"die_area", "core_area", "design_area", "utilization", "cells"} - set(figures)
    if missing:
        raise ReportError(f"{path} gives no {sorted(missing)[0]}")
    return figures, macros


def seconds(hours, minutes, rest):
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)


def launch(run):
    """Wall time, peak memory in KiB, exit status or signal, and the command line of the flow,
    from the output of time -v. None when the launch left no such output."""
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
    """Flow variables of the command line, split at each NAME= because values hold spaces."""
    starts = [match.start(1) for match in ASSIGNMENT.finditer(command)]
    settings = {}
    for start, end in zip(starts, starts[1:] + [len(command)]):
        name, _, value = command[start:end].strip().partition("=")
        settings[name] = value
    return settings


def stitch_defaults():
    path = pathlib.Path(__file__).resolve().parent / "stitch.mk"
    return dict(STITCH_DEFAULT.findall(read_text(path)))


def make_target(name, settings, limit, defaults, stop):
    words = [f"make pnr UNIT={name}"]
    if stop:
        words.append(f"PNR_STOP={stop}")
    if settings.get("NUM_CORES") and settings["NUM_CORES"] != defaults.get("PNR_CORES"):
        words.append(f"PNR_CORES={settings['NUM_CORES']}")
    if limit and limit != defaults.get("PNR_TIMEOUT"):
        words.append(f"PNR_TIMEOUT={limit}")
    return " ".join(words)


def step_logs(logs):
    """Step logs by step name in flow order, each with its finished log and unfinished log."""
    steps = {}
    for path in sorted(logs.iterdir()) if logs else []:
        match = STEP_LOG.match(path.name)
        if match:
            steps.setdefault(match.group(1), {})["tmp" if match.group(2) else "log"] = path
    return dict(sorted(steps.items()))


def stage_name(step):
    return next((label for prefix, label in reversed(STAGES) if step.startswith(prefix + "_")),
                "unknown stage")


def step_figures(steps):
    """Sum of the step times and the largest peak memory in KiB that the step logs record, the
    router's own memory figures included, since a router that is stopped records no peak."""
    total, peak = 0.0, 0
    for logs in steps.values():
        for path in logs.values():
            text = read_text(path)
            for hours, minutes, rest, memory in STEP_TIME.findall(text):
                total += seconds(hours, minutes, rest)
                peak = max(peak, int(memory))
            for memory in ROUTER_MEMORY.findall(text):
                peak = max(peak, int(float(memory) * 1024))
    return total, peak


def router_progress(paths):
    """The router's last violation count: the count after its last finished iteration and the
    running count of the iteration it was in, from the newest route log that has one."""
    for path in sorted(paths, key=lambda path: path.stat().st_mtime, reverse=True):
        iteration, finished, running = None, None, None
        for start, percent, count, total in ROUTER_PROGRESS.findall(read_text(path)):
            if start:
                iteration, running = int(start), None
            elif percent:
                running = (int(percent), int(count))
            else:
                finished, running = (iteration, int(total)), None
        if finished or running:
            return {"iteration": iteration, "finished": finished, "running": running,
                    "log": path}
    return None


def last_metrics(steps, logs):
    """Instances, core area and utilization from the metrics of the last finished step."""
    for step in reversed(list(steps)):
        path = logs / f"{step}.json"
        if "log" not in steps[step] or not path.exists():
            continue
        metrics = read_json(path)
        prefix = next((key.split("__")[0] for key in metrics if key.endswith("__core__area")), None)
        if prefix:
            return step, {"instances": metrics.get(f"{prefix}__design__instance__count"),
                          "core_area": metrics.get(f"{prefix}__design__core__area"),
                          "utilization": metrics.get(f"{prefix}__design__instance__utilization")}
    return None, None


def stop_reason(timed, limit, run):
    if timed is None:
        return "no run time was recorded, so the flow is running or was killed with its launch"
    if timed["signal"] is not None:
        return f"the flow was killed by signal {timed['signal']}"
    if timed["status"] == TIMED_OUT:
        return f"the flow reached its time limit of {limit}"
    errors = FLOW_ERROR.findall(read_text(run / "flow.log"))
    reason = errors[-1].strip().rstrip(".") if errors else "no error line in the flow log"
    return f"the flow stopped with status {timed['status']}: {reason}"


def read_run(run, defaults):
    if not run.is_dir():
        raise ReportError(f"no run folder {run}")
    timed = launch(run)
    stop = STOP_TARGET.search(timed["command"]) if timed else None
    if stop:
        timed["command"] = timed["command"][:stop.start()]
    stop = stop.group(1) if stop else None
    settings = command_settings(timed["command"]) if timed else {}
    limit = TIME_LIMIT.match(timed["command"]) if timed else None
    limit = limit.group(1) if limit else None
    bases = sorted(run.glob("logs/asap7/*/base"))
    if len(bases) > 1:
        raise ReportError(f"{run} holds {len(bases)} log folders, expected one")
    logs = bases[0] if bases else None
    steps = step_logs(logs)
    if not steps:
        reason = f", {stop_reason(timed, limit, run)}" if timed and timed["status"] != 0 else ""
        raise ReportError(f"{run} holds no step log of the flow{reason}")

    # a launch that is still running or was killed has written only the tree it started from
    tree = read_text(run / ("tree.txt" if timed else "flow_tree.txt")).strip()
    steps_time, steps_peak = step_figures(steps)
    result = {"tree": tree, "settings": settings, "limit": limit,
              "target": make_target(run.name, settings, limit, defaults, stop), "stop": stop,
              "size": settings.get("VERILOG_TOP_PARAMS", "") if timed else None,
              "elapsed": timed["elapsed"] if timed else None, "steps_time": steps_time,
              "peak": max(timed["resident"] if timed else 0, steps_peak) / 1048576}
    flow_time = run / "flow_time.txt"
    if timed and (not flow_time.exists() or not flow_time.read_text(errors="replace").strip()):
        result["later"] = read_text(run / "flow_tree.txt").strip()

    if not timed or timed["status"] != 0 or timed["signal"] is not None:
        step = list(steps)[-1]
        result.update(finished=False, reason=stop_reason(timed, limit, run), step=step,
                      stage=stage_name(step))
        if step == ROUTE_STEP:
            result["router"] = router_progress(list(steps[step].values()))
        result["metrics_step"], result["metrics"] = last_metrics(steps, logs)
        return result

    reports = run / "reports" / "asap7" / logs.parent.name / "base"
    if stop:
        # the flow ended where it was asked to, with the endpoint reports of pnr_report.tcl
        # written on the global route
        last = list(steps)[-1]
        if last != GRT_STEP or "log" not in steps[last]:
            raise ReportError(f"{run} was stopped after global routing but its last step log is "
                              f"{last}")
        figures, macros = design(reports / "layout" / "design.txt")
        check_grt(logs, reports, reports / "layout", figures)
        drc, antenna = None, None
    else:
        drc, antenna = route_checks(reports, logs)
        figures, macros = design(reports / "layout" / "design.txt")
    result.update(finished=True, drc=drc, antenna=antenna, figures=figures, macros=macros,
                  setup=timing(reports / "layout" / "setup_WC.txt"),
                  hold=timing(reports / "layout" / "hold_BC.txt"),
                  setup_fast=timing(reports / "layout" / "setup_BC.txt"),
                  hold_slow=timing(reports / "layout" / "hold_WC.txt"))
    if stop:
        result["result"] = STOPPED
        return result
    checks = (result["setup"], result["hold"], result["setup_fast"], result["hold_slow"])
    clean = drc == 0 and sum(antenna.values()) == 0 and all(c["failing"] == 0 for c in checks)
    result["result"] = "met" if clean else "not met"
    return result


def duration(total):
    minutes = round(total / 60)
    return f"{minutes // 60} h {minutes % 60} min" if minutes >= 60 else f"{minutes} min"


def wall_time(run):
    if run["elapsed"] is None:
        return "not recorded"
    # a run resumed from a later step spent more time in its steps than its last launch took
    if run["steps_time"] > run["elapsed"] + 60:
        return f"{duration(run['steps_time'])} of flow steps"
    return duration(run["elapsed"])


def size_text(run):
    if run["size"] is None:
        return "parameters not recorded"
    words = run["size"].split()
    pairs = [f"{name}={value}" for name, value in zip(words[::2], words[1::2])]
    return " ".join(pairs) if pairs else "default parameters"


def settings_text(run):
    extra = {name: value for name, value in run["settings"].items() if name not in FLOW_VARIABLES}
    return " ".join(f"{name}={value}" for name, value in extra.items()) or "none"


def router_text(router):
    words = []
    if router["running"]:
        percent, count = router["running"]
        words.append(f"{count:,} violations at {percent} % of optimization iteration "
                     f"{router['iteration']}")
    if router["finished"]:
        iteration, count = router["finished"]
        unit = "" if words else " violations"
        words.append(f"{count:,}{unit} at the end of iteration {iteration}")
    return ", ".join(words)


def stop_text(run):
    text = f"{run['reason']}, in {run['step']} ({run['stage']})"
    if run.get("router"):
        text += f". The router had {router_text(run['router'])}"
    elif run["step"] == ROUTE_STEP:
        text += ". The route log holds no violation count"
    return text


def print_run(name, run):
    print(f"{name}, tree {run['tree']}")
    if run["size"] is None:
        print(f"  target {run['target']}, parameters, run settings and time limit not recorded")
    else:
        print(f"  target {run['target']}, {size_text(run)}, run settings "
              f"{settings_text(run)}, time limit {run['limit'] or 'none'}")
    if run.get("later"):
        print(f"  a later launch on tree {run['later']} left no run time (still running or killed)")
    if not run["finished"]:
        print(f"  not finished: {stop_text(run)}")
        if run.get("router"):
            print(f"  route log {run['router']['log']}")
        metrics = run["metrics"]
        if metrics:
            print(f"  after {run['metrics_step']}: {metrics['instances']} instances, core "
                  f"{metrics['core_area']:.1f} um2, utilization "
                  f"{metrics['utilization'] * 100:.1f} %")
        print(f"  run time {wall_time(run)}, peak memory {run['peak']:.1f} GiB")
        return
    figures = run["figures"]
    if run["stop"]:
        print(f"  {STOPPED}: timing on the parasitics estimated from the global route, no "
              f"detailed routing, DRC or antenna check")
    for label, check in (("setup at WC", run["setup"]), ("hold at BC", run["hold"]),
                         ("setup at BC", run["setup_fast"]), ("hold at WC", run["hold_slow"])):
        print(f"  {label}: WNS {check['wns']:+.1f} ps, TNS {check['tns']:.1f} ps, "
              f"{check['failing']} of {check['endpoints']} endpoints failing")
    if not run["stop"]:
        print(f"  DRC violations {run['drc']}, antenna violations {run['antenna']['net']} nets "
              f"and {run['antenna']['pin']} pins")
    print(f"  die {figures['die_area']:.1f} um2, core {figures['core_area']:.1f} um2, "
          f"cells and macros {figures['design_area']:.1f} um2, utilization "
          f"{figures['utilization']:.1f} %")
    macros = ", ".join(f"{count} {macro}" for macro, count in sorted(run["macros"].items()))
    print(f"  cells {figures['cells']}, macros {macros or 'none'}")
    print(f"  run time {wall_time(run)}, peak memory {run['peak']:.1f} GiB")
    print("  worst setup endpoints at WC")
    for endpoint, slack in run["setup"]["worst"]:
        print(f"    {slack:+9.1f} ps  {endpoint}")


def failing_text(setup, hold):
    if setup["endpoints"] == hold["endpoints"]:
        return f"{setup['failing']:,} and {hold['failing']:,} of {setup['endpoints']:,}"
    return (f"{setup['failing']:,} of {setup['endpoints']:,} and "
            f"{hold['failing']:,} of {hold['endpoints']:,}")


def table_row(name, run):
    head = [f"`{name}`, {size_text(run)}", run["tree"], f"`{run['target']}`"]
    tail = [wall_time(run), f"{run['peak']:.1f} GiB"]
    if not run["finished"]:
        return head + ["not reached"] * 2 + ["-"] * 5 + tail + ["not finished"]
    figures = run["figures"]
    routed = [str(run["drc"]), str(run["antenna"]["net"] + run["antenna"]["pin"])] \
        if not run["stop"] else ["not routed"] * 2
    return head + [f"{run['setup']['wns']:+.1f} ps", f"{run['hold']['wns']:+.1f} ps",
                   failing_text(run["setup"], run["hold"])] + routed + [f"{figures['cells']:,}",
                   f"{figures['core_area']:,.0f} um2, {figures['utilization']:.1f} %"] + tail + \
        [run["result"]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", type=pathlib.Path, help="WORK_HOME of each run")
    args = parser.parse_args()

    try:
        defaults = stitch_defaults()
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 1
    results, failed = [], []
    for run in args.runs:
        try:
            results.append((run.name, read_run(run, defaults)))
        except ReportError as error:
            failed.append((run.name, error))
            results.append((run.name, None))

    for name, run in results:
        if run:
            print_run(name, run)
            print()
    print("| " + " | ".join(COLUMNS) + " |")
    print("|" + "---|" * len(COLUMNS))
    for name, run in results:
        cells = table_row(name, run) if run else [f"`{name}`"] + ["-"] * 11 + ["error"]
        print("| " + " | ".join(cells) + " |")
    for name, run in results:
        if run and not run["finished"]:
            print(f"{name} did not finish: {stop_text(run)}.")
        if run and settings_text(run) != "none":
            print(f"{name}: run settings {settings_text(run)}.")
    for name, error in failed:
        print(f"pnr report: {name}: {error}", file=sys.stderr)
    unfinished = [name for name, run in results if run and not run["finished"]]
    return 1 if failed or unfinished else 0

if __name__ == "__main__":
    sys.exit(main())
