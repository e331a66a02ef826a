import pytest

from dlp_model import vectors
from dlp_model.job import Descriptor


def small_decode(ring, tag, index, **fields):
    job = {"ring": ring, "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "qm": 4, "max_it": 6,
           "budget": 60000, "llr": f"0x{0xA0000000 + index * 0x1000:08X}",
           "out": f"0x{0xB0000000 + index * 0x100:08X}", "status": f"0x{0xB1000000 + index * 0x40:08X}",
           "tb_id": "t"}
    job.update(fields)
    return job


def wrapping_scenario():
    jobs = [small_decode("lo", 1, 0), small_decode("lo", 2, 1), small_decode("lo", 3, 2)]
    jobs += [small_decode("lo", 4 + k, 3 + k, after_done=2, doorbell_at=10) for k in range(3)]
    return {"name": "wrap", "mem_latency": 200, "rings": {"lo": {"base": "0x80010000", "size": 4}},
            "jobs": jobs, "aborts": []}


def test_refill_reuses_slots_and_writes_descriptors_before_its_doorbell():
    files, _ = vectors.build(wrapping_scenario(), 1)
    slots = [line.split()[1] for line in files["jobs.txt"]]
    assert slots == ["80010000", "80010040", "80010080", "800100C0", "80010000", "80010040"]
    apb = files["apb.txt"]
    wait = apb.index("WAITPEND lo 1")
    writes = [line.split()[1] for line in apb[wait + 1:wait + 4]]
    assert [line.split()[0] for line in apb[wait + 1:wait + 4]] == ["MEM"] * 3
    assert writes == ["800100C0", "80010000", "80010040"]
    assert apb[wait + 4] == "W 148 00000003"
    assert apb[wait + 5] == "R 14C 00000002 000003FF"
    # the refilled descriptors are not in the initial image, and the records of the reused slots come last
    initial = {line.split()[0] for line in files["mem.hex"]}
    assert "800100C0" not in initial
    assert "WAITPEND lo 0" in apb and "R 154 00000002 000003FF" in apb and "R 150 00000002 000003FF" in apb
    assert not any(line.startswith("WAITDONE lo") for line in apb)


def test_refill_descriptor_matches_the_job():
    files, meta = vectors.build(wrapping_scenario(), 1)
    line = next(line for line in files["apb.txt"] if line.startswith("MEM 80010000"))
    d = Descriptor.unpack(bytes(reversed(bytes.fromhex(line.split()[2]))))
    assert d.tag == 5 and d.src_addr == 0xA0004000


@pytest.mark.parametrize("after_done, reason", [(0, "still in use"), (4, "not yet rung")])
def test_refill_out_of_order_is_refused(after_done, reason):
    scenario = wrapping_scenario()
    for job in scenario["jobs"][3:]:
        job["after_done"] = after_done
    with pytest.raises(ValueError, match=reason):
        vectors.build(scenario, 1)


def test_abort_against_a_record_names_its_candidate():
    jobs = [small_decode("lo", 1, 0, after_done=0), small_decode("lo", 2, 1, after_done=1),
            small_decode("lo", 1, 2, after_done=2)]
    scenario = {"name": "rec", "mem_latency": 200, "rings": {"lo": {"base": "0x80010000", "size": 8}},
                "jobs": jobs, "refill_drains_log": True, "abort_span": {"lo": [-2, 2]},
                "aborts": [{"ring": "lo", "tag": 2, "job": 1, "reference": 0, "record_offset": -3}]}
    files, _ = vectors.build(scenario, 1)
    apb = files["apb.txt"]
    assert "ABORTREC lo 02 -3 0 1" in apb
    assert apb.index("ABORTREC lo 02 -3 0 1") > apb.index("W 148 00000001")
    assert "ABORTSPAN lo -2 2" in apb
    assert apb.count("ERRLOG") == 3
    assert [line for line in files["unaborted.txt"] if line.startswith("J")] == ["J lo 1"]
    assert all(line.split()[2] == "1" for line in files["unaborted.txt"] if line.startswith("B"))
    assert [line.split()[6] for line in files["jobs.txt"]] == ["1", "0", "1"]
    assert any(line.startswith("A ") for line in files["errlog.txt"])
