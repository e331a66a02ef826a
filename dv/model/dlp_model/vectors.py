import argparse
import json
import sys
from pathlib import Path

import numpy as np

from . import codec, encoder, errlog, frontend
from .job import (OP_DECODE, OP_ENCODE, Descriptor, Faults, abort_queued_job, budget_cost, descriptor_ok, input_ranges,
                  job_record_mask, ncb64, output_range, run_job)
from .memory import ByteRanges, SparseMemory, beat_hex
from .tables import cycles_per_iteration

REPO = Path(__file__).resolve().parents[3]

REG_ID = 0x000
REG_OMS_OFFSET = (0x020, 0x024)
REG_MEM_LATENCY = 0x028
REG_CPI = (0x02C, 0x030)
REG_IRQ_STATUS = 0x040
RING_BLOCK = {"hi": 0x100, "lo": 0x140}
RING_BASE, RING_SIZE, RING_DB, RING_STATUS, RING_ABORT = 0x00, 0x04, 0x08, 0x1C, 0x18
RING_PROD, RING_FETCH, RING_DONE = 0x0C, 0x10, 0x14
RING_INDEX_MASK = 0x3FF
ID_VALUE = 0x444C5043


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


class Stimulus:
    """Payloads shared by jobs of one tb_id, and the random streams of one seed."""

    def __init__(self, seed):
        self.seed = seed
        self.payloads = {}

    def rng(self, stream, index):
        return np.random.default_rng([self.seed, stream, index])

    def payload(self, key, tbs):
        if key not in self.payloads:
            self.payloads[key] = self.rng(1, len(self.payloads)).integers(0, 2, tbs).astype(np.uint8)
        if self.payloads[key].size != tbs:
            raise ValueError(f"tb_id {key} is used with two transport block sizes")
        return self.payloads[key]


def job_descriptor(job):
    """Descriptor fields of a scenario job, derived the way L1 software would.

    An encode ("op": "enc") takes the decode fields, with "src" for the transport block
    ("llr" is read when "src" is absent) and "out" for the bit stream. Its transport block
    is the payload of its tb_id, placed at src unless src overlaps the output area of an
    earlier job, whose written bytes it then reads. "fence": 1 sets the fence bit.

    A decode with "llr_from": {"job": <index>, "magnitude": <m>} takes its LLRs from the
    output stream of the encode at that scenario index, +m for bit 0 and -m for bit 1
    (m from 1 to 127, default 64), and the model places them in the initial memory.
    """
    bg, tbs, qm = job["bg"], job["tbs"], job.get("qm", 2)
    if "c" in job and "kp" in job:
        c, kp, z = job["c"], job["kp"], job["z"]
    else:
        seg = codec.segment_params(tbs, bg, job.get("z"))
        c, kp, z = seg.c, seg.kp, seg.z
    ncb = job.get("ncb", 0)
    ncb = 0 if ncb in ("full", None) else number(ncb)
    if "e0" in job:
        e0, e0_count, e1 = job["e0"], job["e0_count"], job["e1"]
    elif "e" in job:
        e0, e0_count, e1 = job["e"], c, job["e"]
    else:
        e0, e0_count, e1 = codec.split_e(job["g"], c, qm)
    opcode = {"dec": OP_DECODE, "enc": OP_ENCODE}[job.get("op", "dec")]
    return Descriptor(
        opcode=opcode, tag=job.get("tag", 0), bg=bg, rv=job.get("rv", 0), qm=qm,
        harq_combine=job.get("harq_combine", 0), harq_write=job.get("harq_write", 0), fence=job.get("fence", 0),
        z=z, max_it=job.get("max_it", 8), c=c, tbs=tbs, kp=kp, ncb=ncb, e0=e0, e0_count=e0_count, e1=e1,
        budget=job["budget"] if isinstance(job.get("budget"), int) else 0, src_addr=number(job.get("src", job.get("llr", 0))), harq_in_addr=number(job.get("harq_in", 0)),
        harq_out_addr=number(job.get("harq_out", 0)), out_addr=number(job.get("out", 0)),
        status_addr=number(job.get("status", 0)))


def place_stimulus(d, job, index, stimulus, mem, chained=False):
    """LLRs and HARQ initial contents of a decode, or the transport block of an encode, in the initial image.

    An encode whose source overlaps the output of an earlier job reads that output, so
    no transport block is placed for it. A decode with llr_from gets its LLRs later.
    """
    payload = stimulus.payload(job.get("tb_id", f"job{index}"), d.tbs)
    if d.opcode == OP_ENCODE:
        if not chained:
            mem.write(d.src_addr, codec.pack_bits(payload))
        return
    if "llr_from" in job:
        return place_harq(d, job, index, stimulus, mem)
    seg = codec.Segmentation(d.tbs, d.bg, d.c * (d.kp - d.l_cb), d.c, d.l_cb, d.kp, d.z)
    tb = codec.attach_tb_crc(payload)
    if tb.size != seg.b:
        raise ValueError(f"job {index}: TB with CRC has {tb.size} bits, code blocks carry {seg.b}")
    blocks = codec.code_blocks(tb, seg)
    noise = stimulus.rng(2, index)
    for r in range(d.c):
        e = d.e_of(r)
        word = codec.ldpc_encode(blocks[r], d.bg, d.z)
        llrs = codec.channel_llrs(codec.rate_match(word, seg, d.ncb, d.rv, d.qm, e), job.get("snr_db"), d.qm, noise)
        mem.write(d.llr_start(r), (llrs & 0xFF).astype(np.uint8).tobytes())
    place_harq(d, job, index, stimulus, mem)


def place_harq(d, job, index, stimulus, mem):
    init = job.get("harq_init", "keep")
    if d.harq_combine and init != "keep":
        ncb = d.ncb_full
        fill = stimulus.rng(3, index)
        for r in range(d.c):
            if init == "random":
                data = fill.integers(-127, 128, ncb)
            elif init == "zero":
                data = np.zeros(ncb, dtype=np.int64)
            else:
                raise ValueError(f"harq_init {init} is not known")
            mem.write(d.harq_in_addr + r * ncb64(ncb), (data & 0xFF).astype(np.uint8).tobytes())


class Ordering:
    """Order between jobs that share memory, and the bytes the model cannot predict.

    The model runs the jobs in scenario order. Where the specification leaves the order
    of an encode and another job free (jobs of different rings, or of one ring without
    fence on the later job), the bytes concerned are not compared. Two decodes keep the
    rule that the later one in scenario order holds.
    """

    def __init__(self):
        self.planned = []
        self.written = []
        self.touched = ByteRanges()
        self.doubt = SparseMemory()
        self.outputs = {}
        self.source_unknown = False

    def plan(self, d):
        """Notes the output area of a checked descriptor and tells whether an encode reads an earlier one."""
        start, end = input_ranges(d)[0]
        chained = d.opcode == OP_ENCODE and any(lo < end and start < hi for lo, hi in self.planned)
        self.planned.append(output_range(d))
        return chained

    def before(self, index, job, ring, d, initial, image):
        self.source_unknown = False
        if not descriptor_ok(d):
            return
        if "llr_from" in job:
            self.place_llrs(index, job, d, initial, image)
        if d.opcode == OP_ENCODE:
            start, end = input_ranges(d)[0]
            unordered = any(lo < end and start < hi and not (other == ring and d.fence)
                            for _, other, _, lo, hi, _ in self.written)
            self.source_unknown = unordered or any(self.doubt.read(start, end - start))

    def place_llrs(self, index, job, d, initial, image):
        # the decode's LLR area must be untouched by earlier jobs, so placing it now equals placing it at start
        source = job["llr_from"]
        ref, magnitude = number(source["job"]), number(source.get("magnitude", 64))
        if ref not in self.outputs:
            raise ValueError(f"job {index}: llr_from names job {ref}, which is not an earlier encode with output")
        if not 1 <= magnitude <= 127:
            raise ValueError(f"job {index}: llr_from magnitude {magnitude} is not in 1 to 127")
        data, known = self.outputs[ref]
        if not np.all(known == 0xFF):
            raise ValueError(f"job {index}: the output of job {ref} is not fully predicted")
        llrs = encoder.stream_llrs(data, d.g, magnitude)
        if self.touched.overlaps(d.src_addr, d.src_addr + len(llrs)):
            raise ValueError(f"job {index}: the LLR area overlaps bytes an earlier job reads, writes or compares")
        initial.write(d.src_addr, llrs)
        image.write(d.src_addr, llrs)

    def adjust(self, ring, d, write, write_mask, mask, writable):
        if write.kind == "guard":
            earlier = np.array([writable.covers(write.addr + i) for i in range(len(write.data))], dtype=bool)
            old = np.frombuffer(mask.read(write.addr, len(write.data)), dtype=np.uint8)
            return np.where(earlier, old, write_mask).astype(np.uint8)
        encode = d.opcode == OP_ENCODE
        if encode and write.kind == "output" and self.source_unknown:
            write_mask = np.zeros_like(write_mask)
        if write.writable:
            write_mask = write_mask.copy()
            for _, other, other_encode, lo, hi, kind in self.written:
                # a slot is refilled only after the completion index has passed it
                ordered = other == ring and (other_encode == encode or d.fence
                                             or kind == write.kind == "job_record")
                if (encode or other_encode) and not ordered:
                    first, last = max(lo, write.addr), min(hi, write.addr + len(write.data))
                    if first < last:
                        write_mask[first - write.addr:last - write.addr] = 0
        return write_mask

    def note(self, index, ring, d, write, write_mask):
        encode = d.opcode == OP_ENCODE
        self.touched.add(write.addr, len(write.data))
        if write.writable:
            self.written.append((index, ring, encode, write.addr, write.addr + len(write.data), write.kind))
            self.doubt.write(write.addr, (~write_mask & 0xFF).astype(np.uint8).tobytes())
        if encode and write.kind == "output":
            self.outputs[index] = (write.data, write_mask)

    def note_inputs(self, d):
        if descriptor_ok(d):
            for start, end in input_ranges(d):
                self.touched.add(start, end - start)


def job_outcome(index, d, slot_addr, result, faults, queued_hits, running_hits):
    """How a job ends, as far as the error log is concerned."""
    if index in queued_hits or index in running_hits:
        if not descriptor_ok(d) or (index in running_hits and result.cap is None):
            raise ValueError(f"job {index}: an aborted job must pass the descriptor check, and a running one the "
                             "budget check")
        return "aborted_queued" if index in queued_hits else "aborted_running"
    if faults.read_fails(slot_addr, 64):
        return "fetch_error"
    if result.record.desc_error:
        return "rejected"
    return "budget" if result.cap is None else "run"


def error_log(scenario, apb, notes, views, faults, mem_latency):
    """errlog.txt of the scenario and the interrupt status before each command of apb.txt.

    The model walks the commands as the testbench plays them: the prologue (unless a
    reset in mid-traffic discards what it logged), apb.txt, then the epilogue.
    """
    tb = scenario.get("tb", {})
    prologue = [] if "reset_at" in tb else scenario.get("apb_prologue", [])
    pending = {ring: [v for v in views if v.ring == ring] for ring in ("hi", "lo")}
    commands = [(line, None) for line in prologue]
    for index, line in enumerate(apb):
        note = notes.get(index)
        if note and "doorbell" in note:
            ring, count = note["doorbell"]
            rung, pending[ring] = pending[ring][:count], pending[ring][count:]
            for view in rung:
                view.doorbell_cmd = len(commands)
            note = {"doorbell": (ring, rung)}
        commands.append((line, note))
    commands += [(line, None) for line in scenario.get("apb_epilogue", [])]
    # a write response can come later than MEM_LATENCY only with these memory knobs
    lat_max = number(tb.get("lat_max", max(mem_latency - 8, 1)))
    slow = (scenario.get("slow_memory", False) or lat_max > mem_latency
            or any(tb.get(knob) for knob in ("late_steer", "edge_steer", "hold_b_until", "resp_batch")))
    timing = {"lat_min": number(tb.get("lat_min", mem_latency // 2)), "mem_latency": mem_latency, "slow": slow}
    merge = scenario.get("errlog_merge")
    items, overflow, status, min_lost = errlog.predict(commands, views, faults, timing, merge,
                                                       scenario.get("errlog_contest", False))
    lines = [item.line() for item in items] + [f"OVERFLOW {overflow}"]
    lines += [f"REPLACEABLE {item.ident}" for item in items if item.replaceable]
    if merge:
        lines.append(f"GROUP 1 {min_lost}")
    return lines, status[len(prologue):]


def build(scenario, seed):
    mem_latency = number(scenario.get("mem_latency", 200))
    offsets = tuple(scenario.get("oms_offset", [2, 2]))
    rings = {name: {"base": number(ring["base"]), "size": number(ring["size"])}
             for name, ring in scenario.get("rings", {}).items()}
    cpi = {1: cycles_per_iteration(1), 2: cycles_per_iteration(2)}
    stimulus = Stimulus(seed)
    initial = SparseMemory()

    # descriptors in ring order from slot 0. A ring with refills reuses each slot once the completion
    # index has passed it, and the program writes the later descriptors just before their doorbell.
    order = Ordering()
    entries = []
    ring_count = {name: 0 for name in rings}
    refills = {ring for ring in rings if any(job["ring"] == ring and "after_done" in job for job in scenario["jobs"])}
    for index, job in enumerate(scenario["jobs"]):
        ring = job["ring"]
        position = ring_count[ring]
        size = rings[ring]["size"]
        if ring not in refills and position >= size - 1:
            raise ValueError(f"ring {ring} holds fewer slots than jobs plus one")
        if position >= job.get("after_done", 0) + size:
            raise ValueError(f"job {index}: slot {position % size} of ring {ring} is still in use at its doorbell")
        slot = position % size
        ring_count[ring] += 1
        d = job_descriptor(job)
        budget = job.get("budget", 0)
        if isinstance(budget, dict):
            # budget relative to the static cost, so edge tests follow the schedule
            cost = budget_cost(d, budget.get("cost", 0), ring == "hi", mem_latency, cpi[d.bg])
            d.budget = cost + budget.get("plus", 0)
        else:
            d.budget = number(budget)
        slot_addr = rings[ring]["base"] + 64 * slot
        if "after_done" not in job:
            initial.write(slot_addr, d.pack())
        if descriptor_ok(d):
            place_stimulus(d, job, index, stimulus, initial, order.plan(d))
        entries.append((index, job, ring, slot_addr, d))
    position_of = {}
    for index, _, ring, _, _ in entries:
        position_of[index] = sum(1 for other, _, other_ring, _, _ in entries if other_ring == ring and other < index)

    # doorbell groups: jobs of one ring with the same doorbell_at and after_done share one doorbell
    groups, group_of = [], {}
    for ring in rings:
        last, rung = None, 0
        for index, job, job_ring, slot_addr, d in entries:
            if job_ring != ring:
                continue
            at, after = job.get("doorbell_at", 0), job.get("after_done")
            if last is not None and at < last["at"]:
                raise ValueError(f"doorbells of ring {ring} go back in time")
            if last is None or (last["at"], last["after"]) != (at, after):
                if after is not None and after > rung:
                    raise ValueError(f"job {index}: after_done {after} waits for jobs of ring {ring} not yet rung")
                last = {"at": at, "ring": ring, "after": after, "jobs": [], "rung_before": rung}
                groups.append(last)
            last["jobs"].append((index, slot_addr, d))
            group_of[index] = last
            rung += 1

    # an abort anchored to a job is written right after that job's doorbell, record_offset cycles from
    # where the reference job's record came after its own doorbell
    aborts = scenario.get("aborts", [])
    anchored = [a for a in aborts if "job" in a]
    for a in anchored:
        target, reference = a["job"], a["reference"]
        if entries[target][2] != a["ring"] or entries[reference][2] != a["ring"] or reference >= target:
            raise ValueError(f"abort of tag {a['tag']}: its job and reference must be earlier jobs of ring {a['ring']}")

    def group_lines(group):
        ring, block, size = group["ring"], RING_BLOCK[group["ring"]], rings[group["ring"]]["size"]
        count = len(group["jobs"])
        lines = []
        if group["after"] is not None:
            lines.append((f"WAITPEND {ring} {group['rung_before'] - group['after']}", None))
            if scenario.get("refill_drains_log", False):
                lines.append(("ERRLOG", None))
            lines += [(f"MEM {slot_addr:08X} {beat_hex(d.pack())}", None) for _, slot_addr, d in group["jobs"]]
        lines.append((f"W {block + RING_DB:03X} {count:08X}", {"doorbell": (ring, count)}))
        if ring in refills:
            prod = (group["rung_before"] + count) % size
            lines.append((f"R {block + RING_PROD:03X} {prod:08X} {RING_INDEX_MASK:08X}", None))
        for a in anchored:
            if group_of[a["job"]] is group:
                lines.append((f"ABORTREC {ring} {a['tag']:02X} {a['record_offset']} {position_of[a['reference']]} "
                              f"{position_of[a['job']]}", {"abort": a}))
        return lines

    # doorbells and aborts in time order, doorbells first within a cycle
    timeline = [(group["at"], 0, group_lines(group)) for group in groups]
    timeline += [(a["at"], 1, [(f"W {RING_BLOCK[a['ring']] + RING_ABORT:03X} {a['tag']:08X}", {"abort": a})])
                 for a in aborts if "job" not in a]
    timeline += [(item["at"], 2, [(line, None) for line in item["cmds"]]) for item in scenario.get("apb_at", [])]
    timeline.sort(key=lambda item: (item[0], item[1]))

    # an abort with a stated outcome claims exactly the job named below, or none
    def abort_candidate(index, job, ring):
        for a in aborts:
            if "expect" in a or a["ring"] != ring or a["tag"] != job.get("tag", 0):
                continue
            if "job" in a:
                group = group_of[a["job"]]
                if position_of[index] < group["rung_before"] + len(group["jobs"]):
                    return True
            elif job.get("doorbell_at", 0) <= a["at"]:
                return True
        return False

    # an abort marked queued or running claims the oldest matching job it finds unclaimed, which has
    # certainly not started, or is certainly running with its record not yet issued
    queued_hits, running_hits = set(), set()
    for a in aborts:
        if a.get("expect") in ("queued", "running"):
            hits = [index for index, job, ring, _, _ in entries if ring == a["ring"]
                    and index not in queued_hits | running_hits
                    and job.get("tag", 0) == a["tag"] and job.get("doorbell_at", 0) <= a["at"]]
            if not hits:
                raise ValueError(f"{a['expect']} abort of tag {a['tag']} matches no job")
            (queued_hits if a["expect"] == "queued" else running_hits).add(hits[0])

    # run the jobs in scenario order, which is ring order within each ring
    faults = Faults(
        [(number(f["start"]), number(f["end"])) for f in scenario.get("slverr", []) if f["channel"] == "read"],
        [(number(f["start"]), number(f["end"])) for f in scenario.get("slverr", []) if f["channel"] == "write"])
    image = initial.copy()
    expected = SparseMemory()
    mask = SparseMemory()
    writable = ByteRanges()
    job_lines, summaries = [], []
    rejected = []
    views, positions = [], {ring: 0 for ring in rings}
    normal_writes, all_writes, candidates = [], [], []
    overrun = set() if not scenario.get("slow_memory", False) else {"budget_overrun"}
    for index, job, ring, slot_addr, d in entries:
        order.before(index, job, ring, d, initial, image)
        if index in queued_hits:
            result = abort_queued_job(d, slot_addr, ring == "hi", image, mem_latency, cpi.get(d.bg, 0))
            uncertain = True
        else:
            # a job rung after an OMS_OFFSET write names the offsets it was dispatched with
            job_offsets = tuple(job.get("oms_offset", offsets))
            result = run_job(d, slot_addr, ring == "hi", image, job_offsets, mem_latency, cpi.get(d.bg, 0), faults)
            uncertain = abort_candidate(index, job, ring)
        if index in running_hits:
            result.record.aborted, result.record.tb_crc_pass = 1, 0
            for write in result.writes:
                if write.kind == "job_record":
                    write.data = result.record.pack()
        views.append(errlog.JobView(index, ring, positions[ring], slot_addr, d, job_outcome(
            index, d, slot_addr, result, faults, queued_hits, running_hits), 0, uncertain and index not in queued_hits,
            rings[ring]["base"]))
        position = positions[ring]
        positions[ring] += 1
        candidate = uncertain and index not in queued_hits and index not in running_hits
        if candidate:
            candidates.append(f"J {ring} {position}")
        if result.record.desc_error:
            rejected.append((ring, d.tag))
        for write in result.writes:
            if write.writable:
                writable.add(write.addr, len(write.data))
                all_writes.append((index, write.addr, write.addr + len(write.data)))
            expected.write(write.addr, write.data)
            write_mask = np.frombuffer(write.mask, dtype=np.uint8)
            if candidate:
                normal = write_mask
                if write.kind == "job_record":
                    normal = normal & np.frombuffer(job_record_mask(overrun), dtype=np.uint8)
                normal = order.adjust(ring, d, write, normal, mask, writable)
                normal_writes.append((index, ring, position, write.addr, write.data, normal))
            if write.kind == "job_record" and index in queued_hits:
                write_mask = write_mask & np.frombuffer(job_record_mask(overrun), dtype=np.uint8)
            elif write.kind == "job_record":
                # an abort before a failing read leaves axi_error clear, since the job then never issues it
                candidate_bits = {"tb_crc_pass", "aborted", "budget_hit", "cap", "axi_error"}
                unknown = overrun | (candidate_bits if uncertain else set())
                if index in running_hits:
                    unknown = overrun | {"budget_hit"}
                write_mask = write_mask & np.frombuffer(job_record_mask(unknown), dtype=np.uint8)
            elif uncertain or index in running_hits:
                write_mask = np.zeros_like(write_mask)
            write_mask = order.adjust(ring, d, write, write_mask, mask, writable)
            order.note(index, ring, d, write, write_mask)
            mask.write(write.addr, write_mask.tobytes())
        order.note_inputs(d)
        cap = result.cap if result.cap is not None else 0
        # the last field is 1 when the job runs no code block
        no_blocks = 0 if result.cbs or result.encoded else 1
        job_lines.append(f"{ring} {slot_addr:08X} {d.tag} {d.budget} {d.c} {cap} {0 if uncertain else 1} {no_blocks}")
        summary = {"index": index, "ring": ring, "slot": f"0x{slot_addr:08X}", "abort_candidate": uncertain,
                   "descriptor": {k: v for k, v in vars(d).items()}}
        if "llr_from" in job:
            summary["llr_from"] = job["llr_from"]
        summary.update(result.summary())
        summaries.append(summary)

    apb = [f"R {REG_ID:03X} {ID_VALUE:08X} FFFFFFFF",
           f"R {REG_CPI[0]:03X} {cpi[1]:08X} 0000FFFF",
           f"R {REG_CPI[1]:03X} {cpi[2]:08X} 0000FFFF",
           f"W {REG_OMS_OFFSET[0]:03X} {offsets[0]:08X}",
           f"W {REG_OMS_OFFSET[1]:03X} {offsets[1]:08X}",
           f"W {REG_MEM_LATENCY:03X} {mem_latency:08X}"]
    for ring, cfg in rings.items():
        apb.append(f"W {RING_BLOCK[ring] + RING_BASE:03X} {cfg['base']:08X}")
        apb.append(f"W {RING_BLOCK[ring] + RING_SIZE:03X} {cfg['size']:08X}")
    current = None
    notes = {}
    for at, _, lines in timeline:
        if at != current:
            apb.append(f"AT {at}")
            current = at
        for line, note in lines:
            notes[len(apb)] = note
            apb.append(line)
    # a ring that wraps is waited on by its pending count, since its completion index repeats
    for ring in rings:
        if not ring_count[ring]:
            continue
        block = RING_BLOCK[ring]
        if ring in refills:
            index = ring_count[ring] % rings[ring]["size"]
            apb.append(f"WAITPEND {ring} 0")
            apb.append(f"R {block + RING_DONE:03X} {index:08X} {RING_INDEX_MASK:08X}")
            apb.append(f"R {block + RING_FETCH:03X} {index:08X} {RING_INDEX_MASK:08X}")
        else:
            apb.append(f"WAITDONE {ring} {ring_count[ring]}")
        apb.append(f"R {block + RING_STATUS:03X} 00000000 000107FF")
        span = scenario.get("abort_span", {}).get(ring)
        if span:
            apb.append(f"ABORTSPAN {ring} {span[0]} {span[1]}")

    # interrupt status as far as the run decides it; the testbench reads the error log at the end
    status_line = len(apb)
    apb.append(f"R {REG_IRQ_STATUS:03X} 00000000 00000000")
    apb.append("END")
    errlog_lines, status = error_log(scenario, apb, notes, views, faults, mem_latency)
    irq_value, irq_mask = status[status_line]
    apb[status_line] = f"R {REG_IRQ_STATUS:03X} {irq_value:08X} {irq_mask:08X}"

    # what a candidate left unaborted must show, less the bytes any other job writes
    unaborted = list(candidates)
    for index, ring, position, addr, data, normal in normal_writes:
        normal = normal.copy()
        end = addr + len(data)
        for other, low, high in all_writes:
            if other != index and low < end and addr < high:
                normal[max(low, addr) - addr:min(high, end) - addr] = 0
        for beat in range(addr // 64 * 64, end, 64):
            beat_data, beat_mask = bytearray(64), bytearray(64)
            for byte in range(max(beat, addr), min(beat + 64, end)):
                beat_data[byte - beat] = data[byte - addr]
                beat_mask[byte - beat] = normal[byte - addr]
            if any(beat_mask):
                unaborted.append(f"B {ring} {position} {beat:08X} {beat_hex(beat_data)} {beat_hex(beat_mask)}")

    files = {
        "mem.hex": [f"{addr:08X} {beat_hex(beat)}" for addr, beat in sorted(initial.beats.items()) if any(beat)],
        "expect.hex": [f"{addr:08X} {beat_hex(expected.beats[addr])} {beat_hex(mask.beats[addr])}"
                       for addr in sorted(mask.beats) if any(mask.beats[addr])],
        "apb.txt": apb,
        "jobs.txt": job_lines,
        "errlog.txt": errlog_lines,
        "unaborted.txt": unaborted,
        "writable.txt": [f"{start:08X} {end:08X}" for start, end in writable.merged()],
    }
    meta = {"test": scenario.get("name"), "seed": seed, "mem_latency": mem_latency, "oms_offset": list(offsets),
            "cpi": {"bg1": cpi[1], "bg2": cpi[2]}, "jobs": summaries}
    return files, meta


def write(files, meta, out):
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    for name, lines in files.items():
        (out / name).write_text("".join(line + "\n" for line in lines))
    (out / "meta.json").write_text(json.dumps(meta, indent=1, default=int) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dlp_model.vectors")
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cases", default=str(REPO / "dv" / "tests" / "cases"))
    args = parser.parse_args(argv)
    path = Path(args.cases) / f"{args.test}.json"
    scenario = json.loads(path.read_text())
    files, meta = build(scenario, args.seed)
    write(files, meta, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
