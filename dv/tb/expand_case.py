#!/usr/bin/env python3
"""Write the scenario of one test and seed: the case file itself, or jobs drawn from the seed.

usage: expand_case.py <case.json> <seed> <out dir>

A case with a "random" object gets its jobs, and optionally its memory-model knobs, drawn
from the seed, so one case file gives a different regression job mix per seed, and one with an
"abort_random" object gets episodes of jobs and aborts with reused tags. A case with
a "sweep" object gets one job per lifting size and base graph, or the seed's share of them.
A case with a "pack_random" object gets episodes of jobs that pack behind a running decode.
A decode with "llr_from" also gets a line in loopback.txt, from which the testbench writes
its LLRs out of the encoder's output.
"""

import json
import random
import sys
from pathlib import Path

from dlp_model import codec, crc
from dlp_model.job import encode_cost, job_cost
from dlp_model.tables import all_z, cycles_per_iteration, legal_z
from dlp_model.vectors import job_descriptor, number

# transport blocks of several code blocks that split evenly (38.212 5.2.2)
MULTI_CB = {1: [9000, 25176, 16848], 2: [8976, 4584]}
QM = [1, 2, 4, 6, 8]
# lifting sizes that pack, drawn by a random case with a "small_z" share
SMALL_Z = [(2, 48), (2, 48), (2, 16), (1, 32), (1, 96), (2, 144), (1, 192)]
# AR stall windows that the runner reads
AR_STALLS = 32


def draw_tbs(rng, bg):
    if rng.random() < 0.2:
        return rng.choice(MULTI_CB[bg])
    top = 8424 if bg == 1 else 3816
    return 8 * rng.randint(1, top // 8)


def small_z_block(rng):
    """Base graph, Z and a single-block transport block from a few packable lifting sizes."""
    bg, z = rng.choice(SMALL_Z)
    k = z * (22 if bg == 1 else 10)
    sizes = [tbs for tbs in range(8, k, 8) if 2 * z < tbs + crc.tb_crc_length(tbs) <= k]
    return bg, z, rng.choice(sizes[len(sizes) // 3:])


def fresh_job(rng, index, ring, small_z=0.0):
    bg = rng.choice([1, 2])
    tbs = draw_tbs(rng, bg)
    seg = codec.segment_params(tbs, bg)
    extra = {}

    # a lifting size that packs, or one above the smallest, which leaves more fillers
    if small_z and rng.random() < small_z:
        bg, z, tbs = small_z_block(rng)
        seg = codec.segment_params(tbs, bg, z)
        extra["z"] = z
    elif rng.random() < 0.3:
        larger = [z for z in range(seg.z + 1, 385) if legal_z(z)]
        if larger:
            seg = codec.segment_params(tbs, bg, rng.choice(larger[:12]))
            extra["z"] = seg.z
    qm = rng.choice(QM)
    k = seg.z * (22 if bg == 1 else 10)
    n = (66 if bg == 1 else 50) * seg.z
    e = max(qm, int(seg.kp / rng.uniform(0.3, 0.92)) // qm * qm)
    job = {"ring": ring, "tag": rng.randint(1, 255), "bg": bg, "tbs": tbs, "e": e, "qm": qm,
           "rv": rng.randint(0, 3), "max_it": rng.randint(1, 12), "snr_db": round(rng.uniform(-1.0, 4.0), 1),
           "harq_combine": 0, "harq_write": int(rng.random() < 0.5)}
    job.update(extra)
    if rng.random() < 0.3:
        job["ncb"] = rng.randint(k - 2 * seg.z, n)
    if rng.random() < 0.2:
        job["harq_combine"] = 1
        job["harq_init"] = "random"
    return job


def addresses(index):
    harq = 0x90000000 + index * 0x40000
    return {"llr": f"0x{0xA0000000 + index * 0x10000 + 7 * index:08X}",
            "harq_in": f"0x{harq:08X}", "harq_out": f"0x{harq:08X}",
            "out": f"0x{0xB0000000 + index * 0x2000:08X}",
            "status": f"0x{0xB1000000 + index * 0x100:08X}"}


def set_budget(rng, job, latency):
    d = job_descriptor(job)
    cpi = cycles_per_iteration(job["bg"])
    high = job["ring"] == "hi"
    # a rejected job's budget stays clear of its own completion time, which depends on memory timing
    if rng.random() < 0.05:
        job["budget"] = rng.randint(2 * latency + 200, job_cost(d, 0, high, latency, cpi) - 1)
    else:
        cap = rng.randint(0, job["max_it"])
        job["budget"] = job_cost(d, cap, high, latency, cpi) + rng.randint(0, 300)


def expand(case, seed):
    spec = case.pop("random")
    rng = random.Random(f"{case.get('name', '')}:{seed}")
    latency = int(case.get("mem_latency", 200))
    count = rng.randint(*spec.get("jobs", [6, 10]))
    span = spec.get("doorbell_span", 20000)
    jobs = []
    for index in range(count):
        ring = "hi" if rng.random() < spec.get("hi_share", 0.35) else "lo"
        earlier = [j for j in jobs if j["ring"] == ring and j["harq_write"]]
        if earlier and rng.random() < spec.get("retransmit", 0.3):
            base = rng.choice(earlier)
            job = dict(base)
            job.update({"tag": rng.randint(1, 255), "rv": rng.randint(0, 3), "harq_combine": 1, "harq_write": 1,
                        "harq_init": "keep", "llr": addresses(index)["llr"], "out": addresses(index)["out"],
                        "status": addresses(index)["status"], "harq_in": base["harq_out"],
                        "snr_db": round(rng.uniform(-2.0, 2.0), 1)})
            job["tb_id"] = base.setdefault("tb_id", f"tb{jobs.index(base)}")
            job["doorbell_at"] = max(base["doorbell_at"], rng.randint(0, span))
        else:
            job = fresh_job(rng, index, ring, spec.get("small_z", 0.0))
            job.update(addresses(index))
            job["doorbell_at"] = rng.randint(0, span) if rng.random() < 0.7 else 0
        set_budget(rng, job, latency)
        jobs.append(job)
    jobs.sort(key=lambda j: j["doorbell_at"])
    case["jobs"] = jobs
    case["oms_offset"] = [rng.randint(0, 4), rng.randint(0, 4)]

    # an abort may hit any job with its tag, so its ring keeps no HARQ chain through it
    aborts = []
    if rng.random() < spec.get("abort", 0.0):
        victim = rng.choice(jobs)
        chained = any(j.get("tb_id") and j.get("tb_id") == victim.get("tb_id") for j in jobs if j is not victim)
        if not chained:
            aborts.append({"ring": victim["ring"], "tag": victim["tag"],
                           "at": victim["doorbell_at"] + rng.randint(0, 6000)})
    case["aborts"] = aborts
    if spec.get("memory", False):
        single = [j for j in jobs if job_descriptor(j).c == 1 and not j.get("tb_id")]
        if single and rng.random() < 0.3:
            victim = rng.choice(single)
            # one whole beat, so that exactly one read burst fails and logs one entry
            start = (int(victim["llr"], 16) + 64 * rng.randint(0, max(0, victim["e"] // 64 - 1))) // 64 * 64
            case["slverr"] = [{"channel": "read", "start": f"0x{start:08X}", "end": f"0x{start + 64:08X}"}]
        case["tb"] = {"write_at_b": rng.randint(0, 1),
                      "lat_min": rng.randint(1, latency // 2), "lat_max": rng.randint(latency // 2, latency - 8),
                      "ar_ready": rng.randint(50, 100), "aw_ready": rng.randint(50, 100),
                      "w_ready": rng.randint(50, 100), "r_gap": rng.randint(0, 30),
                      "r_interleave": rng.randint(0, 1)}
    add_encodes(case, spec, seed, latency)
    return case


def fresh_encode(rng, index, ring, tags):
    bg = rng.choice([1, 2])
    tbs = draw_tbs(rng, bg)
    seg = codec.segment_params(tbs, bg)
    job = {"ring": ring, "op": "enc", "tag": rng.choice(tags), "bg": bg, "tbs": tbs, "qm": rng.choice(QM),
           "rv": rng.randint(0, 3), "src": f"0x{0xC0000000 + index * 0x10000 + rng.randint(0, 63):08X}",
           "out": f"0x{0xD0000000 + index * 0x10000 + rng.randint(0, 63):08X}"}
    if rng.random() < 0.3:
        larger = [z for z in range(seg.z + 1, 385) if legal_z(z)]
        if larger:
            seg = codec.segment_params(tbs, bg, rng.choice(larger[:12]))
            job["z"] = seg.z
    qm = job["qm"]
    k = seg.z * (22 if bg == 1 else 10)
    if rng.random() < 0.3:
        job["ncb"] = rng.randint(k - 2 * seg.z, (66 if bg == 1 else 50) * seg.z)
    e = max(qm, int(seg.kp / rng.uniform(0.3, 0.92)) // qm * qm)
    if seg.c > 1 and rng.random() < 0.5:
        # an uneven split, so that code blocks start inside a byte
        job["g"] = seg.c * e + qm * rng.randint(1, seg.c - 1)
    else:
        job["e"] = e
    if rng.random() < 0.2:
        job["fence"] = 1
    return job


def loopback_decode(rng, encode, index, latency):
    job = {key: encode[key] for key in ("ring", "bg", "tbs", "z", "qm", "rv", "ncb", "e", "g") if key in encode}
    job.update({"tag": encode["tag"], "max_it": rng.randint(4, 12), "harq_combine": 0,
                "harq_write": int(rng.random() < 0.5), "fence": 1,
                "llr": f"0x{0xA8000000 + index * 0x10000 + rng.randint(0, 63):08X}",
                "harq_in": f"0x{0x98000000 + index * 0x40000:08X}", "harq_out": f"0x{0x98000000 + index * 0x40000:08X}",
                "out": f"0x{0xB8000000 + index * 0x2000:08X}", "status": f"0x{0xB9000000 + index * 0x100:08X}",
                "llr_from": {"source": encode, "magnitude": rng.choice([6, 20, 64, 127])},
                "doorbell_at": encode["doorbell_at"] + rng.randint(0, 3000)})
    set_budget(rng, job, latency)
    return job


def add_encodes(case, spec, seed, latency):
    """Encode jobs on both rings, some feeding a fenced decode of their ring through the testbench.

    The encodes take their own random stream, so the decodes of a seed stay as they were.
    """
    rng = random.Random(f"{case.get('name', '')}:{seed}:enc")
    span = spec.get("doorbell_span", 20000)
    jobs = case["jobs"]
    aborted = {(a["ring"], a["tag"]) for a in case["aborts"]}
    added, fed = [], []
    for index in range(rng.randint(*spec.get("encodes", [2, 5]))):
        ring = "hi" if rng.random() < spec.get("hi_share", 0.35) else "lo"
        tags = [tag for tag in range(1, 256) if (ring, tag) not in aborted]
        job = fresh_encode(rng, index, ring, tags)
        job["doorbell_at"] = rng.randint(0, span) if rng.random() < 0.7 else 0
        cost = encode_cost(job_descriptor(job), ring == "hi", latency)
        if rng.random() < 0.05:
            job["budget"] = rng.randint(2 * latency + 200, cost - 1)
        else:
            job["budget"] = cost + rng.randint(0, 300)
            if rng.random() < spec.get("loopback", 0.4):
                fed.append(job)
        added.append(job)
    loops = [loopback_decode(rng, encode, index, latency) for index, encode in enumerate(fed)]
    jobs.extend(added + loops)
    jobs.sort(key=lambda j: j["doorbell_at"])
    for job in loops:
        job["llr_from"] = {"job": jobs.index(job["llr_from"]["source"]), "magnitude": job["llr_from"]["magnitude"]}

    # an abort or a read error on an encode spares the encodes that feed a decode
    spare = [job for job in added if job not in fed]
    if spare and rng.random() < spec.get("abort", 0.0):
        victim = rng.choice(spare)
        shared = [j for j in jobs if j is not victim and j["ring"] == victim["ring"] and j["tag"] == victim["tag"]]
        if not any(j.get("tb_id") or j in fed for j in shared):
            case["aborts"].append({"ring": victim["ring"], "tag": victim["tag"],
                                   "at": victim["doorbell_at"] + rng.randint(0, 6000)})
    if spare and spec.get("memory", False) and rng.random() < 0.2:
        victim = rng.choice(spare)
        start = (int(victim["src"], 16) + 64 * rng.randint(0, max(0, victim["tbs"] // 512 - 1))) // 64 * 64
        case.setdefault("slverr", []).append({"channel": "read", "start": f"0x{start:08X}",
                                              "end": f"0x{start + 64:08X}"})


def abort_episode_job(rng, index, ring, tag, at):
    """A short decode or encode, so that an episode of several jobs ends within a few thousand cycles."""
    bg = rng.choice([1, 2])
    z = rng.choice([16, 24, 32]) if bg == 1 else rng.choice([16, 32, 48])
    kp = (22 if bg == 1 else 10) * z * 3 // 4 // 8 * 8
    tbs = kp - crc.tb_crc_length(kp - 16)
    qm = rng.choice([2, 4, 6])
    job = {"ring": ring, "tag": tag, "bg": bg, "z": z, "tbs": tbs, "qm": qm, "rv": rng.randint(0, 3),
           "e": qm * (kp * 3 // 2 // qm), "ncb": "full", "doorbell_at": at}
    if rng.random() < 0.3:
        job.update({"op": "enc", "src": f"0x{0xC0000000 + index * 0x4000 + rng.randint(0, 63):08X}",
                    "out": f"0x{0xD0000000 + index * 0x4000 + rng.randint(0, 63):08X}", "budget": 20000})
    else:
        job.update(addresses(index))
        job.update({"max_it": rng.randint(1, 4), "snr_db": round(rng.uniform(0.0, 3.0), 1), "harq_combine": 0,
                    "harq_write": int(rng.random() < 0.5), "budget": 60000})
    return job


def expand_aborts(case, seed):
    """Episodes of jobs and aborts on one or both rings, each drained before the next.

    Tags come from a pool of four, so aborts meet earlier and later jobs with their tag. Some descriptor
    fetches fail, aborts come in bursts of up to six consecutive writes so that the table of four fills,
    and ARREADY is sometimes held low over the doorbells so that descriptors arrive together.
    """
    spec = case.pop("abort_random")
    rng = random.Random(f"{case.get('name', '')}:{seed}")
    slots = {ring: number(case["rings"][ring]["base"]) for ring in ("hi", "lo")}
    count = {"hi": 0, "lo": 0}
    jobs, aborts, commands, stalls, slverr = [], [], [], [], []
    at = 1000
    for _ in range(rng.randint(*spec.get("episodes", [8, 12]))):
        rings = rng.choice([["lo"], ["hi"], ["hi", "lo"]])
        for ring in rings:
            # the second ring may start later, so that the drops of the two rings do not meet
            start_at = at + spec.get("second_ring_delay", 1400) * (ring != rings[0])
            doorbells = [start_at, start_at + rng.choice([1, 2, rng.randint(3, 120)])]
            failed = False
            for _ in range(rng.randint(1, 4)):
                job = abort_episode_job(rng, len(jobs), ring, rng.randint(1, 4), rng.choice(doorbells))
                slot = slots[ring] + 64 * count[ring]
                count[ring] += 1
                if not failed and rng.random() < spec.get("fetch_error", 0.25):
                    slverr.append({"channel": "read", "start": f"0x{slot:08X}", "end": f"0x{slot + 64:08X}"})
                    failed = True
                jobs.append(job)

            # the log holds 16 entries, so an episode drops at most 12 aborts over both rings
            left = 12 // len(rings) - int(failed)
            while left > 0:
                start = rng.choice(doorbells + [start_at + rng.randint(0, 400)])
                burst = min(rng.choice([1, 1, 2, 4, 5, 6]), left)
                left -= burst + rng.randint(0, 3)
                for _ in range(burst):
                    tag = rng.randint(1, 4) if rng.random() < 0.7 else rng.randint(0x80, 0xFF)
                    aborts.append({"ring": ring, "tag": tag, "at": start})
        if rng.random() < 0.5 and len(stalls) < AR_STALLS:
            stalls.append([at - 10, at + rng.randint(5, 80)])
        at += spec.get("episode_span", 3000)
        commands.append({"at": at - 200, "cmds": [f"WAITDONE {ring} {count[ring]}" for ring in rings] + ["ERRLOG"]})

    # every abort of an episode is written after the doorbells it may reach, so a job rung later with the
    # tag must complete with aborted clear
    jobs.sort(key=lambda j: j["doorbell_at"])
    case["jobs"] = [job for job in jobs if job["ring"] == "hi"] + [job for job in jobs if job["ring"] == "lo"]
    case["aborts"] = sorted(aborts, key=lambda abort: abort["at"])
    case["apb_at"] = commands
    case["slverr"] = slverr
    short = rng.random() < 0.5
    low = rng.randint(1, 8) if short else rng.randint(40, 120)
    case["tb"] = {"lat_min": low, "lat_max": low + rng.randint(0, 8) if short else rng.randint(low, 192),
                  "reorder": rng.randint(0, 1), "apb_back_to_back": rng.randint(0, 1), "ar_stalls": stalls}
    case["apb_prologue"] = [f"NOTE memory latency {case['tb']['lat_min']} to {case['tb']['lat_max']} cycles"]
    return case


# lifting sizes of random_pack_mix, covering pack sizes 2 to 8 on both base graphs
PACK_Z = {1: [16, 32, 52, 64, 72, 96, 128, 192], 2: [8, 24, 36, 48, 56, 80, 104, 144]}


def pack_limit(z):
    return min(8, 384 // z)


def pack_member(rng, bg, z, ring="lo"):
    """A single-block decode at base graph bg and lifting size z with drawn rate, rv, Ncb and HARQ."""
    k = z * (22 if bg == 1 else 10)
    sizes = [size for size in range(8, k, 8) if 2 * z < size + crc.tb_crc_length(size) <= k]
    tbs = rng.choice(sizes[len(sizes) // 4:])
    seg = codec.segment_params(tbs, bg, z)
    qm = rng.choice(QM)
    n = (66 if bg == 1 else 50) * z
    e = max(qm, int(seg.kp / rng.uniform(0.3, 0.92)) // qm * qm)
    job = {"ring": ring, "bg": bg, "z": z, "tbs": tbs, "e": e, "qm": qm, "rv": rng.randint(0, 3),
           "max_it": rng.randint(1, 12), "snr_db": round(rng.uniform(-2.0, 5.0), 1),
           "harq_combine": 0, "harq_write": int(rng.random() < 0.5)}
    if rng.random() < 0.3:
        job["ncb"] = rng.randint(k - 2 * z, n)
    if rng.random() < 0.2:
        job["harq_combine"] = 1
        job["harq_init"] = rng.choice(["random", "zero"])
    return job


def set_cap(rng, job, cap, latency):
    """The cost at the cap plus less than half an iteration, so that the job gets exactly that cap."""
    cpi = cycles_per_iteration(job["bg"])
    job["budget"] = job_cost(job_descriptor(job), cap, job["ring"] == "hi", latency, cpi) + rng.randint(0, cpi // 2)


def expand_pack_mix(case, seed):
    """Episodes of normal-ring decodes that pack behind a decode already running, with high-ring decodes,
    normal-ring encodes and PACK_CTRL writes at drawn times, and optionally drawn memory timing.

    Each episode rings a noisy lone decode and then up to one more member than a pack holds, mostly at
    one base graph and Z. Some members are retransmissions of an earlier member's HARQ buffer, so that
    their HARQ reads wait for write-backs inside the forming pack. Results never depend on PACK_CTRL, so
    the model's image holds for any write time.
    """
    spec = case.pop("pack_random")
    rng = random.Random(f"{case.get('name', '')}:{seed}")
    latency = int(case.get("mem_latency", 200))
    span = spec.get("doorbell_span", 12000)
    tags = {ring: rng.sample(range(1, 256), 100) for ring in ("hi", "lo")}
    jobs = []

    def place(job):
        job["tag"] = tags[job["ring"]].pop()
        job.update(addresses(len(jobs)))
        jobs.append(job)
        return job

    # episodes
    episodes = rng.randint(*spec.get("episodes", [2, 3]))
    for number in range(episodes):
        start = number * span // episodes + rng.randint(0, 600)
        bg = rng.choice([1, 2])
        z = rng.choice(PACK_Z[bg])
        holder_bg, holder_z = rng.choice([(bg, z), (bg, z), (1, 384), (3 - bg, rng.choice(PACK_Z[3 - bg]))])
        holder = pack_member(rng, holder_bg, holder_z)
        holder.update({"max_it": rng.randint(6, 12), "snr_db": -5.0, "doorbell_at": start})
        set_cap(rng, holder, holder["max_it"], latency)
        place(holder)

        # member 0's cap bounds the pack, and a member with a larger cap opens the next one
        top = rng.randint(2, 10)

        members = []
        for _ in range(rng.randint(2, pack_limit(z) + 1)):
            at = start + rng.choice([0, 0, rng.randint(1, 40), rng.randint(40, 900)])
            earlier = [m for m in members if m["harq_write"]]
            if earlier and rng.random() < spec.get("retransmit", 0.3):
                base = rng.choice(earlier)
                job = {key: value for key, value in base.items() if key not in ("tag", "budget", "fence")}
                job.update({"rv": rng.randint(0, 3), "harq_combine": 1, "harq_write": 1, "harq_init": "keep",
                            "snr_db": round(rng.uniform(-2.0, 2.0), 1), "max_it": rng.randint(1, 12)})
                job["tb_id"] = base.setdefault("tb_id", f"tb{jobs.index(base)}")
                place(job)
                # the retransmission combines and writes back in place
                job["harq_in"] = job["harq_out"] = base["harq_out"]
                job["doorbell_at"] = max(base["doorbell_at"], at)
            else:
                member_z = z if rng.random() < 0.85 else rng.choice(PACK_Z[bg])
                job = place(pack_member(rng, bg, member_z))
                job["doorbell_at"] = at
            if rng.random() < spec.get("fence", 0.05):
                job["fence"] = 1
            if not members:
                cap = top
            elif rng.random() < spec.get("larger_cap", 0.1):
                cap = rng.randint(top + 1, 12)
            else:
                cap = rng.randint(0, top)
            job["max_it"] = rng.choice([cap, rng.randint(max(cap, 1), 12)])
            set_cap(rng, job, cap, latency)
            members.append(job)

        # a normal-ring encode between the members, which runs beside the pack in its own engine
        if rng.random() < spec.get("encode", 0.5):
            encode = fresh_encode(rng, len(jobs), "lo", tags["lo"][-1:])
            tags["lo"].pop()
            encode["doorbell_at"] = start + rng.randint(0, 900)
            encode["budget"] = encode_cost(job_descriptor(encode), False, latency) + rng.randint(0, 300)
            jobs.append(encode)

    # high-ring decodes at any point of the packs' passes
    for _ in range(rng.randint(*spec.get("high", [1, 4]))):
        bg = rng.choice([1, 2])
        job = pack_member(rng, bg, rng.choice(PACK_Z[bg] + [384]), ring="hi")
        job["doorbell_at"] = rng.randint(0, span + 2000)
        set_budget(rng, job, latency)
        place(job)

    jobs.sort(key=lambda job: job["doorbell_at"])
    case["jobs"] = jobs
    case["oms_offset"] = [rng.randint(0, 4), rng.randint(0, 4)]

    # PACK_CTRL writes at drawn times
    writes = [{"at": rng.randint(0, span + 2000), "cmds": [f"W 034 {int(rng.random() < 0.6):08X}"]}
              for _ in range(rng.randint(*spec.get("ctrl_writes", [1, 4])))]
    writes.sort(key=lambda write: write["at"])
    case["apb_at"] = writes

    # an abort and a read error of a member that no retransmission reads from
    single = [job for job in jobs if job["ring"] == "lo" and job.get("op", "dec") == "dec" and not job.get("tb_id")]
    case["aborts"] = []
    if single and rng.random() < spec.get("abort", 0.4):
        victim = rng.choice(single)
        case["aborts"].append({"ring": "lo", "tag": victim["tag"], "at": victim["doorbell_at"] + rng.randint(0, 4000)})
    if single and rng.random() < spec.get("read_error", 0.3):
        victim = rng.choice(single)
        start = (int(victim["llr"], 16) + 64 * rng.randint(0, max(0, victim["e"] // 64 - 1))) // 64 * 64
        case["slverr"] = [{"channel": "read", "start": f"0x{start:08X}", "end": f"0x{start + 64:08X}"}]
    if rng.random() < spec.get("memory", 0.5):
        case["tb"] = {"write_at_b": rng.randint(0, 1),
                      "lat_min": rng.randint(1, latency // 2), "lat_max": rng.randint(latency // 2, latency - 8),
                      "ar_ready": rng.randint(50, 100), "aw_ready": rng.randint(50, 100),
                      "w_ready": rng.randint(50, 100), "r_gap": rng.randint(0, 30),
                      "r_interleave": rng.randint(0, 1)}
    return case


def sweep_tbs(bg, z, fraction):
    """Largest single-block transport block with K' at most fraction K, or None."""
    k = z * (22 if bg == 1 else 10)
    limit = min(int(k * fraction), 8448 if bg == 1 else 3840)
    for tbs in range(limit // 8 * 8, 0, -8):
        kp = tbs + crc.tb_crc_length(tbs)
        if 2 * z < kp <= limit:
            return tbs
    return None


def expand_sweep(case, seed):
    """One job per lifting size and base graph, the seed choosing every share-th size."""
    spec = case.pop("sweep")
    share = int(spec.get("share", 1))
    template = spec["template"]
    jobs, notes = [], []
    for bg in (1, 2):
        ring = spec["rings"][str(bg)]
        run, rejected = [], []
        for k, z in enumerate(all_z()):
            if k % share != (seed - 1) % share:
                continue
            index = len(jobs)
            qm = QM[k % len(QM)]
            job = dict(template)
            job.update({"ring": ring, "tag": (bg * 64 + k) & 0xFF, "bg": bg, "z": z, "qm": qm, "rv": k % 4,
                        "src": f"0x{0xC0000000 + index * 0x4000 + index % 7:08X}",
                        "out": f"0x{0xD0000000 + index * 0x4000 + 3 * index % 11:08X}"})
            tbs = sweep_tbs(bg, z, (1.0, 0.85, 0.7)[k % 3])
            if tbs is None:
                # no transport block fits, so the descriptor check must reject the smallest one
                job.update({"tbs": 8, "c": 1, "kp": 8 + crc.tb_crc_length(8), "e": 4 * qm})
                rejected.append(z)
            else:
                kp = tbs + crc.tb_crc_length(tbs)
                job.update({"tbs": tbs, "e": qm * -(-(kp * 13 // 10) // qm)})
                run.append(z)
            jobs.append(job)
        notes.append(f"NOTE base graph {bg}, {len(run)} lifting sizes encoded: {' '.join(map(str, run))}")
        if rejected:
            notes.append(f"NOTE base graph {bg}, rejected because no transport block fits: Z = "
                         f"{' '.join(map(str, rejected))}")
    case["jobs"] = jobs
    case["apb_prologue"] = case.get("apb_prologue", []) + notes
    return case


def ring_slots(case):
    """Slot address of every job, in the ring order of the scenario."""
    count, slots = {}, []
    for job in case["jobs"]:
        ring = job["ring"]
        slots.append(number(case["rings"][ring]["base"]) + 64 * count.get(ring, 0))
        count[ring] = count.get(ring, 0) + 1
    return slots


def loopback_lines(case):
    """Encode slot, output address, LLR count, LLR address and magnitude of every decode fed by an encode."""
    slots = ring_slots(case)
    lines = []
    for job in case["jobs"]:
        source = job.get("llr_from")
        if source is None:
            continue
        encode = case["jobs"][source["job"]]
        d = job_descriptor(job)
        bits = sum(d.e_of(r) for r in range(d.c))
        lines.append(f"{slots[source['job']]:08X} {number(encode['out']):08X} {bits} "
                     f"{number(job['llr']):08X} {source['magnitude']}")
    return lines


def main():
    source, seed, out = Path(sys.argv[1]), int(sys.argv[2]), Path(sys.argv[3])
    case = json.loads(source.read_text())
    if "random" in case:
        case = expand(case, seed)
    if "abort_random" in case:
        case = expand_aborts(case, seed)
    if "pack_random" in case:
        case = expand_pack_mix(case, seed)
    if "sweep" in case:
        case = expand_sweep(case, seed)
    out.mkdir(parents=True, exist_ok=True)
    (out / source.name).write_text(json.dumps(case, indent=1) + "\n")

    # the testbench turns an encode's output into the LLRs of the decode that follows it
    loopback = loopback_lines(case)
    if loopback:
        (out / "loopback.txt").write_text("\n".join(loopback) + "\n")
    else:
        (out / "loopback.txt").unlink(missing_ok=True)

    # APB commands played before the model's program and after it
    for key, name in (("apb_prologue", "apb_pre.txt"), ("apb_epilogue", "apb_post.txt")):
        if key in case:
            (out / name).write_text("\n".join(case[key] + ["END"]) + "\n")


if __name__ == "__main__":
    main()
