#!/usr/bin/env python3
"""Write the scenarios of abort_before_arrival, desc_check_qm6 and hi_fetch_first.

usage: gen_fetch_ahead.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import sys

from gen_cases import write
from gen_job_path import POLL, RINGS, address, combining, decode, two_blocks

GENERATOR = "dv/tests/gen_fetch_ahead.py"

# abort_before_arrival: each ring runs three rounds, the high ring after the normal one, and ERR_STATUS
# is read on back-to-back transfers after every abort write
RING_START = {"lo": 0, "hi": 30000}
ROUND_START = (0, 4000, 14000)
SECOND_DOORBELL = 600
ABORT_POLL_READS = 200

# desc_check_qm6: the smallest even E whose base-4 digit sum is 31, the one that folds to 7
E_DIGITS_31 = 4194298

# hi_fetch_first: one round per offset, each from a quiet port and past the ring setup. The normal ring
# holds all its read bursts from about 260 cycles after the round's first doorbell to about 430, so the
# normal-ring doorbells fall inside that window.
ROUNDS = 16
ROUND_CYCLES = 9000
LOADED_AT = 60
NORMAL_DOORBELL = LOADED_AT + 264
NORMAL_STEP = 6
HIGH_GAPS = (1, 2, 3, 4, 5)


def long_decode(ring, tag, index, **fields):
    """A single block of base graph 1 at Z = 384 that takes thousands of cycles."""
    job = decode(ring, tag, index, **{"bg": 1, "tbs": 8424, "e": 17000, "qm": 8, "max_it": 8,
                                      "snr_db": -1.0, **fields})
    del job["z"]
    return job


def abort_before_arrival():
    """Aborts taken while descriptors below their P are still on their way, on both rings.

    Round 1 rings three jobs and writes an abort of the first job's tag and one of a tag no job carries
    right after the doorbell, so both are held. The first is claimed when the job arrives, and the job
    behind it with the same tag runs. The second is dropped once the last descriptor below its P arrives.
    Round 2 rings a long decode and a fenced job, then a second doorbell with a job of the fenced job's tag
    and an abort of that tag, which claims the fenced job at its take while the second doorbell's
    descriptors are still to arrive. Round 3 does the same with no other job of that tag below P, and a
    job of that tag rung past P.
    """
    jobs, aborts, polls, stalls = [], [], [], []

    def add(job):
        jobs.append(job)
        return job

    def abort(ring, tag, at, expect):
        aborts.append({"ring": ring, "tag": tag, "at": at, "expect": expect})
        polls.append({"at": at, "cmds": [POLL] * ABORT_POLL_READS})

    for ring in ("lo", "hi"):
        base = 0x10 if ring == "lo" else 0x50
        a, b, c, l, x, y, z, w = (base + k for k in range(8))
        start = [RING_START[ring] + offset for offset in ROUND_START]

        # round 1, on the high ring with the descriptor fetch also held at the AR channel
        for tag in (a, b, a):
            add(decode(ring, tag, len(jobs), doorbell_at=start[0], max_it=2))
        abort(ring, a, start[0], "queued")
        aborts.append({"ring": ring, "tag": c, "at": start[0], "expect": "dropped"})
        if ring == "hi":
            stalls.append([start[0] - 20, start[0] + 300])

        # round 2
        add(long_decode(ring, l, len(jobs), doorbell_at=start[1]))
        add(decode(ring, x, len(jobs), doorbell_at=start[1], max_it=2, fence=1))
        add(decode(ring, y, len(jobs), doorbell_at=start[1] + SECOND_DOORBELL, max_it=2))
        add(decode(ring, x, len(jobs), doorbell_at=start[1] + SECOND_DOORBELL, max_it=2))
        abort(ring, x, start[1] + SECOND_DOORBELL, "queued")

        # round 3
        add(long_decode(ring, l, len(jobs), doorbell_at=start[2]))
        add(decode(ring, z, len(jobs), doorbell_at=start[2], max_it=2, fence=1))
        add(decode(ring, w, len(jobs), doorbell_at=start[2] + SECOND_DOORBELL, max_it=2))
        abort(ring, z, start[2] + SECOND_DOORBELL, "queued")
        add(decode(ring, z, len(jobs), doorbell_at=start[2] + SECOND_DOORBELL + 1, max_it=2))

    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"apb_back_to_back": 1, "ar_stalls": stalls}, "jobs": jobs, "aborts": aborts,
            "apb_at": polls}


def qm6(job, e, e0_count=None, e1=None):
    job["qm"] = 6
    if e0_count is None:
        job["e"] = e
    else:
        job.pop("e")
        job.update({"e0": e, "e0_count": e0_count, "e1": e1})
    return job


def desc_check_qm6():
    """Qm = 6 descriptors whose E is even but not a multiple of 3, between Qm = 6 jobs that run.

    The bad values of E have base-4 digit sums that fold to 1, 2, 4, 5 and 7, four of them in e0 and four in
    e1, of decodes and encodes. Two valid jobs carry a bad value in the E field that they do not use.
    """
    jobs = []

    def dec(ring, at, e, e0_count=None, e1=None, blocks=1, **fields):
        index = len(jobs)
        make = two_blocks if blocks == 2 else decode
        tag = (0x40 if ring == "hi" else 0x60) + index
        jobs.append(qm6(make(ring, tag, index, doorbell_at=at, max_it=2, **fields), e, e0_count, e1))

    def enc(ring, at, e, e0_count=None, e1=None):
        dec(ring, at, e, e0_count, e1, op="enc", src=address(0xA0000000 + len(jobs) * 0x10000))

    dec("lo", 0, 2400)
    dec("lo", 0, 2402)
    dec("lo", 0, 2406)
    dec("lo", 0, 2400, 0, 2404)
    dec("lo", 0, 2402, 0, 2412)
    dec("lo", 0, 4800, 1, 4814, blocks=2)
    dec("lo", 0, 4806, 1, 4800, blocks=2)
    dec("lo", 0, 1024)
    dec("lo", 0, 2400, 0, E_DIGITS_31)
    dec("lo", 0, 2418)
    enc("lo", 0, 2426)
    enc("lo", 0, 2400)
    enc("hi", 12000, 2400, 0, 2408)
    enc("hi", 12000, 2424)
    dec("hi", 12000, 2410)
    dec("hi", 12000, 2430, 1, 2420)
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "jobs": jobs, "aborts": []}


def hi_fetch_first():
    """High-ring doorbells a few cycles after a normal-ring doorbell whose fetch waits for a read burst.

    Each round starts a three-block decode of base graph 1 at Z = 384 with HARQ combining, whose HARQ and
    LLR reads fill the normal ring's read bursts, then rings one more normal-ring job and a high-ring job
    one to five cycles later.
    """
    jobs = []
    for round_index in range(ROUNDS):
        start = round_index * ROUND_CYCLES
        normal_at = start + NORMAL_DOORBELL + NORMAL_STEP * round_index
        high_at = normal_at + HIGH_GAPS[round_index % len(HIGH_GAPS)]
        jobs.append(combining(decode("lo", 0x10 + round_index, len(jobs), bg=1, tbs=25176, e=17000, qm=8,
                                     max_it=2, budget=200000, doorbell_at=start + LOADED_AT)))
        del jobs[-1]["z"]
        jobs.append(decode("lo", 0x30 + round_index, len(jobs), max_it=2, doorbell_at=normal_at))
        jobs.append(decode("hi", 0x50 + round_index, len(jobs), max_it=2, doorbell_at=high_at))
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"lat_min": 184, "lat_max": 184, "fetch_beside": ROUNDS}, "jobs": jobs, "aborts": []}


CASES = {
    "abort_before_arrival": abort_before_arrival,
    "desc_check_qm6": desc_check_qm6,
    "hi_fetch_first": hi_fetch_first,
}


def main(names):
    for name in names or CASES:
        write(name, CASES[name](), ("jobs", "aborts", "apb_at"), GENERATOR)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
