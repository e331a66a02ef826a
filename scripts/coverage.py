#!/usr/bin/env python3
import fnmatch
import os
import pathlib
import re
import shutil
import subprocess
import sys

import run_checks
from checks_common import BUILD, ROOT, Stage, known_failing, relative

WORK = BUILD / "coverage"
DATA = WORK / "data"
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_SOURCE = "dv/tb/dlp_tb_cover.sv"
TARGET = 90.0
BRANCH_ARMS = {"if", "elsif", "else", "case"}
POINT = re.compile(r"^C '(.*)' (\d+)$")
RETURN_ARM = re.compile(r"^\s*([\w']+\s*:\s*)?return\b")
RETURN_NOTE = "  (leaves by return, never counted by Verilator 5.052)"

STUB = """#!/bin/sh
# coverage build: every run writes its own data file and lists it for the runner
data="${DLP_COV_DATA:?}/${DLP_COV_RUN:-run}.$(basename "$0").$$.dat"
echo "$data" >> "${DLP_COV_DATA}/${DLP_COV_RUN:-run}.expected"
exec "$0.cov" "$@" "+verilator+coverage+file+$data"
"""


def option(args, names, default):
    for i, arg in enumerate(args[:-1]):
        if arg in names:
            return args[i + 1]
    return default


def wrap_verilator(args):
    """Builds a simulation with coverage and puts the stub above in place of its binary."""
    real = os.environ["DLP_COV_VERILATOR"]
    if "--binary" not in args and "--exe" not in args:
        os.execv(real, [real, *args])
    folder = pathlib.Path(option(args, ("-Mdir", "--Mdir"), "obj_dir"))
    binary = folder / option(args, ("-o",), "V" + option(args, ("--top-module", "--top"), ""))
    # the stub of an earlier build would look newer than the objects and not be linked again
    binary.unlink(missing_ok=True)
    status = subprocess.run([real, *args, "--coverage-line", "--coverage-user"]).returncode
    if status == 0:
        binary.replace(binary.with_name(binary.name + ".cov"))
        binary.write_text(STUB)
        binary.chmod(0o755)
    sys.exit(status)


def install_wrapper():
    for tool in ("verilator", "verilator_coverage"):
        if shutil.which(tool) is None:
            sys.exit(f"coverage: {tool} is not on PATH")
    folder = WORK / "bin"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "verilator").write_text(
        f'#!/bin/sh\nexec {sys.executable} {pathlib.Path(__file__).resolve()} verilator "$@"\n')
    (folder / "verilator").chmod(0o755)
    os.environ["DLP_COV_VERILATOR"] = shutil.which("verilator")
    os.environ["DLP_COV_DATA"] = str(DATA)
    os.environ["PATH"] = f"{folder}:{os.environ['PATH']}"


def missing_data(label):
    listing = DATA / f"{label}.expected"
    if not listing.exists():
        return ["no data file was announced, so no covered binary ran"]
    return [f"data file {pathlib.Path(name).name} is missing" for name in listing.read_text().split()
            if not os.path.isfile(name) or os.path.getsize(name) == 0]


def read_points(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if match is None:
            sys.exit(f"coverage: {path}: cannot parse '{line[:80]}'")
        fields = dict(part.partition("\x02")[::2] for part in match.group(1).split("\x01")[1:])
        points.append((fields, int(match.group(2))))
    return points


def point_lines(fields):
    """Source lines of a point from its S field, or its own line."""
    line = int(fields.get("l", "0"))
    result = set()
    for part in filter(None, fields.get("S", "").split(",")):
        low, _, high = part.partition("-")
        result.update(range(int(low), int(high or low) + 1))
    return result or {line}


def list_files(flist, found):
    words = (ROOT / flist).read_text().split()
    for i, word in enumerate(words):
        if word in ("-f", "-F") and i + 1 < len(words):
            list_files(words[i + 1], found)
        elif word.endswith((".sv", ".v", ".svh")) and word not in found:
            found.append(word)
    return found


class Exclusion:
    def __init__(self, number, pattern, selector, reason):
        self.number = number
        self.pattern = pattern
        # a trailing arm name narrows the lines to that arm of their branch points
        match = re.fullmatch(r"(.*\S)\s+(if|elsif|else|case|cond_then|cond_else)", selector)
        self.selector, self.arm = match.groups() if match else (selector, None)
        self.reason = reason
        self.used = False
        self.ran = []

    def lines(self, source):
        """Excluded line numbers of one file, or None for the whole file."""
        if self.selector == "*":
            return None
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", self.selector)
        if match:
            return set(range(int(match[1]), int(match[2] or match[1]) + 1))
        match = re.fullmatch(r"/(.+?)/(?:\.\./(.+)/)?", self.selector)
        if not match:
            sys.exit(f"coverage: {EXCLUSIONS} line {self.number}: cannot read '{self.selector}'")
        first, last = re.compile(match[1]), match[2] and re.compile(match[2])
        chosen = set()
        number = 0
        while number < len(source):
            if first.search(source[number]) and not last:
                chosen.add(number + 1)
            elif first.search(source[number]):
                # a start without its end selects nothing
                stop = next((n for n in range(number, len(source)) if last.search(source[n])),
                            None)
                if stop is not None:
                    chosen.update(range(number + 1, stop + 2))
                    number = stop
            number += 1
        return chosen


def read_exclusions():
    result = []
    for number, line in enumerate((ROOT / EXCLUSIONS).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            sys.exit(f"coverage: {EXCLUSIONS} line {number}: expected 'file | lines | reason'")
        result.append(Exclusion(number, *fields))
    return result


class File:
    def __init__(self, name):
        self.name = name
        self.source = (ROOT / name).read_text(errors="replace").splitlines()
        self.lines = {}
        self.branches = {}
        self.arm_lines = {}
        self.excluded_lines = set()
        self.excluded_arms = set()
        self.whole = None

    def missed(self):
        lines = [n for n, count in self.lines.items() if not count and n not in self.excluded_lines]
        arms = sorted(key for key, count in self.branches.items() if not count
                      and key[0] not in self.excluded_lines and key not in self.excluded_arms)
        return lines, arms

    def counts(self):
        lines = [n for n in self.lines if n not in self.excluded_lines]
        arms = [key for key in self.branches
                if key[0] not in self.excluded_lines and key not in self.excluded_arms]
        missed_lines, missed_arms = self.missed()
        return len(lines) - len(missed_lines), len(lines), len(arms) - len(missed_arms), len(arms)

    def exclude(self, exclusion):
        chosen = exclusion.lines(self.source)
        if chosen is None:
            self.whole = exclusion
            exclusion.used = True
            return
        if exclusion.arm is not None:
            matched = {key for key in self.branches if key[0] in chosen and key[2] == exclusion.arm}
            self.excluded_arms |= matched
            ran = sorted(key[0] for key in matched if self.branches[key])
        else:
            matched = chosen & (set(self.lines) | {key[0] for key in self.branches})
            if matched:
                self.excluded_lines |= chosen
            ran = sorted({n for n in chosen if self.lines.get(n)}
                         | {key[0] for key, count in self.branches.items() if count and key[0] in chosen})
        exclusion.used |= bool(matched)
        if ran:
            exclusion.ran.append(f"{self.name}:{ran[0]}")

    def returns(self, numbers):
        return any(RETURN_ARM.match(self.source[n - 1]) for n in numbers if n <= len(self.source))


def analyse(points, names, exclusions):
    files = {name: File(name) for name in names}
    cover = {}
    for fields, count in points:
        name, kind = fields.get("f", ""), fields.get("t", "")
        if name == COVER_SOURCE and kind in ("covergroup", "user"):
            label = fields.get("h", "").split(".", 1)[-1] if kind == "user" else fields["h"]
            cover[label] = cover.get(label, 0) + count
        if name not in files or kind not in ("line", "branch"):
            continue
        result = files[name]
        lines = point_lines(fields)
        if kind == "branch" or fields.get("o", "") in BRANCH_ARMS:
            key = (int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))
            result.branches[key] = result.branches.get(key, 0) + count
            result.arm_lines.setdefault(key, set()).update(lines)
        for line in lines:
            result.lines[line] = result.lines.get(line, 0) + count
    for result in files.values():
        for exclusion in exclusions:
            if fnmatch.fnmatch(result.name, exclusion.pattern):
                result.exclude(exclusion)
    return [result for result in files.values() if result.whole is None], cover


def write_holes(files, path):
    """Missed lines and arms with their source; arms that end in a return are marked."""
    unmeasured = 0
    with open(path, "w") as handle:
        for result in files:
            lines, arms = result.missed()
            if not lines and not arms:
                continue
            handle.write(f"{result.name}\n")
            ranges = []
            for number in sorted(lines):
                if ranges and number == ranges[-1][1] + 1:
                    ranges[-1][1] = number
                else:
                    ranges.append([number, number])
            for low, high in ranges:
                span = f"{low}" if low == high else f"{low}-{high}"
                note = RETURN_NOTE if result.returns(range(low, high + 1)) else ""
                handle.write(f"  line {span:<11} {result.source[low - 1].strip()[:90]}{note}\n")
            for key in arms:
                returns = result.returns(result.arm_lines.get(key, ()))
                unmeasured += returns
                handle.write(f"  branch {key[0]:<5} {key[2]:<9} "
                             f"{result.source[key[0] - 1].strip()[:80]}"
                             f"{RETURN_NOTE if returns else ''}\n")
    return unmeasured


def fraction(hit, total):
    return f"{hit:>6}/{total:<6} {100.0 * hit / total if total else 100.0:5.1f}%"


def report(stage):
    data = sorted(DATA.glob("*.dat"))
    merged = WORK / "merged.dat"
    merged.unlink(missing_ok=True)
    status = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)],
                            capture_output=True, text=True) if data else None
    if status is None or status.returncode != 0 or not merged.exists():
        stage.record("merge", False, note="no coverage data" if status is None else status.stderr)
        return
    exclusions = read_exclusions()
    files, cover = analyse(read_points(merged), list_files(run_checks.TOP_LIST, []), exclusions)

    out = [f"coverage of {len(data)} data files, RTL of {run_checks.TOP_LIST}",
           f"{'file':<36} {'lines':>19} {'branches':>19}"]
    totals = [0, 0, 0, 0]
    for result in files:
        counts = result.counts()
        totals = [a + b for a, b in zip(totals, counts)]
        out.append(f"{result.name:<36} " + (f"{fraction(*counts[:2])} {fraction(*counts[2:])}"
                                            if counts[1] or counts[3] else f"{'no points':>19}"))
    out.append(f"{'total':<36} {fraction(*totals[:2])} {fraction(*totals[2:])}")
    unmeasured = write_holes(files, WORK / "holes.txt")
    if unmeasured:
        out.append(f"{unmeasured} missed arms leave their function by return, which Verilator "
                   f"5.052 never counts, and they stay in the totals as missed")
    out.append(f"missed lines and arms: {relative(WORK / 'holes.txt')}")
    out.append(f"excluded by {EXCLUSIONS}: {sum(result.whole is None for result in files)} files "
               f"measured, {sum(len(r.excluded_lines & set(r.lines)) for r in files)} lines and "
               f"{sum(len(r.excluded_arms) for r in files)} branch arms excluded")
    stale = [e for e in exclusions if not e.used]
    out += [f"stale exclusion, line {e.number} of {EXCLUSIONS} matches no point" for e in stale]
    # code that ran is reachable, so an exclusion over it is wrong
    wrong = [e for e in exclusions if e.ran]
    out += [f"exclusion on line {e.number} of {EXCLUSIONS} covers code that ran, first at "
            f"{e.ran[0]}" for e in wrong]
    missed = sorted(label for label, count in cover.items() if not count)
    out.append(f"cover points of the test plan: {len(cover) - len(missed)} of {len(cover)} hit")
    groups = {}
    for label, count in sorted(cover.items()):
        group = groups.setdefault(label.rsplit(".", 1)[0], [0, 0])
        group[0] += count > 0
        group[1] += 1
    out += [f"  {group:<36} {hit:>3} of {total}" for group, (hit, total) in groups.items()]
    out += [f"  missed {label}" for label in missed]
    text = "\n".join(out) + "\n"
    (WORK / "report.txt").write_text(text)
    print(text, end="", flush=True)

    line_percent = 100.0 * totals[0] / max(1, totals[1])
    branch_percent = 100.0 * totals[2] / max(1, totals[3])
    stage.record("lines", line_percent >= TARGET, note=f"{line_percent:.1f}% of {TARGET:.0f}%")
    stage.record("branches", branch_percent >= TARGET,
                 note=f"{branch_percent:.1f}% of {TARGET:.0f}%")
    stage.record("cover points", bool(cover) and not missed,
                 note=f"{len(cover) - len(missed)} of {len(cover)}")
    stage.record("exclusions", not stale and not wrong,
                 note=f"{len(stale)} stale, {len(wrong)} over code that ran")


def main(args):
    install_wrapper()
    shutil.rmtree(DATA, ignore_errors=True)
    DATA.mkdir(parents=True)
    tests = Stage("test", known_failing())
    make = ["make", "--no-print-directory", f"BUILD={relative(WORK)}"]
    passed = run_checks.run_tests(tests, args, make, WORK / "logs",
                                  lambda label: dict(os.environ, DLP_COV_RUN=label))
    status = tests.finish()
    stage = Stage("coverage")
    for label in passed:
        for reason in missing_data(label):
            stage.record(f"{label} data", False, note=reason)
    report(stage)
    return stage.finish() or status


if __name__ == "__main__":
    if sys.argv[1:2] == ["verilator"]:
        wrap_verilator(sys.argv[2:])
    sys.exit(main(run_checks.arguments()))
