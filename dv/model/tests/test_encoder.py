"""Encode jobs: cost, records, errors, and the output stream against the specification's text.

The reference chain here takes the TB and code-block CRCs from py3gpp, the segmentation,
bit selection, interleaving and stream packing from loops that follow the wording of the
interface specification, and the codeword from the model's encoder once it satisfies
every parity check of the lifted base graph (the codeword with a given systematic part
is unique). This covers what py3gpp's encoder cannot take, base graph 2 with K <= 640.
"""

import json
import pathlib
import struct

import numpy as np
import pytest
from py3gpp.nrCRCEncode import nrCRCEncode

from dlp_model import codec, crc, job, vectors
from dlp_model.job import OP_ENCODE, Descriptor, Faults, JobRecord
from dlp_model.memory import SparseMemory
from dlp_model.tables import base_graph
from sv_package import parse_localparams

PKG = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "dlp_pkg.sv"
BG_PKG = PKG.with_name("dlp_bg_pkg.sv")
LIFTING_BASE = (2, 3, 5, 7, 9, 11, 13, 15)
SLOT = 0x80000000


def lifting_index(z):
    return next(i for i, a in enumerate(LIFTING_BASE) if z % a == 0 and (z // a) & (z // a - 1) == 0)


def parity_checks_hold(x, bg, z):
    # check node l of row i meets bit (l + V_ij mod Z) mod Z of column j
    graph = base_graph(bg)
    bits = np.asarray(x, dtype=np.uint8).reshape(graph.cols, z)
    lanes = np.arange(z)
    for row in range(graph.rows):
        acc = np.zeros(z, dtype=np.uint8)
        for entry in range(graph.row_start[row], graph.row_start[row + 1]):
            shift = graph.shift[entry][lifting_index(z)] % z
            acc ^= bits[graph.col[entry], (lanes + shift) % z]
        if acc.any():
            return False
    return True


def text_k0(bg, z, ncb, rv):
    n = (66 if bg == 1 else 50) * z
    return ({1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}[bg][rv] * ncb // n) * z


def text_bit_selection(d, ncb, k0, e, is_filler):
    out, j = [], 0
    while len(out) < e:
        position = (k0 + j) % ncb
        if not is_filler(position):
            out.append(int(d[position]))
        j += 1
    return out


def text_interleave(e_bits, qm):
    size = len(e_bits)
    f = [0] * size
    for j in range(size // qm):
        for i in range(qm):
            f[i + j * qm] = e_bits[i * size // qm + j]
    return f


def text_stream(desc, payload):
    """Output stream of an encode job, built from the specification's wording."""
    tb = list(nrCRCEncode(np.asarray(payload, dtype=int), crc.tb_crc_name(desc.tbs))[:, 0])
    k = (22 if desc.bg == 1 else 10) * desc.z
    ncb = desc.ncb or (66 if desc.bg == 1 else 50) * desc.z
    k0 = text_k0(desc.bg, desc.z, ncb, desc.rv)
    stream = []
    for r in range(desc.c):
        if desc.c == 1:
            block = tb
        else:
            part = tb[r * (desc.kp - 24):(r + 1) * (desc.kp - 24)]
            block = list(nrCRCEncode(np.asarray(part, dtype=int), "24B")[:, 0])
        assert len(block) == desc.kp
        info = np.array(block + [0] * (k - desc.kp), dtype=np.uint8)
        x = codec.ldpc_encode(info, desc.bg, desc.z)
        assert np.array_equal(x[:k], info)
        assert parity_checks_hold(x, desc.bg, desc.z)
        d = x[2 * desc.z:]
        e = desc.e0 if r < desc.e0_count else desc.e1
        fill_lo, fill_hi = desc.kp - 2 * desc.z, k - 2 * desc.z
        e_bits = text_bit_selection(d, ncb, k0, e, lambda q: fill_lo <= q < fill_hi)
        stream += text_interleave(e_bits, desc.qm)
    return stream


def text_pack(stream):
    out = bytearray(-(-len(stream) // 8))
    for g, bit in enumerate(stream):
        out[g // 8] |= bit << (7 - g % 8)
    return bytes(out)


def encode_descriptor(**fields):
    entry = dict(op="enc", ring="hi", tag=7, rv=0, qm=2, budget=1 << 30, src="0xA0000000", out="0xB0000000")
    entry.update(fields)
    return vectors.job_descriptor(entry)


def place_payload(mem, desc, seed):
    payload = np.random.default_rng(seed).integers(0, 2, desc.tbs).astype(np.uint8)
    mem.write(desc.src_addr, np.packbits(payload).tobytes())
    return payload


def run(desc, mem, high=True, faults=None):
    return job.run_job(desc, SLOT, high, mem, (2, 2), 200, 0, faults)


def writes_of(result, kind):
    return [w for w in result.writes if w.kind == kind]


def test_encode_constants_match_package():
    scalars, _ = parse_localparams(PKG)
    assert (job.ENC_PAR_OVH, job.ENC_CB_OVH, job.ENC_PRE_OVH) == (
        scalars["ENC_PAR_OVH"], scalars["ENC_CB_OVH"], scalars["ENC_PRE_OVH"])
    assert (job.DESC_OVH, job.INT_OVH, job.TAIL_OVH) == (
        scalars["CAP_DESC_OVH"], scalars["CAP_INT_OVH"], scalars["CAP_TAIL_OVH"])
    bg_scalars, _ = parse_localparams(BG_PKG)
    for bg in (1, 2):
        assert job.ENC_NNZ[bg] == bg_scalars[f"BG{bg}_NNZ"] == base_graph(bg).nnz


def test_encode_cost_figures():
    # BG1, Z = 384, C = 3, E_max = 9006, Qm 6: I 264, P 380, Y 66, O 153, S 927
    desc = Descriptor(opcode=OP_ENCODE, bg=1, z=384, qm=6, c=3, tbs=25176, kp=8424, e0=9000, e0_count=1, e1=9006)
    fixed = 4 * 200 + 24 + 256 + 48 + 16
    assert job.encode_cost(desc, True, 200) == fixed + 3 * 927
    assert job.encode_cost(desc, False, 200) == fixed + 927 + 2 * (644 + 64)
    assert job.encode_cost(desc, True, 300) - job.encode_cost(desc, True, 200) == 400
    # BG2, Z = 96, one code block: I 30, P 261, Y 50, O 38 + 8
    small = Descriptor(opcode=OP_ENCODE, bg=2, z=96, qm=4, c=1, tbs=904, kp=920, e0=2400, e0_count=1, e1=2400)
    assert job.encode_cost(small, True, 200) == job.encode_cost(small, False, 200) == fixed + 30 + 261 + 50 + 46 + 64
    assert job.budget_cost(small, 5, True, 200, 213) == job.encode_cost(small, True, 200)


@pytest.mark.parametrize("high", [True, False])
def test_encode_budget_edge(high):
    desc = encode_descriptor(bg=2, tbs=904, z=96, qm=4, e=2400)
    desc.budget = job.encode_cost(desc, high, 200)
    mem = SparseMemory()
    place_payload(mem, desc, 1)
    result = run(desc, mem, high)
    assert result.record.budget_hit == 0 and result.cap == 0 and writes_of(result, "output")

    desc.budget -= 1
    result = run(desc, SparseMemory(), high)
    assert result.record.budget_hit == 1 and result.record.tb_crc_na == 1 and result.record.desc_error == 0
    assert [w.kind for w in result.writes] == ["job_record"] and result.cap is None


def test_encode_rejection_keeps_tb_crc_na():
    desc = encode_descriptor(bg=2, tbs=904, z=96, qm=4, e=2400)
    desc.qm = 3
    result = run(desc, SparseMemory())
    record = JobRecord.unpack(result.writes[0].data)
    assert (record.opcode, record.desc_error, record.tb_crc_na, record.cap, record.done) == (2, 1, 1, 0, 1)
    assert [w.kind for w in result.writes] == ["job_record"]


CASES = [
    # one code block, CRC16, with and without fillers, both graphs
    dict(bg=2, tbs=904, z=96, qm=4, rv=2, e=2400),
    dict(bg=2, tbs=176, qm=2, rv=1, e=600),
    dict(bg=2, tbs=24, qm=1, rv=3, e=99),
    dict(bg=2, tbs=520, z=64, qm=8, rv=0, e=1600),
    dict(bg=2, tbs=296, z=36, qm=6, rv=3, e=1200, ncb=300),
    dict(bg=1, tbs=3824, qm=6, rv=1, e=6000),
    dict(bg=1, tbs=1000, z=104, qm=2, rv=2, e=2000, ncb=2100),
    # several code blocks with an E split, CRC24A
    dict(bg=1, tbs=25176, qm=6, rv=3, g=54006),
    dict(bg=2, tbs=8976, qm=8, rv=1, g=20000, ncb=2700),
    # E > Ncb - F: the walk wraps and repeats
    dict(bg=2, tbs=40, z=8, qm=2, rv=2, e=3000, ncb=64),
    dict(bg=1, tbs=200, z=11, qm=4, rv=1, e=2000, ncb=300),
]


@pytest.mark.parametrize("case", CASES, ids=[f"case{i}" for i in range(len(CASES))])
def test_encode_stream_follows_the_text(case):
    desc = encode_descriptor(**case)
    assert job.descriptor_ok(desc)
    # any byte alignment of source and destination
    desc.src_addr += 3 + len(case)
    desc.out_addr += 61 - len(case)
    mem = SparseMemory()
    junk = np.random.default_rng(7).integers(0, 256, 64).astype(np.uint8).tobytes()
    start, end = job.output_range(desc)
    mem.write(start // 64 * 64, junk)
    mem.write(end // 64 * 64, junk)
    before = mem.copy()
    payload = place_payload(mem, desc, len(case))
    result = run(desc, mem)

    stream = text_stream(desc, payload)
    assert len(stream) == desc.g == sum(block.e for block in result.encoded)
    (output,) = writes_of(result, "output")
    assert (output.addr, output.data) == (desc.out_addr, text_pack(stream))
    assert output.mask == b"\xff" * len(output.data)
    assert output.data[-1] & ((1 << (-desc.g % 8)) - 1) == 0

    # nothing else is written but the record, and the rest of the first and last beat keeps its contents
    guards = writes_of(result, "guard")
    assert all(not w.writable for w in guards)
    assert sum(len(w.data) for w in guards) + len(output.data) == (-(-end // 64) - start // 64) * 64
    for w in guards:
        assert w.data == before.read(w.addr, len(w.data))
    assert {w.kind for w in result.writes} <= {"guard", "output", "job_record"}
    assert result.record.tb_crc_na == 1 and result.record.tb_crc_pass == 0 and result.cap == 0


SMALL_BG2_Z = [z for z in range(2, 65) if any(z % a == 0 and (z // a) & (z // a - 1) == 0 for a in LIFTING_BASE)]


@pytest.mark.parametrize("z", SMALL_BG2_Z)
def test_bg2_small_k_parity_checks_and_selection(z):
    # py3gpp cannot encode these sizes, so the codeword is checked against H and the selection against the text
    rng = np.random.default_rng(z)
    k = 10 * z
    kp = max(2 * z + 1, int(0.7 * k))
    info = np.zeros(k, dtype=np.uint8)
    info[:kp] = rng.integers(0, 2, kp)
    x = codec.ldpc_encode(info, 2, z)
    assert np.array_equal(x[:k], info) and parity_checks_hold(x, 2, z)
    flipped = x.copy()
    flipped[rng.integers(0, x.size)] ^= 1
    assert not parity_checks_hold(flipped, 2, z)

    qm = (1, 2, 4, 6, 8)[z % 5]
    rv = z % 4
    ncb = 50 * z if z % 2 else k - 2 * z + (z % 7) * z // 2
    e = qm * (3 * kp // qm)
    seg = codec.Segmentation(0, 2, kp, 1, 0, kp, z)
    ours = codec.rate_match(x, seg, ncb, rv, qm, e)
    e_bits = text_bit_selection(x[2 * z:], ncb, text_k0(2, z, ncb, rv), e, lambda q: kp - 2 * z <= q < k - 2 * z)
    assert list(ours) == text_interleave(e_bits, qm)


@pytest.mark.parametrize("bg, z, c", [(2, 4, 255), (1, 2, 241)])
def test_tb_crc_straddles_code_blocks(bg, z, c):
    # K' - 24 = 16, so the 24 CRC24A bits take the last 8 bits of block C - 2 and all 16 of block C - 1
    kp = 40
    tbs = c * (kp - 24) - 24
    assert tbs > crc.CRC16_TBS_MAX
    desc = encode_descriptor(bg=bg, tbs=tbs, z=z, c=c, kp=kp, qm=2, e=60)
    assert job.descriptor_ok(desc)
    mem = SparseMemory()
    payload = place_payload(mem, desc, c)
    result = run(desc, mem)
    (output,) = writes_of(result, "output")
    assert output.data == text_pack(text_stream(desc, payload))
    tb = codec.attach_tb_crc(payload)
    assert tb.size == c * (kp - 24)


def test_crc16_with_several_code_blocks_is_rejected():
    # B = A + 16 cannot fill C (K' - 24) = A + 24 bits, so the check refuses C > 1 for A <= 3824
    desc = encode_descriptor(bg=1, tbs=1000, z=26, c=2, kp=536, qm=2, e=1200)
    assert not job.descriptor_ok(desc)


def fault_case():
    desc = encode_descriptor(bg=2, tbs=904, z=96, qm=4, e=2400, src="0xA0000010", out="0xB0000020")
    mem = SparseMemory()
    place_payload(mem, desc, 3)
    return desc, mem


@pytest.mark.parametrize("faults, axi_error", [
    (Faults(read=[(0xA0000050, 0xA0000051)]), 1),
    (Faults(write=[(0xB00000F0, 0xB0000100)]), 1),
    (Faults(write=[(0xB0000180, 0xB00001C0)]), None),
])
def test_encode_error_leaves_the_output_undefined(faults, axi_error):
    desc, mem = fault_case()
    result = run(desc, mem, faults=faults)
    record, mask = result.writes[-1].data, result.writes[-1].mask
    (output,) = writes_of(result, "output")
    assert output.mask == bytes(len(output.data)) and output.writable
    assert (result.record.aborted, result.record.budget_hit, result.record.tb_crc_pass) == (0, 0, 0)
    error_bit = struct.unpack("<I", mask[:4])[0] >> 17 & 1
    if axi_error is None:
        assert error_bit == 0
    else:
        assert result.record.axi_error == axi_error and error_bit == 1
    assert JobRecord.unpack(record).tb_crc_na == 1


def test_queued_abort_of_an_encode():
    desc, mem = fault_case()
    result = job.abort_queued_job(desc, SLOT, False, mem, 200, 0)
    record = JobRecord.unpack(result.writes[0].data)
    assert (record.aborted, record.tb_crc_na, record.opcode) == (1, 1, 2)
    assert [w.kind for w in result.writes] == ["job_record"]
    mask = struct.unpack("<16I", result.writes[0].mask)
    assert mask[0] & (1 << 22) and mask[0] & (1 << 20)


def chain_scenario():
    payload_job = {"ring": "lo", "tag": 1, "bg": 2, "tbs": 904, "z": 96, "qm": 4, "e": 2400, "max_it": 8,
                   "budget": 100000, "llr": "0xA0000000", "out": "0xB0000003", "status": "0xB1000000",
                   "tb_id": "t", "snr_db": 3.0}
    return {
        "name": "chain", "mem_latency": 200,
        "rings": {"hi": {"base": "0x80000000", "size": 8}, "lo": {"base": "0x80010000", "size": 8}},
        "jobs": [
            payload_job,
            # fenced encode of the decoded transport block
            {"ring": "lo", "tag": 2, "op": "enc", "bg": 2, "tbs": 904, "z": 96, "qm": 2, "rv": 1, "e": 2000,
             "budget": 100000, "src": "0xB0000003", "out": "0xC0000021", "fence": 1},
            # encode of the same payload from its own source on the other ring
            {"ring": "hi", "tag": 3, "op": "enc", "bg": 2, "tbs": 904, "z": 96, "qm": 2, "rv": 0, "e": 2000,
             "budget": 100000, "src": "0xA0100005", "out": "0xC0001007", "tb_id": "t"},
            # decode of that stream, noise free
            {"ring": "lo", "tag": 4, "bg": 2, "tbs": 904, "z": 96, "qm": 2, "rv": 0, "e": 2000, "max_it": 8,
             "budget": 100000, "llr": "0xA0200001", "out": "0xB0002000", "status": "0xB1000100",
             "llr_from": {"job": 2, "magnitude": 40}},
        ],
        "aborts": [],
    }


def parse_beats(lines, with_mask):
    beats = {}
    for line in lines:
        parts = line.split()
        data = bytes(reversed(bytes.fromhex(parts[1])))
        beats[int(parts[0], 16)] = (data, bytes(reversed(bytes.fromhex(parts[2])))) if with_mask else data
    return beats


def image_of(beats):
    mem = SparseMemory()
    for addr, value in beats.items():
        mem.write(addr, value[0] if isinstance(value, tuple) else value)
    return mem


def mask_of(beats):
    return image_of({addr: (mask,) for addr, (_, mask) in beats.items()})


def test_vectors_chain_encodes_and_decodes():
    files, meta = vectors.build(chain_scenario(), 3)
    initial = image_of(parse_beats(files["mem.hex"], False))
    expect = parse_beats(files["expect.hex"], True)
    final, compared = image_of(expect), mask_of(expect)
    payload = vectors.Stimulus(3).payload("t", 904)
    tb_bytes = np.packbits(payload).tobytes()

    # the fenced encode reads what the decode wrote, so nothing is placed at its source
    assert meta["jobs"][0]["record"]["tb_crc_pass"] == 1
    assert final.read(0xB0000003, 113) == tb_bytes and initial.read(0xB0000003, 113) == bytes(113)
    assert initial.read(0xA0100005, 113) == tb_bytes
    first, second = final.read(0xC0000021, 250), final.read(0xC0001007, 250)
    assert compared.read(0xC0000021, 250) == compared.read(0xC0001007, 250) == b"\xff" * 250
    for index, data in ((1, first), (2, second)):
        desc = Descriptor(**meta["jobs"][index]["descriptor"])
        assert data == text_pack(text_stream(desc, payload))
    assert meta["jobs"][3]["cbs"][0]["early_term"] == 1

    # the bytes around each stream are expected unchanged, and only the stream is writable
    assert compared.read(0xC0000000, 0x21) == b"\xff" * 0x21
    assert compared.read(0xC0000021 + 250, 0x40 - (0x21 + 250) % 64) == b"\xff" * (0x40 - (0x21 + 250) % 64)
    ranges = [tuple(int(x, 16) for x in line.split()) for line in files["writable.txt"]]
    assert (0xC0000021, 0xC0000021 + 250) in ranges or any(lo <= 0xC0000021 and 0xC000011B <= hi
                                                            for lo, hi in ranges)
    assert not any(lo < 0xC0000021 and 0xC0000000 < hi for lo, hi in ranges)

    # the noise-free decode gets +-40 from the hi encode's stream and passes
    bits = np.unpackbits(np.frombuffer(second, dtype=np.uint8))[:2000]
    llrs = np.frombuffer(initial.read(0xA0200001, 2000), dtype=np.int8)
    assert np.array_equal(llrs, np.where(bits == 1, -40, 40))
    assert meta["jobs"][3]["llr_from"] == {"job": 2, "magnitude": 40}
    assert meta["jobs"][3]["record"]["tb_crc_pass"] == 1
    assert final.read(0xB0002000, 113) == tb_bytes
    records = [JobRecord.unpack(final.read(int(line.split()[1], 16), 64)) for line in files["jobs.txt"]]
    assert [r.tb_crc_na for r in records] == [0, 1, 1, 0]
    json.dumps(meta, default=int)


def test_vectors_replay_with_encodes():
    files, meta = vectors.build(chain_scenario(), 5)
    image = image_of(parse_beats(files["mem.hex"], False))
    expect = parse_beats(files["expect.hex"], True)
    for line in files["jobs.txt"]:
        ring, slot = line.split()[0], int(line.split()[1], 16)
        desc = Descriptor.unpack(image.read(slot, 64))
        job.run_job(desc, slot, ring == "hi", image, (2, 2), 200, meta["cpi"][f"bg{desc.bg}"])
    for addr, (data, mask) in expect.items():
        got = image.read(addr, 64)
        assert all((g ^ e) & m == 0 for g, e, m in zip(got, data, mask)), hex(addr)


def test_unfenced_reader_and_overlap_are_not_compared():
    scenario = chain_scenario()
    del scenario["jobs"][1]["fence"]
    # the hi encode now writes over the decode's output area of the other ring
    scenario["jobs"][2]["out"] = "0xB0000010"
    scenario["jobs"] = scenario["jobs"][:3]
    files, meta = vectors.build(scenario, 3)
    compared = mask_of(parse_beats(files["expect.hex"], True))
    assert compared.read(0xC0000021, 250) == bytes(250)
    # the decode writes B = 920 bits, 115 bytes from 0xB0000003
    assert compared.read(0xB0000010, 102) == bytes(102)
    assert compared.read(0xB0000010 + 102, 148) == b"\xff" * 148
    assert compared.read(0xB0000003, 13) == b"\xff" * 13


def test_fenced_overlap_on_one_ring_is_compared():
    scenario = chain_scenario()
    scenario["jobs"] = scenario["jobs"][:1] + [dict(scenario["jobs"][2], ring="lo", out="0xB0000010", fence=1)]
    files, meta = vectors.build(scenario, 3)
    final, compared = image_of(parse_beats(files["expect.hex"], True)), mask_of(parse_beats(files["expect.hex"], True))
    assert compared.read(0xB0000003, 13 + 250) == b"\xff" * (13 + 250)
    desc = Descriptor(**meta["jobs"][1]["descriptor"])
    assert final.read(0xB0000010, 250) == text_pack(text_stream(desc, vectors.Stimulus(3).payload("t", 904)))


def test_running_abort_masks_the_encode():
    scenario = chain_scenario()
    scenario["jobs"] = scenario["jobs"][2:3]
    scenario["aborts"] = [{"ring": "hi", "tag": 3, "at": 100}]
    files, meta = vectors.build(scenario, 3)
    expect = parse_beats(files["expect.hex"], True)
    compared = mask_of(expect)
    assert compared.read(0xC0001007, 250) == bytes(250)
    record_mask = struct.unpack("<16I", expect[0x80000000][1])
    assert not record_mask[0] & (1 << 18) and record_mask[0] & (1 << 22)
    assert files["jobs.txt"][0].split()[6] == "0"


@pytest.mark.parametrize("change, message", [
    ({"job": 0}, "not an earlier encode"),
    ({"job": 3}, "not an earlier encode"),
    ({"job": 2, "magnitude": 128}, "magnitude"),
])
def test_llr_from_refuses_bad_sources(change, message):
    scenario = chain_scenario()
    scenario["jobs"][3]["llr_from"] = change
    with pytest.raises(ValueError, match=message):
        vectors.build(scenario, 3)


def test_llr_from_refuses_a_touched_area():
    scenario = chain_scenario()
    scenario["jobs"][3]["llr"] = "0xA0100000"
    with pytest.raises(ValueError, match="overlaps"):
        vectors.build(scenario, 3)


def test_relative_budget_of_an_encode():
    scenario = chain_scenario()
    scenario["jobs"] = scenario["jobs"][2:3]
    scenario["jobs"][0]["budget"] = {"cost": 0, "plus": -1}
    files, meta = vectors.build(scenario, 3)
    desc = Descriptor(**meta["jobs"][0]["descriptor"])
    assert desc.budget == job.encode_cost(desc, True, 200) - 1
    assert meta["jobs"][0]["record"]["budget_hit"] == 1
    assert [line.split()[5] for line in files["jobs.txt"]] == ["0"]
