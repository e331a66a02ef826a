#!/usr/bin/env python3
"""Run the SymbiYosys proofs of formal/ and print one line per property."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
KNOWN_FAILING = FORMAL / "known_failing.txt"

TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2", "bitwuzla"]

# property, sby file, task, engine and kind, with the long proof first
PROPERTIES = [
    ("sched_resume", "dlp_sched.sby", "resume", "smtbmc yices", "prove"),
    ("sched_start", "dlp_sched.sby", "start", "smtbmc bitwuzla", "prove"),
    ("sched_start_product", "dlp_sched.sby", "start_product", "abc bmc3", "bmc"),
    ("sched_start_reach", "dlp_sched.sby", "start_cover", "smtbmc yices", "cover"),
    ("jobq_order", "dlp_jobq.sby", "order", "smtbmc yices", "prove"),
    ("jobq_once", "dlp_jobq.sby", "once", "smtbmc yices", "prove"),
    ("jobq_progress", "dlp_jobq.sby", "progress", "smtbmc yices", "prove"),
    ("jobq_progress_reach", "dlp_jobq.sby", "progress_cover", "smtbmc yices", "cover"),
    ("jobq_abort", "dlp_jobq.sby", "abort", "smtbmc yices", "prove"),
    ("jobq_abort_resolved", "dlp_jobq.sby", "abort_resolved", "smtbmc yices", "prove"),
    ("jobq_abort_window", "dlp_jobq.sby", "abort_window", "smtbmc bitwuzla", "prove"),
    ("jobq_dispatch", "dlp_jobq.sby", "dispatch", "smtbmc yices", "prove"),
    ("jobq_order_deep", "dlp_jobq.sby", "order_deep", "smtbmc yices", "prove"),
    ("jobq_once_deep", "dlp_jobq.sby", "once_deep", "smtbmc yices", "prove"),
    ("jobq_dispatch_deep", "dlp_jobq.sby", "dispatch_deep", "smtbmc yices", "prove"),
    ("enc_offer", "dlp_enc.sby", "offer", "smtbmc yices", "prove"),
    ("enc_offer_reach", "dlp_enc.sby", "offer_cover", "smtbmc yices", "cover"),
    ("enc_parity", "dlp_enc.sby", "parity", "smtbmc yices", "prove"),
    ("enc_copy_wait_reach", "dlp_enc.sby", "copy_cover", "smtbmc yices", "cover"),
    ("llrmem_frozen", "dlp_llrmem.sby", "frozen", "smtbmc bitwuzla", "prove"),
]

# a generous bound on one task, on top of the timeout in its .sby file
TASK_LIMIT = 1000

# The reduced base graphs have fewer rows than dlp_pkg::bg_rows returns, so the proofs read
# dlp_pkg with the row count taken from the reduced dlp_bg_pkg.
ROWS_LINE = "return bg ? LAYER_W'(42) : LAYER_W'(46);"
ROWS_REDUCED = "return bg ? LAYER_W'(dlp_bg_pkg::BG2_ROWS) : LAYER_W'(dlp_bg_pkg::BG1_ROWS);"


def sby_option(sby_text, task, tags, name):
    """Value of an option for a task, from lines 'name value' or 'tag: name value'."""
    value = None
    section = None
    for line in sby_text.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section != "[options]" or not line:
            continue
        match = re.match(r"^(?:(\S+):\s+)?(\S+)\s+(\S+)$", line)
        if match and match.group(2) == name:
            tag = match.group(1)
            if tag is None or tag == task or tag in tags:
                value = match.group(3)
    return value


def task_tags(sby_text, task):
    in_tasks = False
    for line in sby_text.splitlines():
        line = line.strip()
        if line.startswith("["):
            in_tasks = line == "[tasks]"
            continue
        if in_tasks and line:
            name, _, tags = line.partition(":")
            if name.strip() == task:
                return tags.split()
    raise SystemExit(f"formal: task {task} not found")


def read_known_failing():
    known = {}
    if KNOWN_FAILING.exists():
        for line in KNOWN_FAILING.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def run_task(build, prop):
    name, sby_file, task, engine, kind = prop
    sby_path = FORMAL / sby_file
    workdir = build / name
    log = build / f"{name}.log"
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(["sby", "-f", "-d", str(workdir), str(sby_path), task],
                                stdout=out, stderr=subprocess.STDOUT, cwd=FORMAL,
                                start_new_session=True)
        try:
            proc.wait(timeout=TASK_LIMIT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
    elapsed = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    return status, elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="comma-separated property names")
    args = parser.parse_args()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"formal: missing tool {', '.join(missing)}, no proof was run")
        return 1

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    package = (ROOT / "rtl" / "pkg" / "dlp_pkg.sv").read_text()
    if package.count(ROWS_LINE) != 1:
        print("formal: the row count of dlp_pkg::bg_rows was not found, no proof was run")
        return 1
    (build / "dlp_pkg.sv").write_text(package.replace(ROWS_LINE, ROWS_REDUCED))

    os.environ["DLP_ROOT"] = str(ROOT)
    os.environ["DLP_FV_BUILD"] = str(build)

    selected = [prop for prop in PROPERTIES
                if not args.only or prop[0] in args.only.split(",")]
    if not selected:
        print(f"formal: no property matches {args.only}")
        return 1
    known = read_known_failing()

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda prop: run_task(build, prop), selected))

    passed = failed = known_failed = 0
    for prop, (status, elapsed) in zip(selected, results):
        name, sby_file, task, engine, kind = prop
        sby_text = (FORMAL / sby_file).read_text()
        tags = task_tags(sby_text, task)
        depth = sby_option(sby_text, task, tags, "depth")
        if kind == "prove":
            scope = f"unbounded, k-induction depth {depth}"
        elif kind == "bmc":
            scope = f"bounded, depth {depth}"
        else:
            scope = f"cover, depth {depth}"
        if name in known:
            # a listed property that fails, or whose induction does not close, stays a known failure
            if status in ("FAIL", "UNKNOWN"):
                verdict = f"KNOWN {status}"
                known_failed += 1
            else:
                verdict = f"{status}, listed in formal/known_failing.txt"
                failed += 1
        elif status == "PASS":
            verdict = "PASS"
            passed += 1
        else:
            verdict = status
            failed += 1
        print(f"formal: {name:22s} {engine:15s} {scope:32s} {verdict:10s} {elapsed:6.0f} s")
        if verdict not in ("PASS", "KNOWN FAIL", "KNOWN UNKNOWN"):
            print(f"formal:   see {build / name}/logfile.txt")

    print(f"formal: {passed} passed, {failed} failed, {known_failed} known failing")
    checks = build.parent / "checks"
    checks.mkdir(parents=True, exist_ok=True)
    (checks / "formal.txt").write_text(f"{passed} {failed} {known_failed} 0\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
