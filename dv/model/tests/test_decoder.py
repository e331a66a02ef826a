import numpy as np
import pytest

from dlp_model import codec, crc, frontend
from dlp_model.decoder import decode_cb


def run_cb(tbs, bg, rv, qm, e, snr_db, seed, cap=8, ncb=0, offset=2):
    rng = np.random.default_rng(seed)
    seg = codec.segment_params(tbs, bg)
    tb = codec.attach_tb_crc(rng.integers(0, 2, tbs).astype(np.uint8))
    info = codec.code_blocks(tb, seg)[0]
    word = codec.ldpc_encode(info, bg, seg.z)
    llrs = codec.channel_llrs(codec.rate_match(word, seg, ncb, rv, qm, e), snr_db, qm, rng)
    soft = frontend.recover(llrs, None, bg, seg.z, seg.kp, ncb, rv, qm, e)
    values, mask = frontend.finalize_entries(soft, bg, seg.z, seg.kp, ncb)
    result = decode_cb(frontend.app_load(values, mask, bg, seg.z), bg, seg.z, cap, cap, offset)
    return seg, info, result


# the punctured and untransmitted columns load as 0 and take their sign in the first
# iteration, which counts as a sign change, so a clean codeword cannot stop after one
# iteration; how many more it needs depends on the layer order
@pytest.mark.parametrize("tbs,bg,e", [(904, 2, 2400), (8424, 1, 12672), (24, 2, 120)])
def test_noiseless_stops_early(tbs, bg, e):
    seg, info, result = run_cb(tbs, bg, 0, 2, e, None, 1)
    assert result.early_term and 2 <= result.iterations <= 3
    assert np.array_equal(result.hard.reshape(-1)[:seg.kp], info[:seg.kp])


def test_all_zero_word_stops_after_one():
    # every read agrees with its update when even the punctured columns are positive
    app = np.full((52, 96), 100)
    result = decode_cb(app, 2, 96, 8, 8, 2)
    assert result.early_term and result.iterations == 1 and not result.hard.any()


@pytest.mark.parametrize("tbs,bg,qm,e,snr", [(904, 2, 4, 2400, 1.5), (8424, 1, 2, 16896, 2.0)])
def test_noisy_block_passes_crc(tbs, bg, qm, e, snr):
    seg, info, result = run_cb(tbs, bg, 0, qm, e, snr, 7, cap=10)
    bits = result.hard.reshape(-1)[:seg.kp]
    assert crc.check(bits, crc.tb_crc_name(tbs))
    assert np.array_equal(bits, info[:seg.kp])


def test_cap_zero_returns_load():
    seg, info, result = run_cb(904, 2, 0, 2, 2400, None, 3, cap=0)
    assert result.iterations == 0 and not result.early_term


def test_batch_matches_single_blocks():
    from dlp_model.decoder import decode_batch
    loads, singles = [], []
    for seed, snr in ((11, 0.5), (12, 1.0), (13, 1.5), (14, None)):
        rng = np.random.default_rng(seed)
        seg = codec.segment_params(904, 2)
        tb = codec.attach_tb_crc(rng.integers(0, 2, 904).astype(np.uint8))
        word = codec.ldpc_encode(codec.code_blocks(tb, seg)[0], 2, seg.z)
        llrs = codec.channel_llrs(codec.rate_match(word, seg, 0, 0, 2, 2400), snr, 2, rng)
        soft = frontend.recover(llrs, None, 2, seg.z, seg.kp, 0, 0, 2, 2400)
        load = frontend.app_load(*frontend.finalize_entries(soft, 2, seg.z, seg.kp, 0), 2, seg.z)
        loads.append(load)
        singles.append(decode_cb(load, 2, seg.z, 6, 6, 2))
    hard, iterations, early, app = decode_batch(np.stack(loads), 2, 96, 6, 6, 2)
    assert len({s.iterations for s in singles}) > 1
    for i, single in enumerate(singles):
        assert iterations[i] == single.iterations and early[i] == single.early_term
        assert np.array_equal(app[i], single.app) and np.array_equal(hard[i], single.hard)


def scalar_decode(app, bg, z, cap, offset):
    """Loop transcription of the layered decode rules, one lane and edge at a time."""
    from dlp_model.tables import base_graph, entry_shift, layer_schedule
    graph = base_graph(bg)
    app = [[int(x) for x in row] for row in app]
    records = {}
    iterations, early = 0, False
    for iteration in range(cap):
        clean = True
        for row, reads, _ in layer_schedule(bg):
            edges = [(graph.col[e], entry_shift(bg, e, z)) for e in reads]
            for lane in range(z):
                read = [app[c][(lane + s) % z] for c, s in edges]
                v = []
                for k, value in enumerate(read):
                    old = 0
                    if iteration:
                        min1, min2, idx, signs = records[row, lane]
                        mag = max((min2 if k == idx else min1) - offset, 0)
                        sign = (bin(signs).count("1") + (signs >> k)) & 1
                        old = -mag if sign else mag
                    v.append(max(-511, min(511, value - old)))
                mags = [min(abs(x), 255) for x in v]
                min1 = min(mags)
                idx = mags.index(min1)
                min2 = min(mags[:idx] + mags[idx + 1:])
                signs = sum(1 << k for k, x in enumerate(v) if x < 0)
                records[row, lane] = (min1, min2, idx, signs)
                parity = 0
                for k, (c, s) in enumerate(edges):
                    mag = max((min2 if k == idx else min1) - offset, 0)
                    sign = (bin(signs).count("1") + (signs >> k)) & 1
                    new = max(-511, min(511, v[k] + (-mag if sign else mag)))
                    parity ^= int(read[k] < 0)
                    if (new < 0) != (read[k] < 0):
                        clean = False
                    app[c][(lane + s) % z] = new
                if parity:
                    clean = False
        iterations += 1
        if clean:
            early = True
            break
    return np.array(app), iterations, early


@pytest.mark.parametrize("bg,z,scale", [(2, 3, 40), (1, 2, 30), (2, 5, 200)])
def test_decode_matches_loop_transcription(bg, z, scale):
    rng = np.random.default_rng(z)
    cols = 68 if bg == 1 else 52
    load = rng.integers(-scale, scale + 1, size=(cols, z)) + 6
    load[:2] = 0
    result = decode_cb(load, bg, z, 4, 4, 1)
    app, iterations, early = scalar_decode(load, bg, z, 4, 1)
    assert (result.iterations, result.early_term) == (iterations, early)
    assert np.array_equal(result.app, app)
