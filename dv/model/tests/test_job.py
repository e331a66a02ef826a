import json
import re
import struct
from pathlib import Path

import pytest

from dlp_model import job, vectors
from dlp_model.job import CbRecord, Descriptor, JobRecord

PKG = Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "dlp_pkg.sv"


def struct_fields(name):
    """Bit range of every field of a packed struct in dlp_pkg, LSB first."""
    text = PKG.read_text()
    params = {k: int(v) for k, v in re.findall(r"localparam int unsigned (\w+) = (\d+);", text)}
    bodies = dict((n, b) for b, n in re.findall(r"typedef struct packed \{([^{}]*)\}\s*(\w+);", text))
    body = bodies[name]
    fields = []
    for line in body.strip().splitlines():
        match = re.match(r"\s*logic\s*(\[(.*?):(.*?)\])?\s*(\w+);", line)
        if not match:
            raise AssertionError(f"cannot parse {line!r}")
        width = 1
        if match.group(1):
            high = eval(match.group(2), {}, params)
            low = eval(match.group(3), {}, params)
            width = high - low + 1
        fields.append((match.group(4), width))
    layout, low = {}, 0
    for field, width in reversed(fields):
        layout[field] = (low, width)
        low += width
    return layout, low


def test_descriptor_layout_matches_package():
    layout, total = struct_fields("dlp_desc_t")
    assert total == 512
    for field, (word, low, width) in job.DESC_LAYOUT.items():
        name = "bg" if field == "bg_bit" else field
        assert layout[name] == (32 * word + low, width), field


def test_record_layouts_match_package():
    layout, total = struct_fields("dlp_cb_rec_t")
    assert total == 32
    rec = CbRecord(crc_pass=1, crc_na=0, early_term=1, budget_hit=0, read_error=1, harq_suppressed=0,
                   done=1, iterations=17, cap=29)
    word = rec.word()
    for field, value in vars(rec).items():
        low, width = layout[field]
        assert (word >> low) & ((1 << width) - 1) == value, field
    assert CbRecord.from_word(word) == rec

    layout, total = struct_fields("dlp_job_rec_t")
    assert total == 512
    rec = JobRecord(opcode=1, tag=0xA5, tb_crc_pass=1, axi_error=0, aborted=1, desc_error=0, budget_hit=1,
                    budget_overrun=0, tb_crc_na=1, done=1, cycles=0x12345678, cap=13)
    value = int.from_bytes(rec.pack(), "little")
    for field, expected in vars(rec).items():
        low, width = layout[field]
        assert (value >> low) & ((1 << width) - 1) == expected, field
    assert JobRecord.unpack(rec.pack()) == rec


def test_descriptor_round_trip():
    d = Descriptor(tag=9, bg=2, rv=3, qm=6, harq_combine=1, harq_write=1, z=208, max_it=31, c=255, tbs=123456,
                   kp=2072, ncb=10400, e0=999990, e0_count=17, e1=1000002, budget=0xFFFFFFFF,
                   src_addr=0xA0000001, harq_in_addr=0x90000000, harq_out_addr=0x90001000,
                   out_addr=0xB0000000, status_addr=0xB1000000)
    assert Descriptor.unpack(d.pack()) == d


def example_descriptor(**changes):
    fields = dict(tag=5, bg=2, rv=2, qm=4, harq_combine=1, harq_write=1, z=96, max_it=6, c=1, tbs=904, kp=920,
                  ncb=0, e0=2400, e0_count=1, e1=2400, budget=3200, harq_in_addr=0x90000000,
                  harq_out_addr=0x90000000, status_addr=0xB1000000)
    fields.update(changes)
    return Descriptor(**fields)


def test_example_cap_threshold():
    # the interface example gets cap 6 exactly while CPI <= 251
    d = example_descriptor()
    assert job.static_cap(d, True, 200, 251) == 6
    assert job.static_cap(d, True, 200, 252) == 5
    cost0 = job.job_cost(d, 0, True, 200, 251)
    assert all(job.job_cost(d, n, True, 200, 251) == cost0 + 251 * n for n in range(8))


def test_example_worked_figures():
    d = example_descriptor()
    t_swap = 10 + job.SWAP_OVH
    assert job.repetition_passes(d) == 1
    assert job.ceil64(d.ncb_full) + job.ceil64(job.e_max_of(d)) == 113
    assert job.job_cost(d, 0, True, 200, 213) - t_swap == 1652
    assert all(job.job_cost(d, n, True, 200, 213) == 1694 + 213 * n for n in range(8))
    assert job.static_cap(d, True, 200, 213) == 6


def test_encoder_share_terms():
    # floor(R / 4) in T_fe1, floor(ceil64(Ncb) / 4) more in T_fe2 with combine and write
    d = example_descriptor(harq_combine=0, harq_write=0)
    share = 113 // 4 - 38 // 4
    assert job.job_cost(example_descriptor(), 0, True, 200, 213) - job.job_cost(d, 0, True, 200, 213) == \
        200 + 75 + share
    multi = dict(bg=1, z=36, c=3, tbs=2136, kp=736, e0_count=3, e0=2400, e1=2400, budget=1 << 20)
    plain = example_descriptor(harq_combine=1, harq_write=0, **multi)
    written = example_descriptor(harq_combine=1, harq_write=1, **multi)
    ncb_beats = job.ceil64(66 * 36)
    assert job.job_cost(written, 2, True, 200, 300) - job.job_cost(plain, 2, True, 200, 300) == \
        2 * (200 + ncb_beats + ncb_beats // 4)


def test_normal_ring_stage_term():
    # P = 128 in T_fe1 of a normal-ring job, so in T_0 and in every T_fe2, and T_pack on top for C = 1
    single = example_descriptor()
    assert job.job_cost(single, 3, False, 200, 213) - job.job_cost(single, 3, True, 200, 213) == 128 + 127
    # at CPI 0, X = T_swap = 54 is below T_fe2, so the normal ring pays 128 + 2 (T_fe2 + 128) where the
    # high ring pays 2 (X + T_fe2)
    multi = example_descriptor(c=3, tbs=2136, kp=736, e0_count=3, budget=1 << 20, bg=1, z=36)
    assert job.job_cost(multi, 0, False, 200, 0) - job.job_cost(multi, 0, True, 200, 0) == 128 + 256 - 2 * 54


def pack_descriptor(**changes):
    # BG2, Z = 48, A = 360 (K' = 376), QPSK, E = 1,200, HARQ combining and write-back
    fields = dict(bg=2, z=48, qm=2, c=1, tbs=360, kp=376, ncb=0, e0_count=1, e0=1200, e1=1200, max_it=8,
                  budget=1 << 20)
    fields.update(changes)
    return example_descriptor(**fields)


@pytest.mark.parametrize("bg, z, t_pack", [(2, 48, 38 + 52), (2, 2, 2 + 52), (2, 192, 150 + 52), (1, 96, 99 + 68),
                                           (1, 192, 198 + 68), (1, 36, 38 + 68), (1, 208, 0), (2, 384, 0)])
def test_pack_term(bg, z, t_pack):
    # ceil64((n_col - 2) Z) + n_col, e.g. BG2 Z = 48: 2,400 entries in 38 beats, plus 52 columns
    d = Descriptor(bg=bg, z=z)
    assert job.pack_cost(d, False) == t_pack
    assert job.pack_cost(d, True) == 0


def test_pack_term_only_for_packable_jobs():
    single = pack_descriptor()
    stage_only = 128
    assert job.job_cost(single, 8, False, 200, 213) - job.job_cost(single, 8, True, 200, 213) == stage_only + 90
    multi = example_descriptor(c=3, tbs=2136, kp=736, e0_count=3, budget=1 << 20, bg=1, z=36)
    assert job.pack_cost(multi, False) == 0
    large = example_descriptor(bg=2, z=208, tbs=1992, kp=2008, e0=4800, e1=4800)
    assert job.descriptor_ok(large) and job.pack_cost(large, False) == 0
    edge = example_descriptor(bg=2, z=192, tbs=1896, kp=1912, e0=4800, e1=4800)
    assert job.descriptor_ok(edge) and job.pack_cost(edge, False) == 50 * 3 + 52
    assert job.pack_cost(example_descriptor(opcode=job.OP_ENCODE), False) == 0


def test_pack_worked_figures():
    # BG2, Z = 48, K' = 376, Ncb = N = 2,400, E = 1,200, Qm = 2, L = 200, normal ring
    d = pack_descriptor()
    assert job.descriptor_ok(d) and job.repetition_passes(d) == 1
    read_beats = 38 + 19
    t_fe1 = (200 + 38) + 200 + 19 + 1 + 2 * 1 + 2 * 2 + 38 + 52 + 32 + read_beats // 4 + 128
    assert t_fe1 == 728
    t_tail = 10 + 0 + 2 + 2 * 200 + 48
    t_0 = 200 + 24 + 256 + t_fe1 + t_tail
    assert t_0 == 1668
    t_swap = 10 + 32
    t_pack = 38 + 52
    assert all(job.job_cost(d, n, False, 200, 213) == t_0 + t_swap + 213 * n + t_pack == 1800 + 213 * n
               for n in range(9))
    assert job.static_cap(pack_descriptor(budget=1800 + 8 * 213), False, 200, 213) == 8
    assert job.static_cap(pack_descriptor(budget=1800 + 8 * 213 - 1), False, 200, 213) == 7
    assert job.static_cap(pack_descriptor(budget=1799), False, 200, 213) is None
    assert all(job.job_cost(d, n, True, 200, 213) == 1800 - 128 - t_pack + 213 * n for n in range(9))
    assert job.static_cap(pack_descriptor(budget=1799), True, 200, 213) == 1


def test_pack_register_in_map():
    from dlp_model import errlog
    assert errlog.register_of(0x034) == (None, "rw")
    assert errlog.register_of(0x038) == (None, None)


def test_pack_register_changes_no_result():
    scenario = small_scenario()
    quiet = vectors.build(scenario, 4)
    scenario["apb_prologue"] = ["W 034 00000000 OK", "R 034 00000000 FFFFFFFF OK"]
    off = vectors.build(scenario, 4)
    for name in ("mem.hex", "expect.hex", "jobs.txt", "errlog.txt", "apb.txt"):
        assert off[0][name] == quiet[0][name], name
    assert off[1] == quiet[1]


def repetition_descriptor(**changes):
    # BG2, Z = 8: K = 80, K' = 56, F = 24, N = 400
    fields = dict(bg=2, z=8, qm=2, c=1, tbs=40, kp=56, ncb=0, e0_count=1, e0=3000, e1=3000, max_it=8)
    fields.update(changes)
    return example_descriptor(**fields)


@pytest.mark.parametrize("ncb, e, passes", [(0, 376, 1), (0, 378, 2), (0, 2632, 7), (0, 3000, 8), (64, 400, 10),
                                            (64, 402, 11), (64, 16000, 400), (100, 76, 1), (100, 78, 2)])
def test_repetition_passes(ncb, e, passes):
    assert job.repetition_passes(repetition_descriptor(ncb=ncb, e0=e, e1=e)) == passes


def test_repetition_cost_terms():
    # every extra pass costs two cycles on top of the LLR beats
    low = repetition_descriptor(e0=2632, e1=2632)
    high = repetition_descriptor(e0=3000, e1=3000)
    beats = job.ceil64(3000) - job.ceil64(2632)
    share = (job.ceil64(400) + job.ceil64(3000)) // 4 - (job.ceil64(400) + job.ceil64(2632)) // 4
    assert job.job_cost(high, 0, True, 200, 213) - job.job_cost(low, 0, True, 200, 213) == beats + 2 + share
    qm8 = repetition_descriptor(qm=8, e0=3000, e1=3000)
    assert job.job_cost(qm8, 0, True, 200, 213) - job.job_cost(high, 0, True, 200, 213) == 2 * (8 - 2)


def test_repetition_passes_span_floor():
    # K' <= 2Z leaves Ncb - F at zero or below, and the span is then taken as 1
    d = example_descriptor(bg=2, z=384, c=1, tbs=8, kp=24, ncb=3072, qm=2, e0=100, e1=100)
    assert d.ncb_full - (10 * 384 - 24) <= 0
    assert job.repetition_passes(d) == 100


def test_repetition_cap_binds():
    d = repetition_descriptor(e0=16000, e1=16000, ncb=64, max_it=20, budget=0)
    cost3 = job.job_cost(d, 3, True, 200, 213)
    assert job.static_cap(repetition_descriptor(e0=16000, e1=16000, ncb=64, max_it=20, budget=cost3), True, 200,
                          213) == 3
    assert job.static_cap(repetition_descriptor(e0=16000, e1=16000, ncb=64, max_it=20, budget=cost3 - 1), True,
                          200, 213) == 2


def test_cap_edges():
    d = example_descriptor()
    cost0 = job.job_cost(d, 0, True, 200, 300)
    assert job.static_cap(example_descriptor(budget=cost0 - 1), True, 200, 300) is None
    assert job.static_cap(example_descriptor(budget=cost0), True, 200, 300) == 0
    assert job.static_cap(example_descriptor(budget=cost0 + 299), True, 200, 300) == 0
    assert job.static_cap(example_descriptor(budget=cost0 + 300), True, 200, 300) == 1
    assert job.static_cap(example_descriptor(budget=1 << 31), True, 200, 300) == 6
    multi = example_descriptor(c=3, tbs=2136, kp=736, e0_count=3, budget=1 << 20, bg=1, z=36)
    assert job.job_cost(multi, 2, True, 200, 300) > job.job_cost(multi, 2, False, 200, 300)


@pytest.mark.parametrize("change", [dict(opcode=0), dict(opcode=3), dict(z=17), dict(qm=3), dict(max_it=0), dict(c=0),
                                    dict(tbs=900), dict(kp=928), dict(z=88), dict(ncb=100), dict(ncb=4801),
                                    dict(e0_count=2), dict(e0=2402), dict(e0_count=0, e1=0),
                                    dict(harq_in_addr=0x90000020), dict(status_addr=0xB1000002)])
def test_descriptor_check_rejects(change):
    assert job.descriptor_ok(example_descriptor())
    assert not job.descriptor_ok(example_descriptor(**change))


@pytest.mark.parametrize("change", [dict(max_it=0), dict(harq_in_addr=0x90000020), dict(harq_out_addr=0x90000001),
                                    dict(status_addr=0xB1000002), dict(fence=1)])
def test_encode_check_ignores_decode_fields(change):
    assert not job.descriptor_ok(example_descriptor(**change)) or change == dict(fence=1)
    assert job.descriptor_ok(example_descriptor(opcode=job.OP_ENCODE, **change))


@pytest.mark.parametrize("change", [dict(z=17), dict(qm=3), dict(c=0), dict(tbs=900), dict(kp=928), dict(z=88),
                                    dict(ncb=100), dict(ncb=4801), dict(e0_count=2), dict(e0=2402),
                                    dict(e0_count=0, e1=0)])
def test_encode_check_rejects(change):
    assert not job.descriptor_ok(example_descriptor(opcode=job.OP_ENCODE, **change))


def small_scenario():
    return {
        "name": "small", "mem_latency": 200, "oms_offset": [2, 3],
        "rings": {"hi": {"base": "0x80000000", "size": 8}, "lo": {"base": "0x80010000", "size": 8}},
        "jobs": [
            {"ring": "lo", "tag": 1, "bg": 2, "tbs": 904, "z": 96, "rv": 0, "qm": 2, "e": 2400, "max_it": 8,
             "budget": 100000, "harq_write": 1, "llr": "0xA0000000", "harq_out": "0x90000000",
             "out": "0xB0000000", "status": "0xB1000000", "snr_db": 2.0, "tb_id": "t"},
            {"ring": "lo", "tag": 2, "bg": 2, "tbs": 904, "z": 96, "rv": 2, "qm": 2, "e": 2400, "max_it": 8,
             "budget": 100000, "harq_combine": 1, "harq_write": 1, "llr": "0xA0001000",
             "harq_in": "0x90000000", "harq_out": "0x90000000", "out": "0xB0000100", "status": "0xB1000100",
             "snr_db": 2.0, "tb_id": "t", "doorbell_at": 50},
            {"ring": "hi", "tag": 3, "op": "enc", "bg": 1, "tbs": 8424, "rv": 0, "qm": 2, "e": 12000,
             "budget": 5000, "src": "0xA0100003", "out": "0xC0000005", "doorbell_at": 20},
        ],
        "aborts": [],
    }


def parse_hex_beats(lines, with_mask):
    beats = {}
    for line in lines:
        parts = line.split()
        data = bytes(reversed(bytes.fromhex(parts[1])))
        beats[int(parts[0], 16)] = (data, bytes(reversed(bytes.fromhex(parts[2])))) if with_mask else data
    return beats


def test_vector_set_is_consistent():
    files, meta = vectors.build(small_scenario(), 4)
    mem = parse_hex_beats(files["mem.hex"], False)
    expect = parse_hex_beats(files["expect.hex"], True)
    assert all(len(data) == 64 for data in mem.values())

    # descriptors are in memory where the rings say
    first = Descriptor.unpack(mem[0x80010000])
    assert (first.tag, first.tbs, first.kp, first.z, first.c) == (1, 904, 920, 96, 1)
    assert Descriptor.unpack(mem[0x80000000]).opcode == 2

    # records: the encode job runs, the retransmission combines and passes
    jobs = meta["jobs"]
    assert jobs[2]["record"]["desc_error"] == 0 and jobs[2]["record"]["tb_crc_na"] == 1
    assert jobs[2]["cap"] == 0 and jobs[2]["cbs"] == [] and jobs[2]["encoded"][0]["e"] == 12000
    assert jobs[1]["record"]["tb_crc_pass"] == 1
    record, mask = expect[0x80010040]
    assert JobRecord.unpack(record).tag == 2
    assert struct.unpack("<I", mask[4:8])[0] == 0
    assert files["jobs.txt"][0].split()[:3] == ["lo", "80010000", "1"]

    # every expected byte lies in a writable range, or keeps its initial value beside the encoded stream
    ranges = [tuple(int(x, 16) for x in line.split()) for line in files["writable.txt"]]
    guarded = 0
    for addr, (data, mask) in expect.items():
        for i, m in enumerate(mask):
            if m and not any(lo <= addr + i < hi for lo, hi in ranges):
                assert addr in (0xC0000000, 0xC0000000 + 64 * ((5 + 12000 // 8) // 64))
                assert data[i] == mem.get(addr, bytes(64))[i]
                guarded += 1
    assert guarded == 64 - (5 + 12000 // 8) % 64 + 5
    assert "AT 50" in files["apb.txt"] and files["apb.txt"][-1] == "END"
    json.dumps(meta, default=int)


def test_read_error_and_relative_budget():
    scenario = small_scenario()
    scenario["jobs"] = scenario["jobs"][:2]
    scenario["jobs"][1]["budget"] = {"cost": 3, "plus": 5}
    scenario["slverr"] = [{"channel": "read", "start": "0xA0001100", "end": "0xA0001101"}]
    files, meta = vectors.build(scenario, 4)
    second = meta["jobs"][1]
    d = job.Descriptor(**second["descriptor"])
    assert d.budget == job.job_cost(d, 3, False, 200, meta["cpi"]["bg2"]) + 5
    assert second["cap"] == 3
    assert second["record"]["axi_error"] == 1 and second["record"]["tb_crc_pass"] == 0
    assert second["cbs"][0]["read_error"] == 1

    # the suppressed write-back leaves the first job's HARQ buffer in place
    expect = parse_hex_beats(files["expect.hex"], True)
    alone = dict(scenario, jobs=scenario["jobs"][:1])
    first = parse_hex_beats(vectors.build(alone, 4)[0]["expect.hex"], True)
    assert expect[0x90000000] == first[0x90000000]
    record, mask = expect[0xB1000100]
    assert struct.unpack("<I", mask[:4])[0] & (0x1F << 8) == 0


def test_vectors_replay_from_memory_alone():
    # the descriptors in mem.hex must carry everything the expected memory depends on
    from dlp_model.memory import SparseMemory
    scenario = small_scenario()
    scenario["jobs"][0]["budget"] = {"cost": 2, "plus": 1}
    files, meta = vectors.build(scenario, 9)
    image = SparseMemory()
    for addr, data in parse_hex_beats(files["mem.hex"], False).items():
        image.write(addr, data)
    expect = parse_hex_beats(files["expect.hex"], True)
    replay = SparseMemory()
    for line in files["jobs.txt"]:
        ring, slot = line.split()[0], int(line.split()[1], 16)
        d = Descriptor.unpack(image.read(slot, 64))
        result = job.run_job(d, slot, ring == "hi", image, tuple(scenario["oms_offset"]), 200,
                             meta["cpi"][f"bg{d.bg}"])
        assert str(result.cap if result.cap is not None else 0) == line.split()[5]
        for write in result.writes:
            replay.write(write.addr, write.data)
    for addr, (data, mask) in expect.items():
        got = replay.read(addr, 64)
        assert all((g ^ e) & m == 0 for g, e, m in zip(got, data, mask)), hex(addr)


CASES = sorted((Path(__file__).resolve().parents[2] / "tests" / "cases").glob("*.json"))


@pytest.mark.parametrize("path", CASES, ids=[p.stem for p in CASES])
def test_scenario_descriptors_pack(path):
    scenario = json.loads(path.read_text())
    for entry in scenario["jobs"]:
        d = vectors.job_descriptor(entry)
        assert len(d.pack()) == 64
        assert entry["ring"] in scenario["rings"]


def test_queued_abort_writes_only_the_record():
    scenario = small_scenario()
    scenario["aborts"] = [{"ring": "lo", "tag": 2, "at": 60, "expect": "queued"}]
    files, meta = vectors.build(scenario, 4)
    expect = parse_hex_beats(files["expect.hex"], True)
    record, mask = expect[0x80010040]
    assert JobRecord.unpack(record).aborted == 1 and JobRecord.unpack(record).tb_crc_pass == 0
    assert struct.unpack("<I", mask[:4])[0] & (1 << 18)
    ranges = [tuple(int(x, 16) for x in line.split()) for line in files["writable.txt"]]
    assert not any(lo <= 0xB0000100 < hi for lo, hi in ranges)
    assert files["jobs.txt"][1].split()[6] == "0" and files["jobs.txt"][0].split()[6] == "1"


def test_command_line_writes_the_vector_set(tmp_path):
    cases = tmp_path / "cases"
    cases.mkdir()
    (cases / "small.json").write_text(json.dumps(small_scenario()))
    out = tmp_path / "vectors"
    assert vectors.main(["--test", "small", "--seed", "3", "--out", str(out), "--cases", str(cases)]) == 0
    names = {"mem.hex", "apb.txt", "expect.hex", "jobs.txt", "writable.txt", "meta.json"}
    assert names <= {p.name for p in out.iterdir()}
    assert (out / "apb.txt").read_text().rstrip().endswith("END")
    assert len((out / "jobs.txt").read_text().splitlines()) == 3
