#!/usr/bin/env python3
"""Write the scenarios of fe_read_ahead_tight and fe_read_ahead_ar_stall.

usage: gen_read_ahead.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import random
import sys

from gen_cases import write

GENERATOR = "dv/tests/gen_read_ahead.py"
RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 256}}
QM = [1, 2, 4, 6, 8]

# single code blocks, small and mid lifting sizes, as (base graph, Z)
SMALL = [(2, 8), (2, 16), (2, 24), (2, 32), (2, 48), (1, 16), (1, 32), (1, 48)]
MID = [(2, 96), (2, 128), (2, 144), (2, 192), (1, 64), (1, 96)]

# several code blocks as (base graph, Z, C). A transport block of several code blocks must exceed
# 3,824 bits, so a small Z needs many of them.
MULTI = [(1, 96, 2), (1, 64, 3), (1, 48, 4), (1, 32, 6), (2, 96, 5), (2, 64, 7), (2, 48, 9), (2, 144, 3)]

# fewest bursts issued while the code block before still had beats to come, and fewest beats staged
# for certain at once, as dlp_tb_ar_mon counts them
AHEAD_MIN = 30
STAGED_MIN = 24


def address(value):
    return f"0x{value:08X}"


def sizes(bg):
    return (22, 66) if bg == 1 else (10, 50)


def single_block(rng, bg, z):
    """Transport block and K' of one code block with a few fillers or none."""
    k = sizes(bg)[0] * z
    while True:
        tbs = 8 * rng.randint(max(1, (2 * z) // 8), (k - 16) // 8)
        kp = tbs + (16 if tbs <= 3824 else 24)
        if 2 * z < kp <= k:
            return tbs, kp


def several_blocks(rng, bg, z, c):
    """Transport block and K' of c code blocks that carry CRC24A, with K' - 24 a multiple of 8."""
    k = sizes(bg)[0] * z
    top = (k - 24) // 8 * 8
    low = -(-(3824 + 25) // c)
    low = -(-low // 8) * 8
    step = rng.randint(0, max(0, (top - low) // 8))
    kp = 24 + top - 8 * step
    return c * (kp - 24) - 24, kp


class Stream:
    """Normal-ring and high-ring decodes with areas of their own, numbered in scenario order."""

    def __init__(self, name, budget):
        self.rng = random.Random(name)
        self.budget = budget
        self.jobs = []
        self.tags = {"lo": 1, "hi": 0x80}

    def areas(self, index):
        rng = self.rng
        harq = 0x90000000 + index * 0x40000 + 64 * rng.randint(0, 7)
        return {"llr": address(0xA0000000 + index * 0x10000 + rng.randint(0, 63)),
                "harq_in": address(harq), "harq_out": address(harq),
                "out": address(0xB0000000 + index * 0x2000 + rng.randint(0, 7)),
                "status": address(0xB1000000 + index * 0x100)}

    def decode(self, ring, kind, at):
        rng = self.rng
        index = len(self.jobs)
        if kind == "multi":
            bg, z, c = rng.choice(MULTI)
            tbs, kp = several_blocks(rng, bg, z, c)
        else:
            bg, z = rng.choice(SMALL if kind == "small" else MID)
            c = 1
            tbs, kp = single_block(rng, bg, z)
        k, n = (factor * z for factor in sizes(bg))
        qm = rng.choice(QM)
        job = {"ring": ring, "tag": self.tags[ring], "bg": bg, "z": z, "tbs": tbs, "c": c, "kp": kp,
               "rv": rng.randint(0, 3), "qm": qm, "ncb": "full", "max_it": rng.randint(1, 4),
               "harq_combine": 0, "harq_write": int(rng.random() < 0.6),
               "snr_db": round(rng.uniform(0.5, 6.0), 1), "doorbell_at": at}
        self.tags[ring] += 1
        if rng.random() < 0.3:
            job["ncb"] = rng.randint(k - 2 * z, n)

        # E a multiple of Qm, split unevenly in some jobs of several blocks
        e0 = max(qm, int(kp / rng.uniform(0.3, 0.85)) // qm * qm)
        if c > 1 and rng.random() < 0.5:
            e1 = max(qm, int(kp / rng.uniform(0.3, 0.85)) // qm * qm)
            job.update({"e0": e0, "e0_count": rng.randint(1, c - 1), "e1": e1})
        else:
            job["e"] = e0
        # the HARQ reads of the larger blocks fill the staging buffer with two blocks waiting
        if rng.random() < (0.4 if kind == "small" else 0.8):
            job.update({"harq_combine": 1, "harq_init": "random"})
        job.update(self.areas(index))
        job["budget"] = self.budget(job)
        self.jobs.append(job)
        return job

    def retransmit(self, base, at):
        """A later rv of an earlier job that combines its HARQ-out buffer and writes it back in place."""
        rng = self.rng
        index = len(self.jobs)
        job = {key: value for key, value in base.items() if key not in ("e", "e0", "e0_count", "e1")}
        base["tb_id"] = job["tb_id"] = base.get("tb_id", f"t{self.jobs.index(base)}")
        qm = job["qm"]
        job.update({"tag": self.tags[base["ring"]], "rv": rng.randint(0, 3), "harq_combine": 1, "harq_write": 1,
                    "harq_init": "keep", "max_it": rng.randint(1, 4), "snr_db": round(rng.uniform(-1.0, 3.0), 1),
                    "e": max(qm, int(job["kp"] / rng.uniform(0.3, 0.85)) // qm * qm), "doorbell_at": at})
        self.tags[base["ring"]] += 1
        job.update({key: value for key, value in self.areas(index).items() if key in ("llr", "out", "status")})
        job["harq_in"] = job["harq_out"] = base["harq_out"]
        job["budget"] = self.budget(job)
        self.jobs.append(job)
        return job

    def normal_ring(self, count, doorbells):
        """count normal-ring decodes, mostly single blocks, rung over the given doorbell cycles."""
        rng = self.rng
        for number in range(count):
            at = doorbells[number * len(doorbells) // count]
            writers = [job for job in self.jobs[-6:] if job["ring"] == "lo" and job["harq_write"]]
            if writers and rng.random() < 0.15:
                self.retransmit(rng.choice(writers), at)
                continue
            self.decode("lo", rng.choices(["small", "mid", "multi"], weights=[4, 4, 2])[0], at)


def generous(job):
    return 200000


def at_cap(job):
    """The static cost at the cap plus a little, so that the budget check is close to the static cap."""
    return {"cost": job["max_it"], "plus": 40}


def fe_read_ahead_tight():
    """A normal-ring stream of short code blocks with memory answering in the cycle after each AR.

    ARREADY is always high and reads have no latency, so the bursts of the two normal-ring clients are
    granted back to back and a burst's first beat follows its grant as soon as the R channel is free.
    Responses of the two IDs come back in random order. Six high-ring decodes are rung while the stream
    runs, and every budget lies just above the static cost at the job's cap.
    """
    stream = Stream("fe_read_ahead_tight", at_cap)
    stream.normal_ring(56, [0, 0, 0, 2000, 5000])
    for at in (3100, 9000, 17000, 26000, 35000, 44000):
        stream.decode("hi", stream.rng.choice(["small", "mid"]), at)
    return {"mem_latency": 16, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"lat_min": 0, "lat_max": 0, "ar_mon": 2, "ahead_min": AHEAD_MIN, "staged_min": STAGED_MIN},
            "jobs": stream.jobs, "aborts": []}


def fe_read_ahead_ar_stall():
    """A stream drawn like that of fe_read_ahead_tight, with random ARREADY and short AR stalls.

    Reads are answered in 0 to 12 cycles with beats of different IDs interleaved. ARREADY is high in
    60 % of cycles and low for 40 of every 500, so commands queue up during a stall and are granted
    in a run after it. A high-ring decode is rung every 8,000 cycles.
    """
    stream = Stream("fe_read_ahead_ar_stall", generous)
    stream.normal_ring(56, [0, 0, 0, 3000, 6000])
    for at in range(2500, 75000, 8000):
        stream.decode("hi", stream.rng.choice(["small", "mid"]), at)
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"lat_min": 0, "lat_max": 12, "r_interleave": 1, "ar_ready": 60, "ar_stall_period": 500,
                   "ar_stall_len": 40, "ar_mon": 2, "ahead_min": AHEAD_MIN, "staged_min": STAGED_MIN},
            "jobs": stream.jobs, "aborts": []}


CASES = {
    "fe_read_ahead_tight": fe_read_ahead_tight,
    "fe_read_ahead_ar_stall": fe_read_ahead_ar_stall,
}


def main(names):
    for name in names or CASES:
        write(name, CASES[name](), ("jobs", "aborts"), GENERATOR)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
