"""Cross-checks of the model against py3gpp 0.6.0.

Conventions of py3gpp that differ from the model: filler bits are -1 in its code
blocks and codewords (0 in the model's info bits, skipped by position in the
model's circular buffer), its rate recovery marks fillers as +inf, and its rate
matching and recovery know only the full circular buffer (Ncb = N).
"""

import numpy as np
import pytest
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCDecode import nrCRCDecode
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

from dlp_model import codec, crc, frontend

MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}

# (tbs, bg): one and several code blocks, with and without fillers
SEGMENT_CASES = [(24, 2), (904, 2), (1544, 2), (3824, 2), (4008, 2), (8424, 1), (3848, 1), (20496, 1), (12040, 2)]


@pytest.mark.parametrize("name", ["16", "24A", "24B"])
def test_crc_matches_py3gpp(name):
    rng = np.random.default_rng(10)
    for length in (1, 7, 8, 40, 333, 1024):
        bits = rng.integers(0, 2, length).astype(np.uint8)
        ours = crc.attach(bits, name)
        theirs = nrCRCEncode(bits.astype(int), name)[:, 0]
        assert np.array_equal(ours, theirs)
        assert crc.check(ours, name)
        _, remainder = nrCRCDecode(ours.astype(int), name)
        assert remainder == 0


@pytest.mark.parametrize("tbs,bg", SEGMENT_CASES)
def test_segmentation_matches_py3gpp(tbs, bg):
    rng = np.random.default_rng(tbs)
    seg = codec.segment_params(tbs, bg)
    tb = codec.attach_tb_crc(rng.integers(0, 2, tbs).astype(np.uint8))
    ours = codec.code_blocks(tb, seg)
    theirs = nrCodeBlockSegmentLDPC(tb.astype(int), bg)
    assert theirs.shape == (seg.k, seg.c)
    for r in range(seg.c):
        assert np.array_equal(ours[r, :seg.kp], theirs[:seg.kp, r])
        assert np.all(theirs[seg.kp:, r] == -1)


@pytest.mark.parametrize("tbs,bg", SEGMENT_CASES)
def test_encoding_matches_py3gpp(tbs, bg):
    rng = np.random.default_rng(tbs + 1)
    seg = codec.segment_params(tbs, bg)
    info = rng.integers(0, 2, (seg.c, seg.k)).astype(np.uint8)
    info[:, seg.kp:] = 0
    cbs = info.T.astype(int).copy()
    cbs[seg.kp:, :] = -1
    # py3gpp encodes BG2 only with Kb = 10 (K > 640) and raises otherwise, so
    # smaller BG2 blocks are checked by syndrome in test_encoding_syndrome
    if bg == 2 and seg.k <= 640:
        pytest.skip("py3gpp cannot encode BG2 with K <= 640")
    theirs = nrLDPCEncode(cbs, bg)
    for r in range(seg.c):
        word = codec.ldpc_encode(info[r], bg, seg.z)[2 * seg.z:].astype(int)
        word[seg.kp - 2 * seg.z:seg.k - 2 * seg.z] = -1
        assert np.array_equal(word, theirs[:, r])


def test_encoding_syndrome():
    from dlp_model.decoder import syndrome_ok
    from dlp_model.tables import all_z
    rng = np.random.default_rng(5)
    for bg in (1, 2):
        for z in all_z()[::5] + (384,):
            info = rng.integers(0, 2, frontend.sys_cols(bg) * z).astype(np.uint8)
            assert syndrome_ok(codec.ldpc_encode(info, bg, z), bg, z)


@pytest.mark.parametrize("rv", [0, 1, 2, 3])
@pytest.mark.parametrize("tbs,bg,qm,g", [(904, 2, 4, 4800), (1544, 2, 2, 3002), (8424, 1, 6, 9000), (20496, 1, 8, 40000)])
def test_rate_match_full_buffer_matches_py3gpp(rv, tbs, bg, qm, g):
    rng = np.random.default_rng(rv + tbs)
    seg = codec.segment_params(tbs, bg)
    g -= g % qm
    e0, e0_count, e1 = codec.split_e(g, seg.c, qm)
    info = rng.integers(0, 2, (seg.c, seg.k)).astype(np.uint8)
    info[:, seg.kp:] = 0
    words = [codec.ldpc_encode(info[r], bg, seg.z) for r in range(seg.c)]
    ours = np.concatenate([codec.rate_match(words[r], seg, 0, rv, qm, codec.e_of(r, e0, e0_count, e1))
                           for r in range(seg.c)])
    d = np.stack([w[2 * seg.z:] for w in words], axis=1).astype(int)
    d[seg.kp - 2 * seg.z:seg.k - 2 * seg.z, :] = -1
    theirs = nrRateMatchLDPC(d, g, rv, MODULATION[qm], 1)
    assert np.array_equal(ours, theirs)


@pytest.mark.parametrize("rv", [0, 1, 2, 3])
@pytest.mark.parametrize("ncb_cut", [0, 1, 7, 30])
@pytest.mark.parametrize("bg,tbs,z", [(2, 904, 96), (1, 3824, 208)])
def test_rate_match_limited_buffer(rv, ncb_cut, bg, tbs, z):
    # py3gpp computes k0 only for Ncb = N, so its bit selection is driven here with
    # d cut to Ncb and the model's k0, and k0 itself is checked against the table
    qm, e = 4, 5200
    seg = codec.segment_params(tbs, bg, z)
    n = frontend.full_n(bg, seg.z)
    ncb = n - ncb_cut * seg.z
    rng = np.random.default_rng(rv * 10 + ncb_cut)
    info = rng.integers(0, 2, seg.k).astype(np.uint8)
    info[seg.kp:] = 0
    word = codec.ldpc_encode(info, bg, seg.z)
    ours = codec.rate_match(word, seg, ncb, rv, qm, e)
    d = word[2 * seg.z:].astype(int)
    d[seg.kp - 2 * seg.z:seg.k - 2 * seg.z] = -1
    k0 = frontend.k0(bg, seg.z, ncb, rv)
    assert k0 == ({1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}[bg][rv] * ncb // n) * seg.z
    theirs = _rateMatch(d[:ncb], e, k0, ncb, qm)
    assert np.array_equal(ours, theirs)


@pytest.mark.parametrize("rv", [0, 1, 2, 3])
@pytest.mark.parametrize("tbs,rate,qm,g", [(904, 0.3, 4, 2400), (1544, 0.5, 2, 3000), (904, 0.3, 2, 7000)])
def test_rate_recovery_matches_py3gpp(rv, tbs, rate, qm, g):
    # small LLRs keep every sum away from sat8, so only positions and sums are compared
    info = nrDLSCHInfo(tbs, rate)
    bg, c = info["BGN"], info["C"]
    seg = codec.segment_params(tbs, bg)
    assert (seg.z, seg.c) == (info["Zc"], c)
    rng = np.random.default_rng(rv + g)
    llrs = rng.integers(-9, 10, g)
    theirs = nrRateRecoverLDPC(llrs.astype(float), tbs, rate, rv, MODULATION[qm], 1)
    e0, e0_count, e1 = codec.split_e(g, c, qm)
    start = 0
    fill_lo, fill_hi = frontend.filler_range(bg, seg.z, seg.kp)
    for r in range(c):
        e = codec.e_of(r, e0, e0_count, e1)
        n_buffer = frontend.full_n(bg, seg.z) - seg.fillers
        if e > n_buffer and e % n_buffer == 0:
            pytest.skip("py3gpp drops the last repetition when E is a multiple of Ncb - F")
        soft = frontend.recover(llrs[start:start + e], None, bg, seg.z, seg.kp, 0, rv, qm, e)
        start += e
        expected = theirs[:, r].copy()
        assert np.all(np.isinf(expected[fill_lo:fill_hi]))
        expected[fill_lo:fill_hi] = 0
        soft[fill_lo:fill_hi] = 0
        assert np.array_equal(soft, expected.astype(np.int64))


@pytest.mark.parametrize("tbs,bg,qm,g,rv", [(1544, 2, 4, 4000, 1), (20496, 1, 6, 36000, 3)])
def test_transport_block_chain_matches_py3gpp(tbs, bg, qm, g, rv):
    rng = np.random.default_rng(g)
    payload = rng.integers(0, 2, tbs).astype(np.uint8)
    seg = codec.segment_params(tbs, bg)
    ours = codec.encode_stream(payload, seg, 0, rv, qm, *codec.split_e(g, seg.c, qm))
    tb = nrCRCEncode(payload.astype(int), crc.tb_crc_name(tbs))[:, 0]
    theirs = nrRateMatchLDPC(nrLDPCEncode(nrCodeBlockSegmentLDPC(tb, bg), bg), g, rv, MODULATION[qm], 1)
    assert np.array_equal(ours, theirs)
