#!/usr/bin/env python3
"""Writes the dlp_enc unit-bench jobs with expected output streams from dlp_model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from dlp_model import codec, crc, frontend, tables  # noqa: E402

SRC_BASE = 0x1000_0000
DST_BASE = 0x2000_0000
REGION = 0x1_0000
NONE = 0xFFFF_FFFF
LO = 0
HI = 1
MEM_LATENCY = 200
MAX_JOBS = 256


def ceil_div(a, b):
    return -(-a // b)


class Job:
    def __init__(self, name, ring, bg, tbs, z=None, rv=0, qm=2, ncb=0, e=None, g=None,
                 src_off=0, dst_off=0, delay=0, abort_after=None, rd_err_block=None,
                 wr_err_frac=None, latency=(1, MEM_LATENCY), perf=False, after=None, anchor=None):
        self.name = name
        self.ring = ring
        self.bg = bg
        self.tbs = tbs
        self.seg = codec.segment_params(tbs, bg, z)
        self.z = self.seg.z
        self.rv = rv
        self.qm = qm
        self.ncb = frontend.resolve_ncb(bg, self.z, ncb)
        k = self.seg.k
        if not (k - 2 * self.z <= self.ncb <= frontend.full_n(bg, self.z)):
            raise ValueError(f"{name}: Ncb {self.ncb} outside [K - 2Z, N]")
        if not self.seg.kp > 2 * self.z:
            raise ValueError(f"{name}: K' {self.seg.kp} <= 2Z")
        if self.seg.c > 1 and (self.seg.kp - 24) % 8:
            raise ValueError(f"{name}: K' - 24 = {self.seg.kp - 24} is not a multiple of 8")
        c = self.seg.c
        if g is not None:
            self.e0, self.e0_count, self.e1 = codec.split_e(g, c, qm)
        else:
            self.e0, self.e0_count, self.e1 = e, c, e
        for r in range(c):
            if codec.e_of(r, self.e0, self.e0_count, self.e1) % qm:
                raise ValueError(f"{name}: E not a multiple of Qm")
        self.src_off = src_off
        self.dst_off = dst_off
        self.delay = delay
        self.abort_after = abort_after
        self.rd_err_block = rd_err_block
        self.wr_err_frac = wr_err_frac
        self.latency = latency
        self.perf = perf
        self.after = after
        self.anchor = anchor

    @property
    def es(self):
        return [codec.e_of(r, self.e0, self.e0_count, self.e1) for r in range(self.seg.c)]

    def build(self, ident, slot, rng):
        self.ident = ident
        self.slot = slot
        self.src = SRC_BASE + ident * REGION + self.src_off
        self.dst = DST_BASE + ident * REGION + self.dst_off
        seg = self.seg
        payload = rng.integers(0, 2, self.tbs, dtype=np.uint8)
        self.src_bytes = codec.pack_bits(payload)
        blocks = codec.code_blocks(codec.attach_tb_crc(payload), seg)
        self.codewords = []
        parts = []
        for r in range(seg.c):
            word = codec.ldpc_encode(blocks[r], self.bg, self.z)
            self.codewords.append(word)
            parts.append(codec.rate_match(word, seg, self.ncb, self.rv, self.qm, self.es[r]))
        stream = np.concatenate(parts)
        self.g = stream.size
        self.expect = codec.pack_bits(stream)
        if len(self.expect) + self.dst_off > REGION or len(self.src_bytes) + self.src_off > REGION:
            raise ValueError(f"{self.name}: stream or block too large for its region")
        self.k0 = frontend.k0(self.bg, self.z, self.ncb, self.rv)

        # read error inside the source bytes of one code block, away from its neighbours
        self.rd_lo = self.rd_hi = NONE
        if self.rd_err_block is not None:
            payload_bits = seg.kp - seg.l
            first = self.rd_err_block * payload_bits // 8
            last = min((self.rd_err_block + 1) * payload_bits, self.tbs) // 8
            middle = self.src + (first + last) // 2
            self.rd_lo, self.rd_hi = middle, middle + 1
        self.wr_lo = self.wr_hi = NONE
        if self.wr_err_frac is not None:
            at = self.dst + int(len(self.expect) * self.wr_err_frac)
            self.wr_lo, self.wr_hi = at, at + 1
        self.clean = self.abort_after is None and self.rd_err_block is None and self.wr_err_frac is None

    def line(self):
        fields = [self.ident, self.ring, self.slot, self.bg - 1, self.z, tables.lifting_set(self.z),
                  self.rv, self.qm, self.tbs, self.seg.c, self.seg.kp, self.seg.fillers, self.ncb,
                  self.k0, self.e0, self.e0_count, self.e1, self.src, self.dst, len(self.expect),
                  self.delay, NONE if self.abort_after is None else self.abort_after,
                  NONE if self.after is None else self.after,
                  NONE if self.anchor is None else self.anchor, self.rd_lo, self.rd_hi, self.wr_lo,
                  self.wr_hi, self.latency[0], self.latency[1], int(self.perf),
                  int(self.rd_err_block is not None), int(self.wr_err_frac is not None),
                  int(self.clean)]
        return " ".join(f"{value:x}" for value in fields) + f" {self.name}"


def random_job(rng, name, ring):
    """A legal encode with random code parameters, kept small enough for a short run."""
    while True:
        bg = int(rng.integers(1, 3))
        if rng.random() < 0.5:
            tbs = 8 * int(rng.integers(1, 480))
        else:
            tbs = 8 * int(rng.integers(480, 2200 if bg == 1 else 1000))
        try:
            seg = codec.segment_params(tbs, bg)
        except ValueError:
            continue
        if seg.c > 4 or (seg.c > 1 and (seg.kp - 24) % 8):
            continue
        kb = codec.sys_cols(bg)
        zs = [z for z in tables.all_z() if kb * z >= seg.kp and seg.kp > 2 * z and z <= 4 * seg.z]
        z = int(rng.choice(zs))
        k, n = kb * z, frontend.full_n(bg, z)
        ncb = 0 if rng.random() < 0.5 else int(rng.integers(k - 2 * z, n + 1))
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        symbols = int(rng.integers(max(seg.c, 8), 24000 // qm))
        try:
            return Job(name, ring, bg, tbs, z=z, rv=int(rng.integers(0, 4)), qm=qm, ncb=ncb,
                       g=symbols * qm, src_off=int(rng.integers(0, 64)),
                       dst_off=int(rng.integers(0, 64)), delay=int(rng.integers(0, 400)))
        except ValueError:
            continue


def job_list(rng, quick):
    jobs = []

    # measured encodes, alone and at 200-cycle memory
    jobs.append(Job("perf_example", LO, 1, 25248, z=384, rv=0, qm=8, e=12288,
                    latency=(MEM_LATENCY, MEM_LATENCY), perf=True))
    jobs.append(Job("perf_small_z", LO, 2, 104, z=16, rv=0, qm=2, e=1200,
                    latency=(MEM_LATENCY, MEM_LATENCY), perf=True, after=0))
    first_free = 1

    def add(job):
        if job.after is None and job.ring == HI:
            job.after = first_free
        jobs.append(job)

    def offset():
        return int(rng.integers(0, 64))

    # redundancy versions, full and limited circular buffers, k0 on and inside the filler span
    for rv in range(4):
        add(Job(f"rv{rv}_bg1", LO, 1, 1000, z=64, rv=rv, qm=2, e=3000, dst_off=offset()))
        add(Job(f"rv{rv}_bg2", HI, 2, 904, z=96, rv=rv, qm=4, e=2400, dst_off=offset()))
    add(Job("ncb_k0_in_fillers", LO, 1, 1000, z=64, rv=3, qm=2, ncb=1500, e=2000))
    add(Job("ncb_rv3_wrap", LO, 1, 1000, z=64, rv=3, qm=4, ncb=2000, e=1000, dst_off=5))
    add(Job("ncb_fillers_end_cb", HI, 1, 1000, z=64, rv=3, qm=2, ncb=1280, e=2002, dst_off=9))
    add(Job("ncb_limited_rv1", LO, 2, 904, z=96, rv=1, qm=6, ncb=900, e=3006))
    add(Job("e_gt_ncb", LO, 2, 904, z=96, rv=2, qm=2, ncb=768, e=5000, dst_off=33))
    add(Job("e_gt_ncb_big", HI, 1, 8424, z=384, rv=1, qm=8, ncb=7680, e=20000, dst_off=3))

    # modulation orders, E not a multiple of 64, code blocks starting mid-byte
    for qm in (1, 2, 4, 6, 8):
        add(Job(f"qm{qm}", LO if qm % 4 else HI, 1, 3000, z=176, rv=qm % 4, qm=qm,
                e=qm * 331, dst_off=offset()))
    add(Job("mid_byte_qm1", LO, 1, 25248, z=384, rv=0, qm=1, g=30005, dst_off=7))
    add(Job("mid_byte_qm2", HI, 2, 8976, z=384, rv=2, qm=2, g=2 * 7003, dst_off=61))
    add(Job("mid_byte_qm6", LO, 1, 11976, z=320, rv=1, qm=6, g=6 * 1999, dst_off=63))
    add(Job("tiny_e_qm1", HI, 1, 25248, z=384, rv=2, qm=1, g=5, dst_off=63))
    add(Job("tiny_e_qm6", LO, 2, 8976, z=384, rv=3, qm=6, e=6, dst_off=31))

    # short circular buffers, down to two bits, with several wraps inside one output word
    add(Job("small_l2", LO, 2, 8, z=11, rv=0, qm=2, ncb=88, e=1000, dst_off=1))
    add(Job("small_l20_k0_end", HI, 1, 8, z=2, rv=2, qm=1, ncb=40, e=777, dst_off=2))
    add(Job("small_l64", LO, 2, 8, z=3, rv=1, qm=4, ncb=70, e=500))
    add(Job("small_l63", LO, 2, 8, z=3, rv=0, qm=1, ncb=69, e=401, dst_off=17))
    add(Job("small_l65", HI, 2, 8, z=3, rv=3, qm=2, ncb=71, e=402, dst_off=40))
    add(Job("small_l56_qm6", LO, 1, 40, z=5, rv=1, qm=6, ncb=110, e=3000))
    add(Job("small_z2_full", HI, 1, 8, z=2, rv=3, qm=8, ncb=0, e=1600, dst_off=11))

    # errors and abort
    add(Job("write_error", LO, 1, 25248, z=384, rv=0, qm=4, e=8000, wr_err_frac=0.3, dst_off=3))
    add(Job("read_error", LO, 1, 25248, z=384, rv=0, qm=4, e=4000, rd_err_block=1))
    add(Job("abort_early", LO, 2, 30376, z=384, rv=0, qm=2, e=6000, abort_after=50))
    add(Job("abort_late", HI, 2, 30376, z=384, rv=1, qm=8, e=6000, abort_after=1500))
    add(Job("write_error_hi", HI, 2, 904, z=96, rv=0, qm=2, e=3000, wr_err_frac=0.9, dst_off=8))

    # normal-ring encodes with long outputs, and high-ring ones spread over them
    lo_count = 2 if quick else 6
    hi_count = 16 if quick else 70
    lo_first = len(jobs)
    for index in range(lo_count):
        add(Job(f"preempt_lo{index}", LO, 1, 67368, z=384, rv=index % 4, qm=8, e=48000 + 8 * index,
                dst_off=offset()))
    for index in range(hi_count):
        c_three = index % 2 == 1
        add(Job(f"preempt_hi{index}", HI, 2, 8976 if c_three else 904,
                z=int(rng.choice([320, 384] if c_three else [96, 104, 112, 120, 128, 144, 160])),
                rv=index % 4, qm=int(rng.choice([1, 2, 4, 6, 8])), e=24 * int(rng.integers(20, 150)),
                dst_off=offset(), delay=index * 450 + int(rng.integers(0, 300)), anchor=lo_first))

    for index in range(6 if quick else 24):
        add(random_job(rng, f"random{index}", int(rng.integers(0, 2))))
    for index in range(2 if quick else 8):
        add(Job(f"abort_random{index}", int(rng.integers(0, 2)), 1, 25248, z=384, rv=0, qm=2,
                e=4000, abort_after=int(rng.integers(1, 3000))))
    return jobs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--quick", action="store_true")
    parser.add_argument("--only", default="", help="comma-separated job names to keep")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    jobs = job_list(rng, args.quick)
    if args.only:
        keep = args.only.split(",")
        jobs = [job for job in jobs if job.name in keep]
        for job in jobs:
            job.after = None
            job.anchor = None
    if len(jobs) > MAX_JOBS:
        raise SystemExit(f"{len(jobs)} jobs, the bench holds {MAX_JOBS}")
    os.makedirs(args.out, exist_ok=True)
    next_slot = [0, 0]
    for ident, job in enumerate(jobs):
        job.build(ident, ident, rng)
        next_slot[job.ring] += 1
    with open(os.path.join(args.out, "jobs.txt"), "w") as out:
        out.write(f"{len(jobs):x}\n")
        for job in jobs:
            out.write(job.line() + "\n")
    with open(os.path.join(args.out, "memory.txt"), "w") as out:
        for job in jobs:
            out.write(f"{job.ident:x} {job.src:x} {len(job.src_bytes):x} {job.src_bytes.hex()}\n")
            out.write(f"{job.ident:x} {job.dst:x} {len(job.expect):x} {job.expect.hex()}\n")
    with open(os.path.join(args.out, "codewords.txt"), "w") as out:
        for job in jobs:
            for r, word in enumerate(job.codewords):
                columns = np.asarray(word, dtype=np.uint8).reshape(-1, job.z)
                for col, bits in enumerate(columns):
                    value = int("".join(str(b) for b in bits[::-1]), 2)
                    out.write(f"{job.slot:x} {r:x} {col:x} {value:096x}\n")
    print(f"{len(jobs)} jobs written to {args.out}")


if __name__ == "__main__":
    main()
