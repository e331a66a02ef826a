#!/usr/bin/env python3
"""Run the lint, elab and test checks and count them for .ci/run."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import xml.etree.ElementTree as ET

ROOT = pathlib.Path(__file__).resolve().parent.parent
# make passes a BUILD given on its command line down in the environment
BUILD = ROOT / os.environ.get("BUILD", "build")
WAIVERS = ROOT / "rtl" / "lint" / "waivers.vlt"
KNOWN_FAILING = ROOT / "dv" / "known_failing.txt"
TOP_LIST = ROOT / "rtl" / "dlp_top.f"
ELAB_SCRIPT = ROOT / "syn" / "elab.tcl"

# yosys log lines that fail elaboration
ELAB_FAULTS = re.compile(
    r"latch inferred|multiple conflicting drivers|is used but has no driver|logic loop"
    r"|found and reported [1-9]\d* problems|^error|^ERROR", re.I)

# a bench that reports a failure but still exits with 0 has failed all the same
FAILURE_TEXT = re.compile(r"^\s*FAIL(ED)?\b|%Error|%Fatal|Assertion failed", re.M)

ALL_X = re.compile(r"^\d+'x+$")


def undriven_wires(rtlil):
    """Wires that slang tied to x, seen as $buf cells with an all-x input."""
    found = []
    cell_type = None
    source = None
    for line in rtlil.read_text(errors="replace").splitlines():
        words = line.split()
        if words[:1] == ["cell"]:
            cell_type, source = words[1], None
        elif words[:1] == ["end"]:
            cell_type = None
        elif cell_type == "$buf" and words[:2] == ["connect", "\\A"]:
            source = words[2]
        elif cell_type == "$buf" and words[:2] == ["connect", "\\Y"] and source \
                and ALL_X.match(source):
            found.append(words[2])
    return found


class Tally:
    def __init__(self, stage):
        self.stage = stage
        self.passed = 0
        self.failed = 0
        self.known = 0
        self.skipped = 0

    def record(self, name, ok, note=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print(f"{'PASS' if ok else 'FAIL'} {self.stage} {name}{' ' + note if note else ''}",
              flush=True)

    def record_known(self, name, reason):
        self.known += 1
        print(f"KNOWN {self.stage} {name} ({reason})", flush=True)

    def record_skip(self, name, reason):
        self.skipped += 1
        print(f"SKIP {self.stage} {name} ({reason})", flush=True)

    def finish(self):
        line = f"{self.stage}: {self.passed} passed, {self.failed} failed"
        if self.known:
            line += f", {self.known} known failures"
        if self.skipped:
            line += f", {self.skipped} skipped"
        print(line, flush=True)
        out = BUILD / "checks"
        out.mkdir(parents=True, exist_ok=True)
        (out / f"{self.stage}.txt").write_text(
            f"{self.passed} {self.failed} {self.known} {self.skipped}\n")
        return 1 if self.failed else 0


def run(cmd, log, env=None, timeout=None):
    """Run a command with output to a log file; a time-out counts as a failure."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        try:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    env=env, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\ntime-out after {timeout} s\n")
            return False
        except FileNotFoundError as error:
            handle.write(f"\n{error}\n")
            return False
    return result.returncode == 0


def tail(log, lines=15):
    text = log.read_text(errors="replace").splitlines()
    for line in text[-lines:]:
        print(f"    {line}")


def list_tops(flist):
    """Top modules of a file list, as slang finds them."""
    result = subprocess.run(["slang", "-f", str(flist.relative_to(ROOT))], cwd=ROOT,
                            capture_output=True, text=True)
    tops = []
    collecting = False
    for line in result.stdout.splitlines():
        if line.startswith("Top level design units:"):
            collecting = True
        elif collecting and line.startswith("    "):
            # a checker that is left unbound in a unit list is not a design top
            if not line.strip().endswith("_chk"):
                tops.append(line.strip())
        else:
            collecting = False
    return tops


def builds():
    """The shipped top, or the tops of every unit list while the top is missing."""
    if TOP_LIST.exists():
        return [(TOP_LIST, "dlp_top")]
    found = []
    for flist in sorted((ROOT / "rtl").glob("*/*.f")):
        tops = list_tops(flist)
        if not tops:
            print(f"    {flist.relative_to(ROOT)} has no top module, not checked")
        found.extend((flist, top) for top in tops)
    return found


def stage_lint(_args):
    tally = Tally("lint")
    targets = builds()
    if not targets:
        tally.record("rtl", False, "no file list with a top module found")
    for flist, top in targets:
        rel = flist.relative_to(ROOT)
        log = BUILD / "lint" / f"{top}.verilator.log"
        ok = run(["verilator", "--lint-only", "-Wall", str(WAIVERS.relative_to(ROOT)),
                  "-f", str(rel), "--top-module", top], log)
        tally.record(f"verilator {top}", ok)
        if not ok:
            tail(log)
        log = BUILD / "lint" / f"{top}.slang.log"
        ok = run(["slang", "-q", "-Werror", "-f", str(rel), "--top", top], log)
        tally.record(f"slang {top}", ok)
        if not ok:
            tail(log)
    return tally.finish()


def stage_elab(_args):
    tally = Tally("elab")
    targets = builds()
    if not targets:
        tally.record("rtl", False, "no file list with a top module found")
    for flist, top in targets:
        log = BUILD / "elab" / f"{top}.log"
        rtlil = BUILD / "elab" / f"{top}.il"
        rtlil.unlink(missing_ok=True)
        env = dict(os.environ, DLP_ELAB_LIST=str(flist.relative_to(ROOT)), DLP_ELAB_TOP=top,
                   DLP_ELAB_RTLIL=str(rtlil))
        ok = run(["yosys", "-c", str(ELAB_SCRIPT.relative_to(ROOT))], log, env=env)
        faults = []
        if log.exists():
            faults = [line for line in log.read_text(errors="replace").splitlines()
                      if ELAB_FAULTS.search(line.strip())]
        if rtlil.exists():
            faults += [f"undriven: {wire}" for wire in undriven_wires(rtlil)]
        elif ok:
            faults.append("no netlist written")
        if not ok and not faults:
            faults = ["yosys did not finish"]
        tally.record(top, ok and not faults)
        for line in faults[:20]:
            print(f"    {line.strip()}")
    return tally.finish()


def known_failing():
    known = {}
    if KNOWN_FAILING.exists():
        for line in KNOWN_FAILING.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip() or "no reason given"
    return known


def bench_ok(cmd, log, timeout):
    ok = run(cmd, log, timeout=timeout)
    if ok and FAILURE_TEXT.search(log.read_text(errors="replace")):
        print(f"    {log.relative_to(ROOT)} reports a failure although the bench exited with 0")
        return False
    return ok


def check(tally, known, name, ok, log=None):
    if not ok and name in known:
        tally.record_known(name, known[name])
    else:
        tally.record(name, ok, f"(log {log.relative_to(ROOT)})" if log and not ok else "")
        if ok and name in known:
            print(f"    {name} is listed as known failing but passed")
        if not ok and log:
            tail(log)


def pytest_results():
    """Outcomes of the model tests as (kind, name, ok, log) rows, kind check or skip."""
    log = BUILD / "test" / "pytest.log"
    report = BUILD / "test" / "pytest.xml"
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    report.unlink(missing_ok=True)
    ok = run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
              f"--junitxml={report}", "dv/model/tests"], log, env=env, timeout=1200)
    if not report.exists():
        return [("check", "pytest", False, log)]
    rows = []
    for case in ET.parse(report).iter("testcase"):
        module = case.get("classname", "").split(".")[-1]
        name = f"{module}::{case.get('name')}"
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped")
        if skipped is not None:
            # a skip is neither a pass nor a failure, so it is listed with its reason
            rows.append(("skip", name, skipped.get("message", "no reason given"), None))
            continue
        rows.append(("check", name, not failed, log if failed else None))
    if not rows or (not ok and not any(kind == "check" and not passed
                                       for kind, _, passed, _ in rows)):
        rows.append(("check", "pytest", False, log))
    return rows


def apply_rows(tally, known, rows):
    for kind, name, value, log in rows:
        if kind == "skip":
            tally.record_skip(name, value)
        else:
            check(tally, known, name, value, log)


def run_pytest(tally, known):
    apply_rows(tally, known, pytest_results())


def default_jobs():
    return len(os.sched_getaffinity(0))


def memory_builds():
    """Model builds that fit in the free memory, at about 1.5 GB for the top level."""
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return max(1, int(line.split()[1]) // 1_500_000)
    return 1


def stage_test(args):
    tally = Tally("test")
    known = known_failing()
    units = args.units.split()
    tb_tests = args.tb_tests.split()
    make = [os.environ.get("MAKE", "make"), "--no-print-directory"]
    seed = args.seed or "1"

    if args.test:
        if args.test == "pytest":
            run_pytest(tally, known)
        elif args.test in units:
            log = BUILD / "test" / f"{args.test}.log"
            check(tally, known, args.test,
                  bench_ok(make + [args.test, f"SEED={seed}"], log, args.timeout), log)
        else:
            if tb_tests and args.test not in tb_tests:
                print(f"    {args.test} is not a registered top-level test")
            log = BUILD / "test" / f"tb-{args.test}-{seed}.log"
            ok = bool(tb_tests) and bench_ok(make + [f"tb-test-{args.test}", f"SEED={seed}"],
                                             log, args.timeout)
            check(tally, known, args.test, ok, log)
        return tally.finish()

    # Every check runs as one job of a pool as wide as the machine, and each keeps its own log.
    # The top-level binary is built once before its tests start, because parallel makes of
    # one target would build it over each other. The top-level build and the unit benches,
    # which build their own models, can be held to fewer at a time than the pool.
    jobs = max(1, args.jobs or default_jobs())
    build_limit = max(1, min(jobs, args.build_jobs or memory_builds()))
    print(f"    {jobs} parallel jobs, at most {build_limit} of them building", flush=True)

    def bench_job(name, target, log):
        return [("check", name, bench_ok(make + [target, f"SEED={seed}"], log, args.timeout), log)]

    def tb_build_job():
        log = BUILD / "test" / "tb-build.log"
        return run(make + ["tb-build"], log, timeout=args.timeout), log

    build_queue = (["tb-build"] if tb_tests else []) + units
    kinds = {}

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:

        def start_builds():
            while build_queue and sum(kind == "build" for kind in kinds.values()) < build_limit:
                name = build_queue.pop(0)
                if name == "tb-build":
                    kinds[pool.submit(tb_build_job)] = "build"
                else:
                    kinds[pool.submit(bench_job, name, name,
                                      BUILD / "test" / f"{name}.log")] = "build"

        start_builds()
        kinds[pool.submit(pytest_results)] = "check"
        while kinds:
            done, _ = concurrent.futures.wait(
                kinds, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kinds.pop(future)
                result = future.result()
                if not isinstance(result, tuple):
                    apply_rows(tally, known, result)
                    continue
                built, build_log = result
                for test in tb_tests:
                    log = BUILD / "test" / f"tb-{test}-{seed}.log"
                    if built:
                        kinds[pool.submit(bench_job, test, f"tb-test-{test}", log)] = "check"
                    else:
                        # without a binary no top-level test can run, and each counts as failed
                        check(tally, known, test, False, build_log)
            start_builds()
    return tally.finish()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("stage", choices=("lint", "elab", "test"))
    parser.add_argument("--units", default="")
    parser.add_argument("--tb-tests", default="")
    parser.add_argument("--test", default="")
    parser.add_argument("--seed", default="")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("CHECK_JOBS", "0")),
                        help="parallel checks, the number of usable cores when 0")
    parser.add_argument("--build-jobs", type=int,
                        default=int(os.environ.get("CHECK_BUILD_JOBS", "0")),
                        help="checks that build a model at the same time, as many as the "
                        "free memory holds when 0")
    args = parser.parse_args()
    stages = {"lint": stage_lint, "elab": stage_elab, "test": stage_test}
    sys.exit(stages[args.stage](args))


if __name__ == "__main__":
    main()
