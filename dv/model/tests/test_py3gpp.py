"""Cross-checks of the model against py3gpp 0.6.0.

Conventions of py3gpp that differ from the model: filler bits are -1 in its code
blocks and codewords (0 in the model's info bits, skipped by position in the
model's circular buffer), its rate recovery marks fillers as +inf, and its rate
matching and recovery know only the full circular buffer (Ncb = N).

nrLDPCEncode cannot take base graph 2 with K <= 640 (Z <= 64). It picks Kb = 6, 8
or 9 from K instead of from B and then the lifting set of the smallest Kb Zc >= K.
The default algorithm then raises ValueError (matmul dimension mismatch), and
algo="thangaraj" returns the codeword of the wrong lifting set for every Z <= 64
but Z = 2. Those sizes are checked here with py3gpp's own encoding routine given
the right lifting set, and in test_encoder by the parity checks.
"""

import numpy as np
import pytest
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCDecode import nrCRCDecode
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrDLSCHInfo import nrDLSCHInfo
from py3gpp.nrLDPCEncode import _encode, _gen_submat, _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC
from py3gpp.nrRateRecoverLDPC import nrRateRecoverLDPC

from dlp_model import codec, crc, frontend, job, vectors
from dlp_model.memory import SparseMemory
from dlp_model.tables import lifting_set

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
    if bg == 2 and seg.k <= 640:
        theirs = np.stack([py3gpp_encode_bg2_small(cbs[:, r], seg.z) for r in range(seg.c)], axis=1)
    else:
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


def py3gpp_encode_bg2_small(block, z):
    """py3gpp's encoding routine for base graph 2 with the lifting set of Z, fillers -1 as in nrLDPCEncode."""
    fillers = block == -1
    info = np.where(fillers, 0, block)
    graph = _load_basegraph(lifting_set(z), 2)
    word = _encode(info, *_gen_submat(graph, 10, z, 2)).astype(int)
    word[:block.size][fillers] = -1
    return word[2 * z:]


@pytest.mark.parametrize("z", [2, 3, 5, 7, 9, 11, 13, 15, 36, 40, 44, 52, 56, 60, 64])
def test_bg2_small_k_fails_in_py3gpp_and_matches_its_routine(z):
    rng = np.random.default_rng(z)
    info = rng.integers(0, 2, 10 * z)
    with pytest.raises(ValueError, match="dimension mismatch"):
        nrLDPCEncode(info.reshape(-1, 1), 2)
    thangaraj = nrLDPCEncode(info.reshape(-1, 1), 2, algo="thangaraj")[:, 0]
    ours = codec.ldpc_encode(info.astype(np.uint8), 2, z)[2 * z:]
    assert np.array_equal(thangaraj.astype(np.uint8), ours) == (z == 2)
    assert np.array_equal(py3gpp_encode_bg2_small(info, z), ours)


# one Z of every lifting set at each end of the range, base graph 2 from K > 640
LIFTING_Z = {1: [2, 3, 5, 7, 9, 11, 13, 15, 64, 96, 160, 224, 288, 352, 208, 240, 384],
             2: [128, 96, 80, 112, 72, 88, 104, 120, 256, 384, 320, 224, 288, 176, 208, 240]}
JOB_CASES = [(bg, z, i) for bg in (1, 2) for i, z in enumerate(LIFTING_Z[bg])]
QMS = (1, 2, 4, 6, 8)


def job_entry(bg, z, index):
    """One code block at Z, filled to about 80 percent, with Qm, rv and E drawn from the index."""
    k = frontend.sys_cols(bg) * z
    tbs = max(8, (int(0.8 * k) - 24) // 8 * 8)
    while tbs + crc.tb_crc_length(tbs) > k:
        tbs -= 8
    qm = QMS[index % 5]
    kp = tbs + crc.tb_crc_length(tbs)
    e = max(qm, int(kp * (1.1 + 0.35 * (index % 4))) // qm * qm)
    return {"op": "enc", "ring": "hi", "tag": 1, "bg": bg, "z": z, "tbs": tbs, "qm": qm, "rv": index % 4, "e": e,
            "budget": 1 << 30, "src": "0xA0000001", "out": "0xB0000007"}


def model_stream(entry, seed):
    desc = vectors.job_descriptor(entry)
    assert job.descriptor_ok(desc)
    payload = np.random.default_rng(seed).integers(0, 2, desc.tbs).astype(np.uint8)
    mem = SparseMemory()
    mem.write(desc.src_addr, np.packbits(payload).tobytes())
    result = job.run_job(desc, 0x80000000, True, mem, (2, 2), 200, 0)
    (output,) = [w for w in result.writes if w.kind == "output"]
    return desc, payload, np.unpackbits(np.frombuffer(output.data, dtype=np.uint8))[:desc.g]


def py3gpp_stream(desc, payload):
    """The whole chain in py3gpp, with limited buffers through its bit selection and the table k0."""
    tb = nrCRCEncode(payload.astype(int), crc.tb_crc_name(desc.tbs))[:, 0]
    cbs = nrCodeBlockSegmentLDPC(tb, desc.bg)
    assert cbs.shape[1] == desc.c and np.all(cbs[desc.kp:] == -1)
    # py3gpp segments at the smallest Z, and a larger Z only adds fillers
    k = frontend.sys_cols(desc.bg) * desc.z
    blocks = np.full((k, desc.c), -1)
    blocks[:desc.kp] = cbs[:desc.kp]
    if desc.bg == 2 and k <= 640:
        coded = np.stack([py3gpp_encode_bg2_small(blocks[:, r], desc.z) for r in range(desc.c)], axis=1)
    else:
        coded = nrLDPCEncode(blocks, desc.bg)
    if desc.ncb == 0:
        return nrRateMatchLDPC(coded, desc.g, desc.rv, MODULATION[desc.qm], 1)
    n = frontend.full_n(desc.bg, desc.z)
    k0 = ({1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}[desc.bg][desc.rv] * desc.ncb // n) * desc.z
    return np.concatenate([_rateMatch(coded[:desc.ncb, r], desc.e_of(r), k0, desc.ncb, desc.qm)
                           for r in range(desc.c)])


@pytest.mark.parametrize("bg,z,index", JOB_CASES, ids=[f"bg{bg}_z{z}" for bg, z, _ in JOB_CASES])
def test_job_encode_matches_py3gpp(bg, z, index):
    desc, payload, ours = model_stream(job_entry(bg, z, index), index)
    assert np.array_equal(ours, py3gpp_stream(desc, payload))


# several code blocks with an E split, limited buffers, repetition past Ncb - F, BG2 below K = 640
CHAIN_CASES = [
    dict(bg=1, tbs=25176, qm=6, rv=3, g=54006),
    dict(bg=1, tbs=20496, qm=8, rv=1, g=36000, ncb=14000),
    dict(bg=2, tbs=8976, qm=4, rv=2, g=20000),
    dict(bg=2, tbs=12040, qm=1, rv=0, g=25001, ncb=12000),
    dict(bg=1, tbs=8424, qm=2, rv=2, e=12000, ncb=17000),
    dict(bg=2, tbs=904, z=96, qm=4, rv=3, e=6000, ncb=4000),
    dict(bg=2, tbs=904, z=96, qm=2, rv=2, e=9520),
    dict(bg=2, tbs=296, qm=2, rv=1, e=1200),
    dict(bg=2, tbs=520, z=64, qm=8, rv=3, e=2400, ncb=520),
    dict(bg=2, tbs=40, z=8, qm=6, rv=2, e=1500, ncb=64),
    dict(bg=2, tbs=24, qm=1, rv=0, e=77),
]


@pytest.mark.parametrize("case", CHAIN_CASES, ids=[f"chain{i}" for i in range(len(CHAIN_CASES))])
def test_job_encode_chain_matches_py3gpp(case):
    entry = {"op": "enc", "ring": "lo", "tag": 2, "budget": 1 << 30, "src": "0xA0000003", "out": "0xB000003F"}
    entry.update(case)
    desc, payload, ours = model_stream(entry, len(case))
    assert np.array_equal(ours, py3gpp_stream(desc, payload))
