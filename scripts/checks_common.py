import os
import pathlib
import re
import signal
import subprocess
import threading

ROOT = pathlib.Path(__file__).resolve().parent.parent
# make passes a BUILD given on its command line down in the environment
BUILD = ROOT / os.environ.get("BUILD", "build")
CHECKS = BUILD / "checks"
KNOWN_FAILING = ROOT / "dv" / "known_failing.txt"
TIMEOUT = 3600

# a bench that reports a failure but still exits with 0 has failed all the same
FAILURE_TEXT = re.compile(r"^\s*FAIL(ED)?\b|%Error|%Fatal|Assertion failed", re.M)


def cores():
    return len(os.sched_getaffinity(0))


def free_memory_gb():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 1e6
    return 0.0


def run(command, log, env=None, timeout=TIMEOUT):
    """True when the command exits with 0. A time-out ends its whole process group, so that no
    simulation started by make outlives it."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                       env=env, start_new_session=True)
        except OSError as error:
            handle.write(f"{error}\n")
            return False
        try:
            return process.wait(timeout=timeout) == 0
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"\ntime-out after {timeout} s\n")
            return False


def bench_passed(command, log, env=None):
    if not run(command, log, env):
        return False
    if FAILURE_TEXT.search(log.read_text(errors="replace")):
        print(f"    {relative(log)} reports a failure although the bench exited with 0")
        return False
    return True


def relative(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def tail(log, lines=15):
    if log.exists():
        for line in log.read_text(errors="replace").splitlines()[-lines:]:
            print(f"    {line}")


def known_failing():
    known = {}
    if KNOWN_FAILING.exists():
        for line in KNOWN_FAILING.read_text().splitlines():
            if line.strip() and not line.lstrip().startswith("#"):
                name, _, reason = line.strip().partition(" ")
                known[name] = reason.strip() or "no reason given"
    return known


class Stage:
    """Pass, fail, known and skip counts of one CI stage, written to build/checks/<stage>.txt."""

    def __init__(self, name, known=None):
        self.name = name
        self.known = known or {}
        self.passed = self.failed = self.known_failed = self.skipped = 0
        self.lock = threading.Lock()

    def record(self, check, ok, log=None, note=""):
        with self.lock:
            self.count(check, ok, log, note)

    def count(self, check, ok, log, note):
        if not ok and check in self.known:
            self.known_failed += 1
            print(f"KNOWN {self.name} {check} ({self.known[check]})", flush=True)
            return
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        if log and not ok:
            note = f"{note} (log {relative(log)})".strip()
        print(f"{'PASS' if ok else 'FAIL'} {self.name} {check}{' ' + note if note else ''}",
              flush=True)
        if ok and check in self.known:
            print(f"    {check} is listed as known failing but passed")
        if not ok and log:
            tail(log)

    def skip(self, check, reason):
        with self.lock:
            self.skipped += 1
            print(f"SKIP {self.name} {check} ({reason})", flush=True)

    def finish(self):
        line = f"{self.name}: {self.passed} passed, {self.failed} failed"
        if self.known_failed:
            line += f", {self.known_failed} known failures"
        if self.skipped:
            line += f", {self.skipped} skipped"
        print(line, flush=True)
        CHECKS.mkdir(parents=True, exist_ok=True)
        (CHECKS / f"{self.name}.txt").write_text(
            f"{self.passed} {self.failed} {self.known_failed} {self.skipped}\n")
        return 1 if self.failed else 0
