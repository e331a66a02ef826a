#!/usr/bin/env python3
"""Write the scenarios of make pack-rate (pack_rate_bg2_z48, pack_rate_bg1_z96 and their _off twins) and
of example_hi_small_z.

usage: gen_pack_rate.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import sys

from gen_cases import address, write

GENERATOR = "dv/tests/gen_pack_rate.py"
RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 128}}

# every member runs its eight iterations, because the HARQ buffers start random and the channel is far below
# the threshold of either code
STREAM_JOBS = 64
STREAM_SNR_DB = -6.0
BUDGET = 60000

# the memory answers in exactly 192 cycles, so the last beat of a burst still arrives within MEM_LATENCY
MEMORY = {"lat_min": 192, "lat_max": 192}

PACK_OFF = ["W 034 00000000 OK", "R 034 00000000 FFFFFFFF OK"]

# the example job of the README on the high ring, rung at irregular points of the normal-ring packs
EXAMPLE = {"ring": "hi", "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": 2, "qm": 4, "ncb": "full", "max_it": 6,
           "budget": 3200, "harq_combine": 1, "harq_write": 1, "harq_init": "random", "snr_db": 1.0}
EXAMPLE_DOORBELLS = (2500, 4811, 7354, 10143, 12610, 15281)
SMALL_Z_JOBS = 48


def stream_job(index, bg, z, tbs, e):
    return {"ring": "lo", "tag": index % 256, "bg": bg, "z": z, "tbs": tbs, "e": e, "rv": 0, "qm": 2,
            "ncb": "full", "max_it": 8, "budget": BUDGET, "harq_combine": 1, "harq_write": 1,
            "harq_init": "random", "llr": address(0xA0000000 + index * 0x1000),
            "harq_in": address(0x90000000 + index * 0x2000), "harq_out": address(0x90000000 + index * 0x2000),
            "out": address(0xB0000000 + index * 0x200), "status": address(0xB1000000 + index * 0x40),
            "snr_db": STREAM_SNR_DB, "doorbell_at": 0}


def stream(bg, z, tbs, e, off):
    case = {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "tb": {**MEMORY, "pack_log": 1}}
    if off:
        case["apb_prologue"] = PACK_OFF
    case["jobs"] = [stream_job(index, bg, z, tbs, e) for index in range(STREAM_JOBS)]
    case["aborts"] = []
    return case


def example_hi_small_z():
    jobs = [stream_job(index, 2, 48, 360, 1200) for index in range(SMALL_Z_JOBS)]
    for number, at in enumerate(EXAMPLE_DOORBELLS):
        index = 0x100 + number
        jobs.append({**EXAMPLE, "tag": 200 + number, "llr": address(0xA0000000 + index * 0x1000),
                     "harq_in": address(0x90000000 + index * 0x2000),
                     "harq_out": address(0x90000000 + index * 0x2000),
                     "out": address(0xB0000000 + index * 0x200), "status": address(0xB1000000 + index * 0x40),
                     "doorbell_at": at})
    return {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "tb": {**MEMORY, "pack_log": 1},
            "jobs": jobs, "aborts": []}


CASES = {
    "pack_rate_bg2_z48": lambda: stream(2, 48, 360, 1200, False),
    "pack_rate_bg2_z48_off": lambda: stream(2, 48, 360, 1200, True),
    "pack_rate_bg1_z96": lambda: stream(1, 96, 2048, 3000, False),
    "pack_rate_bg1_z96_off": lambda: stream(1, 96, 2048, 3000, True),
    "example_hi_small_z": example_hi_small_z,
}


def main(names):
    for name in names or CASES:
        write(name, CASES[name](), ("jobs", "aborts", "apb_prologue"), GENERATOR)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
