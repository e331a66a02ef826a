#!/usr/bin/env python3
"""Writes the code blocks and expected results for the dlp_sched unit bench.

Expected hard decisions, iteration counts and early termination come from
dlp_model.decoder. The script picks the codes, the noise and the run list:
measured runs for the cycles per iteration, model checks, and preemption runs.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from dlp_model import codec, decoder, frontend, sched_tables, tables  # noqa: E402

# iterations the schedule generator simulates for its cycles per iteration
MEASURE_ITERATIONS = 10
MEASURE_Z = (2, 15, 36, 96, 208, 384)


class Case:
    def __init__(self, name, bg, z, cap, max_it, offset, fillers, ncb, snr, rng, llrs=None):
        self.name = name
        self.bg = bg
        self.z = z
        self.cap = cap
        self.max_it = max_it
        self.offset = offset
        kb = frontend.sys_cols(bg)
        self.kp = kb * z - fillers
        n = frontend.full_n(bg, z)
        self.ncb = n if ncb is None else ncb

        # codeword with zero fillers, noisy LLRs of the transmitted part
        info = rng.integers(0, 2, kb * z).astype(np.uint8)
        info[self.kp:] = 0
        word = codec.ldpc_encode(info, bg, z)
        if llrs is not None:
            soft = llrs
        elif snr is None:
            soft = rng.integers(-127, 128, n)
        else:
            soft = codec.channel_llrs(word[2 * z:], snr, 2, rng)
        self.values, self.mask = frontend.finalize_entries(soft, bg, z, self.kp, self.ncb)
        app = frontend.app_load(self.values, self.mask, bg, z)
        self.result = decoder.decode_cb(app, bg, z, cap, max_it, offset)

    def words(self):
        """Expected readout words, in the rotation of each column's last visit."""
        last = getattr(sched_tables, f"SCHED_BG{self.bg}_LAST")
        hard = np.asarray(self.result.hard).reshape(-1, self.z)
        out = []
        for col in range(hard.shape[0]):
            shift = tables.entry_shift(self.bg, last[col], self.z) if self.result.iterations else 0
            out.append(np.roll(hard[col], -shift))
        return out

    def write(self, folder):
        fill_lo, fill_hi = frontend.filler_range(self.bg, self.z, self.kp)
        lines = [f"{self.bg - 1} {self.z} {self.cap} {self.max_it} {self.offset}",
                 f"{len(self.values)} {fill_lo} {fill_hi}"]
        lines += [str(int(v)) for v in self.values]
        lines.append(f"{self.result.iterations} {int(self.result.early_term)}")
        for word in self.words():
            value = 0
            for lane, bit in enumerate(word.tolist()):
                value |= int(bit) << lane
            lines.append(f"{value:x}")
        (folder / f"{self.name}.txt").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--measure-only", action="store_true")
    parser.add_argument("--lanes", type=int, default=384)
    args = parser.parse_args()
    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    runs = []

    def add(case):
        case.write(folder)
        return case


    # cycles per iteration, noise only so no decode stops early
    for bg in (2, 1):
        for z in [z for z in MEASURE_Z if z <= args.lanes]:
            case = add(Case(f"measure_bg{bg}_z{z}", bg, z, MEASURE_ITERATIONS,
                            MEASURE_ITERATIONS, 2, 0, None, None, rng))
            runs.append(f"measure 0 {case.name}")

    if not args.measure_only:
        # noisy codewords against the model
        shapes = [(2, 2), (2, 15), (2, 52), (2, 96), (2, 384), (1, 7), (1, 36), (1, 384),
                  (2, 11), (1, 104), (2, 240), (1, 13)]
        if args.lanes < 384:
            shapes = [(2, 2), (2, 15), (2, 52), (1, 64), (1, 7), (1, 36), (2, 11), (1, 13)]
        for index, (bg, z) in enumerate(shapes):
            max_it = int(rng.integers(3, 9))
            cap = max_it if index % 3 else int(rng.integers(0, max_it + 1))
            kb = frontend.sys_cols(bg)
            fillers = int(rng.integers(0, kb * z // 8 + 1)) if index % 2 else 0
            n = frontend.full_n(bg, z)
            ncb = None if index % 4 else int(rng.integers(kb * z, n + 1))
            snr = float(rng.uniform(-1.5, 2.0))
            offset = int(rng.integers(0, 4))
            case = add(Case(f"model_{index}_bg{bg}_z{z}", bg, z, cap, max_it, offset, fillers,
                            ncb, snr, rng))
            runs.append(f"single {index % 2} {case.name}")

        # no iteration, and a clean codeword that stops after its first iteration
        for prio, (bg, z) in enumerate(((2, 36), (1, 22))):
            case = add(Case(f"cap0_bg{bg}_z{z}", bg, z, 0, 4, 2, 8, None, 1.0, rng))
            runs.append(f"single {prio} {case.name}")
        case = add(Case("clean_bg2_z64", 2, 64, 5, 5, 2, 16, None, 8.0, rng))
        runs.append(f"single 1 {case.name}")

        # a strong all-zero word with a degree-1 parity column of the first layer flipped, which
        # keeps the first layer failing in every iteration until the cap
        z = 16
        row = sched_tables.SCHED_BG2_LAYER[0]
        column = frontend.sys_cols(2) + row
        llrs = np.full(frontend.full_n(2, z), 127)
        if row >= 4:
            llrs[(column - 2) * z:(column - 1) * z:3] = -127
        case = add(Case("stuck_check_bg2", 2, z, 4, 4, 2, 0, None, None, rng, llrs))
        runs.append(f"single 0 {case.name}")

        # preemption: a normal-ring decode with a binding cap, a high-ring decode loaded at a
        # chosen layer of it, the last layer of the capped iteration included
        lo = add(Case("preempt_lo", 1, 96 if args.lanes >= 96 else 64, 3, 6, 2, 40, None, -0.5,
                      rng))
        hi = add(Case("preempt_hi", 2, 52, 4, 4, 2, 0, None, 0.5, rng))
        runs.append(f"single 0 {lo.name}")
        rows = tables.base_graph(1).rows
        for iteration, layer in ((0, 0), (0, 17), (1, 30), (2, rows - 4), (2, rows - 2),
                                 (2, rows - 1)):
            runs.append(f"preempt {iteration} {layer} {lo.name} {hi.name}")
        lo2 = add(Case("preempt_lo_bg2", 2, 384 if args.lanes >= 384 else 48, 4, 8, 3, 0, None,
                       0.0, rng))
        hi2 = add(Case("preempt_hi_bg1", 1, 15, 2, 5, 1, 0, None, 1.0, rng))
        runs.append(f"single 0 {lo2.name}")
        rows2 = tables.base_graph(2).rows
        for iteration, layer in ((1, 5), (3, rows2 - 3)):
            runs.append(f"preempt {iteration} {layer} {lo2.name} {hi2.name}")

        # normal-ring blocks back to back with high-ring blocks in between, sharing the load
        # port beat by beat, then a reset in the middle of a decode
        lo_names = [f"model_{index}_bg{bg}_z{z}" for index, (bg, z) in enumerate(shapes)]
        hi_names = [lo.name, hi.name, hi2.name, "model_1_bg2_z15"]
        for delay in (6, 900):
            runs.append(f"stream {delay} {len(lo_names)} {' '.join(lo_names)} {len(hi_names)} "
                        f"{' '.join(hi_names)}")
        runs.append(f"reset {lo.name} {hi.name} {int(rng.integers(200, 800))}")
        runs.append(f"single 0 {lo2.name}")

        # With offset 15 and no LLR above 15 every check-to-variable message is zero, so the
        # decode is frozen. One wrong bit in the degree-1 column of the first layer then leaves
        # that layer as the only failing check in every iteration, without a sign change. In
        # base graph 2 the first layer's check lands before the previous iteration's decision.
        z = 16
        row = sched_tables.SCHED_BG2_LAYER[0]
        llrs = np.full(frontend.full_n(2, z), 10)
        if row >= 4:
            llrs[(frontend.sys_cols(2) + row - 2) * z] = -10
        case = add(Case("frozen_check_bg2", 2, z, 4, 4, 15, 0, None, None, rng, llrs))
        runs.append(f"single 0 {case.name}")

        # Packs of members that share base graph, Z and offset, each with its own cap and noise,
        # so they freeze at different iterations; member 0 holds the largest cap. The members
        # load behind the largest measured decode of base graph 1, which runs to its cap, so
        # that they form one pack while it decodes.
        lone = f"measure_bg1_z{max(z for z in MEASURE_Z if z <= args.lanes)}"
        rows1 = tables.base_graph(1).rows
        rows2 = tables.base_graph(2).rows
        if args.lanes >= 384:
            packs = [("pack_caps", 2, 48, [6, 6, 5, 4, 3, 2, 1, 0], [-1.5] * 8, 2),
                     ("pack_early", 1, 96, [8, 8, 8, 8], [4.0, 1.2, 0.6, -1.0], 2),
                     ("pack_mixed", 2, 36, [7, 3, 7, 0, 5, 7, 2, 7],
                      [-1.0, -1.0, 3.0, 0.0, 0.8, 1.5, 0.3, 0.5], 1)]
        else:
            packs = [("pack_caps", 2, 8, [6, 6, 5, 4, 3, 2, 1, 0], [-1.5] * 8, 2),
                     ("pack_early", 1, 16, [8, 8, 8, 8], [4.0, 1.2, 0.6, -1.0], 2),
                     ("pack_mixed", 2, 8, [7, 3, 7, 0, 5, 7, 2, 7],
                      [-1.0, -1.0, 3.0, 0.0, 0.8, 1.5, 0.3, 0.5], 1)]
        pack_members = {}
        for name, bg, z, caps, snrs, offset in packs:
            members = []
            for index, (cap, snr) in enumerate(zip(caps, snrs)):
                fillers = int(rng.integers(0, frontend.sys_cols(bg) * z // 8 + 1)) if index % 2 else 0
                case = add(Case(f"{name}_{index}", bg, z, cap, caps[0], offset, fillers, None, snr,
                                rng))
                members.append(case)
            pack_members[name] = members
            print(name, "iterations", [case.result.iterations for case in members],
                  "early_term", [int(case.result.early_term) for case in members])
            runs.append(f"pack {lone} - 0 0 {len(members)} "
                        f"{' '.join(case.name for case in members)}")

        # preempted in the last layer of the capped iteration of members 1 and 6, in the middle of a
        # pass, and in the last layer of an iteration in which a member stops early
        mixed = pack_members["pack_mixed"]
        names = " ".join(case.name for case in mixed)
        runs.append(f"pack {lone} {hi.name} {mixed[1].cap - 1} {rows2 - 1} {len(mixed)} {names}")
        runs.append(f"pack {lone} {hi.name} {mixed[6].cap - 1} {rows2 - 1} {len(mixed)} {names}")
        runs.append(f"pack {lone} {hi2.name} 1 {rows2 // 2} {len(mixed)} {names}")
        early = pack_members["pack_early"]
        names = " ".join(case.name for case in early)
        runs.append(f"pack {lone} {hi.name} {early[1].result.iterations - 1} {rows1 - 1} "
                    f"{len(early)} {names}")

    (folder / "runs.txt").write_text("\n".join(runs) + "\n")
    print(f"{len(runs)} runs written to {folder}")


if __name__ == "__main__":
    main()
