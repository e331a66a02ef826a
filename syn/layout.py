#!/usr/bin/env python3
"""Summarize layout runs of make pnr: timing after route at both corners, DRC, area, run time."""

import argparse
import pathlib
import re
import sys

from reports import NUMBER, ReportError, read_endpoints, read_run_time, read_text

DRC_ENTRY = re.compile(r"^\s*violation type: \S.*$")
DRC_DETAIL = re.compile(r"^\s+(srcs: .*|bbox = .*)$")
DRC_TOTAL = re.compile(r"Number of violations = (\d+)\.")
ANTENNA = re.compile(r"Found (\d+) (net|pin) violations\.")
DESIGN_FIGURE = re.compile(rf"^(die_area|core_area|design_area|utilization) ({NUMBER})$")
DESIGN_COUNT = re.compile(r"^(cells) (\d+)$|^macro (\S+) (\d+)$")
FLOW_ERROR = re.compile(r"^(\[ERROR [A-Z]+-\d+\].*|Error: .*|.*\*\*\* .*Error.*)$", re.M)
TIMED_OUT = (124, 137)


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
    log_path = logs / "5_2_route.log"
    log = read_text(log_path)
    total = int(last_count(DRC_TOTAL, log, log_path, "violation count"))
    if total != count:
        raise ReportError(f"{report} lists {count} violations, the router counted {total}")
    antenna = {kind: int(number) for number, kind in ANTENNA.findall(log)[-2:]}
    if set(antenna) != {"net", "pin"}:
        raise ReportError(f"no antenna check after routing in {log_path}")
    return count, antenna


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


def read_run(run):
    tree = read_text(run / "tree.txt").strip()
    elapsed, resident, status = read_run_time(run / "time.txt")
    if status in TIMED_OUT:
        raise ReportError(f"the flow timed out after {elapsed}, see {run / 'flow.log'}")
    if status != 0:
        errors = FLOW_ERROR.findall(read_text(run / "flow.log"))
        reason = errors[-1].strip() if errors else "no error line in the log"
        raise ReportError(f"the flow failed with status {status}: {reason}")
    bases = sorted(run.glob("reports/asap7/*/base"))
    if len(bases) != 1:
        raise ReportError(f"{run} holds {len(bases)} report folders, expected one")
    reports = bases[0]
    logs = run / "logs" / "asap7" / reports.parent.name / "base"
    drc, antenna = route_checks(reports, logs)
    figures, macros = design(reports / "layout" / "design.txt")
    return {"tree": tree, "elapsed": elapsed, "peak": resident / 1048576, "drc": drc,
            "antenna": antenna, "figures": figures, "macros": macros,
            "setup": timing(reports / "layout" / "setup_WC.txt"),
            "hold": timing(reports / "layout" / "hold_BC.txt"),
            "setup_fast": timing(reports / "layout" / "setup_BC.txt"),
            "hold_slow": timing(reports / "layout" / "hold_WC.txt")}


def slack_pair(check):
    return f"{check['wns']:+.1f}/{check['tns']:.1f}"


def print_run(name, run):
    figures = run["figures"]
    print(f"{name}, tree {run['tree']}")
    for label, check in (("setup at WC", run["setup"]), ("hold at BC", run["hold"]),
                         ("setup at BC", run["setup_fast"]), ("hold at WC", run["hold_slow"])):
        print(f"  {label}: WNS {check['wns']:+.1f} ps, TNS {check['tns']:.1f} ps, "
              f"{check['failing']} of {check['endpoints']} endpoints failing")
    print(f"  DRC violations {run['drc']}, antenna violations {run['antenna']['net']} nets "
          f"and {run['antenna']['pin']} pins")
    print(f"  die {figures['die_area']:.1f} um2, core {figures['core_area']:.1f} um2, "
          f"cells and macros {figures['design_area']:.1f} um2, utilization "
          f"{figures['utilization']:.1f} %")
    macros = ", ".join(f"{count} {macro}" for macro, count in sorted(run["macros"].items()))
    print(f"  cells {figures['cells']}, macros {macros or 'none'}")
    print(f"  run time {run['elapsed']}, peak memory {run['peak']:.1f} GiB")
    print("  worst setup endpoints at WC")
    for endpoint, slack in run["setup"]["worst"]:
        print(f"    {slack:+9.1f} ps  {endpoint}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", type=pathlib.Path, help="WORK_HOME of each run")
    args = parser.parse_args()

    results, failed = {}, []
    for run in args.runs:
        try:
            results[run.name] = read_run(run)
        except ReportError as error:
            failed.append((run.name, error))
            results[run.name] = None

    for name, run in results.items():
        if run:
            print_run(name, run)
            print()
    print(f"{'run':<18} {'tree':<8} {'cells':>7} {'setup WC ps':>16} {'hold BC ps':>14} "
          f"{'DRC':>4} {'antenna':>7} {'util %':>6} {'time':>8} {'GiB':>5}")
    for name, run in results.items():
        if not run:
            print(f"{name:<18} failed, see below")
            continue
        antenna = run["antenna"]["net"] + run["antenna"]["pin"]
        print(f"{name:<18} {run['tree'][:8]:<8} {run['figures']['cells']:>7} "
              f"{slack_pair(run['setup']):>16} {slack_pair(run['hold']):>14} {run['drc']:>4} "
              f"{antenna:>7} {run['figures']['utilization']:>6.1f} {run['elapsed']:>8} "
              f"{run['peak']:>5.1f}")
    for name, error in failed:
        print(f"pnr report: {name}: {error}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
