#!/usr/bin/env python3
"""Writes the encode jobs and expected codewords for the dlp_enc_code unit bench.

Transport blocks are random. The expected codeword of every code block comes from
dlp_model.codec (attach_tb_crc, code_blocks, ldpc_encode). The script picks the jobs,
their source alignment, their start times on the two rings, and the aborts and read
errors; the bench plays the memory and the copy stage.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from dlp_model import codec, crc, frontend, tables  # noqa: E402

LO, HI = 0, 1
NO_ERROR = 0xFFFFFFFF
ABORT_NONE, ABORT_AT_START, ABORT_LATER, ABORT_AT_BLOCK = 0, 1, 2, 3


class Job:
    def __init__(self, rng, ring, bg, z, tbs, c, kp, delay=0, abort=ABORT_NONE, abort_delay=0,
                 err_beat=None, name="", offset=None):
        self.ring = ring
        self.bg = bg
        self.z = z
        self.tbs = tbs
        self.c = c
        self.kp = kp
        self.delay = delay
        self.abort = abort
        self.abort_delay = abort_delay
        self.name = name
        kb = frontend.sys_cols(bg)
        self.k = kb * z
        if not 2 * z < kp <= self.k:
            raise ValueError(f"{name}: K' = {kp} does not fit Z = {z}")
        self.fillers = self.k - kp
        self.ils = tables.lifting_set(z)
        self.rv = int(rng.integers(0, 4))
        self.qm = int(rng.choice([1, 2, 4, 6, 8]))
        n = frontend.full_n(bg, z)
        self.ncb = int(rng.integers(self.k - 2 * z, n + 1))
        self.k0 = frontend.k0(bg, z, self.ncb, self.rv)
        self.e0_count = int(rng.integers(0, c + 1))
        self.e0 = self.qm * int(rng.integers(1, 4000 // self.qm + 2))
        self.e1 = self.qm * int(rng.integers(1, 4000 // self.qm + 2))
        self.src = int(rng.integers(0x1000_0000, 0x1FFF_0000))
        if offset is not None:
            self.src = (self.src & ~63) | offset
        self.dst = int(rng.integers(0, 1 << 32))
        self.slot = int(rng.integers(0, 1024))
        self.payload = rng.integers(0, 2, tbs).astype(np.uint8)
        lcb = 24 if c > 1 else 0
        seg = codec.Segmentation(tbs, bg, c * (kp - lcb), c, lcb, kp, z)
        blocks = codec.code_blocks(codec.attach_tb_crc(self.payload), seg)
        self.words = [codec.ldpc_encode(blocks[r], bg, z).reshape(-1, z) for r in range(c)]
        # the beat whose read returns an error, counted from the first beat of the span
        if err_beat is None:
            self.err_addr = NO_ERROR
        else:
            self.err_addr = (self.src & ~63) + 64 * err_beat

    def lines(self, index):
        fields = [index, self.ring, self.delay, self.abort, self.abort_delay, self.err_addr, self.bg - 1,
                  self.z, self.ils, self.rv, self.qm, self.tbs, self.c, self.kp, self.fillers,
                  self.ncb, self.k0, self.e0, self.e0_count, self.e1, self.src, self.dst, self.slot]
        out = [f"job {self.name or 'job'} " + " ".join(f"{v:x}" for v in fields)]
        data = codec.pack_bits(self.payload)
        for start in range(0, len(data), 32):
            out.append(" ".join(f"{b:02x}" for b in data[start:start + 32]))
        for word in self.words:
            for col in word:
                value = 0
                for lane in range(self.z - 1, -1, -1):
                    value = (value << 1) | int(col[lane])
                out.append(f"{value:x}")
        return out


def tb_crc_length(tbs):
    return crc.tb_crc_length(tbs)


def one_block(rng, ring, bg, z, name, **kw):
    """A C = 1 job with a random transport block that fits Z."""
    k = frontend.sys_cols(bg) * z
    sizes = [a for a in range(8, k + 1, 8) if 2 * z < a + tb_crc_length(a) <= k]
    if not sizes:
        return None
    tbs = int(rng.choice(sizes))
    return Job(rng, ring, bg, z, tbs, 1, tbs + tb_crc_length(tbs), name=name, **kw)


def many_blocks(rng, ring, bg, z, c, kp, name, **kw):
    """C > 1 with K' - 24 data bits per code block."""
    tbs = c * (kp - 24) - 24
    if tbs <= crc.CRC16_TBS_MAX or (kp - 24) % 8:
        raise ValueError(f"{name}: C = {c}, K' = {kp} is not a CRC24A transport block")
    return Job(rng, ring, bg, z, tbs, c, kp, name=name, **kw)


def phases(rng):
    out = []

    # every lifting size of both base graphs, C = 1, both rings at once
    sweep = []
    for bg in (1, 2):
        for index, z in enumerate(tables.all_z()):
            job = one_block(rng, index % 2, bg, z, f"z_bg{bg}_z{z}", delay=int(rng.integers(0, 300)))
            if job is None:
                # base graph 2 with Z = 2 holds 20 bits, fewer than the 24 of the smallest
                # transport block with its CRC16, so this job carries the first 16 bits of b
                job = Job(rng, index % 2, bg, z, 8, 1, 16, name=f"z_bg{bg}_z{z}_short")
            sweep.append(job)
    out.append((0, sweep))

    # CRC24A with C = 1, CRC24B with C > 1, fillers, lifting set 6 of base graph 1
    crcs = [
        one_block(rng, LO, 1, 384, "crc24a_c1"),
        Job(rng, HI, 1, 208, 4000, 1, 4024, name="crc24a_c1_z208"),
        many_blocks(rng, LO, 1, 384, 3, 8448, "crc24b_c3_full"),
        many_blocks(rng, HI, 2, 384, 2, 3816, "crc24b_bg2_c2_fillers"),
        many_blocks(rng, LO, 1, 208, 3, 4000, "crc24b_set6_z208"),
        many_blocks(rng, HI, 1, 104, 4, 2000, "crc24b_set6_z104"),
        many_blocks(rng, LO, 2, 52, 9, 464, "crc24b_set6_bg2_z52"),
    ]
    out.append((0, crcs))

    # short code blocks, where the transport-block CRC straddles two code blocks
    out.append((0, [
        many_blocks(rng, LO, 1, 2, 245, 40, "tb_crc_straddle_z2"),
        many_blocks(rng, HI, 2, 8, 100, 64, "short_bg2_z8"),
        many_blocks(rng, HI, 1, 3, 170, 48, "tb_crc_last_block_z3"),
    ]))

    # the normal ring preempted by high-ring jobs at many points
    lo = [many_blocks(rng, LO, 1, 384, 6, 8448, "preempt_lo_bg1_z384"),
          many_blocks(rng, LO, 1, 208, 4, 4104, "preempt_lo_set6_z208"),
          many_blocks(rng, LO, 2, 176, 3, 1736, "preempt_lo_bg2_z176")]
    hi = []
    for index in range(30):
        bg = int(rng.integers(1, 3))
        z = int(rng.choice([z for z in tables.all_z() if 8 <= z <= 384]))
        job = one_block(rng, HI, bg, z, f"preempt_hi{index}", delay=int(rng.integers(20, 400)))
        hi.append(job)
    out.append((0, lo + hi))

    # aborts: before the first code block, at a time, once a given code block has started,
    # and during the last code block, which then ends the job itself
    out.append((0, [
        many_blocks(rng, LO, 1, 96, 8, 1920, "abort_middle", abort=ABORT_LATER, abort_delay=1500),
        one_block(rng, HI, 1, 64, "abort_at_start", abort=ABORT_AT_START),
        many_blocks(rng, HI, 2, 64, 7, 632, "abort_after_block3_hi", abort=ABORT_AT_BLOCK,
                    abort_delay=3),
        many_blocks(rng, LO, 1, 32, 10, 704, "abort_in_last", abort=ABORT_AT_BLOCK, abort_delay=10),
        many_blocks(rng, HI, 1, 48, 5, 1032, "abort_at_time_hi", abort=ABORT_LATER, abort_delay=700),
    ]))

    # transport blocks starting on every kind of byte position in a beat
    placed = ((LO, 1, 384, 63), (HI, 2, 384, 57), (LO, 1, 15, 56), (HI, 1, 40, 1),
              (LO, 2, 120, 0), (HI, 1, 9, 62), (LO, 1, 64, 7), (HI, 2, 36, 49))
    out.append((0, [one_block(rng, ring, bg, z, f"offset{offset}_bg{bg}_z{z}", offset=offset)
                    for ring, bg, z, offset in placed]))

    # read errors in the first beat, in the middle and in the last beat of the span
    err_mid = many_blocks(rng, LO, 1, 160, 5, 3336, "read_error_middle", err_beat=15)
    err_first = many_blocks(rng, HI, 2, 192, 3, 1872, "read_error_first", err_beat=0)
    err_last = one_block(rng, HI, 1, 96, "read_error_last")
    last_beat = ((err_last.src & 63) + err_last.tbs // 8 - 1) // 64
    err_last.err_addr = (err_last.src & ~63) + 64 * last_beat
    out.append((0, [err_mid, err_first, err_last]))

    # measured runs at 200-cycle memory, one job at a time
    out.append((1, [many_blocks(rng, LO, 1, 384, 4, 8448, "perf_bg1_z384")]))
    out.append((1, [many_blocks(rng, LO, 1, 16, 13, 344, "perf_bg1_z16")]))
    out.append((1, [many_blocks(rng, HI, 2, 384, 3, 3472, "perf_bg2_z384_hi")]))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = []
    all_phases = phases(rng)
    lines.append(f"{len(all_phases):x}")
    index = 0
    for perf, jobs in all_phases:
        lines.append(f"phase {perf:x} {len(jobs):x}")
        for job in jobs:
            lines.extend(job.lines(index))
            index += 1
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
