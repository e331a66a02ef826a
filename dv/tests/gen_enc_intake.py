#!/usr/bin/env python3
"""Write the scenarios of enc_intake_sizes, enc_crc_span, enc_abort_sweep, enc_preempt_boundary,
enc_desc_crc16_split and enc_desc_rules.

usage: gen_enc_intake.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import sys

from gen_cases import write

GENERATOR = "dv/tests/gen_enc_intake.py"
RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 64}}


def address(value):
    return f"0x{value:08X}"


def source_offset(tbs, end):
    """Byte offset of a source address whose transport block ends at byte end of a 64-byte word."""
    return (end + 1 - tbs // 8) % 64


# base graph, A, Z, C and K' (both None for the segmentation of the model), byte of its bus word
# at which the transport block ends, Qm, and E or ("g", G) for an uneven split that starts code blocks
# inside a byte of the stream
SIZES = [
    # crc16, single block, at the filler edges
    (1, 160, 8, None, None, 63, 2, 400),
    (1, 3504, 160, None, None, 0, 8, 4000),
    (1, 312, 15, None, None, 17, 4, 720),
    (1, 8, 11, None, None, 0, 1, 61),
    (1, 8, 2, None, None, 63, 2, 60),
    (1, 3824, 176, None, None, 31, 6, 4200),
    (1, 3824, 384, None, None, 1, 8, 4096),
    (2, 3824, 384, None, None, 62, 4, 4000),
    (2, 32, 5, None, None, 5, 2, 80),
    (2, 48, 7, None, None, 40, 6, 90),
    (2, 112, 13, None, None, 63, 1, 170),
    (2, 560, 64, None, None, 0, 8, 720),
    # crc24a, one block on base graph 1, and every size at which C changes
    (1, 3832, 176, None, None, 2, 2, 4000),
    (1, 8424, 384, None, None, 63, 8, 9000),
    (1, 8440, None, None, None, 7, 4, ("g", 9204)),
    (1, 16824, 384, None, None, 0, 6, 8700),
    (1, 16848, None, None, None, 33, 8, ("g", 18008)),
    (2, 3832, None, None, None, 63, 2, 2100),
    (2, 3832, 384, None, None, 9, 4, 2000),
    (2, 7608, 384, None, None, 0, 2, 4000),
    (2, 7632, None, None, None, 50, 6, ("g", 8112)),
    # ten short blocks, each boundary at another byte of the bus word
    (2, 3896, 44, 10, 416, 44, 4, 460),
]


# enc_abort_sweep: at a memory latency of exactly 32 cycles, a victim rung alone issues its record AW 870
# (normal ring) or 1,053 (high ring) cycles after its doorbell, and these windows of record offsets hold
# the last abort that claims it before it starts and the last one before each of its later blocks starts
ABORT_OFFSETS = {
    "lo": [-900] + list(range(-800, -793)) + list(range(-726, -719)) + list(range(-469, -462)),
    "hi": [-1100] + list(range(-983, -978)) + list(range(-651, -646)) + list(range(-361, -356)),
}
# beats of the victim's source that hold bytes of one code block only, since the model cannot place the error
# log entry of a beat that two blocks share
ERROR_BEATS = {"lo": [0, 3, 4, 7], "hi": [1, 6]}

# enc_preempt_boundary: rung alone at the same latency, an encode starts about 73 cycles after its doorbell
# and its first source beat arrives about 37 cycles later, and the victim starts its second and third blocks
# about 150 and 405 cycles after its doorbell. These delays of the high-ring doorbell make the two encodes start
# together and move the high-ring start and its first beats across the starts of the later victim blocks.
PREEMPT_DELTAS = list(range(-4, 5, 2)) + list(range(40, 76, 3)) + list(range(296, 332, 3))
PREEMPT_ABORT_LAG = 70
PREEMPT_SPACING = 1900


def enc_intake_sizes():
    """Every size of SIZES once on each ring, queued back to back, under read backpressure and R gaps."""
    jobs = []
    for ring in ("lo", "hi"):
        for bg, tbs, z, c, kp, end, qm, e in SIZES:
            index = len(jobs)
            if ring == "hi":
                end = 63 - end
            job = {"ring": ring, "op": "enc", "tag": 1 + index, "bg": bg, "tbs": tbs, "rv": index % 4, "qm": qm,
                   "ncb": "full", "budget": 400000,
                   "src": address(0xC0000000 + index * 0x10000 + source_offset(tbs, end)),
                   "out": address(0xD0000000 + index * 0x10000 + 11 * index % 64), "doorbell_at": 0}
            if z is not None:
                job["z"] = z
            if c is not None:
                job.update({"c": c, "kp": kp})
            if isinstance(e, tuple):
                job["g"] = e[1]
            else:
                job["e"] = e
            jobs.append(job)
    write("enc_intake_sizes", {
        "mem_latency": 128, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"lat_min": 16, "lat_max": 120, "ar_ready": 60, "r_gap": 30, "r_interleave": 1,
               "ar_stall_period": 1700, "ar_stall_len": 90},
        "jobs": jobs, "aborts": []}, ("jobs",), GENERATOR)


def enc_crc_span():
    """241 code blocks of 16 payload bits (base graph 2, Z = 4, K' = K = 40), so that the first byte of the
    CRC24A closes block 239 and the other two fill block 240, with a high-ring encode rung in its middle
    and a normal-ring encode queued behind it."""
    jobs = [
        {"ring": "hi", "op": "enc", "tag": 0x41, "bg": 2, "z": 16, "tbs": 96, "e": 240, "rv": 1, "qm": 2,
         "ncb": "full", "budget": 20000, "src": "0xC8000011", "out": "0xD8000005", "doorbell_at": 24000},
        {"ring": "lo", "op": "enc", "tag": 0x11, "bg": 2, "z": 4, "c": 241, "kp": 40, "tbs": 3832, "e": 40,
         "rv": 0, "qm": 2, "ncb": "full", "budget": 400000, "src": "0xC0000025", "out": "0xD0000003",
         "doorbell_at": 0},
        {"ring": "lo", "op": "enc", "tag": 0x12, "bg": 2, "z": 208, "tbs": 3832, "e": 2100, "rv": 2, "qm": 6,
         "ncb": "full", "budget": 40000, "src": "0xC0010026", "out": "0xD0010001", "doorbell_at": 0},
    ]
    write("enc_crc_span", {
        "mem_latency": 128, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"lat_min": 16, "lat_max": 120, "r_gap": 20}, "jobs": jobs, "aborts": []}, ("jobs",), GENERATOR)


def victim(ring, tag, index, after):
    """Three code blocks of 162 bytes from byte 5 of a bus word, so that every block boundary lies inside a beat."""
    return {"ring": ring, "op": "enc", "tag": tag, "bg": 2, "z": 144, "c": 3, "kp": 1320, "tbs": 3864, "e": 600,
            "rv": 0, "qm": 2, "ncb": "full", "budget": 40000, "tb_id": "victim",
            "src": address(0xC0000005 + index * 0x1000), "out": address(0xD0000000 + index * 0x1000),
            "doorbell_at": 0 if ring == "lo" else 2, "after_done": after}


def follower(ring, tag, index, after, large):
    """The job queued behind a victim, compared in full."""
    if large:
        job = {"bg": 1, "tbs": 3880, "e": 4400, "rv": index % 4, "qm": 4}
    else:
        job = {"bg": 2, "z": 16, "tbs": 96, "e": 240, "rv": index % 4, "qm": 2}
    job.update({"ring": ring, "op": "enc", "tag": tag, "ncb": "full", "budget": 40000,
                "src": address(0xC8000000 + index * 0x1000 + index % 61),
                "out": address(0xD8000000 + index * 0x1000 + index % 7),
                "doorbell_at": 0 if ring == "lo" else 2, "after_done": after})
    return job


def enc_abort_sweep():
    """Rounds of a victim and a follower rung together on an idle ring, the victim aborted at an offset from
    its record, in windows around the cycles at which it starts its job and each of its later code blocks."""
    jobs, aborts, slverr = [], [], []
    for ring in ("lo", "hi"):
        rung = len(jobs)
        reference = rung
        jobs.append(victim(ring, 1, len(jobs), 0))
        jobs.append(follower(ring, 0xF0, len(jobs), 0, False))
        tag = 2
        for number, offset in enumerate(ABORT_OFFSETS[ring]):
            index = len(jobs)
            after = index - rung
            jobs.append(victim(ring, tag, index, after))
            jobs.append(follower(ring, 0xF0 + number % 2, index + 1, after, number % 3 == 2))
            aborts.append({"ring": ring, "tag": tag, "job": index, "reference": reference, "record_offset": offset})
            tag += 1

        # read errors on the beats of a victim, so that its intake stops in every block
        for beat in ERROR_BEATS[ring]:
            index = len(jobs)
            after = index - rung
            job = victim(ring, tag, index, after)
            job["tb_id"] = f"error{beat}"
            start = int(job["src"], 16) // 64 * 64 + 64 * beat
            slverr.append({"channel": "read", "start": address(start), "end": address(start + 64)})
            jobs.append(job)
            jobs.append(follower(ring, 0xF2, index + 1, after, beat % 2 == 1))
            tag += 1
    rings = {"hi": {"base": "0x80000000", "size": 1024}, "lo": {"base": "0x80010000", "size": 1024}}
    write("enc_abort_sweep", {
        "mem_latency": 64, "oms_offset": [2, 2], "rings": rings,
        "tb": {"lat_min": 32, "lat_max": 32, "reorder": 0},
        "apb_at": [{"at": 1, "cmds": ["WAITPEND lo 0"]}], "refill_drains_log": True,
        "slverr": slverr, "jobs": jobs, "aborts": aborts}, ("jobs", "aborts", "slverr"), GENERATOR)


def enc_preempt_boundary():
    """Pairs on an idle instance: a normal-ring victim with a follower queued behind it, and a high-ring encode
    rung so that it starts near the start of one of the victim's code blocks. Every third victim is also
    aborted as the high-ring encode starts."""
    lo, hi, aborts = [], [], []
    at = 1000
    for number, delta in enumerate(PREEMPT_DELTAS):
        index = 2 * number
        first = victim("lo", 1 + number, index, 0)
        first.pop("after_done")
        first["doorbell_at"] = at
        second = follower("lo", 0x80 + number, index + 1, 0, number % 4 == 1)
        second.pop("after_done")
        second["doorbell_at"] = at
        lo += [first, second]
        if number % 4 == 3:
            high = {"bg": 2, "tbs": 3832, "e": 1200, "rv": 1, "qm": 4}
        else:
            high = {"bg": 2, "z": 16, "tbs": 96, "e": 240, "rv": number % 4, "qm": 2}
        high.update({"ring": "hi", "op": "enc", "tag": 0x40 + number, "ncb": "full", "budget": 20000,
                     "src": address(0xCC000000 + number * 0x1000 + number % 64),
                     "out": address(0xDC000000 + number * 0x1000 + number % 5), "doorbell_at": at + delta})
        hi.append(high)
        if number % 3 == 2:
            aborts.append({"ring": "lo", "tag": first["tag"], "at": at + delta + PREEMPT_ABORT_LAG})
        at += PREEMPT_SPACING
    write("enc_preempt_boundary", {
        "mem_latency": 64, "oms_offset": [2, 2], "rings": RINGS,
        "tb": {"lat_min": 32, "lat_max": 32, "reorder": 0}, "jobs": hi + lo, "aborts": aborts},
        ("jobs", "aborts"), GENERATOR)


def enc_desc_crc16_split():
    """Descriptors with C > 1 and A <= 3824 that meet every other rule of the check, C (K' - 24) = A + 24 among
    them, so that they carry a CRC16 split over several code blocks. The check must reject each one, and a valid
    job of the same ring behind it must run."""
    split = [
        ("lo", "enc", 1, 26, 1000, 2, 536),
        ("hi", "enc", 2, 208, 3816, 2, 1944),
        ("lo", "dec", 2, 56, 1000, 2, 536),
        ("hi", "dec", 1, 26, 2024, 4, 536),
        ("lo", "enc", 2, 384, 3816, 2, 1944),
    ]
    jobs = []
    for number, (ring, op, bg, z, tbs, c, kp) in enumerate(split):
        index = 2 * number
        job = {"ring": ring, "op": op, "tag": 0x30 + number, "bg": bg, "z": z, "c": c, "kp": kp, "tbs": tbs,
               "e": 1200, "rv": 0, "qm": 2, "ncb": "full", "budget": 40000, "doorbell_at": 1500 * number}
        valid = {"ring": ring, "op": op, "tag": 0x50 + number, "bg": 2, "z": 16, "tbs": 96, "e": 240,
                 "rv": number % 4, "qm": 2, "ncb": "full", "budget": 40000, "doorbell_at": 1500 * number}
        for entry, offset in ((job, index), (valid, index + 1)):
            if op == "enc":
                entry.update({"src": address(0xC0000000 + offset * 0x1000 + 3 * offset),
                              "out": address(0xD0000000 + offset * 0x1000 + offset)})
            else:
                entry.update({"max_it": 4, "harq_combine": 0, "harq_write": 0, "snr_db": 3.0,
                              "llr": address(0xA0000000 + offset * 0x1000),
                              "out": address(0xB0000000 + offset * 0x1000),
                              "status": address(0xB1000000 + offset * 0x100)})
        jobs += [job, valid]
    jobs = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    write("enc_desc_crc16_split", {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "jobs": jobs,
                                   "aborts": []}, ("jobs",), GENERATOR)


# encode descriptors that break one rule of the check each, as raw fields over a small valid encode
REJECTED = [
    {"tbs": 0, "c": 1, "kp": 16, "z": 16},
    {"tbs": 96, "c": 0, "kp": 112, "z": 16},
    {"bg": 2, "tbs": 3856, "c": 2, "kp": 1964, "z": 208},
    {"bg": 2, "tbs": 3848, "c": 2, "kp": 1968, "z": 208},
    {"bg": 2, "tbs": 112, "c": 1, "kp": 128, "z": 64},
    {"bg": 2, "tbs": 112, "c": 1, "kp": 128, "z": 12},
    {"tbs": 96, "c": 1, "kp": 112, "z": 16, "ncb": 801},
    {"bg": 1, "tbs": 200, "c": 1, "kp": 216, "z": 16, "ncb": 319},
    {"bg": 2, "tbs": 3832, "c": 2, "kp": 1952, "z": 208, "e0": 1200, "e0_count": 1, "e1": 0},
    {"bg": 2, "tbs": 3832, "c": 2, "kp": 1952, "z": 208, "e0": 0, "e0_count": 1, "e1": 1200},
    {"bg": 2, "tbs": 3832, "c": 2, "kp": 1952, "z": 208, "qm": 4, "e0": 1200, "e0_count": 1, "e1": 1202},
    {"bg": 2, "tbs": 3832, "c": 2, "kp": 1952, "z": 208, "e0": 1200, "e0_count": 3, "e1": 1200},
    {"tbs": 96, "c": 1, "kp": 112, "z": 16, "qm": 5, "e": 240},
    {"tbs": 96, "c": 1, "kp": 112, "z": 385},
]


def enc_desc_rules():
    """Every encode descriptor of REJECTED on the normal ring and every other one again on the high ring, each
    followed by a valid encode, with the error log drained between the rings."""
    jobs = []
    for ring, rules, at in (("lo", REJECTED, 0), ("hi", REJECTED[1::2], 8000)):
        for number, rule in enumerate(rules):
            index = len(jobs)
            job = {"ring": ring, "op": "enc", "tag": index + 1, "bg": 2, "e": 240, "rv": number % 4, "qm": 2,
                   "ncb": "full", "budget": 40000, "src": address(0xC0000000 + index * 0x1000 + index % 64),
                   "out": address(0xD0000000 + index * 0x1000 + index % 3), "doorbell_at": at}
            job.update(rule)
            if "e0" in rule:
                job.pop("e")
            jobs.append(job)
            valid = {"ring": ring, "op": "enc", "tag": 0x80 + index, "bg": 2, "z": 16, "tbs": 96, "e": 240,
                     "rv": number % 4, "qm": 2, "ncb": "full", "budget": 40000,
                     "src": address(0xC8000000 + index * 0x1000 + index % 61),
                     "out": address(0xD8000000 + index * 0x1000 + index % 5), "doorbell_at": at}
            jobs.append(valid)
    jobs = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    commands = [{"at": 7000, "cmds": [f"WAITDONE lo {2 * len(REJECTED)}", "ERRLOG"]}]
    write("enc_desc_rules", {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS, "jobs": jobs, "aborts": [],
                             "apb_at": commands}, ("jobs", "apb_at"), GENERATOR)


WRITERS = {"enc_intake_sizes": enc_intake_sizes, "enc_crc_span": enc_crc_span, "enc_abort_sweep": enc_abort_sweep,
           "enc_preempt_boundary": enc_preempt_boundary, "enc_desc_crc16_split": enc_desc_crc16_split,
           "enc_desc_rules": enc_desc_rules}

if __name__ == "__main__":
    for name in sys.argv[1:] or list(WRITERS):
        WRITERS[name]()
