#!/usr/bin/env python3
"""Write the scenarios of read_error_charge_llr, read_error_charge_harq, harq_same_buffer_lat20,
harq_same_buffer_lat200, harq_distinct_buffers, harq_table_full, desc_reject_burst,
desc_fetch_burst_error, record_clock_aw and late_at_budget.

usage: gen_job_path.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import sys

from gen_cases import write

GENERATOR = "dv/tests/gen_job_path.py"
RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 64}}
RING_BASE = {"hi": 0x80000000, "lo": 0x80010000}

# base graph 2 at Z = 96 holds Ncb = 4,800 bytes, and the two-block job of A = 4,008 runs at Z = 208
# with Ncb = 10,400 bytes, 10,432 apart in its HARQ buffer
NCB_SMALL = 4800
NCB_LARGE = 10400
NCB64_LARGE = 10432

# ERR_STATUS is read on back-to-back transfers, three cycles apart, over this many reads after a doorbell
POLL_READS = 500
POLL = "R 048 00000000 00000000"


def address(value):
    return f"0x{value:08X}"


def last_beat(start, length):
    """Byte range of the 64-byte beat that holds the last byte of an area."""
    beat = (start + length - 1) // 64 * 64
    return {"channel": "read", "start": address(beat), "end": address(beat + 64)}


def slot_range(ring, slot):
    base = RING_BASE[ring] + 64 * slot
    return {"channel": "read", "start": address(base), "end": address(base + 64)}


def decode(ring, tag, index, **fields):
    """A single-block decode of base graph 2 at Z = 96, with areas of its own by index."""
    job = {"ring": ring, "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": 0, "qm": 4, "ncb": "full",
           "max_it": 4, "budget": 60000, "harq_combine": 0, "harq_write": 0,
           "llr": address(0xA0000000 + index * 0x10000), "harq_in": address(0x90000000 + index * 0x40000),
           "harq_out": address(0x90000000 + index * 0x40000), "out": address(0xB0000000 + index * 0x2000),
           "status": address(0xB1000000 + index * 0x100), "snr_db": 2.0, "doorbell_at": 0}
    job.update(fields)
    return job


def two_blocks(ring, tag, index, **fields):
    """Two code blocks of base graph 2 at Z = 208 (A = 4,008, K' = 2,040), E = 4,800 each."""
    fields = {"tbs": 4008, "e": 4800, "qm": 2, **fields}
    job = decode(ring, tag, index, **fields)
    del job["z"]
    return job


def combining(job, init="random"):
    job.update({"harq_combine": 1, "harq_write": 1, "harq_init": init})
    return job


def read_error_charge(kind):
    """A failing last burst of a job's LLR or HARQ reads, with a clean job queued right behind it.

    The failing jobs combine a random HARQ buffer, so that a write-back that is not suppressed shows, and
    the clean ones a zeroed one, so that they pass their CRC.
    """
    jobs, slverr = [], []

    def failing(job, length):
        area = int(job["llr" if kind == "llr" else "harq_in"], 16)
        if kind == "llr":
            area += sum(job["e"] for _ in range(length - 1))
        else:
            area += (length - 1) * (NCB64_LARGE if length > 1 else 0)
        size = job["e"] if kind == "llr" else (NCB_LARGE if length > 1 else NCB_SMALL)
        slverr.append(last_beat(area, size))
        return job

    jobs.append(failing(combining(decode("lo", 0x31, 0)), 1))
    jobs.append(combining(decode("lo", 0x32, 1), init="zero"))
    jobs.append(failing(combining(two_blocks("lo", 0x33, 2)), 2))
    jobs.append(combining(two_blocks("lo", 0x34, 3), init="zero"))
    if kind == "llr":
        # an unaligned LLR area, whose last beat is partial, and a job that writes no HARQ buffer
        jobs.append(failing(decode("lo", 0x35, 4, llr=address(0xA0040023)), 1))
    else:
        jobs.append(failing(decode("lo", 0x35, 4, harq_combine=1, harq_init="random"), 1))
    jobs.append(decode("lo", 0x36, 5))
    jobs.append(failing(combining(decode("hi", 0x41, 6, doorbell_at=20000)), 1))
    jobs.append(combining(decode("hi", 0x42, 7, doorbell_at=20000), init="zero"))
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "slverr": slverr, "jobs": jobs, "aborts": []}


def harq_same_buffer(latency):
    """Retransmissions queued right behind the job whose HARQ-out they combine."""
    tb = {"write_at_b": 1, "lat_min": max(latency - 4, 1), "lat_max": latency}
    jobs = [
        decode("lo", 0x51, 0, rv=0, harq_write=1, snr_db=0.0, tb_id="a"),
        combining(decode("lo", 0x52, 1, rv=2, harq_in=address(0x90000000), harq_out=address(0x90000000),
                         snr_db=0.0, tb_id="a"), init="keep"),
        combining(decode("lo", 0x53, 2, rv=3, harq_in=address(0x90000000), snr_db=0.0, tb_id="a"),
                  init="keep"),
        combining(decode("lo", 0x54, 3, rv=1, harq_in=address(0x90080000), harq_out=address(0x90000000),
                         snr_db=0.0, tb_id="a"), init="keep"),
        two_blocks("lo", 0x55, 4, rv=0, harq_write=1, snr_db=0.0, tb_id="b"),
        combining(two_blocks("lo", 0x56, 5, rv=2, harq_in=address(0x90100000), harq_out=address(0x90100000),
                             snr_db=0.0, tb_id="b"), init="keep"),
        decode("hi", 0x61, 6, rv=0, harq_write=1, snr_db=0.0, tb_id="c"),
        combining(decode("hi", 0x62, 7, rv=2, harq_in=address(0x90180000), harq_out=address(0x90180000),
                         snr_db=0.0, tb_id="c"), init="keep"),
    ]
    return {"mem_latency": latency + 8 if latency > 192 else 200, "oms_offset": [2, 2], "rings": RINGS, "tb": tb,
            "jobs": jobs, "aborts": []}


def harq_distinct_buffers():
    """Back-to-back retransmissions, each on a HARQ buffer of its own."""
    jobs = []
    for index in range(10):
        job = two_blocks("lo", 0x70 + index, index) if index % 4 == 3 else decode("lo", 0x70 + index, index)
        jobs.append(combining(job))
    for index in range(10, 13):
        jobs.append(combining(decode("hi", 0x70 + index, index, doorbell_at=3000)))
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"write_at_b": 1, "harq_beside": 1}, "jobs": jobs, "aborts": []}


def harq_table_full():
    """A decode of 41 small code blocks whose HARQ write responses (AWID 1) are held back, and a
    retransmission of it queued behind.

    With Ncb = 256 every write-back is one burst, so that more HARQ-out ranges wait for their responses
    than the ring's table holds before the write client runs out of outstanding bursts.
    """
    blocks = {"bg": 2, "z": 16, "c": 41, "kp": 120, "tbs": 3912, "ncb": 256, "e": 240, "qm": 2, "max_it": 1,
              "budget": 400000, "snr_db": 3.0, "tb_id": "long"}
    first = dict(decode("lo", 0x91, 0, harq_write=1, **blocks))
    second = combining(dict(decode("lo", 0x92, 1, rv=2, harq_in=first["harq_out"], harq_out=first["harq_out"],
                                   **blocks)), init="keep")
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"write_at_b": 1, "hold_b_until": 8000, "hold_b_id": 1}, "jobs": [first, second], "aborts": []}


# descriptor fields that each break one rule of the check
REJECTS = [
    {"qm": 3},
    {"e": 2402},
    {"max_it": 0},
    {"ncb": 700},
    {"c": 1, "kp": 916},
    {"z": 97, "c": 1, "kp": 920},
    {"harq_combine": 1, "harq_in": "0x90F00010"},
    {"e0": 2400, "e0_count": 2, "e1": 2400},
    {"tbs": 900, "c": 1, "kp": 916},
    {"op": "enc", "z": 97, "c": 1, "kp": 920},
]


def desc_reject_burst():
    """Rejected descriptors in consecutive slots between valid jobs, one ring after the other."""
    patterns = {"hi": "GBBGBBBGBG", "lo": "BBGBGGBBBEB"}
    starts = {"hi": 0, "lo": 12000}
    jobs, polls, rejects, index = [], [], 0, 0
    for ring in ("hi", "lo"):
        at = starts[ring]
        for kind in patterns[ring]:
            tag = (0x80 if ring == "hi" else 0xA0) + index
            if kind == "B":
                job = decode(ring, tag, index, **{"doorbell_at": at, "max_it": 2, **REJECTS[rejects % len(REJECTS)]})
                rejects += 1
            elif kind == "E":
                job = decode(ring, tag, index, doorbell_at=at, op="enc", src=address(0xA0000000 + index * 0x10000))
            else:
                job = decode(ring, tag, index, doorbell_at=at, max_it=2)
            jobs.append(job)
            index += 1
        polls.append({"at": at + 1, "cmds": [POLL] * POLL_READS})
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"lat_min": 40, "lat_max": 40, "apb_back_to_back": 1}, "jobs": jobs, "aborts": [],
            "apb_at": polls}


def desc_fetch_burst_error():
    """Failing beats inside descriptor fetches of many slots rung at once, one ring after the other."""
    fails = {"hi": [5], "lo": [3, 10, 11]}
    counts = {"hi": 8, "lo": 14}
    starts = {"hi": 0, "lo": 15000}
    jobs, polls, slverr, index = [], [], [], 0
    for ring in ("hi", "lo"):
        for slot in range(counts[ring]):
            jobs.append(decode(ring, (0x10 if ring == "hi" else 0x20) + slot, index, doorbell_at=starts[ring],
                               max_it=2))
            index += 1
        slverr += [slot_range(ring, slot) for slot in fails[ring]]
        polls.append({"at": starts[ring] + 1, "cmds": [POLL] * POLL_READS})
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
            "tb": {"lat_min": 40, "lat_max": 40, "apb_back_to_back": 1}, "slverr": slverr,
            "jobs": jobs, "aborts": [], "apb_at": polls}


def record_clock_aw():
    """Short records behind the output, HARQ and encoder writes of later jobs while AWREADY is mostly low.

    Each group holds a decode that writes its HARQ buffer, then jobs that complete as soon as their
    descriptor is checked (c = 0, a budget below the static cost, a tiny budget) between small decodes
    and an encode, so that their records are granted while a later job's AW waits for AWREADY.
    """
    patterns = {"lo": "DRBEDRSDTRE" * 3, "hi": "DRDBEDRS" * 3}
    starts = {"lo": [0], "hi": [3000, 7000, 9000]}
    jobs, index = [], 0
    for ring in ("lo", "hi"):
        groups = len(starts[ring])
        for number, kind in enumerate(patterns[ring]):
            at = starts[ring][number * groups // len(patterns[ring])]
            tag = (0x10 if ring == "lo" else 0x80) + index
            fields = {"doorbell_at": at, "max_it": 2, "harq_write": number % 2}
            if kind == "R":
                fields.update(c=0)
            elif kind == "B":
                fields.update(budget={"cost": 0, "plus": -1})
            elif kind == "T":
                fields.update(budget=3)
            elif kind == "S":
                fields.update(max_it=1, snr_db=6.0)
            elif kind == "E":
                fields.update(op="enc", src=address(0xA0000000 + index * 0x10000), budget=20000)
            elif kind == "D":
                fields.update(harq_write=1)
            jobs.append(decode(ring, tag, index, **fields))
            index += 1
    return {"mem_latency": 20, "oms_offset": [2, 2], "rings": RINGS, "tb": {"aw_ready": 8}, "jobs": jobs,
            "aborts": []}


def late_at_budget():
    """Jobs that complete as soon as their descriptor is checked, on one ring at a time.

    The memory holds each record response until the job's budget clock reads its budget, or one more,
    alternately per ring. Each phase rings a group of six on one doorbell, so that all but the first start
    at their predecessor's response, and then four jobs on doorbells of their own. The fourth of those has
    a budget below the record's cycles, so it sets budget_overrun and its response is not held.
    """
    kinds = {"group": [("X", 188), ("B", 150), ("X", 120), ("E", 200), ("X", 97), ("B", 250)],
             "single": [("X", 188), ("X", 20), ("B", 160), ("X", 140)], "short": [("X", 130), ("B", 110), ("X", 100)]}
    phases = [("hi", 0, ["group", "single"]), ("lo", 8000, ["group", "single"]), ("hi", 16000, ["short"]),
              ("lo", 19000, ["short"])]
    jobs, apb_at, index, done = [], [], 0, {"hi": 0, "lo": 0}
    for ring, start, parts in phases:
        at = start
        for part in parts:
            for number, (kind, budget) in enumerate(kinds[part]):
                tag = (0x20 if ring == "lo" else 0xA0) + index
                if part == "single":
                    at = start + 2500 + 1000 * number
                fields = {"doorbell_at": at, "budget": budget}
                if kind == "X":
                    fields.update(max_it=0)
                elif kind == "E":
                    fields.update(op="enc", src=address(0xA0000000 + index * 0x10000))
                jobs.append(decode(ring, tag, index, **fields))
                index += 1
                done[ring] += 1
        apb_at.append({"at": at + 1000, "cmds": [f"WAITDONE {ring} {done[ring]}", "ERRLOG"]})
    return {"mem_latency": 20, "oms_offset": [2, 2], "rings": RINGS, "slow_memory": True,
            "tb": {"lat_min": 20, "lat_max": 20, "edge_steer": 1}, "jobs": jobs, "aborts": [], "apb_at": apb_at}


CASES = {
    "read_error_charge_llr": lambda: read_error_charge("llr"),
    "read_error_charge_harq": lambda: read_error_charge("harq"),
    "harq_same_buffer_lat20": lambda: harq_same_buffer(20),
    "harq_same_buffer_lat200": lambda: harq_same_buffer(200),
    "harq_distinct_buffers": harq_distinct_buffers,
    "harq_table_full": harq_table_full,
    "desc_reject_burst": desc_reject_burst,
    "desc_fetch_burst_error": desc_fetch_burst_error,
    "record_clock_aw": record_clock_aw,
    "late_at_budget": late_at_budget,
}


def main(names):
    for name in names or CASES:
        write(name, CASES[name](), ("jobs", "aborts", "apb_at", "slverr"), GENERATOR)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
