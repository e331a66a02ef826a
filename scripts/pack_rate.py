#!/usr/bin/env python3
"""Code blocks per cycle of normal-ring decode streams with packing on and with PACK_CTRL = 0.

Every stream runs as a top-level test with +PACK_LOG=1, so its log lists each decode start with the
pack's member count and each decode end. The steady state is taken between the end of the second
decode and the end of the last but one: code blocks are the members of the decodes in between, and
the cycles those between the two ends. The busy share counts the cycles of that window in which a
decode of either ring has started and not ended.
"""

import argparse
import json
import pathlib
import re
import sys

LOG_LINE = re.compile(r"^TB_INFO cycle (\d+): (.*)$")
START = re.compile(r"^pack: start prio (\d) segments (\d+) bg (\d) z (\d+) cap (\d+)$")
DONE = re.compile(r"^pack: done prio (\d)$")
RECORD = re.compile(r"^lo ring slot \w+ tag \d+: record B at cycle (\d+),")
UNSEEN = "pack: segments not observable"
PRIO_LO = 0
HEAD = 2
TAIL = 1
ITERATIONS = 8


class Run:
    def __init__(self, name, log, meta):
        self.name = name
        self.problems = []
        self.decodes = []
        self.intervals = []
        self.records = []
        self.segments_seen = True
        self.passed = False
        if not log.exists():
            self.problems.append(f"no log {log}")
            return
        self.parse(log.read_text(errors="replace").splitlines())
        if not self.passed:
            self.problems.append(f"the test did not pass, see {log}")
        self.check_inputs(meta)

    def parse(self, lines):
        open_at = {}
        for line in lines:
            if line.startswith("TEST PASSED"):
                self.passed = True
            match = LOG_LINE.match(line)
            if not match:
                continue
            cycle, text = int(match.group(1)), match.group(2)
            if text.startswith(UNSEEN):
                self.segments_seen = False
            start, done, record = START.match(text), DONE.match(text), RECORD.match(text)
            if start:
                prio = int(start.group(1))
                if prio in open_at:
                    self.problems.append(f"decode of prio {prio} started at {cycle} before its last one ended")
                open_at[prio] = (cycle, int(start.group(2)))
            elif done:
                prio = int(done.group(1))
                if prio not in open_at:
                    self.problems.append(f"decode of prio {prio} ended at {cycle} without a start")
                    continue
                begin, segments = open_at.pop(prio)
                self.intervals.append((begin, cycle))
                if prio == PRIO_LO:
                    self.decodes.append((begin, cycle, segments))
            elif record:
                self.records.append(int(record.group(1)))
        if open_at:
            self.problems.append("a decode never ended")

    def check_inputs(self, meta):
        if not meta.exists():
            self.problems.append(f"no model summary {meta}")
            return
        jobs = json.loads(meta.read_text())["jobs"]
        short = [job["index"] for job in jobs
                 if job["cap"] != ITERATIONS or any(cb["iterations"] != ITERATIONS or cb["early_term"]
                                                    for cb in job["cbs"])]
        if short:
            self.problems.append(f"jobs {short[:8]} do not run {ITERATIONS} iterations in the model")
        members = sum(segments for _, _, segments in self.decodes)
        if members != len(jobs):
            self.problems.append(f"{members} members decoded, {len(jobs)} jobs in the stream")

    def busy(self, low, high):
        cycles, reach = 0, low
        for begin, end in sorted(self.intervals):
            begin, end = max(begin, reach), min(end, high)
            if end > begin:
                cycles += end - begin
                reach = end
        return cycles

    def figures(self):
        if len(self.decodes) < HEAD + TAIL + 1:
            self.problems.append(f"{len(self.decodes)} decodes, too few for a steady state")
            return None
        first = self.decodes[HEAD - 1][1]
        last = self.decodes[-1 - TAIL][1]
        window = self.decodes[HEAD:len(self.decodes) - TAIL]
        blocks = sum(segments for _, _, segments in window)
        cycles = last - first
        overall = None
        if self.records:
            overall = len(self.records) / (max(self.records) - self.decodes[0][0])
        return {"rate": blocks / cycles, "blocks": blocks, "cycles": cycles, "mean": blocks / len(window),
                "largest": max(segments for _, _, segments in self.decodes),
                "busy": self.busy(first, last) / cycles, "decodes": len(self.decodes), "overall": overall}


def describe(run, numbers):
    if numbers is None:
        return f"  {run.name}: no figures"
    size = f"{numbers['mean']:.2f} (largest {numbers['largest']})" if run.segments_seen else "not observable"
    overall = f"{numbers['overall']:.6f}" if numbers["overall"] else "n/a"
    return (f"  {run.name}: {numbers['rate']:.6f} code blocks per cycle ({numbers['blocks']} in "
            f"{numbers['cycles']} cycles), mean pack size {size}, core busy {100 * numbers['busy']:.1f} %, "
            f"{numbers['decodes']} decodes, {overall} from the first start to the last record")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True, type=pathlib.Path)
    parser.add_argument("--vectors", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pair", nargs=2, action="append", required=True, metavar=("CASE", "TARGET"),
                        help="stream with packing on, whose _off twin runs with PACK_CTRL = 0, and the ratio")
    args = parser.parse_args()

    failed = False
    for case, target in args.pair:
        target = float(target)
        runs = [Run(name, args.logs / f"{name}_s{args.seed}.log", args.vectors / f"{name}_s{args.seed}" / "meta.json")
                for name in (case, f"{case}_off")]
        numbers = [run.figures() for run in runs]
        on, off = runs
        print(f"{case}, seed {args.seed}:")
        for run, figures in zip(runs, numbers):
            print(describe(run, figures))
            for problem in run.problems:
                print(f"    {problem}")
                failed = True
        if not off.segments_seen:
            print("    pack size with PACK_CTRL = 0 cannot be checked")
            failed = True
        elif numbers[1] and numbers[1]["largest"] != 1:
            print(f"    packs of {numbers[1]['largest']} with PACK_CTRL = 0")
            failed = True
        if None in numbers:
            print(f"  ratio: not measured, target {target}: missed")
            failed = True
            continue
        ratio = numbers[0]["rate"] / numbers[1]["rate"]
        met = ratio >= target
        failed |= not met
        print(f"  ratio: {ratio:.2f}, target {target}: {'met' if met else 'missed'}")
    print(f"pack-rate: {'failed' if failed else 'passed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
