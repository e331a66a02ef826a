import json
import re
from pathlib import Path

import pytest

from dlp_model import errlog, vectors
from dlp_model.errlog import JobView, predict
from dlp_model.job import Descriptor, Faults

ROOT = Path(__file__).resolve().parents[3]
PKG = ROOT / "rtl" / "pkg" / "dlp_pkg.sv"
CASES = ROOT / "dv" / "tests" / "cases"
SLOW = {"lat_min": 100, "mem_latency": 200, "slow": True}
NORMAL = {"lat_min": 100, "mem_latency": 200, "slow": False}


def decode(tag=5, **fields):
    d = Descriptor(tag=tag, bg=2, qm=4, z=96, max_it=6, c=1, tbs=904, kp=920, e0=2400, e0_count=1, e1=2400,
                   budget=60000, src_addr=0xA0000000, out_addr=0xB0000000, status_addr=0xB1000000)
    for name, value in fields.items():
        setattr(d, name, value)
    return d


def view(index, ring, position, outcome="run", cmd=0, **fields):
    slot = (0x80000000 if ring == "hi" else 0x80010000) + 64 * position
    return JobView(index, ring, position, slot, decode(**fields), outcome, cmd)


def entries(items, kind="E"):
    return [(i.code, i.ring, i.tag, i.addr_lo, i.addr_hi) for i in items if i.kind == kind]


def program(lines, notes=None):
    notes = notes or {}
    return [(line, notes.get(index)) for index, line in enumerate(lines)]


def test_codes_and_entry_layout_match_package():
    text = PKG.read_text()
    codes = dict((name, int(value)) for name, value in re.findall(r"(ERR_\w+) = 4'd(\d+)", text))
    assert codes["ERR_AXI_READ"] == errlog.AXI_READ
    assert codes["ERR_RECORD_WRITE"] == errlog.RECORD_WRITE
    assert codes["ERR_APB_UNMAPPED"] == errlog.APB_UNMAPPED
    assert codes["ERR_ABORT_DROPPED"] == errlog.ABORT_DROPPED
    assert codes["ERR_LATE_COMPLETION"] == errlog.LATE
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*dlp_err_entry_t;", text).group(1)
    names = re.findall(r"(\w+);", body)
    assert names == ["addr", "axi_id", "tag", "channel", "ring", "code"]


def test_burst_address_is_exact_at_a_block_start_and_bounded_elsewhere():
    faults = Faults(read=[(0xA0000200, 0xA0000240), (0xA0001080, 0xA00010C0)])
    assert errlog.failing_bursts(0xA0000000, 2400, faults.read_fails, "x") == [(0xA0000200, 0xA0000200)]
    assert errlog.failing_bursts(0xA0001000, 300, faults.read_fails, "x") == [(0xA0001000, 0xA0001080)]
    assert errlog.failing_bursts(0xA0001070, 300, faults.read_fails, "x") == [(0xA0001040, 0xA0001080)]


def test_two_failing_beats_in_one_block_are_refused():
    faults = Faults(write=[(0x90000000, 0x90000080)])
    with pytest.raises(ValueError, match="share a burst"):
        errlog.failing_bursts(0x90000000, 4800, faults.write_fails, "x")


def test_unlisted_offsets_fill_the_log_and_the_seventeenth_is_lost():
    lines = ["R 0F8 00000000 FFFFFFFF ERR"] * 17 + ["W 048 00000100 OK", "R 0F4 00000000 FFFFFFFF ERR",
                                                     "W 054 00000000 OK", "R 0F0 00000000 FFFFFFFF ERR", "END"]
    items, overflow, status, _ = predict(program(lines), [], Faults(), NORMAL)
    assert [i.addr_lo for i in items] == [0xF8] * 16 + [0xF0]
    assert overflow == "1"
    assert [i.after for i in items][:3] == [set(), {1}, {1, 2}]
    assert status[-1] == (4, 7)


def test_doorbell_and_ring_writes():
    lines = ["W 108 00000001 ERR", "W 104 00000008 OK", "W 108 00000009 ERR", "W 104 00000401 ERR",
             "W 104 00000000 OK", "W 13C 00000000 ERR", "END"]
    items, *_ = predict(program(lines), [], Faults(), NORMAL)
    assert entries(items) == [(4, "hi", 0, 0x108, 0x108), (4, "hi", 0, 0x108, 0x108), (6, "", 0, 0x13C, 0x13C)]


def test_ring_write_while_a_job_is_pending():
    job = view(0, "lo", 0, cmd=1)
    lines = ["W 144 00000010 OK", "W 148 00000001 OK", "W 140 80020000 ERR", "W 148 00000010 ERR",
             "WAITDONE lo 1", "W 140 80020000 OK", "END"]
    items, *_ = predict(program(lines, {1: {"doorbell": ("lo", [job])}}), [job], Faults(), NORMAL)
    assert [(i.code, i.addr_lo) for i in items if i.kind == "E"] == [(5, 0x140), (4, 0x148)]


def test_ring_write_after_a_long_wait_depends_on_timing():
    job = view(0, "lo", 0, cmd=1)
    lines = ["W 144 00000010 OK", "W 148 00000001 OK", "AT 5000", "W 140 80020000 ERR", "END"]
    with pytest.raises(ValueError, match="pending"):
        predict(program(lines, {1: {"doorbell": ("lo", [job])}}), [job], Faults(), NORMAL)


def test_job_entries_and_their_order():
    jobs = [view(0, "lo", 0, "rejected", cmd=1, tag=7), view(1, "lo", 1, "fetch_error", cmd=1),
            view(2, "lo", 2, cmd=1, tag=9), view(3, "lo", 3, cmd=1, tag=11)]
    faults = Faults(read=[(0x80010040, 0x80010080)], write=[(0x80010080, 0x800100C0)])
    lines = ["W 144 00000010 OK", "W 148 00000004 OK", "WAITDONE lo 4", "R 0F0 00000000 FFFFFFFF ERR", "END"]
    items, *_ = predict(program(lines, {1: {"doorbell": ("lo", jobs)}}), jobs, faults, NORMAL)
    by_code = {(i.code, i.tag): i for i in items if i.kind == "E"}
    assert (8, 7) in by_code and (1, 0) in by_code and (3, 9) in by_code
    assert by_code[(8, 7)].addr_lo == 0x80010000
    # the failed slot can share a burst with the slot before it
    assert (by_code[(1, 0)].addr_lo, by_code[(1, 0)].addr_hi) == (0x80010000, 0x80010040)
    assert by_code[(1, 0)].axi_id == 0
    assert by_code[(3, 9)].axi_id == 0 and by_code[(3, 9)].channel == errlog.CHANNEL_WRITE
    late = [i for i in items if i.kind == "L"]
    assert [i.tag for i in late] == [7, 9, 11]
    assert all(i.quiet for i in late)

    # a failed fetch can overtake the rejection of the slot before it, the last APB entry waits for the jobs
    # a WAITDONE covers
    assert by_code[(8, 7)].ident not in by_code[(1, 0)].after
    unmapped = [i for i in items if i.code == 6][0]
    assert by_code[(8, 7)].ident in unmapped.after and by_code[(3, 9)].ident not in unmapped.after
    assert late[-1].ident in unmapped.after


def test_late_candidate_of_a_small_budget_is_possible():
    jobs = [view(0, "hi", 0, "rejected", cmd=1, budget=700)]
    lines = ["W 104 00000010 OK", "W 108 00000001 OK", "WAITDONE hi 1", "R 040 00000005 00000005 OK", "END"]
    items, _, status, _ = predict(program(lines, {1: {"doorbell": ("hi", jobs)}}), jobs, Faults(), NORMAL)
    late = [i for i in items if i.kind == "L"]
    assert not late[0].quiet
    assert status[3] == (5, 7)


def test_abort_outcomes():
    jobs = [view(0, "lo", 0, cmd=1, tag=3), view(1, "lo", 1, cmd=1, tag=4)]
    notes = {1: {"doorbell": ("lo", jobs)}, 2: {"abort": {"ring": "lo", "tag": 9, "expect": "dropped"}},
             3: {"abort": {"ring": "lo", "tag": 8, "expect": "rejected"}},
             4: {"abort": {"ring": "lo", "tag": 4}}}
    lines = ["W 144 00000010 OK", "W 148 00000002 OK", "W 158 00000009 OK", "W 158 00000008 OK",
             "W 158 00000004 OK", "WAITDONE lo 2", "END"]
    items, *_ = predict(program(lines, notes), jobs, Faults(), SLOW)
    drops = [i for i in items if i.code == errlog.ABORT_DROPPED]
    assert [(i.kind, i.tag) for i in drops] == [("E", 9), ("E", 8), ("A", 4)]
    assert drops[2].slots == (0x80010040,)
    assert drops[0].ident not in drops[1].after


def abort_then_read(idle, expect="dropped", fill=0):
    lines = ["W 104 00000010 OK"] + ["R 0F4 00000000 FFFFFFFF ERR"] * fill + [
        "AT 500", "W 118 00000009 OK", f"AT {503 + idle}", "R 0F8 00000000 FFFFFFFF ERR", "AT 600",
        "R 0F0 00000000 FFFFFFFF ERR", "END"]
    return program(lines, {fill + 2: {"abort": {"ring": "hi", "tag": 9, "expect": expect}}})


@pytest.mark.parametrize("idle", range(11))
def test_drop_at_once_can_trail_an_access_in_its_window(idle):
    items, *_ = predict(abort_then_read(idle), [], Faults(), NORMAL)
    drop, read, later = [i for i in items if i.kind == "E"]
    assert (drop.code, read.addr_lo, later.addr_lo) == (7, 0xF8, 0xF0)
    assert (drop.ident in read.after) == (3 + idle > errlog.DROP_WINDOW)
    assert drop.ident in later.after and read.ident in later.after


def test_fifth_abort_can_trail_an_access_in_its_window():
    items, *_ = predict(abort_then_read(2, "rejected"), [], Faults(), NORMAL)
    drop, read, _ = [i for i in items if i.kind == "E"]
    assert drop.ident not in read.after


def test_access_before_an_abort_stays_ahead_of_its_drop():
    lines = ["W 104 00000010 OK", "AT 500", "R 0F8 00000000 FFFFFFFF ERR", "AT 503", "W 118 00000009 OK", "END"]
    items, *_ = predict(program(lines, {4: {"abort": {"ring": "hi", "tag": 9, "expect": "dropped"}}}), [],
                        Faults(), NORMAL)
    read, drop = [i for i in items if i.kind == "E"]
    assert read.ident in drop.after


def test_drop_made_certain_by_a_wait_leads_later_accesses():
    job = view(0, "lo", 0, cmd=1, tag=3)
    notes = {1: {"doorbell": ("lo", [job])}, 2: {"abort": {"ring": "lo", "tag": 9, "expect": "dropped"}}}
    lines = ["W 144 00000010 OK", "W 148 00000001 OK", "W 158 00000009 OK", "R 0F8 00000000 FFFFFFFF ERR",
             "WAITDONE lo 1", "R 0F4 00000000 FFFFFFFF ERR", "END"]
    items, *_ = predict(program(lines, notes), [job], Faults(), NORMAL)
    drop, first, second = [i for i in items if i.kind == "E"]
    assert drop.code == 7 and drop.ident not in first.after and drop.ident in second.after


def test_drop_and_access_at_the_last_free_entry_depend_on_their_order():
    with pytest.raises(ValueError, match="depends on their order"):
        predict(abort_then_read(0, fill=15), [], Faults(), NORMAL)
    items, *_ = predict(abort_then_read(0, fill=15), [], Faults(), NORMAL, contest=True)
    assert [(i.kind, i.code) for i in items if i.addr_lo != 0xF4] == [("O", 7), ("O", 6)]


def test_full_log_loses_job_entries():
    jobs = [view(0, "lo", 0, "rejected", cmd=17)]
    lines = ["R 0F8 00000000 FFFFFFFF ERR"] * 16 + ["W 144 00000010 OK", "W 148 00000001 OK", "WAITDONE lo 1",
                                                     "W 054 00000000 OK", "END"]
    items, overflow, *_ = predict(program(lines, {17: {"doorbell": ("lo", jobs)}}), jobs, Faults(), NORMAL)
    assert not [i for i in items if i.code == errlog.DESCRIPTOR]
    assert overflow == "1"


def test_job_event_near_a_full_log_depends_on_timing():
    jobs = [view(0, "lo", 0, "rejected", cmd=16)]
    lines = ["R 0F8 00000000 FFFFFFFF ERR"] * 15 + ["W 144 00000010 OK", "W 148 00000001 OK",
                                                     "R 0F4 00000000 FFFFFFFF ERR", "WAITDONE lo 1", "END"]
    with pytest.raises(ValueError, match="depends on timing"):
        predict(program(lines, {16: {"doorbell": ("lo", jobs)}}), jobs, Faults(), NORMAL)


def test_merge_group_keeps_the_last_write_error():
    jobs = [view(0, "lo", 0, cmd=1, harq_write=1, harq_out_addr=0x90040000)]
    faults = Faults(write=[(0x90040000, 0x90040040), (0x90040200, 0x90040240)])
    lines = ["W 144 00000010 OK", "W 148 00000001 OK", "WAITDONE lo 1", "END"]
    items, overflow, _, min_lost = predict(program(lines, {1: {"doorbell": ("lo", jobs)}}), jobs, faults, SLOW,
                                           {"jobs": [0], "min_lost": 1, "keep_last": [0]})
    members = [i for i in items if i.kind == "M"]
    assert [(i.addr_lo, i.must) for i in members] == [(0x90040000, False), (0x90040200, True)]
    assert overflow == "M" and min_lost == 1


@pytest.mark.parametrize("name", sorted(p.stem for p in CASES.glob("*.json")
                                        if p.stem.startswith(("err_", "irq_", "regs_", "axi_", "abort_"))))
def test_scenarios_give_an_error_log(name):
    scenario = json.loads((CASES / f"{name}.json").read_text())
    files, _ = vectors.build(scenario, 1)
    lines = files["errlog.txt"]
    assert lines and any(line.startswith("OVERFLOW ") for line in lines)
    for line in lines:
        kind = line.split()[0]
        assert kind in ("E", "O", "M", "L", "A", "OVERFLOW", "GROUP", "REPLACEABLE"), line
    drops = {words[1] for words in map(str.split, lines)
             if words[0] == "A" or (words[0] in ("E", "O", "M") and words[3] == str(errlog.ABORT_DROPPED))}
    assert {words[1] for words in map(str.split, lines) if words[0] == "REPLACEABLE"} <= drops


def test_regs_errors_loses_the_seventeenth_unlisted_access():
    scenario = json.loads((CASES / "regs_errors.json").read_text())
    files, _ = vectors.build(scenario, 1)
    codes = [int(line.split()[3]) for line in files["errlog.txt"] if line.startswith("E ")]
    assert codes == [6, 6, 4, 4] + [6] * 16
    assert "OVERFLOW 0" in files["errlog.txt"]


def test_encode_errors_use_the_encoder_ids():
    jobs = [view(0, "hi", 0, cmd=1, opcode=2, tbs=904, src_addr=0xC0000010, out_addr=0xD0000000),
            view(1, "hi", 1, cmd=1, opcode=2, tbs=904, src_addr=0xC0010000, out_addr=0xD0010000)]
    faults = Faults(read=[(0xC0000040, 0xC0000080)], write=[(0xD0010040, 0xD0010080)])
    lines = ["W 104 00000010 OK", "W 108 00000002 OK", "WAITDONE hi 2", "END"]
    items, *_ = predict(program(lines, {1: {"doorbell": ("hi", jobs)}}), jobs, faults, NORMAL)
    errors = [(i.code, i.axi_id, i.addr_lo, i.addr_hi) for i in items if i.kind == "E"]
    assert errors == [(1, 6, 0xC0000000, 0xC0000040), (2, 6, 0xD0010000, 0xD0010040)]


def test_encode_beat_shared_by_two_code_blocks_is_refused():
    enc = view(0, "lo", 0, cmd=1, opcode=2, bg=1, z=384, tbs=25248, c=3, kp=8448, e0=12288, e0_count=3,
               e1=12288, src_addr=0xC0000000, out_addr=0xD0000000)
    faults = Faults(read=[(0xC0000400, 0xC0000440)])
    lines = ["W 144 00000010 OK", "W 148 00000001 OK", "WAITDONE lo 1", "END"]
    with pytest.raises(ValueError, match="shared by two code blocks"):
        predict(program(lines, {1: {"doorbell": ("lo", [enc])}}), [enc], faults, NORMAL)


def port_trace(*lines):
    return ["RST 0 1", "APB 2 100 1 80000000 0000000f 0", "APB 6 104 1 00000004 0000000f 0",
            "APB 10 140 1 80010000 0000000f 0", "APB 14 144 1 00000004 0000000f 0", *lines]


def test_replay_fills_the_log_and_loses_the_seventeenth_access():
    reads = [f"APB {20 + 4 * i} 0fc 0 00000000 0000000f 1" for i in range(17)]
    status = "APB 100 048 0 00000110 0000000f 0"
    report = errlog.replay(port_trace(*reads, status))
    assert not report["mismatches"] and not report["problems"]
    wrong = errlog.replay(port_trace(*reads, "APB 100 048 0 00000010 0000000f 0"))
    assert len(wrong["mismatches"]) == 1


def test_replay_enters_a_source_event_two_cycles_after_it_is_raised():
    # a failed descriptor fetch of the normal ring is raised three cycles after its R beat
    lines = ["APB 20 148 1 00000001 0000000f 0", "AR 30 0 80010000 0", "R 40 0 2 1",
             "APB 45 048 0 00000000 0000000f 0", "APB 46 048 0 00000001 0000000f 0",
             "APB 50 04c 0 80000021 0000000f 0", "APB 54 050 0 80010000 0000000f 0"]
    report = errlog.replay(port_trace(*lines))
    assert not report["mismatches"] and not report["problems"], report


def descriptor_beat(tag):
    return f"{int.from_bytes(decode(tag=tag).pack(), 'little'):0128x}"


def normal_ring(*lines):
    """A port trace of the normal ring: doorbells, abort writes, descriptor beats and records by cycle."""
    out = []
    for line in lines:
        kind, cycle, *rest = line
        if kind == "doorbell":
            out.append(f"APB {cycle} 148 1 {rest[0]:08x} 0000000f 0")
        elif kind == "abort":
            out.append(f"APB {cycle} 158 1 {rest[0]:08x} 0000000f 0")
        elif kind == "fetch":
            slot, tag = 0x80010000 + 64 * rest[0], rest[1]
            out.append(f"AR {cycle - 10} 0 {slot:08x} 0")
            data = "0" * 128 if tag is None else descriptor_beat(tag)
            out.append(f"R {cycle - errlog.DESC_DELAY} 0 {2 if tag is None else 0} 1 {data}")
        elif kind == "record":
            slot, tag, aborted = 0x80010000 + 64 * rest[0], rest[1], rest[2]
            word = 1 << 31 | aborted << 18 | tag << 8 | 1
            out += [f"AWV {cycle} 0 {slot:08x}", f"AW {cycle} 0 {slot:08x} 0", f"W {cycle + 1} 1 {word:016x}",
                    f"B {cycle + 5} 0 0"]
        elif kind == "read":
            out.append(f"APB {cycle} 048 0 {rest[0]:08x} 0000000f 0")
    return port_trace(*out)


def replayed_aborts(lines):
    run = errlog.parse_trace(lines)[0]
    port = errlog.PortReplay(run["events"])
    port.collect()
    return port, [(a.tag, a.outcome, a.drop_cycle, a.job.position if a.job else None) for a in port.aborts["lo"]]


def test_descriptor_numbers_below_p_wrap_at_sixteen_bits():
    assert errlog.below(0, 1) and not errlog.below(1, 1) and not errlog.below(2, 1)
    assert errlog.below(0xFFFF, 1) and errlog.below(0, 0x8000) and not errlog.below(0, 0x8001)
    assert errlog.reached(0x10002, 1) and not errlog.reached(0xFFFF, 0x10001)


def test_held_abort_never_claims_the_descriptor_at_its_p():
    # P = 1, the descriptor below P fails its fetch and the next one carries the abort's tag
    trace = [("doorbell", 20, 1), ("abort", 24, 5), ("doorbell", 28, 1), ("fetch", 43, 0, None), ("fetch", 44, 1, 5),
             ("read", 46, 1), ("read", 47, 2), ("record", 300, 1, 5, 0)]
    port, aborts = replayed_aborts(normal_ring(*trace))
    assert aborts == [(5, "dropped", 44, None)]
    report = errlog.replay(normal_ring(*trace))
    assert not report["mismatches"] and not report["aborted"] and not report["problems"], report
    assert any("held past the arrival of descriptor 1 (tag 5)" in note for note in report["notes"])
    wrong = errlog.replay(normal_ring(*trace[:-1], ("record", 300, 1, 5, 1)))
    assert len(wrong["aborted"]) == 1


def test_held_abort_claims_an_arrival_below_its_p():
    trace = [("doorbell", 20, 2), ("abort", 24, 5), ("fetch", 43, 0, 5), ("fetch", 44, 1, 5),
             ("record", 300, 0, 5, 1), ("record", 400, 1, 5, 0)]
    _, aborts = replayed_aborts(normal_ring(*trace))
    assert aborts == [(5, "claimed", None, 0)]
    report = errlog.replay(normal_ring(*trace))
    assert not report["aborted"] and not report["problems"], report


def test_held_aborts_drop_one_per_cycle_oldest_first_whatever_else_happens():
    # four held aborts reach their P with one arrival, and a later abort write and arrival do not delay them
    trace = [("doorbell", 20, 1), ("abort", 24, 9), ("abort", 28, 10), ("abort", 32, 11), ("abort", 36, 12),
             ("doorbell", 40, 1), ("abort", 49, 13), ("fetch", 50, 0, None), ("fetch", 51, 1, 9)]
    _, aborts = replayed_aborts(normal_ring(*trace))
    assert aborts == [(9, "dropped", 51, None), (10, "dropped", 52, None), (11, "dropped", 53, None),
                      (12, "dropped", 54, None), (13, "dropped", 55, None)]


def test_arrival_claim_drop_new_abort_and_full_table_in_one_cycle():
    # the arrival in a + 2 of the last write claims for one held abort and drops another, the write is taken
    # in a + 3 and held because a held abort is dropped in that cycle
    trace = [("doorbell", 20, 1), ("abort", 24, 9), ("doorbell", 28, 1), ("abort", 32, 5), ("abort", 36, 10),
             ("abort", 40, 11), ("fetch", 49, 0, None), ("abort", 48, 12), ("fetch", 50, 1, 5),
             ("record", 300, 1, 5, 1)]
    _, aborts = replayed_aborts(normal_ring(*trace))
    assert aborts == [(9, "dropped", 50, None), (5, "claimed", None, 1), (10, "dropped", 51, None),
                      (11, "dropped", 52, None), (12, "dropped", 53, None)]


def test_fifth_abort_is_dropped_at_once_unless_a_held_one_is_dropped_in_its_take_cycle():
    held = [("doorbell", 20, 1), ("abort", 24, 9), ("abort", 28, 10), ("abort", 32, 11), ("abort", 36, 12)]
    _, aborts = replayed_aborts(normal_ring(*held, ("abort", 40, 13), ("fetch", 60, 0, None)))
    assert aborts[4] == (13, "dropped", 42, None)
    _, aborts = replayed_aborts(normal_ring(*held, ("fetch", 41, 0, None), ("abort", 40, 13)))
    assert [a[2] for a in aborts] == [42, 43, 44, 45, 46]


def two_drops(between=()):
    job = view(0, "lo", 0, cmd=1, tag=3)
    lines = ["W 144 00000010 OK", "W 148 00000001 OK", "W 158 00000009 OK", *between, "W 158 0000000A OK",
             "W 118 0000000B OK", "WAITDONE lo 1", "END"]
    notes = {1: {"doorbell": ("lo", [job])}, 2: {"abort": {"ring": "lo", "tag": 9}},
             3 + len(between): {"abort": {"ring": "lo", "tag": 10}},
             4 + len(between): {"abort": {"ring": "hi", "tag": 11, "expect": "dropped"}}}
    return predict(program(lines, notes), [job], Faults(), NORMAL)


def test_drops_of_one_ring_are_replaceable_unless_a_wait_keeps_them_apart():
    items, overflow, *_ = two_drops()
    assert [(i.tag, i.replaceable) for i in items if i.code == errlog.ABORT_DROPPED] == [
        (9, True), (10, True), (11, False)]
    assert overflow == "M"
    items, overflow, *_ = two_drops(["WAITDONE lo 1"])
    assert [(i.tag, i.replaceable) for i in items if i.code == errlog.ABORT_DROPPED] == [
        (9, False), (10, False), (11, False)]
    assert overflow == "0"


def test_overflow_cleared_after_a_replaceable_drop_is_left_to_the_run():
    _, overflow, *_ = two_drops(["W 048 00000100 OK"])
    assert overflow == "-"


def both_rings_drop_together():
    """Four aborts held on each ring, whose P the failed fetches reach in cycles 50 and 51, so that both
    rings drop one abort per cycle together and the log cannot take every drop."""
    lines = ["APB 20 108 1 00000001 0000000f 0", "APB 21 148 1 00000001 0000000f 0"]
    for i, tag in enumerate((9, 10, 11, 12)):
        lines += [f"APB {24 + 4 * i} 118 1 {tag + 100:08x} 0000000f 0",
                  f"APB {25 + 4 * i} 158 1 {tag:08x} 0000000f 0"]
    lines += ["AR 40 0 80000000 0", "AR 41 0 80010000 0", "R 47 0 2 1", "R 48 0 2 1"]
    return port_trace(*lines)


def test_replay_checks_the_drops_the_scoreboard_missed():
    trace = both_rings_drop_together()
    report = errlog.replay(trace)
    run = errlog.parse_trace(trace)[0]
    port = errlog.PortReplay(run["events"])
    port.collect()
    port.log()
    lost = [(event.ring, event.tag) for event in port.replaced]
    assert lost and all(event.code == errlog.ABORT_DROPPED for event in port.replaced)
    assert not report["problems"], report

    def line(ring, tag, optional=False):
        return (f"TB_INFO cycle 900: error log: replaceable item 4 (ring {int(ring == 'hi')} tag {tag}) not logged"
                + (" but optional" if optional else ""))

    checked = "TB_INFO cycle 900: error log: 9 entries read, 12 model items"
    matching = [line(*key) for key in lost]
    assert errlog.scoreboard_unlogged(matching + [checked]) == [(ring, tag, False) for ring, tag in lost]
    assert errlog.scoreboard_unlogged(matching) is None
    assert not errlog.replay(trace, scoreboard_log=matching + [checked])["replaced"]
    assert errlog.replay(trace, scoreboard_log=matching[1:] + [checked])["replaced"]
    assert errlog.replay(trace, scoreboard_log=matching + [line("lo", 9), checked])["replaced"]
    assert not errlog.replay(trace, scoreboard_log=matching + [line("lo", 9, True), checked])["replaced"]
    assert errlog.replay(trace, scoreboard_log=matching)["replaced"]


def test_replay_logs_one_fetch_entry_per_burst_at_its_last_beat():
    # three slots in one burst, the last two failing: one entry with the burst's address, raised at the last beat
    empty = "0" * 128
    lines = ["APB 20 148 1 00000003 0000000f 0", "AR 30 0 80010000 2", f"R 40 0 0 0 {descriptor_beat(5)}",
             f"R 41 0 2 0 {empty}", f"R 42 0 2 1 {empty}", "APB 47 048 0 00000000 0000000f 0",
             "APB 48 048 0 00000001 0000000f 0", "APB 50 04c 0 80000021 0000000f 0",
             "APB 54 050 0 80010000 0000000f 0", "APB 58 054 1 00000000 0000000f 0",
             "APB 62 048 0 00000000 0000000f 0"]
    report = errlog.replay(port_trace(*lines))
    assert not report["mismatches"] and not report["problems"], report
    port = errlog.PortReplay(errlog.parse_trace(port_trace(*lines))[0]["events"])
    port.collect()
    assert [(job.arrival, job.fetch_error) for job in port.jobs["lo"]] == [(43, False), (44, True), (45, True)]
    wrong = errlog.replay(port_trace(*lines[:7], "APB 54 050 0 80010040 0000000f 0", *lines[8:]))
    assert len(wrong["mismatches"]) == 1


def test_replay_raises_rejections_of_one_burst_in_consecutive_cycles():
    bad = f"{int.from_bytes(decode(tag=6, qm=3).pack(), 'little'):0128x}"
    lines = ["APB 20 148 1 00000003 0000000f 0", "AR 30 0 80010000 2", f"R 40 0 0 0 {bad}", f"R 41 0 0 0 {bad}",
             f"R 42 0 0 1 {bad}"]
    lines += [f"APB {cycle} 048 0 {count:08x} 0000000f 0" for cycle, count in ((74, 0), (75, 1), (76, 2), (77, 3))]
    report = errlog.replay(port_trace(*lines))
    assert not report["mismatches"] and not report["problems"], report


def test_replay_refuses_a_fetch_burst_past_the_last_slot_of_its_ring():
    lines = ["APB 20 148 1 00000004 0000000f 0", "AR 30 0 800100c0 1", f"R 40 0 0 0 {descriptor_beat(5)}",
             f"R 41 0 0 1 {descriptor_beat(5)}"]
    report = errlog.replay(port_trace(*lines))
    assert any("past the last slot" in problem for problem in report["problems"])


def test_fetch_entries_follow_the_burst_rule():
    # slots 1 and 3 fail in one block and may share a burst, slot 9 fails in the next block, and the
    # rejection of slot 4 follows both failures of its block
    outcomes = ["run", "fetch_error", "run", "fetch_error", "rejected", "run", "run", "run", "run", "fetch_error"]
    jobs = [JobView(i, "lo", i, 0x80010040 + 64 * i, decode(tag=20 + i), outcome, 1, ring_base=0x80010040)
            for i, outcome in enumerate(outcomes)]
    faults = Faults(read=[(0x80010080, 0x800100C0), (0x80010100, 0x80010140), (0x80010280, 0x800102C0)])
    lines = ["W 144 00000020 OK", "W 148 0000000A OK", "WAITDONE lo 10", "END"]
    items, *_ = predict(program(lines, {1: {"doorbell": ("lo", jobs)}}), jobs, faults, NORMAL)
    fetch = [(i.kind, i.addr_lo, i.addr_hi) for i in items if i.code == errlog.AXI_READ]
    assert fetch == [("E", 0x80010040, 0x80010080), ("O", 0x800100C0, 0x80010100), ("E", 0x80010200, 0x80010280)]
    first, second, third = [i for i in items if i.code == errlog.AXI_READ]
    reject = [i for i in items if i.code == errlog.DESCRIPTOR][0]
    assert {first.ident, second.ident} <= reject.after and second.after >= {first.ident}
    assert reject.ident not in third.after and second.ident in third.after


def high_ring(*lines):
    """A high ring of 16 slots rung with ten jobs, followed by the given fetches and records."""
    out = ["RST 0 1", "APB 2 100 1 80000000 0000000f 0", "APB 6 104 1 00000010 0000000f 0",
           "APB 10 108 1 0000000a 0000000f 0"]
    for kind, cycle, first, count in lines:
        if kind == "fetch":
            out.append(f"AR {cycle} 0 {0x80000000 + 64 * first:08x} {count - 1}")
            out += [f"R {cycle + 20 + beat} 0 0 {int(beat == count - 1)} {descriptor_beat(first + beat + 1)}"
                    for beat in range(count)]
        else:
            slot = 0x80000000 + 64 * first
            word = 1 << 31 | (first + 1) << 8 | 1
            out += [f"AWV {cycle - 5} 0 {slot:08x}", f"AW {cycle - 5} 0 {slot:08x} 0",
                    f"W {cycle - 4} 1 {word:016x}", f"B {cycle} 0 0"]
    return sorted(out, key=lambda line: int(line.split()[1]))


def test_replay_bounds_the_jobs_fetched_and_not_completed():
    fetches = [("fetch", 30, 0, 8), ("fetch", 100, 8, 2)]
    report = errlog.replay(high_ring(*fetches))
    assert any("10 jobs of the hi ring" in problem for problem in report["problems"]), report
    freed = errlog.replay(high_ring(*fetches, ("record", 100, 0, 1), ("record", 99, 1, 1)))
    assert not any("jobs of the hi ring" in problem for problem in freed["problems"]), freed


def test_replay_bounds_the_fetch_bursts_of_a_ring():
    report = errlog.replay(high_ring(("fetch", 30, 0, 1), ("fetch", 31, 1, 1), ("fetch", 32, 2, 1)))
    assert any("with 2 of its fetches outstanding" in problem for problem in report["problems"]), report
    report = errlog.replay(high_ring(("fetch", 30, 0, 1), ("fetch", 31, 1, 1), ("fetch", 50, 2, 1)))
    assert not any("fetches outstanding" in problem for problem in report["problems"]), report


def rejected_job(ring, doorbell, fetch, record, response, budget, tag):
    """A descriptor rejected for max_it 0 and its record, on slot 0 of a ring of port_trace."""
    base, block = (0x80000000, 0x100) if ring == "hi" else (0x80010000, 0x140)
    beat = f"{int.from_bytes(decode(tag=tag, max_it=0, budget=budget).pack(), 'little'):0128x}"
    word = 58 << 32 | 1 << 31 | 1 << 19 | tag << 8 | 1
    return [f"APB {doorbell} {block + 8:03x} 1 00000001 0000000f 0", f"AR {fetch} 0 {base:08x} 0",
            f"R {fetch + 20} 0 0 1 {beat}", f"AWV {record} 0 {base:08x}", f"AW {record} 0 {base:08x} 0",
            f"W {record + 1} 1 {word:016x}", f"B {response} 0 0"]


def late_events(lines):
    port = errlog.PortReplay(errlog.parse_trace(port_trace(*lines))[0]["events"])
    port.collect()
    return [(cycle, event.ring, event.tag) for cycle, _, event in port.raised if event.code == errlog.LATE]


def test_replay_logs_a_late_completion_only_past_the_budget():
    # the clock reads zero two cycles after the doorbell's access cycle, so it reads 188 at the response in 1389
    assert late_events(rejected_job("hi", 1199, 1203, 1260, 1389, 188, 7)) == []
    assert late_events(rejected_job("hi", 1199, 1203, 1260, 1390, 188, 7)) == [(1391, "hi", 7)]


def test_replay_pauses_the_normal_ring_clock_for_a_high_ring_job():
    # the high-ring clock advances in 2103 to 2300 and the normal-ring clock also stands still in 2301
    high = rejected_job("hi", 2100, 2104, 2161, 2300, 1000, 8)
    assert late_events(rejected_job("lo", 2000, 2004, 2400, 2501, 300, 9) + high) == []
    assert late_events(rejected_job("lo", 2000, 2004, 2400, 2502, 300, 9) + high) == [(2503, "lo", 9)]
