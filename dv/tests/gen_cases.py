#!/usr/bin/env python3
"""Write the scenarios of ring_wrap, err_log_burst, out_backpressure, enc_offer_wait, abort_at_record,
ar_backpressure, enc_rate_cross, preempt_last_layer, enc_copy_wait, abort_past_p and harq_order_intake.

usage: gen_cases.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import json
import sys
from pathlib import Path

CASES = Path(__file__).resolve().parent / "cases"
RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 64}}

# offsets at which an unmapped APB read started after a doorbell is logged in the same cycle as the
# doorbell's descriptor rejection (normal ring) or failed fetch (high ring), and how much later an
# abort dropped at once is logged than a read started in its place, at a memory latency of 64 cycles;
# measured from where the job entries fell among the entries of back-to-back reads
REJECT_OFFSET = 104
FETCH_OFFSET = 75
DROP_LAG = 4
SWEEP = 8

# at a memory latency of exactly 100 cycles, a normal-ring decode held to cap 2 and rung alone takes its
# second decision 1,084 (base graph 1, Z = 24) and 788 (base graph 2, Z = 64) cycles after its doorbell,
# and the high-ring decode of preempt_last_layer starts its context 334 cycles after its doorbell
LAST_LAYER_DELAY = {1: 746, 2: 448}
LAST_LAYER_SWEEP = 12

# at the same latency, the ninth code block of the normal-ring encode of enc_copy_wait starts its copy
# 2,399 cycles after the doorbell, and a high-ring encode hands its block to the copy stage 478 cycles
# after its doorbell; the normal-ring copy is in its wait phase 7 cycles after its start
COPY_START = 2399
HI_COPY_DELAY = 478

# abort_past_p: memory answers in exactly four cycles, rounds start 3,000 cycles apart, and ERR_STATUS is
# read on back-to-back transfers after each burst of abort writes
PAST_P_LATENCY = 4
PAST_P_START = 1000
PAST_P_SPACING = 3000
PAST_P_READS = 12

# at a memory latency of exactly 100 cycles, the last HARQ write response of a normal-ring decode with
# base graph 2, Z = 16 and E = 480, rung alone, comes 420 cycles after its doorbell, and a retransmission
# rung after it on its own doorbell is taken into the front end 142 cycles after that doorbell, seven cycles
# before the AR of its HARQ read
HARQ_INTAKE_DELAY = 278
HARQ_INTAKE_SWEEP = 12


def address(value):
    return f"0x{value:08X}"


def write(name, case, lists, generator="dv/tests/gen_cases.py"):
    """One key per line, and one job, abort or command group per line in the lists."""
    case = {"name": name, "generated_by": generator, **case}
    lines = ["{"]
    keys = list(case)
    for key in keys:
        last = key == keys[-1]
        if key in lists:
            lines.append(f'  "{key}": [')
            lines.append(",\n".join("    " + json.dumps(item) for item in case[key]))
            lines.append("  ]" + ("" if last else ","))
        else:
            lines.append(f'  "{key}": {json.dumps(case[key])}' + ("" if last else ","))
    lines.append("}")
    (CASES / f"{name}.json").write_text("\n".join(lines) + "\n")


def small_decode(ring, tag, index, **fields):
    job = {"ring": ring, "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": index % 4, "qm": 4,
           "ncb": "full", "max_it": 6, "budget": 60000, "harq_combine": 0, "harq_write": 1,
           "llr": address(0xA0000000 + index * 0x10000), "harq_in": address(0x90000000 + index * 0x40000),
           "harq_out": address(0x90000000 + index * 0x40000), "out": address(0xB0000000 + index * 0x2000),
           "status": address(0xB1000000 + index * 0x100), "snr_db": 2.0}
    job.update(fields)
    return job


def small_encode(ring, tag, index, **fields):
    job = {"ring": ring, "op": "enc", "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": index % 4,
           "qm": 4, "ncb": "full", "budget": 20000, "src": address(0xC0000000 + index * 0x10000),
           "out": address(0xD0000000 + index * 0x10000)}
    job.update(fields)
    return job


def ring_wrap():
    # per ring: doorbell cycle, completions waited for (None for the first doorbell) and the job kinds
    plan = {
        "hi": [(0, None, "de"), (100, 1, "ede"), (300, 3, "dd"), (500, 7, "eded")],
        "lo": [(0, None, "ded"), (200, 1, "ede"), (400, 4, "dde"), (600, 9, "edede")],
    }
    jobs = []
    for ring in ("hi", "lo"):
        for at, after, kinds in plan[ring]:
            for kind in kinds:
                index = len(jobs)
                fields = {"doorbell_at": at}
                if after is not None:
                    fields["after_done"] = after
                make = small_decode if kind == "d" else small_encode
                jobs.append(make(ring, (0x40 if ring == "hi" else 0x10) + index, index, **fields))
    rings = {"hi": {"base": "0x80000000", "size": 4}, "lo": {"base": "0x80010000", "size": 5}}
    write("ring_wrap", {"mem_latency": 200, "oms_offset": [2, 2], "rings": rings, "jobs": jobs, "aborts": []},
          ("jobs",))


def err_log_burst():
    jobs, aborts, commands = [], [], []
    count = {"hi": 0, "lo": 0}
    fill = "R 0F8 00000000 FFFFFFFF ERR"
    probe = "R 0FC 00000000 FFFFFFFF ERR"

    def rejected(ring, at):
        # a failed fetch on the high ring, Qm 3 on the normal ring
        count[ring] += 1
        jobs.append({"ring": ring, "tag": 0x10 * (ring == "hi") + count[ring], "bg": 2, "z": 96, "tbs": 904,
                     "e": 2400, "rv": 0, "qm": 3 if ring == "lo" else 4, "ncb": "full", "max_it": 6,
                     "budget": 60000, "harq_combine": 0, "harq_write": 0, "llr": "0xA0000000",
                     "out": "0xB0000000", "status": "0xB1000000", "doorbell_at": at})

    def attempt(start, entries, events, waits):
        commands.append({"at": start, "cmds": ["ERRLOG", "W 048 00000100 OK", "R 048 00000000 0000011F OK"]
                         + [fill] * entries})
        for at, lines in events:
            commands.append({"at": at, "cmds": lines})
        commands.append({"at": start + 900, "cmds": [f"WAITDONE {ring} {count[ring]}" for ring in waits]
                         + ["R 048 00000110 0000011F OK"]})

    start = 1000
    for ring, offset in (("lo", REJECT_OFFSET), ("hi", FETCH_OFFSET)):
        for delay in range(offset - SWEEP, offset + SWEEP + 1):
            rejected(ring, start + 300)
            attempt(start, 15, [(start + 300 + delay, [probe])], [ring])
            start += 1500

    # a full log and back-to-back reads, in each phase of the four-cycle read
    for ring, offset in (("lo", REJECT_OFFSET), ("hi", FETCH_OFFSET)):
        for phase in range(4):
            rejected(ring, start + 300)
            attempt(start, 16, [(start + 300 + offset - 12 + phase, [probe] * 9)], [ring])
            start += 1500

    for delay in range(REJECT_OFFSET - DROP_LAG - SWEEP, REJECT_OFFSET - DROP_LAG + SWEEP + 1):
        rejected("lo", start + 300)
        aborts.append({"ring": "hi", "tag": 0xE0 + (delay & 0x1F), "at": start + 300 + delay, "expect": "dropped"})
        attempt(start, 15, [], ["lo"])
        start += 1500

    # the waits come in the other order than the doorbells, so the model leaves either event to win
    for delay in range(REJECT_OFFSET - FETCH_OFFSET - SWEEP - 4, REJECT_OFFSET - FETCH_OFFSET + SWEEP + 5):
        rejected("lo", start + 300)
        rejected("hi", start + 300 + delay)
        attempt(start, 15, [], ["hi", "lo"])
        start += 1500

    jobs = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    rings = {"hi": {"base": "0x80000000", "size": 128}, "lo": {"base": "0x80010000", "size": 128}}
    write("err_log_burst", {
        "mem_latency": 128, "oms_offset": [2, 2], "rings": rings,
        "tb": {"lat_min": 64, "lat_max": 64, "reorder": 0},
        "slverr": [{"channel": "read", "start": "0x80000000", "end": "0x80002000"}],
        "errlog_contest": True, "jobs": jobs, "aborts": aborts, "apb_at": commands}, ("jobs", "aborts", "apb_at"))


def out_backpressure():
    def decode(ring, tag, index, at, large, **fields):
        if large:
            job = {"ring": ring, "tag": tag, "bg": 1, "tbs": 25176, "e": 17000, "rv": index % 4, "qm": 8,
                   "ncb": "full", "max_it": 6, "snr_db": 2.5}
        else:
            job = {"ring": ring, "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": index % 4, "qm": 4,
                   "ncb": "full", "max_it": 6, "snr_db": 2.0}
        job.update({"budget": 200000, "harq_combine": 0, "harq_write": 1,
                    "llr": address(0xA0000000 + index * 0x20000 + 5 * index),
                    "harq_in": address(0x90000000 + index * 0x40000),
                    "harq_out": address(0x90000000 + index * 0x40000),
                    "out": address(0xB0000000 + index * 0x2000 + 3 * index),
                    "status": address(0xB1000000 + index * 0x100), "doorbell_at": at})
        job.update(fields)
        return job

    def encode(ring, tag, index, at):
        return {"ring": ring, "op": "enc", "tag": tag, "bg": 1, "tbs": 25176, "e": 12288, "rv": index % 4, "qm": 8,
                "ncb": "full", "budget": 200000, "src": address(0xC0000000 + index * 0x10000 + index),
                "out": address(0xD0000000 + index * 0x10000 + 2 * index), "doorbell_at": at}

    jobs = [
        decode("lo", 0x21, 0, 0, True),
        decode("lo", 0x22, 1, 0, False),
        decode("lo", 0x23, 2, 0, True, harq_combine=1, harq_init="random", harq_in="0x90400000"),
        decode("lo", 0x24, 3, 0, False),
        decode("lo", 0x25, 4, 0, True),
        decode("hi", 0x41, 5, 3000, False),
        decode("hi", 0x42, 6, 9000, True),
        decode("hi", 0x43, 7, 16000, False),
        decode("hi", 0x44, 8, 16000, False),
        encode("lo", 0x26, 9, 0),
        decode("lo", 0x27, 10, 0, False),
        encode("hi", 0x45, 11, 5000),
        decode("hi", 0x46, 12, 5000, True),
        encode("hi", 0x47, 13, 12000),
    ]
    jobs = sorted(jobs, key=lambda job: (job["ring"] == "lo", job["doorbell_at"]))
    write("out_backpressure", {
        "mem_latency": 1400, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"lat_min": 40, "lat_max": 192, "aw_ready": 60, "w_ready": 70, "w_stall_period": 1000,
               "w_stall_len": 500, "b_stall_period": 1300, "b_stall_len": 700},
        "jobs": jobs, "aborts": []}, ("jobs",))


def enc_offer_wait():
    hi, lo, aborts, slverr = [], [], [], []
    count = [0]

    def encode(ring, at, large=False):
        index = count[0]
        count[0] += 1
        if large:
            job = {"ring": ring, "op": "enc", "tag": 1 + index % 200, "bg": 1, "tbs": 25176, "e": 12288,
                   "rv": index % 4, "qm": 8, "ncb": "full", "budget": 30000}
        else:
            job = {"ring": ring, "op": "enc", "tag": 1 + index % 200, "bg": 2, "z": 96, "tbs": 904, "e": 2400,
                   "rv": index % 4, "qm": [2, 4, 6][index % 3], "ncb": "full", "budget": 20000}
        job.update({"src": address(0xC0000000 + index * 0x10000), "out": address(0xD0000000 + index * 0x10000),
                    "doorbell_at": at})
        (hi if ring == "hi" else lo).append(job)
        return job

    start = 0
    for delta in range(-24, 25):
        encode("lo", start + max(0, -delta))
        encode("hi", start + max(0, delta))
        start += 2500
    for _ in range(3):
        for _ in range(2):
            encode("lo", start)
            encode("hi", start)
        start += 5000
    for k in range(8):
        for _ in range(2):
            encode("lo", start, large=True)
        encode("hi", start + 1300 + 60 * k)
        encode("hi", start + 1900 + 60 * k)
        start += 6000
    for k in range(4):
        ring = "lo" if k % 2 == 0 else "hi"
        first = encode(ring, start, large=True)
        if k < 2:
            source = int(first["src"], 16)
            slverr.append({"channel": "read", "start": address(source + 64), "end": address(source + 128)})
        else:
            aborts.append({"ring": ring, "tag": first["tag"], "at": start + 900, "expect": "running"})
        encode(ring, start)
        encode(ring, start, large=True)
        start += 8000
    rings = {"hi": {"base": "0x80000000", "size": 256}, "lo": {"base": "0x80010000", "size": 256}}
    write("enc_offer_wait", {
        "mem_latency": 200, "oms_offset": [2, 2], "rings": rings,
        "tb": {"lat_min": 96, "lat_max": 96, "reorder": 0}, "slverr": slverr,
        "jobs": hi + lo, "aborts": aborts}, ("jobs", "aborts"))


def abort_at_record():
    jobs, aborts = [], []

    def job(ring, kind, tag, after):
        index = len(jobs)
        if kind == "dec":
            fields = {"ring": ring, "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": 0, "qm": 4,
                      "ncb": "full", "max_it": 6, "budget": 60000, "harq_combine": 0, "harq_write": 0,
                      "tb_id": "dec", "llr": address(0xA0000000 + index * 0x1000),
                      "out": address(0xB0000000 + index * 0x100), "status": address(0xB1000000 + index * 0x40)}
        else:
            fields = {"ring": ring, "op": "enc", "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": 0,
                      "qm": 4, "ncb": "full", "budget": 20000, "tb_id": "enc",
                      "src": address(0xC0000000 + index * 0x100), "out": address(0xD0000000 + index * 0x400)}
        fields.update({"doorbell_at": 2 if ring == "hi" else 0, "after_done": after})
        jobs.append(fields)
        return index

    def sweep(ring, kind, offsets, tag):
        # every doorbell waits for the ring to drain and rings the witness of the previous tag with the target
        rung = sum(1 for other in jobs if other["ring"] == ring)
        job(ring, kind, tag, rung)
        reference = job(ring, kind, tag + 1, rung)
        previous, rung, tag = tag + 1, rung + 2, tag + 2
        for offset in offsets:
            job(ring, kind, previous, rung)
            target = job(ring, kind, tag, rung)
            aborts.append({"ring": ring, "tag": tag, "job": target, "reference": reference, "record_offset": offset})
            previous, rung, tag = tag, rung + 2, tag + 1
        job(ring, kind, previous, rung)
        return tag

    offsets = [-1200, -800, -500, -300, -200, -140, -100, -70, -50, -40] + list(range(-30, 11)) + [14, 20, 30, 60, 200]
    tag = sweep("lo", "dec", offsets, 1)
    tag = sweep("lo", "enc", offsets, tag)
    sweep("hi", "dec", [-300, -100] + list(range(-20, 7)) + [40], tag)
    rings = {"hi": {"base": "0x80000000", "size": 128}, "lo": {"base": "0x80010000", "size": 512}}
    write("abort_at_record", {
        "mem_latency": 128, "oms_offset": [2, 2], "rings": rings,
        "tb": {"lat_min": 64, "lat_max": 64, "reorder": 0},
        "apb_at": [{"at": 1, "cmds": ["WAITPEND lo 0"]}],
        "abort_span": {"lo": [-12, 4], "hi": [-12, 4]}, "refill_drains_log": True,
        "jobs": jobs, "aborts": aborts}, ("jobs", "aborts"))


def ar_backpressure():
    jobs, aborts, stalls = [], [], []

    def decode(ring, tag, at, bg, tbs, e, qm, **fields):
        index = len(jobs)
        job = {"ring": ring, "tag": tag, "bg": bg, "tbs": tbs, "e": e, "rv": index % 4, "qm": qm, "ncb": "full",
               "max_it": 6, "budget": 100000, "harq_combine": 0, "harq_write": 1,
               "llr": address(0xA0000000 + index * 0x20000 + 5 * index),
               "harq_in": address(0x90000000 + index * 0x40000),
               "harq_out": address(0x90020000 + index * 0x40000),
               "out": address(0xB0000000 + index * 0x4000 + 3 * index),
               "status": address(0xB1000000 + index * 0x100), "snr_db": 1.5, "doorbell_at": at}
        job.update(fields)
        jobs.append(job)
        return job

    def encode(ring, tag, at, bg, tbs, e, qm, abort_after=None, **fields):
        index = len(jobs)
        job = {"ring": ring, "op": "enc", "tag": tag, "bg": bg, "tbs": tbs, "e": e, "rv": index % 4, "qm": qm,
               "ncb": "full", "budget": 60000, "src": address(0xC0000000 + index * 0x10000 + 7 * index),
               "out": address(0xD0000000 + index * 0x10000 + 3 * index), "doorbell_at": at}
        job.update(fields)
        jobs.append(job)
        if abort_after is not None:
            aborts.append({"ring": ring, "tag": tag, "at": at + abort_after})
        return job

    # the normal ring starts with two encodes aborted while they read, because a decode ahead of an
    # encode holds back its fetch until the decode has issued every code block
    encode("lo", 0x12, 0, 1, 84216, 12000, 8, abort_after=1500)
    encode("lo", 0x14, 0, 1, 84216, 6000, 2, abort_after=4800)
    first = decode("lo", 0x11, 0, 1, 25176, 17000, 8, tb_id="lo_tb")
    encode("lo", 0x13, 0, 1, 25248, 12288, 8)
    decode("lo", 0x15, 0, 2, 8976, 9000, 4, harq_combine=1, harq_init="random")
    decode("lo", 0x16, 0, 1, 25176, 17000, 8, tb_id="lo_tb", rv=2, harq_combine=1, harq_init="keep",
           harq_in=first["harq_out"])
    encode("lo", 0x17, 0, 2, 4584, 3604, 4)
    decode("lo", 0x18, 0, 2, 904, 2400, 4, z=96)
    encode("lo", 0x19, 0, 2, 904, 2400, 4, z=96)
    decode("lo", 0x1A, 0, 1, 9000, 4800, 2, harq_write=0)

    # the high ring preempts both engines, and one encode and one decode are aborted while running
    decode("hi", 0x41, 1200, 2, 904, 2400, 4, z=96, harq_combine=1, harq_init="random")
    encode("hi", 0x42, 2000, 1, 25248, 12288, 8)
    encode("hi", 0x43, 5000, 1, 84216, 12000, 6, abort_after=2000)
    retransmitted = decode("hi", 0x44, 6000, 1, 9000, 4800, 2, tb_id="hi_tb")
    decode("hi", 0x45, 9000, 1, 9000, 4800, 2, tb_id="hi_tb", rv=3, harq_combine=1, harq_init="keep",
           harq_in=retransmitted["harq_out"])
    encode("hi", 0x46, 12000, 2, 8976, 20000, 4)
    decode("hi", 0x47, 13000, 1, 84216, 12000, 8, snr_db=-1.0)
    aborts.append({"ring": "hi", "tag": 0x47, "at": 14800})
    encode("hi", 0x48, 14000, 2, 904, 2400, 4, z=96)
    decode("hi", 0x49, 17000, 2, 904, 2400, 4, z=96)

    # once the port is quiet, a normal-ring decode whose first read waits, and one more aborted encode
    # per ring, so that its own AR is the one waiting at the abort
    encode("hi", 0x4A, 46000, 1, 84216, 12000, 8, abort_after=1500)
    decode("lo", 0x1C, 50000, 2, 904, 2400, 4, z=96, harq_combine=1, harq_init="random")
    encode("lo", 0x1B, 52000, 1, 84216, 12000, 8, abort_after=1500)

    # ARREADY low from after the descriptor fetch of each job rung after the start until its first
    # commands have waited, and around every abort
    for job in jobs:
        if job["doorbell_at"] > 0:
            stalls.append([job["doorbell_at"] + 120, job["doorbell_at"] + 520])
    for abort in aborts:
        stalls.append([abort["at"] - 500, abort["at"] + 200])
    stalls.sort()
    jobs = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    write("ar_backpressure", {
        "mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"ar_ready": 70, "ar_stall_period": 3000, "ar_stall_len": 350, "ar_fetch_stall_len": 400,
               "ar_fetch_stall_delay": 100, "ar_stalls": stalls, "ar_mon": 1},
        "jobs": jobs, "aborts": sorted(aborts, key=lambda abort: abort["at"])}, ("jobs", "aborts"))


def enc_rate_cross():
    # per base graph: Z, A, a limited Ncb at K - 2Z and one between K - 2Z and N
    codes = {1: (16, 200, (320, 700)), 2: (16, 96, (128, 500))}
    jobs = []
    for bg, (z, tbs, limits) in codes.items():
        for rv in range(4):
            for limited in (False, True):
                for position, qm in enumerate((1, 2, 4, 6, 8)):
                    index = len(jobs)
                    ncb = limits[(rv + position) % 2] if limited else "full"
                    jobs.append({"ring": "hi" if index % 2 else "lo", "op": "enc", "tag": 1 + index, "bg": bg,
                                 "z": z, "tbs": tbs, "e": 480 if position % 2 else 1200, "rv": rv, "qm": qm,
                                 "ncb": ncb, "budget": 20000, "src": address(0xC0000000 + index * 0x10000),
                                 "out": address(0xD0000000 + index * 0x10000 + index % 7), "doorbell_at": 0})
    jobs = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    write("enc_rate_cross", {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "jobs": jobs, "aborts": []},
          ("jobs",))


def preempt_last_layer():
    # each pair starts from an idle instance, so the high-ring start moves by one cycle per pair
    lo, hi = [], []
    at = 2000
    for bg in (1, 2):
        for delay in range(LAST_LAYER_DELAY[bg] - LAST_LAYER_SWEEP, LAST_LAYER_DELAY[bg] + LAST_LAYER_SWEEP + 1):
            index = len(lo)
            job = {"ring": "lo", "tag": 1 + index, "bg": bg, "tbs": 504, "e": 1200, "rv": index % 4, "qm": 2,
                   "ncb": "full", "max_it": 6, "budget": {"cost": 2, "plus": 40}, "harq_combine": 0,
                   "harq_write": 0, "llr": address(0xA0000000 + index * 0x1000),
                   "out": address(0xB0000000 + index * 0x200), "status": address(0xB1000000 + index * 0x40),
                   "snr_db": -1.0, "doorbell_at": at}
            if bg == 2:
                job["z"] = 64
            lo.append(job)
            hi.append({"ring": "hi", "tag": 1 + index, "bg": 2, "z": 16, "tbs": 96, "e": 480, "rv": 0, "qm": 2,
                       "ncb": "full", "max_it": 1, "budget": 20000, "harq_combine": 0, "harq_write": 0,
                       "llr": address(0xA8000000 + index * 0x1000), "out": address(0xB8000000 + index * 0x200),
                       "status": address(0xB9000000 + index * 0x40), "snr_db": 2.0, "doorbell_at": at + delay})
            at += 3000
    rings = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 64}}
    write("preempt_last_layer", {
        "mem_latency": 200, "oms_offset": [2, 2], "rings": rings,
        "tb": {"lat_min": 100, "lat_max": 100, "reorder": 0}, "jobs": hi + lo, "aborts": []}, ("jobs",))


def enc_copy_wait():
    # Ncb - F = 60 of base graph 2 at Z = 10 and K' = 80 gives a copy with a wait and an extension
    # phase, and C > 1 needs A > 3824, so the encode has 69 code blocks. The first nine are long, so
    # that their output holds every later copy until a circular buffer frees.
    lo, hi = [], []
    at = 2000
    for phase in range(2, 14):
        index = len(lo)
        lo.append({"ring": "lo", "op": "enc", "tag": 1 + index, "bg": 2, "z": 10, "c": 69, "kp": 80, "tbs": 3840,
                   "e0": 20000, "e0_count": 9, "e1": 64, "rv": 0, "qm": 2, "ncb": 80, "budget": 100000,
                   "src": address(0xC0000000 + index * 0x10000), "out": address(0xD0000000 + index * 0x100000),
                   "doorbell_at": at})
        hi.append({"ring": "hi", "op": "enc", "tag": 0x40 + index, "bg": 2, "z": 16, "tbs": 96, "e": 64, "rv": 0,
                   "qm": 2, "ncb": "full", "budget": 20000, "src": address(0xC8000000 + index * 0x10000),
                   "out": address(0xD8000000 + index * 0x10000),
                   "doorbell_at": at + COPY_START + phase - HI_COPY_DELAY})
        at += 16000
    write("enc_copy_wait", {
        "mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"lat_min": 100, "lat_max": 100, "reorder": 0}, "jobs": hi + lo, "aborts": []}, ("jobs",))


def abort_past_p():
    """Held aborts whose last descriptor below P fails its fetch, with a job of the same tag rung past P.

    ARREADY stays low over the doorbells and the first abort writes, so the aborts are held until the failed
    descriptor arrives. A burst of abort writes on back-to-back transfers then meets that arrival and the
    fetch of the descriptor past P, starting a few cycles earlier or later in each round.
    """
    jobs, aborts, commands, stalls, slverr = [], [], [], [], []
    count = {"hi": 0, "lo": 0}
    spare = [0x80]

    def job(ring, tag, at):
        index = len(jobs)
        slot = int(RINGS[ring]["base"], 16) + 64 * count[ring]
        count[ring] += 1
        jobs.append({"ring": ring, "tag": tag, "bg": 2, "z": 16, "tbs": 96, "e": 480, "rv": 0, "qm": 2,
                     "ncb": "full", "max_it": 2, "budget": 60000, "harq_combine": 0, "harq_write": 0,
                     "llr": address(0xA0000000 + index * 0x1000), "out": address(0xB0000000 + index * 0x100),
                     "status": address(0xB1000000 + index * 0x40), "snr_db": 2.0, "doorbell_at": at})
        return slot

    def spare_tag():
        spare[0] = 0x80 + (spare[0] - 0x7F) % 0x80
        return spare[0]

    def round_(number, ring, held, position, burst, offset, claim=False):
        at = PAST_P_START + number * PAST_P_SPACING
        tag = 1 + number
        if claim:
            job(ring, tag, at)
        slot = job(ring, 0x7F, at)
        slverr.append({"channel": "read", "start": address(slot), "end": address(slot + 64)})
        tags = [spare_tag() for _ in range(held)]
        tags[position] = tag
        for k, abort_tag in enumerate(tags):
            expect = "queued" if claim and k == position else "dropped"
            aborts.append({"ring": ring, "tag": abort_tag, "at": at, "expect": expect})
        if claim:
            aborts.append({"ring": ring, "tag": tag, "at": at + 1, "expect": "dropped"})
        job(ring, tag, at + 2)

        # ARREADY rises once the doorbells and the held aborts are written, a transfer taking up to four cycles
        release = at + 4 * (held + 3 + int(claim))
        stalls.append([at - 20, release])
        for _ in range(burst):
            aborts.append({"ring": ring, "tag": spare_tag(), "at": release + offset, "expect": "dropped"})
        commands.append({"at": release + offset, "cmds": ["R 048 00000000 00000000"] * PAST_P_READS})
        commands.append({"at": at + PAST_P_SPACING - 400, "cmds": [f"WAITDONE {ring} {count[ring]}", "ERRLOG"]})

    number = 0
    for ring, rounds in (("lo", 22), ("hi", 6)):
        for k in range(rounds):
            held = 1 + k % 4
            round_(number, ring, held, (k // 4) % held, 4 + k % 3, k % 9 - 1)
            number += 1
        for held in (2, 4):
            round_(number, ring, held, held - 1, 5, number % 9 - 1, claim=True)
            number += 1

    jobs = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    rings = {"hi": {"base": "0x80000000", "size": 128}, "lo": {"base": "0x80010000", "size": 128}}
    write("abort_past_p", {
        "mem_latency": 200, "oms_offset": [2, 2], "rings": rings,
        "tb": {"lat_min": PAST_P_LATENCY, "lat_max": PAST_P_LATENCY, "reorder": 0, "apb_back_to_back": 1,
               "ar_stalls": stalls},
        "slverr": slverr, "jobs": jobs, "aborts": sorted(aborts, key=lambda abort: abort["at"]),
        "apb_at": commands}, ("jobs", "aborts", "apb_at", "slverr"))


def harq_order_intake():
    """Retransmissions whose task handshake meets the last HARQ write response of the job they combine.

    Each pair starts from an idle instance, and the retransmission's doorbell moves by one cycle per pair.
    """
    jobs = []
    at = 2000
    delays = range(HARQ_INTAKE_DELAY - HARQ_INTAKE_SWEEP, HARQ_INTAKE_DELAY + HARQ_INTAKE_SWEEP + 1)
    for pair, delay in enumerate(delays):
        harq = address(0x90000000 + pair * 0x1000)
        for second in (0, 1):
            index = len(jobs)
            jobs.append({"ring": "lo", "tag": 1 + index, "bg": 2, "z": 16, "tbs": 96, "e": 480,
                         "rv": 2 * second, "qm": 2, "ncb": "full", "max_it": 2, "budget": 60000,
                         "harq_combine": second, "harq_write": 1, "llr": address(0xA0000000 + index * 0x1000),
                         "harq_in": harq, "harq_out": harq, "out": address(0xB0000000 + index * 0x100),
                         "status": address(0xB1000000 + index * 0x40), "tb_id": f"pair{pair}", "snr_db": 0.0,
                         "doorbell_at": at + delay * second})
        at += 3000
    write("harq_order_intake", {
        "mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"lat_min": 100, "lat_max": 100, "reorder": 0}, "jobs": jobs, "aborts": []}, ("jobs",))


WRITERS = {"ring_wrap": ring_wrap, "err_log_burst": err_log_burst, "out_backpressure": out_backpressure,
           "enc_offer_wait": enc_offer_wait, "abort_at_record": abort_at_record, "ar_backpressure": ar_backpressure,
           "enc_rate_cross": enc_rate_cross, "preempt_last_layer": preempt_last_layer,
           "enc_copy_wait": enc_copy_wait, "abort_past_p": abort_past_p,
           "harq_order_intake": harq_order_intake}

if __name__ == "__main__":
    for name in sys.argv[1:] or list(WRITERS):
        WRITERS[name]()
