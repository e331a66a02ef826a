#!/usr/bin/env python3
import argparse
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


def crossing(snrs, fers, target, frames):
    """SNR where the FER curve crosses the target, by log-linear interpolation.

    A point without errors counts as half an error, which keeps the logarithm finite.
    """
    floor = 0.5 / frames
    for i in range(len(snrs) - 1):
        a, b = max(fers[i], floor), max(fers[i + 1], floor)
        if a >= target > b:
            t = (np.log(a) - np.log(target)) / (np.log(a) - np.log(b))
            return snrs[i] + t * (snrs[i + 1] - snrs[i])
    return None


def main():
    parser = argparse.ArgumentParser(description="FER of the fixed-point model against floating-point sum-product")
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--batch", type=int, default=50)
    parser.add_argument("--offsets", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--codes", nargs="+", default=list(CODES))
    parser.add_argument("--snr", type=float, nargs="+", help="Es/N0 points in dB for every code")
    parser.add_argument("--scale", type=float, default=codec.LLR_SCALE, help="LLR quantization steps per nat")
    parser.add_argument("--py3gpp-frames", type=int, default=0,
                        help="frames per point also decoded by py3gpp's normalized min-sum (slow)")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    worst = {}
    for name in args.codes:
        code = dict(CODES[name])
        if args.snr:
            code["snr"] = args.snr
        errors = {"float": np.zeros(len(code["snr"]), dtype=int)}
        for offset in args.offsets:
            errors[offset] = np.zeros(len(code["snr"]), dtype=int)
        errors["py3gpp"] = np.zeros(len(code["snr"]), dtype=int)
        for point, snr in enumerate(code["snr"]):
            rng = np.random.default_rng([args.seed, point, code["bg"]])
            done = 0
            while done < args.frames:
                count = min(args.batch, args.frames - done)
                seg, info, floats, fixed = frames_at(code, snr, count, rng, args.scale)
                hard = spa_decode(floats, code["bg"], code["z"], ITERATIONS)
                errors["float"][point] += np.any(hard[:, :seg.kp] != info, axis=1).sum()
                for offset in args.offsets:
                    bits = decode_batch(fixed, code["bg"], code["z"], ITERATIONS, ITERATIONS, offset)[0]
                    bits = bits.reshape(count, -1)[:, :seg.kp]
                    errors[offset][point] += np.any(bits != info, axis=1).sum()

                # py3gpp 0.6.0 takes the N transmitted positions and scales min-sum by 0.75
                for frame in range(max(0, min(count, args.py3gpp_frames - done))):
                    llrs = floats[frame, 2 * code["z"]:][:, None].copy()
                    bits, _ = nrLDPCDecode(llrs, code["bg"], ITERATIONS, Algorithm="Normalized min-sum")
                    errors["py3gpp"][point] += np.any(bits[:seg.kp, 0] != info[frame])
                done += count

        print(f"\n{name}: QPSK, AWGN, K' = {seg.kp}, E = {code['e']}, {ITERATIONS} iterations, "
              f"{args.frames} frames per point, {args.scale:g} LLR steps per nat")
        header = "Es/N0 dB  float SPA  " + "  ".join(f"OMS off {o}" for o in args.offsets)
        if args.py3gpp_frames:
            header += f"  py3gpp NMS ({min(args.py3gpp_frames, args.frames)} frames)"
        print(header)
        for point, snr in enumerate(code["snr"]):
            row = f"{snr:8.2f}  {errors['float'][point] / args.frames:9.4f}  "
            row += "  ".join(f"{errors[o][point] / args.frames:9.4f}" for o in args.offsets)
            if args.py3gpp_frames:
                row += f"  {errors['py3gpp'][point] / min(args.py3gpp_frames, args.frames):9.4f}"
            print(row)

        reference = crossing(code["snr"], errors["float"] / args.frames, TARGET_FER, args.frames)
        print(f"SNR at FER {TARGET_FER:g}: float SPA "
              + (f"{reference:.2f} dB" if reference is not None else "not bracketed"))
        for offset in args.offsets:
            point = crossing(code["snr"], errors[offset] / args.frames, TARGET_FER, args.frames)
            if point is None or reference is None:
                print(f"  offset {offset}: not bracketed")
                continue
            gap = point - reference
            worst.setdefault(offset, []).append(gap)
            verdict = "meets" if gap <= TARGET_GAP_DB else "misses"
            print(f"  offset {offset}: {point:.2f} dB, gap {gap:+.2f} dB, {verdict} the {TARGET_GAP_DB} dB target")

    print()
    for offset in args.offsets:
        gaps = worst.get(offset, [])
        if len(gaps) == len(args.codes):
            print(f"offset {offset}: worst gap {max(gaps):+.2f} dB")
        else:
            print(f"offset {offset}: not bracketed for every code")
    return 0


if __name__ == "__main__":
    sys.exit(main())
