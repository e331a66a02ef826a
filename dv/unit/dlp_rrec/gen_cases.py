#!/usr/bin/env python3
"""Writes the dlp_rrec unit-bench cases with expected values from dlp_model."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))

from dlp_model import frontend  # noqa: E402

LLR_BASE = 0x1000_0000
HARQ_IN_BASE = 0x4000_0000
HARQ_OUT_BASE = 0x5000_0000
REGION = 0x10000
MAX_CASES = 256

# error kinds
ERR_NONE = 0
ERR_LLR = 1
ERR_HARQ = 2

# moment a high-ring task is handed over, relative to the normal ring
WAIT_NONE = 0
WAIT_LO_BASE = 1
WAIT_LO_ACC = 2
WAIT_LO_FIN = 3


def sys_cols(bg):
    return 22 if bg == 1 else 10


def random_llrs(rng, count, strong):
    if strong:
        mags = rng.integers(90, 129, count)
        return np.where(rng.random(count) < 0.5, -mags, mags) & 0xFF
    return rng.integers(0, 256, count)


class Case:
    def __init__(self, name, prio, bg, z, kp, ncb, rv, qm, e, combine=False, write=True,
                 strong=False, err=ERR_NONE, wait=WAIT_NONE, harq_in=None, harq_out=None,
                 base=None, preload=True, perf=0):
        self.name = name
        self.prio = prio
        self.bg = bg
        self.z = z
        self.kp = kp
        self.ncb = frontend.resolve_ncb(bg, z, ncb)
        self.rv = rv
        self.qm = qm
        self.e = e
        self.combine = combine
        self.write = write
        self.strong = strong
        self.err = err
        self.wait = wait
        self.harq_in = harq_in
        self.harq_out = harq_out
        self.base = base
        self.preload = preload
        self.perf = perf


def build_cases(rng):
    cases = []
    lo, hi = 0, 1

    # rv sweep with fillers, BG2 Z=96 K'=920 F=40
    for rv in range(4):
        cases.append(Case(f"bg2_z96_f40_rv{rv}", lo, 2, 96, 920, 4800, rv, 4, 2400,
                          combine=(rv == 2)))

    # rv 3 under a reduced Ncb, wrapping at Ncb
    cases.append(Case("rv3_ncb2000_wrap", lo, 2, 96, 920, 2000, 3, 2, 1200))

    # k0 inside the filler span (BG2 Z=32 K'=250 Ncb=896 rv1 gives k0=224)
    cases.append(Case("k0_in_filler_span", lo, 2, 32, 250, 896, 1, 2, 700))

    # filler span ending the buffer (Ncb = K - 2Z), so k0 inside it lands on the wrap point
    for rv in range(1, 4):
        cases.append(Case(f"filler_at_end_rv{rv}", lo, 2, 96, 320, 768, rv, 2, 600))

    # every modulation order
    cases.append(Case("qm1_bg2_z20", lo, 2, 20, 180, 0, 0, 1, 777))
    cases.append(Case("qm2_bg1_z64", lo, 1, 64, 1300, 0, 1, 2, 3000))
    cases.append(Case("qm6_bg1_z64", lo, 1, 64, 1350, 3000, 2, 6, 4998))
    cases.append(Case("qm8_bg1_z384", lo, 1, 384, 8000, 0, 0, 8, 12000))
    cases.append(Case("qm4_bg1_z208_rv3", lo, 1, 208, 4400, 0, 3, 4, 6000))

    # repetition, including a buffer shorter than one beat per row
    cases.append(Case("repeat_bg2_z16", lo, 2, 16, 150, 0, 2, 2, 2000))
    cases.append(Case("repeat_bg2_z2", lo, 2, 2, 16, 0, 1, 4, 400))
    cases.append(Case("repeat_qm6_bg1_z4", lo, 1, 4, 80, 200, 3, 6, 1200, strong=True))
    for rv in range(4):
        cases.append(Case(f"tiny_ncb40_rv{rv}", lo, 2, 2, 16, 40, rv, 2, 300, strong=True))

    # four retransmissions into one HARQ buffer, saturating
    chain_in = HARQ_IN_BASE + 0x800_0000
    for step, rv in enumerate((0, 2, 3, 1)):
        cases.append(Case(f"harq_chain_{step}_rv{rv}", lo, 2, 96, 920, 4800, rv, 4, 4800,
                          combine=True, strong=True, harq_in=chain_in, harq_out=chain_in,
                          preload=(step == 0)))

    # read errors suppress the write-back
    cases.append(Case("llr_read_error", lo, 2, 64, 600, 0, 0, 2, 2000, err=ERR_LLR))
    cases.append(Case("harq_read_error", lo, 2, 64, 600, 0, 1, 2, 2000, combine=True,
                      err=ERR_HARQ))

    # high-ring blocks arriving during each normal-ring phase
    waits = (WAIT_LO_BASE, WAIT_LO_ACC, WAIT_LO_FIN) * 3
    for index, wait in enumerate(waits):
        rv = index % 4
        cases.append(Case(f"hi_{index}_wait{wait}", hi, 2, 96, 920, 0, rv, 4, 2400,
                          combine=(index % 2 == 0), wait=wait))

    # long normal-ring blocks with combining, so high-ring blocks find every phase
    for index in range(4):
        cases.append(Case(f"lo_long_{index}", lo, 1, 384, 8448 - 8 * index, 0, index, 8,
                          16000, combine=True))
    cases += filler_edge_cases()
    cases += random_cases(rng)
    return cases


def repeat_length(qm, free):
    """E of at least 30 passes over the non-filler positions, a multiple of Qm."""
    return qm * -(-max(600, 30 * free) // qm)


def filler_edge_cases():
    cases = []

    # a high-ring block with k0 on the first filler position and the span ending the buffer
    cases.append(Case("span_end_k0_first_bg2_z3_e6000", 1, 2, 3, 24, 24, 3, 6, 6000,
                      combine=True))
    cases.append(Case("span_end_k0_first_bg2_z3_e600", 0, 2, 3, 24, 24, 3, 6, 600))

    # k0 is a multiple of Z and the span ends on one, so k0 never lands on the last filler
    shapes = ((2, 3, 6), (2, 2, 2), (2, 5, 4), (1, 2, 8), (1, 3, 1), (2, 7, 2), (1, 4, 6))
    for bg, z, qm in shapes:
        k = sys_cols(bg) * z
        n = frontend.full_n(bg, z)
        for rv in range(1, 4):
            shape = f"bg{bg}_z{z}_qm{qm}_rv{rv}"
            layouts = []

            # span ending at Ncb = K - 2Z
            ncb = k - 2 * z
            k0 = frontend.k0(bg, z, ncb, rv)
            layouts.append(("span_end_k0_first", ncb, k0 + 2 * z))
            layouts.append(("span_end_k0_inside", ncb, k0 + z + 1))

            # span followed by further positions
            ncb = k - 2 * z + 1
            k0 = frontend.k0(bg, z, ncb, rv)
            if k0 < k - 2 * z:
                layouts.append(("span_mid_k0_first", ncb, k0 + 2 * z))
                layouts.append(("span_mid_k0_inside", ncb, k0 + z + 1))
            after = [v for v in range(k - 2 * z + 1, n + 1)
                     if frontend.k0(bg, z, v, rv) == k - 2 * z]
            if after:
                layouts.append(("span_mid_k0_after", after[0], k - z))

            for label, ncb, kp in layouts:
                if kp <= 2 * z or kp >= k:
                    continue
                index = len(cases)
                e = repeat_length(qm, ncb - (k - kp))
                cases.append(Case(f"{label}_{shape}", index % 2, bg, z, kp, ncb, rv, qm, e,
                                  combine=(index % 3 == 0), strong=(index % 4 == 1)))
    return cases


def legal_z():
    return sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384})


def random_cases(rng):
    cases = []
    sizes = legal_z()
    for index in range(16):
        prio = 1 if index % 4 == 3 else 0
        bg = int(rng.integers(1, 3))
        z = int(rng.choice(sizes))
        k = sys_cols(bg) * z
        n = frontend.full_n(bg, z)
        kp = k - int(rng.integers(0, min(k - 2 * z, 200) + 1))
        draw = rng.random()
        if draw < 0.4:
            ncb = 0
        elif draw < 0.55:
            ncb = k - 2 * z
        else:
            ncb = int(rng.integers(k - 2 * z, n + 1))
        qm = int(rng.choice((1, 2, 4, 6, 8)))
        span = frontend.resolve_ncb(bg, z, ncb) - (k - kp)
        e = qm * int(rng.integers(1, max(2, min(3 * span, 24000) // qm)))
        cases.append(Case(f"random_{index}", prio, bg, z, kp, ncb, int(rng.integers(0, 4)), qm, e,
                          combine=bool(rng.random() < 0.5), write=bool(rng.random() < 0.7),
                          strong=bool(rng.random() < 0.3)))
    return cases


def perf_cases():
    return [
        Case("perf_bg1_z384_qm8", 0, 1, 384, 8448, 0, 0, 8, 25344, write=False, perf=1),
        Case("perf_bg2_z384_qm2", 1, 2, 384, 3840, 0, 0, 2, 19200, write=False, perf=1),
        # measured only: every pass over a short buffer costs a wrap and a filler crossing
        Case("perf_repeat_bg2_z16_qm8", 0, 2, 16, 150, 0, 2, 8, 8000, write=False, perf=2),
    ]


def write_case(out, index, case, rng, buffers):
    bg, z = case.bg, case.z
    k = sys_cols(bg) * z
    fillers = k - case.kp
    k0 = frontend.k0(bg, z, case.ncb, case.rv)
    ncb64 = (case.ncb + 63) // 64 * 64

    llr_addr = LLR_BASE + index * 2 * REGION + int(rng.integers(0, 64))
    harq_in = case.harq_in if case.harq_in is not None else HARQ_IN_BASE + index * REGION
    harq_out = case.harq_out if case.harq_out is not None else HARQ_OUT_BASE + index * REGION

    llrs = random_llrs(rng, case.e, case.strong)
    base = None
    preload = []
    if case.combine:
        if case.preload:
            preload = random_llrs(rng, case.ncb, case.strong)
            # stored fillers are +127, as a write-back leaves them
            mask = frontend.filler_mask(bg, z, case.kp, case.ncb)
            preload = np.where(mask, 127, preload) & 0xFF
            buffers[harq_in] = preload
        base = buffers[harq_in]

    soft = frontend.recover(llrs, base, bg, z, case.kp, case.ncb, case.rv, case.qm, case.e)
    values, mask = frontend.finalize_entries(soft, bg, z, case.kp, case.ncb)
    stored = frontend.harq_writeback(soft, bg, z, case.kp, case.ncb)
    written = case.write and case.err == ERR_NONE
    if written:
        buffers[harq_out] = np.frombuffer(stored, dtype=np.uint8).astype(np.int64)

    err_beat = 0
    if case.err == ERR_LLR:
        err_beat = (llr_addr & ~63) + 64 * int(rng.integers(0, (case.e + 63) // 64))
    elif case.err == ERR_HARQ:
        err_beat = harq_in + 64 * int(rng.integers(0, ncb64 // 64))

    fields = [index, case.prio, bg - 1, z, case.kp, fillers, case.ncb, k0, case.rv, case.qm,
              case.e, llr_addr, harq_in, harq_out, int(case.combine), int(case.write),
              case.err, err_beat, case.wait, case.perf, len(preload)]
    out.write("case " + " ".join(f"{v:x}" for v in fields) + f" {case.name}\n")
    write_bytes(out, llrs)
    write_bytes(out, preload)
    out.write(f"{values.size:x}\n")
    write_bytes(out, values & 0xFF)
    write_bytes(out, mask.astype(np.int64))
    write_bytes(out, np.frombuffer(stored, dtype=np.uint8) if written else [])
    # the final HARQ contents of a shared buffer come from its last writer
    return harq_out if written else None


def write_bytes(out, data):
    data = list(int(v) for v in data)
    out.write(f"{len(data):x}\n")
    for start in range(0, len(data), 32):
        out.write(" ".join(f"{v:02x}" for v in data[start:start + 32]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    cases = perf_cases() + build_cases(rng)
    if len(cases) > MAX_CASES:
        sys.exit(f"{len(cases)} cases, the bench holds {MAX_CASES}")
    buffers = {}
    with open(args.out, "w") as out:
        out.write(f"{len(cases):x}\n")
        for index, case in enumerate(cases):
            write_case(out, index, case, rng, buffers)


if __name__ == "__main__":
    main()
