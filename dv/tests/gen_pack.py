#!/usr/bin/env python3
"""Write the scenarios of the packed-decode tests: pack_sizes, pack_early_term, pack_close, pack_preempt,
pack_abort, pack_read_error, pack_ctrl_toggle, pack_reset, pack_off_same_image, random_pack_mix,
pack_mixed_caps, pack_harq_chain_lat20, pack_harq_chain_lat200 and job_table_full.

usage: gen_pack.py [case ...]    (all of them when none is named)

Each scenario is written to dv/tests/cases/<case>.json with a "generated_by" key naming this script.
"""

import sys
from pathlib import Path

from gen_cases import write

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from dlp_model import crc  # noqa: E402
from dlp_model.job import descriptor_ok  # noqa: E402
from dlp_model.tables import legal_z  # noqa: E402
from dlp_model.vectors import job_descriptor  # noqa: E402

GENERATOR = "dv/tests/gen_pack.py"
RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 256}}
FIXED_LATENCY = {"lat_min": 100, "lat_max": 100, "reorder": 0}
REG_OMS_OFFSET_BG2 = 0x024
REG_PACK_CTRL = 0x034

# lifting sizes of pack_sizes, with Z = 52, 64, 72 and 104 for packs of 7, 6, 5 and 3. Base graph 2
# carries no transport block at Z = 2 (K = 20 is below the smallest K' of 24), so it starts at Z = 3.
SIZES = {1: (2, 48, 64, 72, 96, 144, 192), 2: (3, 48, 52, 96, 104, 144, 192)}

# at a memory latency of exactly 100 cycles, the pack of pack_preempt starts 1,652 cycles after the
# episode's doorbell and takes the decision of its second iteration 440 cycles later. The high-ring decode
# of preempt_last_layer starts its context 334 cycles after its own doorbell, so it is aimed at six cycles
# before that decision. High-ring starts due over about 20 cycles around it all came in one cycle of the
# last layer, so the doorbell moves by five cycles per episode and also reaches the layers on either side.
PREEMPT_DECISION = 2092
PREEMPT_HI_START = 334
PREEMPT_SWEEP = 6
PREEMPT_STEP = 5

# job_table_full: memory answers in 300 to 392 cycles under MEM_LATENCY = 400, and each round rings 63
# decodes behind a lone one on one doorbell. Every job behind the fenced one waits for its start, so a job in
# the table is aborted before it can start, and a job that the full table keeps in the ring is aborted long
# before its descriptor is fetched. At seed 1 the table filled 400 cycles into each round, the descriptors of
# positions 20 and 28 arrived within 730 cycles, and the jobs ahead of the fenced ones completed after 9,000
# cycles. Positions 40 and 5 fail their fetch, one fetched alone after the table filled and one in the first
# burst.
TABLE_LATENCY = 400
TABLE_MEMBERS = 63
TABLE_ROUNDS = (
    {"z": 96, "fence": 12, "abort_fetched": 20, "abort_ring": 52, "rejected": 6, "budget_hit": 30, "fetch_error": 40},
    {"z": 48, "fence": 20, "abort_fetched": 28, "abort_ring": 44, "rejected": 36, "budget_hit": 9, "fetch_error": 5},
)
TABLE_ROUND_SPACING = 34000
TABLE_ABORT_AT = 2500
TABLE_HIGH_AT = 3000


def address(value):
    return f"0x{value:08X}"


def members_max(z):
    """Members of a pack at lifting size z."""
    for limit, count in ((48, 8), (54, 7), (64, 6), (76, 5), (96, 4), (128, 3), (192, 2)):
        if z <= limit:
            return count
    return 1


def transport_block(bg, z, fraction):
    """Largest single-block transport block with 2 Z < K' <= fraction K."""
    k = z * (22 if bg == 1 else 10)
    limit = max(int(k * fraction), 2 * z + 1)
    for tbs in range(limit // 8 * 8, 0, -8):
        kp = tbs + crc.tb_crc_length(tbs)
        if 2 * z < kp <= min(limit, k):
            return tbs, kp
    for tbs in range(8, k, 8):
        kp = tbs + crc.tb_crc_length(tbs)
        if 2 * z < kp <= k:
            return tbs, kp
    raise ValueError(f"no transport block fits base graph {bg} at Z = {z}")


class Jobs:
    """Decodes with areas of their own, numbered in the order they are made."""

    def __init__(self):
        self.count = 0
        self.tags = {"hi": 0, "lo": 0}

    def decode(self, bg, z, at, ring="lo", cap=4, max_it=None, snr=-1.0, harq=0, fraction=0.8, qm=2, **fields):
        """One code block at base graph bg and lifting size z.

        The budget covers exactly cap iterations, so the cap is the smaller of cap and max_it. harq is
        0 (none), 1 (write) or 2 (combine a zeroed buffer and write it back).
        """
        index = self.count
        self.count += 1
        self.tags[ring] += 1
        tbs, kp = transport_block(bg, z, fraction)
        e = qm * -(-(3 * kp) // qm)
        job = {"ring": ring, "tag": self.tags[ring] & 0xFF, "bg": bg, "z": z, "tbs": tbs, "e": e,
               "rv": (0, 3)[index % 2], "qm": qm, "ncb": "full", "max_it": cap if max_it is None else max_it,
               "budget": {"cost": cap, "plus": 40}, "harq_combine": int(harq == 2), "harq_write": int(harq > 0),
               "llr": address(0xA0000000 + index * 0x4000 + 3 * (index % 16)),
               "harq_in": address(0x90000000 + index * 0x8000), "harq_out": address(0x90000000 + index * 0x8000),
               "out": address(0xB0000000 + index * 0x800), "status": address(0xB1000000 + index * 0x40),
               "snr_db": snr, "doorbell_at": at}
        if harq == 2:
            job["harq_init"] = "zero"
        job.update(fields)
        if not descriptor_ok(job_descriptor(job)):
            raise ValueError(f"job {index} at base graph {bg}, Z = {z} fails the descriptor check")
        return job

    def holder(self, bg, z, at, max_it):
        """A noisy decode that runs to its cap alone, so that the jobs behind it form a pack meanwhile."""
        return self.decode(bg, z, at, cap=max_it, snr=-5.0, fraction=0.5)

    def high(self, at):
        """The short high-ring decode of preempt_last_layer."""
        index = self.count
        self.count += 1
        self.tags["hi"] += 1
        return {"ring": "hi", "tag": self.tags["hi"], "bg": 2, "z": 16, "tbs": 96, "e": 480, "rv": 0, "qm": 2,
                "ncb": "full", "max_it": 1, "budget": 20000, "harq_combine": 0, "harq_write": 0,
                "llr": address(0xA0000000 + index * 0x4000), "out": address(0xB0000000 + index * 0x800),
                "status": address(0xB1000000 + index * 0x40), "snr_db": 2.0, "doorbell_at": at}


def scenario(jobs, **keys):
    case = {"mem_latency": 200, "oms_offset": [2, 2], "rings": RINGS}
    case.update(keys)
    case["jobs"] = sorted(jobs, key=lambda job: (job["ring"] != "hi", job["doorbell_at"]))
    case.setdefault("aborts", [])
    return case


def save(name, case):
    lists = tuple(key for key in ("jobs", "aborts", "apb_at", "slverr") if key in case)
    write(name, case, lists, GENERATOR)


def size_jobs():
    """Per lifting size, a lone decode and a full pack rung with it."""
    made = Jobs()
    jobs = []
    at = 0
    for bg in (1, 2):
        for z in SIZES[bg]:
            # the lone job starts on an idle core, and the members wait for its start and then pack
            jobs.append(made.holder(bg, z, at, 8 if bg == 1 else 10))
            for member in range(members_max(z)):
                jobs.append(made.decode(bg, z, at, cap=6, snr=(3.0, -1.0, 1.0)[member % 3], harq=member % 3))
            at += 7000
    return jobs


def pack_sizes():
    save("pack_sizes", scenario(size_jobs()))


def pack_off_same_image():
    # the expected image is that of pack_sizes, packing off from the first access
    save("pack_off_same_image", scenario(size_jobs(), apb_prologue=[f"W {REG_PACK_CTRL:03X} 00000000"]))


def pack_early_term():
    made = Jobs()
    jobs = []
    episodes = [
        # caps 1 to 7 behind a segment 0 of cap 8, so one more segment freezes after every iteration
        (2, 48, [{"cap": 8, "snr": -2.0}] + [{"cap": cap, "snr": -2.0} for cap in range(1, 8)]),
        # early termination at different iterations
        (1, 32, [{"cap": 8, "snr": snr} for snr in (-1.0, 0.0, 0.5, 1.0, 2.0, 3.0, 5.0, 8.0)]),
        # caps from the budget below max_it, one of them 0
        (2, 16, [{"cap": cap, "max_it": 8, "snr": snr}
                 for cap, snr in ((6, -2.0), (2, 4.0), (4, -2.0), (0, 0.0), (5, 1.0), (1, -2.0), (6, 2.0), (3, -1.0))]),
    ]
    at = 0
    for bg, z, members in episodes:
        jobs.append(made.holder(bg, z, at, 8 if bg == 1 else 10))
        for number, fields in enumerate(members):
            jobs.append(made.decode(bg, z, at, harq=number % 2, **fields))
        at += 9000
    save("pack_early_term", scenario(jobs))


def pack_close():
    made = Jobs()
    jobs = []
    at = 0

    def episode(members):
        nonlocal at
        jobs.append(made.holder(1, 384, at, 8))
        for bg, z, cap in members:
            jobs.append(made.decode(bg, z, at, cap=cap, snr=-1.0))
        at += 9000

    # full: the ninth member of Z = 48 and the fifth of Z = 96 open the next pack
    episode([(2, 48, 3)] * 9)
    episode([(1, 96, 3)] * 5)
    # another Z, another base graph
    episode([(2, 48, 3), (2, 48, 3), (2, 40, 3), (2, 40, 3)])
    episode([(2, 48, 3), (2, 48, 3), (1, 48, 3), (1, 48, 3)])
    # a larger cap closes the pack, and a smaller one joins the pack it opened
    episode([(2, 64, 3), (2, 64, 3), (2, 64, 5), (2, 64, 2)])

    # OMS_OFFSET_BG2 written after the first two members were dispatched and before the last two
    jobs.append(made.holder(1, 384, at, 8))
    for _ in range(2):
        jobs.append(made.decode(2, 48, at, cap=3, snr=-1.0))
    for _ in range(2):
        jobs.append(made.decode(2, 48, at + 1300, cap=3, snr=-1.0, oms_offset=[2, 3]))
    writes = [{"at": at + 1200, "cmds": [f"W {REG_OMS_OFFSET_BG2:03X} 00000003"]}]
    save("pack_close", scenario(jobs, tb=FIXED_LATENCY, apb_at=writes))


def pack_preempt():
    # each episode starts on an idle instance, and the high-ring start moves by one cycle per episode
    made = Jobs()
    jobs = []
    at = 2000
    delay = PREEMPT_DECISION - 6 - PREEMPT_HI_START
    for shift in range(-PREEMPT_SWEEP, PREEMPT_SWEEP + 1):
        jobs.append(made.holder(2, 48, at, 6))
        for cap in (3, 2, 3, 1):
            jobs.append(made.decode(2, 48, at, cap=cap, snr=-2.0))
        jobs.append(made.high(at + delay + PREEMPT_STEP * shift))
        at += 4000
    save("pack_preempt", scenario(jobs, tb=FIXED_LATENCY))


def pack_abort():
    made = Jobs()
    jobs, aborts = [], []
    at = 0
    # a member loaded into the forming bank, then the second and first members of started packs
    for victim, offset in ((2, 1500), (1, 2300), (0, 2300), (3, 2700)):
        jobs.append(made.holder(2, 96, at, 6))
        members = [made.decode(2, 96, at, cap=4, snr=(-1.0, 2.0)[number % 2], harq=number % 3)
                   for number in range(4)]
        jobs += members
        aborts.append({"ring": "lo", "tag": members[victim]["tag"], "at": at + offset})
        at += 6000
    save("pack_abort", scenario(jobs, tb=FIXED_LATENCY, aborts=aborts))


def last_beat(start, length):
    beat = (start + length - 1) // 64 * 64
    return {"channel": "read", "start": address(beat), "end": address(beat + 64)}


def pack_read_error():
    made = Jobs()
    jobs, slverr = [], []
    at = 0
    for bg, z, llr_member, harq_member in ((2, 96, 1, 2), (1, 48, 4, 6)):
        jobs.append(made.holder(bg, z, at, 8))
        for number in range(members_max(z)):
            job = made.decode(bg, z, at, cap=4, snr=2.0, harq=1)
            if number == harq_member:
                job.update({"harq_combine": 1, "harq_init": "random"})
                ncb = (66 if bg == 1 else 50) * z
                slverr.append(last_beat(int(job["harq_in"], 16), ncb))
            if number == llr_member:
                slverr.append(last_beat(int(job["llr"], 16), job["e"]))
            jobs.append(job)
        at += 8000
    save("pack_read_error", scenario(jobs, slverr=slverr))


def pack_ctrl_toggle():
    # a round's first member opens its pack about 360 cycles after the doorbell, once the lone decode has
    # started, and the other members join it over the next few hundred cycles
    made = Jobs()
    jobs, writes = [], []
    at = 1000
    toggles = [[(250, 0), (450, 1)], [(500, 0), (1500, 1)], [(300, 0), (340, 1), (380, 0), (420, 1)],
               [(-100, 0), (2000, 1)]]
    for episode in toggles:
        jobs.append(made.holder(2, 48, at, 10))
        for number in range(6):
            jobs.append(made.decode(2, 48, at, cap=4, snr=(3.0, -1.0)[number % 2], harq=number % 3))
        for offset, value in episode:
            writes.append({"at": at + offset, "cmds": [f"W {REG_PACK_CTRL:03X} {value:08X}"]})
        at += 6000
    save("pack_ctrl_toggle", scenario(jobs, tb=FIXED_LATENCY, apb_at=writes))


def pack_reset():
    made = Jobs()
    jobs = [made.holder(2, 48, 0, 10)]
    jobs += [made.decode(2, 48, 0, cap=cap, snr=-2.0, harq=cap % 3) for cap in (8, 1, 2, 3, 4, 5, 6, 7)]
    save("pack_reset", scenario(jobs, tb={"reset_at": 3400}))


def random_pack_mix():
    # the jobs are drawn per seed by dv/tb/expand_case.py from these shares and ranges
    knobs = {"episodes": [2, 3], "doorbell_span": 12000, "retransmit": 0.3, "fence": 0.05, "larger_cap": 0.1,
             "encode": 0.5, "high": [1, 4], "ctrl_writes": [1, 4], "abort": 0.4, "read_error": 0.3, "memory": 0.5}
    rings = {"hi": RINGS["hi"], "lo": {"base": RINGS["lo"]["base"], "size": 64}}
    case = {"mem_latency": 200, "oms_offset": [2, 2], "rings": rings, "pack_random": knobs, "jobs": [], "aborts": []}
    write("random_pack_mix", case, (), GENERATOR)


def pack_mixed_caps():
    made = Jobs()
    jobs = []
    at = 0
    snrs = (-2.0, 0.0, 1.0, 2.0, 3.0, 5.0, 8.0, -1.0)
    # caps come from the budget at max_it 8. A cap above member 0's opens the next pack, and the smaller caps
    # after it join that one. Base graph 2 carries no transport block at Z = 2, so Z = 3 stands in for it.
    episodes = [
        (1, 2, (4, 2, 4, 0, 3, 6, 6, 1, 5, 2, 7, 7, 3, 8, 1)),
        (2, 3, (5, 5, 1, 3, 7, 2, 7, 4, 6, 0, 8, 3, 8, 2)),
        (1, 192, (3, 2, 5, 4, 6, 7, 7, 1, 2, 0, 8, 8)),
        (2, 192, (4, 4, 6, 2, 5, 7, 1, 8, 3, 0)),
    ]
    for bg, z, caps in episodes:
        jobs.append(made.holder(bg, z, at, 8 if bg == 1 else 10))
        for number, cap in enumerate(caps):
            jobs.append(made.decode(bg, z, at, cap=cap, max_it=8, snr=snrs[number % len(snrs)], harq=number % 3))
        at += 16000
    save("pack_mixed_caps", scenario(jobs, tb={"pack_log": 1}))


def pack_harq_chain(latency):
    made = Jobs()
    jobs = []
    at = 0
    buffers = iter(range(0x98000000, 0x99000000, 0x10000))

    def chain(bg, z, rvs, in_place=True):
        # one transport block through rv 0, 2 and 3, each combining the buffer the one before wrote
        first = made.decode(bg, z, at, cap=4, snr=0.0, harq=1, rv=rvs[0])
        buffer = next(buffers)
        first.update({"harq_out": address(buffer), "tb_id": f"t{first['tag']}"})
        links = [first]
        for rv in rvs[1:]:
            target = buffer if in_place else next(buffers)
            link = made.decode(bg, z, at, cap=4, snr=0.0, harq=2, rv=rv)
            link.update({"harq_in": address(buffer), "harq_out": address(target), "harq_init": "keep",
                         "tb_id": first["tb_id"]})
            links.append(link)
            buffer = target
        return links

    def other(bg, z):
        return made.decode(bg, z, at, cap=4, snr=1.0, harq=2, harq_init="random")

    # two chains on one buffer each, interleaved with unrelated members, in packs of eight
    jobs.append(made.holder(2, 48, at, 10))
    first, second = chain(2, 48, (0, 2, 3)), chain(2, 48, (0, 2, 3), in_place=False)
    jobs += [first[0], first[1], second[0], first[2], other(2, 48), second[1], second[2], other(2, 48)]
    at += 8000

    # a chain that fills a pack of four with one member behind it, then one across a pack of two
    jobs.append(made.holder(1, 96, at, 8))
    jobs += chain(1, 96, (0, 2, 3)) + [other(1, 96)]
    at += 8000
    jobs.append(made.holder(2, 192, at, 10))
    jobs += chain(2, 192, (0, 2, 3)) + [other(2, 192)]

    tb = {"write_at_b": 1, "lat_min": max(latency - 4, 1), "lat_max": latency, "pack_log": 1}
    save(f"pack_harq_chain_lat{latency}", scenario(jobs, mem_latency=latency + 8 if latency > 192 else 200, tb=tb))


def job_table_full():
    made = Jobs()
    jobs, aborts, slverr = [], [], []
    slots = 0
    for number, plan in enumerate(TABLE_ROUNDS):
        at = number * TABLE_ROUND_SPACING
        first = len(jobs)
        jobs.append(made.holder(2, plan["z"], at, 10))
        for member in range(TABLE_MEMBERS):
            fields = {"fence": 1} if member + 1 == plan["fence"] else {}
            jobs.append(made.decode(2, plan["z"], at, cap=4, snr=(3.0, -1.0, 1.0)[member % 3], harq=member % 3,
                                    **fields))
        jobs[first + plan["rejected"]]["max_it"] = 0
        jobs[first + plan["budget_hit"]]["budget"] = 100
        slot = int(RINGS["lo"]["base"], 16) + 64 * (slots + plan["fetch_error"])
        slverr.append({"channel": "read", "start": address(slot), "end": address(slot + 64)})
        aborts += [{"ring": "lo", "tag": jobs[first + plan[key]]["tag"], "at": at + TABLE_ABORT_AT, "expect": "queued"}
                   for key in ("abort_fetched", "abort_ring")]
        slots += TABLE_MEMBERS + 1
        jobs.append(made.decode(2, 96, at + TABLE_HIGH_AT, ring="hi", cap=6, snr=2.0))
    tb = {"lat_min": 300, "lat_max": TABLE_LATENCY - 8, "pack_log": 1}
    save("job_table_full", scenario(jobs, mem_latency=TABLE_LATENCY, tb=tb, aborts=aborts, slverr=slverr))


CASES = {
    "pack_sizes": pack_sizes,
    "pack_early_term": pack_early_term,
    "pack_close": pack_close,
    "pack_preempt": pack_preempt,
    "pack_abort": pack_abort,
    "pack_read_error": pack_read_error,
    "pack_ctrl_toggle": pack_ctrl_toggle,
    "pack_reset": pack_reset,
    "pack_off_same_image": pack_off_same_image,
    "random_pack_mix": random_pack_mix,
    "pack_mixed_caps": pack_mixed_caps,
    "pack_harq_chain_lat20": lambda: pack_harq_chain(20),
    "pack_harq_chain_lat200": lambda: pack_harq_chain(200),
    "job_table_full": job_table_full,
}


def main(argv):
    names = argv or list(CASES)
    for name in names:
        if name not in CASES:
            sys.exit(f"gen_pack.py: no case {name}")
        CASES[name]()
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
