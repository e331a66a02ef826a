import concurrent.futures
import contextlib
import os
import pathlib
import re
import signal
import subprocess
import threading
import time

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


PROCESSES = set()
STOPPED = threading.Event()


def call(command, log, cwd=ROOT, env=None, deadline=None, watch=None, stop_when=None):
    """Exit status of the command, or None past the deadline. A time-out ends its whole process
    group, so that no simulation started by make outlives it. With stop_when, the command is
    ended as soon as the text of the watched log satisfies it."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        if STOPPED.is_set():
            return None
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                       env=env, start_new_session=True)
        except OSError as error:
            handle.write(f"{error}\n")
            return 127
        PROCESSES.add(process)
        size = -1
        try:
            while True:
                left = (deadline or float("inf")) - time.monotonic()
                if left <= 0:
                    end(process)
                    handle.write("\ntime-out at the limit of the stage or check\n")
                    return None
                with contextlib.suppress(subprocess.TimeoutExpired):
                    return process.wait(timeout=min(left, 1) if stop_when else left)
                if stop_when and watch.exists() and watch.stat().st_size != size:
                    size = watch.stat().st_size
                    if stop_when(watch.read_text(errors="replace")):
                        end(process)
                        handle.write("\nstopped at the first failure\n")
                        return process.returncode
        finally:
            PROCESSES.discard(process)


def end(process):
    with contextlib.suppress(ProcessLookupError):
        os.killpg(process.pid, signal.SIGKILL)
    process.wait()


def stop_all():
    STOPPED.set()
    for process in list(PROCESSES):
        with contextlib.suppress(ProcessLookupError):
            os.killpg(process.pid, signal.SIGKILL)


def run(command, log, env=None, timeout=TIMEOUT):
    return call(command, log, ROOT, env, time.monotonic() + timeout) == 0


def run_graph(jobs, tasks):
    """Runs tasks given as {key: (needs, priority, function)}, each once its needs are done
    and with their results as arguments, the highest priority first and jobs at a time. A
    priority can be a function of the results so far. Returns {key: result}."""
    results, running, waiting = {}, {}, dict(tasks)

    def rank(key):
        priority = waiting[key][1]
        return priority(results) if callable(priority) else priority

    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        try:
            while waiting or running:
                ready = [key for key, (needs, _, _) in waiting.items()
                         if all(need in results for need in needs)]
                if not ready and not running:
                    raise RuntimeError(f"tasks wait for no task: {sorted(waiting)[:5]}")
                for key in sorted(ready, key=rank, reverse=True)[:jobs - len(running)]:
                    needs, _, function = waiting.pop(key)
                    running[pool.submit(function, *(results[need] for need in needs))] = key
                done, _ = concurrent.futures.wait(running,
                                                  return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    results[running.pop(future)] = future.result()
        finally:
            if waiting or running:
                stop_all()
    return results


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
