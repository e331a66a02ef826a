#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import os
import re
import sys
import time
import xml.etree.ElementTree as ET

from checks_common import (BUILD, ROOT, Stage, bench_passed, cores, free_memory_gb,
                           known_failing, run, tail)

TOP_LIST = "rtl/dlp_top.f"
TOP = "dlp_top"
# the RAM-macro build of synthesis, linted with the register-file models of syn/sim and
# elaborated with the macro cells of the flow's liberty files as black boxes
MACROS = f"{TOP}_macros"
MACRO_LIST = "syn/sim/macro_top.f"

# yosys log lines that fail elaboration
ELAB_FAULTS = re.compile(
    r"latch inferred|multiple conflicting drivers|is used but has no driver|logic loop"
    r"|found and reported [1-9]\d* problems|^error", re.I)
ALL_X = re.compile(r"^\d+'x+$")


def read_netlist(rtlil):
    """Wires that slang tied to x, seen as $buf cells with an all-x input, and the instances of
    every black-box module by type."""
    found = []
    boxes, types = set(), collections.Counter()
    cell = source = None
    blackbox = False
    for line in rtlil.read_text(errors="replace").splitlines():
        words = line.split()
        if words[:1] == ["module"] and blackbox:
            boxes.add(words[1])
        blackbox = (words[:2] == ["attribute", "\\blackbox"]
                    or (blackbox and words[:1] == ["attribute"]))
        if words[:1] == ["cell"]:
            cell, source = words[1], None
            types[cell] += 1
        elif words[:1] == ["end"]:
            cell = None
        elif cell == "$buf" and words[:2] == ["connect", "\\A"]:
            source = words[2]
        elif cell == "$buf" and words[:2] == ["connect", "\\Y"] and source and ALL_X.match(source):
            found.append(words[2])
    return found, {name.lstrip("\\"): types[name] for name in sorted(boxes) if types[name]}


def macro_settings():
    """Defines and macro models of the macro build, from its file list; the models are read as
    black boxes, as synthesis reads the macros' liberty files."""
    defines, models = [], []
    for line in (ROOT / MACRO_LIST).read_text().split():
        if line.startswith("+define+"):
            defines += ["-D", line[len("+define+"):]]
        elif line.endswith(".sv"):
            models.append(line)
    return {"DLP_ELAB_DEFINES": " ".join(defines), "DLP_ELAB_LIBS": " ".join(models)}


def stage_lint(_args):
    stage = Stage("lint")
    for build, file_list in {TOP: TOP_LIST, MACROS: MACRO_LIST}.items():
        commands = {
            "verilator": ["verilator", "--lint-only", "-Wall", "rtl/lint/waivers.vlt", "-f",
                          file_list, "--top-module", TOP],
            "slang": ["slang", "-q", "-Werror", "-f", file_list, "--top", TOP],
        }
        for tool, command in commands.items():
            log = BUILD / "lint" / f"{build}.{tool}.log"
            stage.record(f"{tool} {build}", run(command, log), log)
    return stage.finish()


def elab(stage, build, settings):
    log = BUILD / "elab" / f"{build}.log"
    rtlil = BUILD / "elab" / f"{build}.il"
    rtlil.unlink(missing_ok=True)
    env = dict(os.environ, DLP_ELAB_LIST=TOP_LIST, DLP_ELAB_TOP=TOP, DLP_ELAB_RTLIL=str(rtlil),
               **settings)
    ok = run(["yosys", "-c", "syn/elab.tcl"], log, env)
    faults, boxes = [], {}
    if log.exists():
        faults = [line.strip() for line in log.read_text(errors="replace").splitlines()
                  if ELAB_FAULTS.search(line.strip())]
    if rtlil.exists():
        undriven, boxes = read_netlist(rtlil)
        faults += [f"undriven: {wire}" for wire in undriven]
    elif ok:
        faults.append("no netlist written")
    if not ok and not faults:
        tail(log)
        faults.append("yosys did not finish")
    stage.record(build, ok and not faults)
    if boxes:
        print("    black boxes: " + ", ".join(f"{count} {name}" for name, count in boxes.items()))
    for line in faults[:20]:
        print(f"    {line}")


def stage_elab(_args):
    stage = Stage("elab")
    elab(stage, TOP, {})

    elab(stage, MACROS, macro_settings())
    return stage.finish()


def pytest_results(stage, logs):
    log = logs / "pytest.log"
    report = logs / "pytest.xml"
    report.unlink(missing_ok=True)
    ok = run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
              f"--junitxml={report}", "dv/model/tests"], log,
             dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model")))
    cases = list(ET.parse(report).iter("testcase")) if report.exists() else []
    failed = 0
    for case in cases:
        name = f"{case.get('classname', '').split('.')[-1]}::{case.get('name')}"
        skipped = case.find("skipped")
        if skipped is not None:
            stage.skip(name, skipped.get("message", "no reason given"))
            continue
        passed = case.find("failure") is None and case.find("error") is None
        failed += not passed
        stage.record(name, passed, None if passed else log)
    # a pytest that fails outside every case, or reports none, is a failure of its own
    if not cases or (not ok and not failed):
        stage.record("pytest", False, log)


def run_tests(stage, args, make, logs, environment=lambda label: None):
    """Every check of make test over the usable cores, or the one named by --test. Returns the
    labels of the runs that passed, a top-level test labelled tb-<test>, and one of --tb-seeds
    labelled tb-<test>_s<seed>."""
    units = args.units.split()
    tb_tests = args.tb_tests.split()
    seed = f"SEED={args.seed or 1}"
    tb_jobs = f"TB_JOBS={os.environ.get('TB_JOBS') or cores()}"
    passed = []

    def bench(name, label, goals, seed=seed):
        log = logs / f"{label}.log"
        begin = time.monotonic()
        ok = bench_passed(make + goals + [seed], log, environment(label))
        stage.record(name, ok, log, f"({time.monotonic() - begin:.0f} s)")
        if ok:
            passed.append(label)

    if args.test == "pytest":
        pytest_results(stage, logs)
    elif args.test in units:
        bench(args.test, args.test, [args.test])
    elif args.test:
        if args.test not in tb_tests:
            print(f"    {args.test} is not a registered top-level test")
        bench(args.test, f"tb-{args.test}", [tb_jobs, f"tb-test-{args.test}"])
    if args.test:
        return passed

    # (check name, test, seed) of every top-level run, the further seeds of --tb-seeds after the rest
    runs_of = [(test, test, args.seed or "1") for test in tb_tests]
    for entry in args.tb_seeds.split():
        test, _, extra = entry.partition(":")
        if test not in tb_tests or not extra.isdigit():
            print(f"    {entry} in --tb-seeds is not <registered test>:<seed>")
            stage.record(entry, False)
        elif extra != (args.seed or "1"):
            runs_of.append((f"{test}_s{extra}", test, extra))

    # The top-level build goes first because its tests wait for it, and the vectors are made
    # while it compiles. Builds are held to what the free memory takes at 1.5 GB each.
    slots = max(1, min(cores(), int(free_memory_gb() / 1.5)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots) as builds, \
            concurrent.futures.ThreadPoolExecutor(max_workers=cores()) as runs:
        if tb_tests:
            top = builds.submit(timed, run, make + [tb_jobs, "tb-build"],
                                logs / "tb-build.log", environment("tb-build"))
        # verilator joins the jobserver of this make, so a bench shares its four jobs between
        # its models and vectors
        others = [builds.submit(bench, unit, unit, ["-j4", unit]) for unit in units]
        others.append(runs.submit(pytest_results, stage, logs))
        vectors = {runs.submit(run, make + [f"tb-vectors-{test}", f"SEED={run_seed}"],
                               logs / f"vectors-{name}.log"): (name, test, run_seed)
                   for name, test, run_seed in runs_of}
        for future in concurrent.futures.as_completed(vectors):
            name, test, run_seed = vectors[future]
            # a test whose vectors failed runs all the same, so that make reports why
            if top.result()[0]:
                others.append(runs.submit(bench, name, f"tb-{name}", [f"tb-test-{test}"],
                                          f"SEED={run_seed}"))
            else:
                stage.record(name, False, logs / "tb-build.log")
    # an exception in a check ends the stage here rather than losing the check
    for future in others:
        future.result()
    if tb_tests:
        print(f"    top-level build {'passed' if top.result()[0] else 'failed'} "
              f"in {top.result()[1]:.0f} s", flush=True)
    return passed


def timed(function, *arguments):
    begin = time.monotonic()
    return function(*arguments), time.monotonic() - begin


def stage_test(args):
    stage = Stage("test", known_failing())
    run_tests(stage, args, ["make", "--no-print-directory"], BUILD / "test")
    return stage.finish()


def arguments(extra=()):
    parser = argparse.ArgumentParser()
    for name in extra:
        parser.add_argument(name)
    parser.add_argument("--units", default="")
    parser.add_argument("--tb-tests", default="")
    parser.add_argument("--tb-seeds", default="")
    parser.add_argument("--test", default="")
    parser.add_argument("--seed", default="")
    return parser.parse_args()


if __name__ == "__main__":
    arguments_given = arguments(["stage"])
    stages = {"lint": stage_lint, "elab": stage_elab, "test": stage_test}
    sys.exit(stages[arguments_given.stage](arguments_given))
