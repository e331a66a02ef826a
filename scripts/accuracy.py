#!/usr/bin/env python3
import argparse
import multiprocessing
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dv" / "model"))

from dlp_model import codec, frontend  # noqa: E402
from dlp_model.decoder import decode_batch  # noqa: E402
from dlp_model.tables import gather_index  # noqa: E402
from py3gpp.nrLDPCDecode import nrLDPCDecode  # noqa: E402

TARGET_FER = 1e-2
TARGET_GAP_DB = 0.3
ITERATIONS = 8
FILLER_LLR = 1e3

CODES = {
    "bg1_z384": {"bg": 1, "tbs": 8424, "z": 384, "e": 12672, "snr": [3.3, 3.4, 3.5, 3.6, 3.7, 3.8]},
    "bg2_z96": {"bg": 2, "tbs": 904, "z": 96, "e": 2760, "snr": [-0.8, -0.7, -0.6, -0.5, -0.4, -0.3, -0.2, -0.1, 0.0]},
}


def spa_decode(app, bg, z, iterations):
    """Floating-point layered sum-product decode, shape (frames, Ncols * Z)."""
    layers = gather_index(bg, z)
    app = app.copy()
    c2v = [np.zeros((index.shape[0], app.shape[0], z)) for index in layers]
    for _ in range(iterations):
        for layer, index in enumerate(layers):
            v = np.moveaxis(app[:, index], 1, 0) - c2v[layer]
            t = np.tanh(np.clip(v, -40.0, 40.0) / 2.0)
            sign = np.where(t < 0, -1.0, 1.0)
            log_mag = np.log(np.maximum(np.abs(t), 1e-300))
            others = np.exp(log_mag.sum(axis=0) - log_mag)
            new = sign.prod(axis=0) * sign * 2.0 * np.arctanh(np.minimum(others, 1.0 - 1e-15))
            c2v[layer] = new
            app[:, index] = np.moveaxis(v + new, 0, 1)
    return app < 0


def frames_at(code, snr, count, rng, scale):
    """Info bits, float APP loads and quantized APP loads of a batch of frames."""
    bg, z, e, qm = code["bg"], code["z"], code["e"], 2
    seg = codec.segment_params(code["tbs"], bg, z)
    positions = frontend.selection_positions(bg, z, seg.kp, 0, 0, e)
    deinterleave = frontend.deinterleave_index(e, qm)
    fill_lo, fill_hi = frontend.filler_range(bg, z, seg.kp)
    n0 = 10.0 ** (-snr / 10.0)
    infos, floats, fixed = [], [], []
    for _ in range(count):
        tb = codec.attach_tb_crc(rng.integers(0, 2, code["tbs"]).astype(np.uint8))
        info = codec.code_blocks(tb, seg)[0]
        sent = codec.rate_match(codec.ldpc_encode(info, bg, z), seg, 0, 0, qm, e)
        y = np.sqrt(0.5) * (1.0 - 2.0 * sent) + np.sqrt(n0 / 2.0) * rng.standard_normal(e)
        llr = 2.0 * np.sqrt(0.5) * y / (n0 / 2.0)

        soft = np.zeros(frontend.full_n(bg, z))
        np.add.at(soft, positions, llr[deinterleave])
        soft[fill_lo:fill_hi] = FILLER_LLR
        floats.append(np.concatenate([np.zeros(2 * z), soft]))

        quantized = np.clip(np.rint(llr * scale), -128, 127).astype(np.int64)
        fixed_soft = frontend.recover(quantized, None, bg, z, seg.kp, 0, 0, qm, e)
        fixed.append(frontend.app_load(*frontend.finalize_entries(fixed_soft, bg, z, seg.kp, 0), bg, z))
        infos.append(info[:seg.kp])
    return seg, np.array(infos), np.array(floats), np.array(fixed)


def crossing(snrs, errors, frames, target):
    """SNR where the FER curve crosses the target by log-linear interpolation, and the errors of its two points.

    A point without errors counts as half an error, which keeps the logarithm finite.
    """
    for i in range(len(snrs) - 1):
        a = max(errors[i], 0.5) / frames[i]
        b = max(errors[i + 1], 0.5) / frames[i + 1]
        if a >= target > b:
            t = (np.log(a) - np.log(target)) / (np.log(a) - np.log(b))
            return snrs[i] + t * (snrs[i + 1] - snrs[i]), [int(errors[i]), int(errors[i + 1])]
    return None, []


def run_point(task):
    """Frame errors of every decoder at one point, in batches until each has min_errors or max_frames ran."""
    code, point, snr, args = task
    rng = np.random.default_rng([args.seed, point, code["bg"]])
    errors = {"float": 0, "py3gpp": 0}
    errors.update({offset: 0 for offset in args.offsets})
    done = 0
    target = max(args.frames, 1)
    while done < target:
        count = min(args.batch, target - done)
        seg, info, floats, fixed = frames_at(code, snr, count, rng, args.scale)
        hard = spa_decode(floats, code["bg"], code["z"], ITERATIONS)
        errors["float"] += np.any(hard[:, :seg.kp] != info, axis=1).sum()
        for offset in args.offsets:
            bits = decode_batch(fixed, code["bg"], code["z"], ITERATIONS, ITERATIONS, offset)[0]
            bits = bits.reshape(count, -1)[:, :seg.kp]
            errors[offset] += np.any(bits != info, axis=1).sum()

        # py3gpp 0.6.0 takes the N transmitted positions and scales min-sum by 0.75
        for frame in range(max(0, min(count, args.py3gpp_frames - done))):
            llrs = floats[frame, 2 * code["z"]:][:, None].copy()
            bits, _ = nrLDPCDecode(llrs, code["bg"], ITERATIONS, Algorithm="Normalized min-sum")
            errors["py3gpp"] += np.any(bits[:seg.kp, 0] != info[frame])
        done += count

        # with --min-errors the point runs on until every decoder near the target has that many
        # frame errors; a decoder whose rate is already far below the target cannot bracket it here
        short = [key for key in ["float", *args.offsets]
                 if errors[key] < args.min_errors and errors[key] >= done * TARGET_FER / 4]
        if args.min_errors and done >= target and short:
            target = min(args.max_frames, done + args.batch)
    return seg, done, errors


def main():
    parser = argparse.ArgumentParser(description="FER of the fixed-point model against floating-point sum-product")
    parser.add_argument("--frames", type=int, default=200, help="frames per point, at least")
    parser.add_argument("--batch", type=int, default=50)
    parser.add_argument("--offsets", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--codes", nargs="+", default=list(CODES))
    parser.add_argument("--snr", type=float, nargs="+", help="Es/N0 points in dB for every code")
    parser.add_argument("--scale", type=float, default=codec.LLR_SCALE, help="LLR quantization steps per nat")
    parser.add_argument("--py3gpp-frames", type=int, default=0,
                        help="frames per point also decoded by py3gpp's normalized min-sum (slow)")
    parser.add_argument("--min-errors", type=int, default=0,
                        help="run each point until every decoder not far below the target FER has this many frame errors")
    parser.add_argument("--max-frames", type=int, default=20000, help="frames per point at most with --min-errors")
    parser.add_argument("--jobs", type=int, default=1, help="points run in parallel processes")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    worst = {}
    failed = False
    for name in args.codes:
        code = dict(CODES[name])
        if args.snr:
            code["snr"] = args.snr
        tasks = [(code, point, snr, args) for point, snr in enumerate(code["snr"])]
        if args.jobs > 1:
            with multiprocessing.Pool(args.jobs) as pool:
                results = pool.map(run_point, tasks)
        else:
            results = [run_point(task) for task in tasks]
        seg = results[0][0]
        frames = np.array([done for _, done, _ in results])
        keys = ["float", *args.offsets, "py3gpp"]
        errors = {key: np.array([result[key] for _, _, result in results]) for key in keys}

        print(f"\n{name}: QPSK, AWGN, K' = {seg.kp}, E = {code['e']}, {ITERATIONS} iterations, "
              f"{args.scale:g} LLR steps per nat")
        header = "Es/N0 dB  frames  float SPA (errors)  " + "  ".join(f"OMS off {o} (errors)" for o in args.offsets)
        if args.py3gpp_frames:
            header += f"  py3gpp NMS ({args.py3gpp_frames} frames)"
        print(header)
        for point, snr in enumerate(code["snr"]):
            row = f"{snr:8.2f}  {frames[point]:6d}  {errors['float'][point] / frames[point]:9.5f} ({errors['float'][point]:5d})  "
            row += "  ".join(f"{errors[o][point] / frames[point]:9.5f} ({errors[o][point]:5d})" for o in args.offsets)
            if args.py3gpp_frames:
                row += f"  {errors['py3gpp'][point] / min(args.py3gpp_frames, frames[point]):9.4f}"
            print(row)

        reference, ref_errors = crossing(code["snr"], errors["float"], frames, TARGET_FER)
        print(f"SNR at FER {TARGET_FER:g}: float SPA "
              + (f"{reference:.2f} dB, bracketed by {ref_errors} frame errors" if reference is not None
                 else "not bracketed"))
        for offset in args.offsets:
            point, point_errors = crossing(code["snr"], errors[offset], frames, TARGET_FER)
            if point is None or reference is None:
                print(f"  offset {offset}: not bracketed")
                continue
            gap = point - reference
            worst.setdefault(offset, []).append(gap)
            verdict = "meets" if gap <= TARGET_GAP_DB else "misses"
            print(f"  offset {offset}: {point:.2f} dB, bracketed by {point_errors} frame errors, gap {gap:+.2f} dB, "
                  f"{verdict} the {TARGET_GAP_DB} dB target")
            if args.min_errors and min(point_errors + ref_errors) < args.min_errors:
                print(f"  offset {offset}: a bracketing point has fewer than {args.min_errors} frame errors")
                failed = True

    print()
    for offset in args.offsets:
        gaps = worst.get(offset, [])
        if len(gaps) == len(args.codes):
            print(f"offset {offset}: worst gap {max(gaps):+.2f} dB")
        else:
            print(f"offset {offset}: not bracketed for every code")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
