#!/usr/bin/env python3
"""Write the scenario of one test and seed: the case file itself, or jobs drawn from the seed.

usage: expand_case.py <case.json> <seed> <out dir>

A case with a "random" object gets its jobs, and optionally its memory-model knobs, drawn
from the seed, so one case file gives a different regression job mix per seed.
"""

import json
import random
import sys
from pathlib import Path

from dlp_model import codec
from dlp_model.job import job_cost
from dlp_model.tables import cycles_per_iteration, legal_z
from dlp_model.vectors import job_descriptor

# transport blocks of several code blocks that split evenly (38.212 5.2.2)
MULTI_CB = {1: [9000, 25176, 16848], 2: [8976, 4584]}
QM = [1, 2, 4, 6, 8]


def draw_tbs(rng, bg):
    if rng.random() < 0.2:
        return rng.choice(MULTI_CB[bg])
    top = 8424 if bg == 1 else 3816
    return 8 * rng.randint(1, top // 8)


def fresh_job(rng, index, ring):
    bg = rng.choice([1, 2])
    tbs = draw_tbs(rng, bg)
    seg = codec.segment_params(tbs, bg)
    extra = {}

    # a lifting size above the smallest one leaves more fillers
    if rng.random() < 0.3:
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
            job = fresh_job(rng, index, ring)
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
            start = int(victim["llr"], 16) + 64 * rng.randint(0, max(0, victim["e"] // 64 - 1))
            case["slverr"] = [{"channel": "read", "start": f"0x{start:08X}", "end": f"0x{start + 64:08X}"}]
        case["tb"] = {"write_at_b": rng.randint(0, 1),
                      "lat_min": rng.randint(1, latency // 2), "lat_max": rng.randint(latency // 2, latency - 8),
                      "ar_ready": rng.randint(50, 100), "aw_ready": rng.randint(50, 100),
                      "w_ready": rng.randint(50, 100), "r_gap": rng.randint(0, 30),
                      "r_interleave": rng.randint(0, 1)}
    return case


def main():
    source, seed, out = Path(sys.argv[1]), int(sys.argv[2]), Path(sys.argv[3])
    case = json.loads(source.read_text())
    if "random" in case:
        case = expand(case, seed)
    out.mkdir(parents=True, exist_ok=True)
    (out / source.name).write_text(json.dumps(case, indent=1) + "\n")

    # APB commands played before the model's program and after it
    for key, name in (("apb_prologue", "apb_pre.txt"), ("apb_epilogue", "apb_post.txt")):
        if key in case:
            (out / name).write_text("\n".join(case[key] + ["END"]) + "\n")


if __name__ == "__main__":
    main()
