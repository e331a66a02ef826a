#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over every unit bench and top-level test."""

import argparse
import concurrent.futures
import fcntl
import fnmatch
import os
import pathlib
import re
import shutil
import stat
import subprocess
import sys
import tarfile
import tempfile
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_checks  # noqa: E402

BUILD = ROOT / os.environ.get("BUILD", "build")
WORK = BUILD / "coverage"
TREE = WORK / "tree"
DATA = WORK / "data"
LOGS = WORK / "logs"
BIN = WORK / "bin"
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_SOURCE = "dv/tb/dlp_tb_cover.sv"
TOP_LIST = "rtl/dlp_top.f"
SNAPSHOT_PATHS = ("rtl", "dv", "scripts", "syn", "Makefile")
TARGET = 90.0

BRANCH_ARMS = {"if", "elsif", "else", "case"}
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

STUB = """#!/bin/sh
# coverage build: every run writes its own data file and names it in the run's list
run="${DLP_COV_RUN:-run}"
data="${DLP_COV_DATA:?}/${run}.$(basename "$0").$$.dat"
echo "$data" >> "${DLP_COV_DATA}/${run}.expected"
exec "$0.cov" "$@" "+verilator+coverage+file+$data"
"""
STUB_MARK = "# coverage build:"


# tree snapshot

def snapshot_files(rev):
    """Files of the snapshot as a relative path to bytes map."""
    files = {}
    if rev:
        archive = subprocess.run(["git", "archive", "--format=tar", rev, *SNAPSHOT_PATHS],
                                 cwd=ROOT, capture_output=True)
        if archive.returncode != 0:
            sys.exit(f"coverage: git archive {rev} failed: {archive.stderr.decode().strip()}")
        with tempfile.TemporaryFile() as handle:
            handle.write(archive.stdout)
            handle.seek(0)
            with tarfile.open(fileobj=handle) as tar:
                for member in tar.getmembers():
                    if member.isfile():
                        files[member.name] = (tar.extractfile(member).read(), member.mode)
        return files
    listing = subprocess.run(["git", "ls-files", "-co", "--exclude-standard", "-z", "--",
                              *SNAPSHOT_PATHS], cwd=ROOT, capture_output=True, check=True)
    for name in listing.stdout.decode().split("\0"):
        path = ROOT / name
        if name and path.is_file():
            files[name] = (path.read_bytes(), path.stat().st_mode)
    return files


def sync_tree(rev):
    """Bring the private tree to the snapshot, touching only files whose content changed."""
    files = snapshot_files(rev)
    TREE.mkdir(parents=True, exist_ok=True)
    changed = 0
    for name, (content, mode) in files.items():
        target = TREE / name
        if target.is_file() and target.read_bytes() == content:
            continue
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_bytes(content)
        target.chmod(mode & 0o777)
        changed += 1
    for top in SNAPSHOT_PATHS:
        base = TREE / top
        if not base.is_dir():
            continue
        for path in base.rglob("*"):
            if path.is_file() and str(path.relative_to(TREE)) not in files:
                path.unlink()
    return len(files), changed


# verilator wrapper, placed first on PATH inside the runs

def option_value(args, names, fallback=None):
    for i, arg in enumerate(args):
        if arg in names and i + 1 < len(args):
            return args[i + 1]
    return fallback


def build_slots():
    return max(1, int(os.environ.get("COVERAGE_BUILDS", "0")) or run_checks.default_jobs() // 4)


def build_slot():
    """Hold one of COVERAGE_BUILDS lock files, so only that many C++ builds run at once."""
    slots = build_slots()
    while True:
        for slot in range(slots):
            handle = open(WORK / f"build{slot}.lock", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except BlockingIOError:
                handle.close()
        time.sleep(1)


def cmd_verilator(argv):
    real = os.environ["DLP_COV_VERILATOR"]
    if "--lint-only" in argv or not {"--binary", "--exe"} & set(argv):
        os.execv(real, [real, *argv])
    args = list(argv)
    # the unit lists carry their own -j, which the build slot replaces with TB_JOBS
    jobs = os.environ.get("TB_JOBS")
    if jobs:
        for i, arg in enumerate(args[:-1]):
            if arg == "-j":
                args[i + 1] = jobs
    mdir = pathlib.Path(option_value(args, ("-Mdir", "--Mdir"), "obj_dir"))
    top = option_value(args, ("--top-module", "--top"), "")
    binary = mdir / option_value(args, ("-o",), f"V{top}")
    if binary.is_file() and binary.read_bytes()[:200].decode(errors="replace").find(STUB_MARK) > 0:
        binary.unlink()
    with build_slot():
        status = subprocess.run([real, *args, *COVERAGE_FLAGS]).returncode
    if status != 0:
        sys.exit(status)
    if not binary.is_file():
        sys.exit(f"coverage: verilator finished but {binary} is missing")
    binary.replace(binary.with_name(binary.name + ".cov"))
    binary.write_text(STUB)
    binary.chmod(binary.stat().st_mode | stat.S_IXUSR | stat.S_IXGRP | stat.S_IXOTH)
    sys.exit(0)


def install_wrapper():
    real = shutil.which("verilator")
    if real is None:
        sys.exit("coverage: verilator is not on PATH")
    if shutil.which("verilator_coverage") is None:
        sys.exit("coverage: verilator_coverage is not on PATH")
    BIN.mkdir(parents=True, exist_ok=True)
    wrapper = BIN / "verilator"
    wrapper.write_text(f'#!/bin/sh\nexec {sys.executable} {pathlib.Path(__file__).resolve()} '
                       f'verilator "$@"\n')
    wrapper.chmod(0o755)
    os.environ["DLP_COV_VERILATOR"] = str(pathlib.Path(real).resolve())
    os.environ["PATH"] = f"{BIN}:{os.environ['PATH']}"
    os.environ["DLP_COV_DATA"] = str(DATA)


# runs

def test_lists():
    """UNIT_TESTS and TB_TESTS as the snapshot's makefiles register them."""
    lists = BIN / "lists.mk"
    lists.write_text("coverage-lists:\n\t@echo $(UNIT_TESTS)\n\t@echo $(TB_TESTS)\n")
    result = subprocess.run(["make", "-C", str(TREE), "--no-print-directory", "-f", "Makefile",
                             "-f", str(lists), "coverage-lists"], capture_output=True, text=True)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or len(lines) != 2:
        sys.exit(f"coverage: cannot read the test lists of the snapshot\n{result.stderr}")
    return lines[0].split(), lines[1].split()


def run_all(args):
    """Every unit bench and top-level test of make test, built with coverage, as passed, failed
    and known-failing counts."""
    tally = run_checks.Tally("coverage")
    run_checks.KNOWN_FAILING = TREE / "dv" / "known_failing.txt"
    known = run_checks.known_failing()
    make = ["make", "-C", str(TREE), "--no-print-directory"]
    seed = args.seed or "1"
    jobs = max(1, args.jobs or run_checks.default_jobs())
    units, tb_tests = test_lists()
    missing = []
    print(f"    {jobs} parallel runs, {build_slots()} C++ build(s) at a time "
          f"with {os.environ.get('TB_JOBS', 'their own')} jobs", flush=True)

    # a top-level test keeps its own name for the known failures and gets a prefix for its data
    def launch(name, label, target):
        log = LOGS / f"{label}.log"
        cmd = ["env", f"DLP_COV_RUN={label}", *make, target, f"SEED={seed}"]
        if os.environ.get("TB_JOBS"):
            cmd.append(f"TB_JOBS={os.environ['TB_JOBS']}")
        return name, label, run_checks.bench_ok(cmd, log, args.timeout), log

    def tb_build():
        log = LOGS / "tb-build.log"
        cmd = ["env", "DLP_COV_RUN=tb-build", *make, "tb-build"]
        if os.environ.get("TB_JOBS"):
            cmd.append(f"TB_JOBS={os.environ['TB_JOBS']}")
        return run_checks.run(cmd, log, timeout=args.timeout), log

    def settle(name, label, ok, log):
        if ok:
            expected_data(label, missing)
        run_checks.check(tally, known, name, ok, log)

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        # the top-level build is the longest and gates most runs, so it takes the first build slot
        build = pool.submit(tb_build) if tb_tests else None
        pending = {build} if build is not None else set()
        for unit in units:
            time.sleep(0.5)
            pending.add(pool.submit(launch, unit, unit, unit))
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                if future is not build:
                    settle(*future.result())
                    continue
                built, build_log = future.result()
                for test in tb_tests:
                    if built:
                        pending.add(pool.submit(launch, test, f"tb-{test}", f"tb-test-{test}"))
                    else:
                        run_checks.check(tally, known, test, False, build_log)
    for label, reason in missing:
        print(f"    {label}: {reason}")
    print(f"coverage runs: {tally.passed} passed, {tally.failed} failed"
          + (f", {tally.known} known failures" if tally.known else ""), flush=True)
    return tally.passed, tally.failed + len(missing), tally.known


def expected_data(label, missing):
    """Data files a run announced; a run that announced none or lost one is recorded in missing."""
    listing = DATA / f"{label}.expected"
    if not listing.exists():
        missing.append((label, "no coverage data file was announced, so no covered binary ran"))
        return []
    found = []
    for line in listing.read_text().split():
        path = pathlib.Path(line)
        if path.is_file() and path.stat().st_size > 0:
            found.append(path)
        else:
            missing.append((label, f"coverage data {path.name} is missing"))
    return found


# coverage data

def parse_key(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def read_data(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        match = pattern.match(line)
        if match is None:
            sys.exit(f"coverage: {path}: cannot parse '{line[:80]}'")
        points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def expand_lines(spec, line):
    """Source lines of a point from its S field, or its own line."""
    result = set()
    for part in (spec or "").split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            result.update(range(int(low), int(high) + 1))
        elif part:
            result.add(int(part))
    return result or {line}


def sources():
    """The measured tree, whose line numbers the data carry."""
    return TREE if (TREE / TOP_LIST).exists() else ROOT


def list_files(flist, seen=None):
    """Files of a Verilator file list, following nested -f."""
    seen = seen if seen is not None else []
    path = sources() / flist
    if not path.exists():
        sys.exit(f"coverage: file list {flist} is missing")
    words = path.read_text().split()
    i = 0
    while i < len(words):
        word = words[i]
        if word in ("-f", "-F") and i + 1 < len(words):
            list_files(words[i + 1], seen)
            i += 2
            continue
        if word.endswith((".sv", ".v", ".svh")) and word not in seen:
            seen.append(word)
        i += 1
    return seen


class Exclusion:
    def __init__(self, number, pattern, selector, reason):
        self.number = number
        self.pattern = pattern
        # a trailing arm name narrows the lines to that arm of their branch points
        match = re.fullmatch(r"(.*\S)\s+(if|elsif|else|case|cond_then|cond_else)", selector)
        self.arm = match.group(2) if match else None
        self.selector = match.group(1) if match else selector
        self.reason = reason
        self.used = False
        self.ran = []

    def file_matches(self, name):
        return fnmatch.fnmatch(name, self.pattern)

    def lines(self, source):
        """Excluded line numbers of one file, or None for the whole file."""
        if self.selector == "*":
            return None
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", self.selector)
        if match:
            low = int(match.group(1))
            return set(range(low, int(match.group(2) or low) + 1))
        match = re.fullmatch(r"/(.+?)/(?:\.\./(.+)/)?", self.selector)
        if not match:
            sys.exit(f"coverage: exclusion {self.number}: cannot read selector '{self.selector}'")
        first, last = re.compile(match.group(1)), match.group(2) and re.compile(match.group(2))
        chosen = set()
        number = 0
        while number < len(source):
            if first.search(source[number]):
                if last is None:
                    chosen.add(number + 1)
                else:
                    # a start without its end selects nothing
                    stop = number
                    while stop < len(source) and not last.search(source[stop]):
                        stop += 1
                    if stop < len(source):
                        chosen.update(range(number + 1, stop + 2))
                        number = stop
            number += 1
        return chosen


def read_exclusions():
    path = sources() / EXCLUSIONS
    if not path.exists():
        sys.exit(f"coverage: {EXCLUSIONS} is missing")
    result = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"coverage: {EXCLUSIONS} line {number}: expected 'file | lines | reason'")
        result.append(Exclusion(number, *fields))
    return result


class FileResult:
    def __init__(self, name):
        self.name = name
        self.lines = {}
        self.branches = {}
        self.arm_lines = {}
        self.excluded_lines = set()
        self.excluded_arms = set()
        self.whole = None

    def counts(self):
        lines = {k: v for k, v in self.lines.items() if k not in self.excluded_lines}
        branches = {k: v for k, v in self.branches.items()
                    if k[0] not in self.excluded_lines and k not in self.excluded_arms}
        return (sum(1 for v in lines.values() if v), len(lines),
                sum(1 for v in branches.values() if v), len(branches))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def analyse(points, rtl_files, exclusions):
    files = {name: FileResult(name) for name in rtl_files}
    cover = {}
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "covergroup" or (kind == "user" and name == COVER_SOURCE):
            if name == COVER_SOURCE:
                label = fields.get("h", "").split(".", 1)[-1] if kind == "user" else fields["h"]
                cover[label] = cover.get(label, 0) + count
            continue
        if name not in files or kind not in ("line", "branch"):
            continue
        result = files[name]
        line = int(fields.get("l", "0"))
        arm = fields.get("o", "")
        if kind == "branch" or arm in BRANCH_ARMS:
            key = (line, fields.get("n", ""), arm)
            result.branches[key] = result.branches.get(key, 0) + count
            result.arm_lines.setdefault(key, set()).update(expand_lines(fields.get("S"), line))
        for covered in expand_lines(fields.get("S"), line):
            result.lines[covered] = result.lines.get(covered, 0) + count
    for result in files.values():
        source_path = sources() / result.name
        source = source_path.read_text(errors="replace").splitlines() if source_path.exists() else []
        for exclusion in exclusions:
            if not exclusion.file_matches(result.name):
                continue
            chosen = exclusion.lines(source)
            if chosen is None:
                result.whole = exclusion
                exclusion.used = True
                continue
            if exclusion.arm is not None:
                arms = {k for k in result.branches if k[0] in chosen and k[2] == exclusion.arm}
                if arms:
                    exclusion.used = True
                    result.excluded_arms |= arms
                ran = sorted(k[0] for k in arms if result.branches[k])
                if ran:
                    exclusion.ran.append(f"{result.name}:{ran[0]}")
                continue
            hit = chosen & (set(result.lines) | {k[0] for k in result.branches})
            if hit:
                exclusion.used = True
                result.excluded_lines |= chosen
            ran = sorted({n for n in chosen if result.lines.get(n, 0)} |
                         {k[0] for k, v in result.branches.items() if v and k[0] in chosen})
            if ran:
                exclusion.ran.append(f"{result.name}:{ran[0]}")
    return files, cover


def line_ranges(numbers):
    ranges = []
    for number in sorted(numbers):
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ranges


RETURN_ARM = re.compile(r"^\s*([\w']+\s*:\s*)?return\b")
RETURN_NOTE = "  (leaves by return, never counted by Verilator 5.052)"


def write_holes(files, path):
    """Missed lines and arms with their source; arms that end in a return are marked."""
    unmeasured = 0
    with open(path, "w") as handle:
        for result in files.values():
            if result.whole is not None:
                continue
            source = (sources() / result.name).read_text(errors="replace").splitlines()
            lines = [k for k, v in result.lines.items() if not v and k not in result.excluded_lines]
            branches = sorted(k for k, v in result.branches.items()
                              if not v and k[0] not in result.excluded_lines
                              and k not in result.excluded_arms)
            if not lines and not branches:
                continue
            handle.write(f"{result.name}\n")
            for low, high in line_ranges(lines):
                span = f"{low}" if low == high else f"{low}-{high}"
                returns = any(RETURN_ARM.match(source[n - 1]) for n in range(low, high + 1))
                handle.write(f"  line {span:<11} {source[low - 1].strip()[:90]}"
                             f"{RETURN_NOTE if returns else ''}\n")
            for key in branches:
                line, _column, arm = key
                returns = any(RETURN_ARM.match(source[n - 1]) for n in result.arm_lines.get(key, ())
                              if n <= len(source))
                unmeasured += returns
                handle.write(f"  branch {line:<5} {arm:<9} {source[line - 1].strip()[:80]}"
                             f"{RETURN_NOTE if returns else ''}\n")
    return unmeasured


def report(_args, failures):
    data = sorted(DATA.glob("*.dat"))
    if not data:
        print("coverage: no coverage data in the data folder")
        return 0, 1
    merged = WORK / "merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                            capture_output=True, text=True)
    if status.returncode != 0 or not merged.exists():
        print(f"coverage: verilator_coverage could not merge the data\n{status.stderr}")
        return 0, 1
    subprocess.run(["verilator_coverage", "--write-info", str(WORK / "coverage.info"), str(merged)],
                   capture_output=True)
    points = read_data(merged)
    rtl_files = [name for name in list_files(TOP_LIST)]
    exclusions = read_exclusions()
    files, cover = analyse(points, rtl_files, exclusions)

    out = [f"coverage of {len(data)} data files, RTL of {TOP_LIST}",
           f"{'file':<36} {'lines':>19} {'branches':>19}"]
    totals = [0, 0, 0, 0]
    ranked = []
    for result in files.values():
        if result.whole is not None:
            continue
        counts = result.counts()
        if counts[1] == 0 and counts[3] == 0:
            out.append(f"{result.name:<36} {'no points':>19}")
            continue
        totals = [a + b for a, b in zip(totals, counts)]
        ranked.append((min(percent(counts[0], counts[1]), percent(counts[2], counts[3])), result.name))
        out.append(f"{result.name:<36} {fraction(counts[0], counts[1])} {fraction(counts[2], counts[3])}")
    line_pct = percent(totals[0], totals[1])
    branch_pct = percent(totals[2], totals[3])
    out.append(f"{'total':<36} {fraction(totals[0], totals[1])} {fraction(totals[2], totals[3])}")
    out.append("lowest files: " + ", ".join(f"{name} ({value:.1f}%)"
                                            for value, name in sorted(ranked)[:5]))
    unmeasured = write_holes(files, WORK / "holes.txt")
    if unmeasured:
        out.append(f"{unmeasured} missed arms leave their function by return, which Verilator 5.052 "
                   f"never counts, and they stay in the totals as missed")
    out.append(f"missed lines and arms: {(WORK / 'holes.txt').relative_to(ROOT)}")
    for exclusion in exclusions:
        whole = [r.name for r in files.values() if r.whole is exclusion]
        if whole:
            out.append(f"excluded {len(whole)} files {exclusion.pattern}: {exclusion.reason}")
    partial = sum(len(r.excluded_lines & set(r.lines)) for r in files.values() if r.whole is None)
    if partial:
        out.append(f"excluded {partial} lines by the line exclusions of {EXCLUSIONS}")
    arms = sum(len(r.excluded_arms) for r in files.values() if r.whole is None)
    if arms:
        out.append(f"excluded {arms} branch arms by the arm exclusions of {EXCLUSIONS}")
    stale = [e for e in exclusions if not e.used]
    for exclusion in stale:
        out.append(f"stale exclusion, line {exclusion.number} of {EXCLUSIONS} matches no point: "
                   f"{exclusion.pattern} | {exclusion.selector}")
    # code that ran is reachable, so an exclusion over it is wrong
    wrong = [e for e in exclusions if e.ran]
    for exclusion in wrong:
        out.append(f"exclusion on line {exclusion.number} of {EXCLUSIONS} covers code that ran, "
                   f"first at {exclusion.ran[0]}")

    missed = sorted(label for label, count in cover.items() if count == 0)
    out.append(f"cover points of the test plan: {len(cover) - len(missed)} of {len(cover)} hit")
    groups = {}
    for label, count in sorted(cover.items()):
        group = label.rsplit(".", 1)[0]
        hit, total = groups.get(group, (0, 0))
        groups[group] = (hit + (count > 0), total + 1)
    for group, (hit, total) in groups.items():
        out.append(f"  {group:<36} {hit:>3} of {total}")
    for label in missed:
        out.append(f"  missed {label}")

    reasons = []
    if failures:
        reasons.append(f"{failures} run(s) failed or lost their data")
    if line_pct < TARGET:
        reasons.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
    if branch_pct < TARGET:
        reasons.append(f"branch coverage {branch_pct:.1f}% is below {TARGET:.0f}%")
    if not cover:
        reasons.append(f"no cover point of {COVER_SOURCE} is in the data")
    if missed:
        reasons.append(f"{len(missed)} cover point(s) missed")
    if stale:
        reasons.append(f"{len(stale)} stale exclusion(s)")
    if wrong:
        reasons.append(f"{len(wrong)} exclusion(s) over code that ran")
    out.append("coverage: " + ("; ".join(reasons) if reasons else "passed"))
    text = "\n".join(out) + "\n"
    (WORK / "report.txt").write_text(text)
    print(text, end="")
    # the line total, the branch total, the cover points and the exclusions, each one check
    gates = [line_pct >= TARGET, branch_pct >= TARGET, bool(cover) and not missed,
             not stale and not wrong]
    return sum(gates), len(gates) - sum(gates)


def fraction(hit, total):
    return f"{hit:>6}/{total:<6} {percent(hit, total):5.1f}%"


def cmd_run(args):
    WORK.mkdir(parents=True, exist_ok=True)
    start = time.time()
    total, changed = sync_tree(args.rev)
    print(f"    snapshot of {args.rev or 'the working tree'}: {total} files, {changed} changed",
          flush=True)
    install_wrapper()
    shutil.rmtree(DATA, ignore_errors=True)
    shutil.rmtree(LOGS, ignore_errors=True)
    DATA.mkdir(parents=True)
    LOGS.mkdir(parents=True)
    passed, failed, known = run_all(args)
    gates_passed, gates_failed = report(args, failed)
    passed += gates_passed
    failed += gates_failed
    checks = BUILD / "checks"
    checks.mkdir(parents=True, exist_ok=True)
    (checks / "coverage.txt").write_text(f"{passed} {failed} {known} 0\n")
    print(f"coverage: {passed} passed, {failed} failed" + (f", {known} known failures" if known else ""))
    print(f"    wall time {time.time() - start:.0f} s")
    sys.exit(1 if failed else 0)


def cmd_report(_args):
    print("    report of the data in place, the runs that made it are not checked")
    _passed, failed = report(None, 0)
    sys.exit(1 if failed else 0)


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "verilator":
        cmd_verilator(sys.argv[2:])
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("run", "report"))
    parser.add_argument("--seed", default="")
    parser.add_argument("--rev", default="", help="git revision to measure, the working tree when empty")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("CHECK_JOBS", "0")),
                        help="parallel runs, the number of usable cores when 0")
    args = parser.parse_args()
    {"run": cmd_run, "report": cmd_report}[args.command](args)


if __name__ == "__main__":
    main()
