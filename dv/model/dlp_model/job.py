import struct
from dataclasses import dataclass, field, fields

import numpy as np

from . import crc, encoder, frontend
from .decoder import decode_cb
from .tables import legal_z

OP_DECODE = 0x01
OP_ENCODE = 0x02

DESC_OVH = 24
FE_OVH = 32
SWAP_OVH = 32
TAIL_OVH = 48
INT_OVH = 256
STAGE_BEATS = 128

ENC_PAR_OVH = 64
ENC_CB_OVH = 64
ENC_PRE_OVH = 16
ENC_NNZ = {1: 316, 2: 197}

PACK_Z_MAX = 192

# (word, low bit, width) of every descriptor field, with bg stored as 0 for BG1
DESC_LAYOUT = {
    "opcode": (0, 0, 8), "tag": (0, 8, 8), "bg_bit": (0, 16, 1), "rv": (0, 17, 2), "qm": (0, 19, 4),
    "harq_combine": (0, 23, 1), "harq_write": (0, 24, 1), "fence": (0, 25, 1), "done": (0, 31, 1),
    "z": (1, 0, 9), "max_it": (1, 16, 5), "c": (1, 24, 8),
    "tbs": (2, 0, 21), "kp": (3, 0, 14), "ncb": (3, 16, 15),
    "e0": (4, 0, 24), "e0_count": (4, 24, 8), "e1": (5, 0, 24), "budget": (6, 0, 32),
    "src_addr": (8, 0, 32), "harq_in_addr": (9, 0, 32), "harq_out_addr": (10, 0, 32),
    "out_addr": (11, 0, 32), "status_addr": (12, 0, 32),
}


@dataclass
class Descriptor:
    opcode: int = OP_DECODE
    tag: int = 0
    bg: int = 1
    rv: int = 0
    qm: int = 2
    harq_combine: int = 0
    harq_write: int = 0
    fence: int = 0
    done: int = 0
    z: int = 2
    max_it: int = 8
    c: int = 1
    tbs: int = 0
    kp: int = 0
    ncb: int = 0
    e0: int = 0
    e0_count: int = 0
    e1: int = 0
    budget: int = 0
    src_addr: int = 0
    harq_in_addr: int = 0
    harq_out_addr: int = 0
    out_addr: int = 0
    status_addr: int = 0

    def pack(self):
        words = [0] * 16
        for name, (word, low, width) in DESC_LAYOUT.items():
            value = self.bg - 1 if name == "bg_bit" else getattr(self, name)
            if value < 0 or value >> width:
                raise ValueError(f"descriptor field {name} = {value} does not fit {width} bits")
            words[word] |= value << low
        return struct.pack("<16I", *words)

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<16I", bytes(data))
        values = {}
        for name, (word, low, width) in DESC_LAYOUT.items():
            value = (words[word] >> low) & ((1 << width) - 1)
            if name == "bg_bit":
                values["bg"] = value + 1
            else:
                values[name] = value
        return cls(**values)

    @property
    def ncb_full(self):
        return frontend.resolve_ncb(self.bg, self.z, self.ncb)

    @property
    def l_cb(self):
        return crc.cb_crc_length(self.c)

    def e_of(self, r):
        return self.e0 if r < self.e0_count else self.e1

    def llr_start(self, r):
        return self.src_addr + sum(self.e_of(i) for i in range(r))

    @property
    def g(self):
        return sum(self.e_of(r) for r in range(self.c))


def ceil64(x):
    return (x + 63) // 64


def ncb64(ncb):
    return ceil64(ncb) * 64


def descriptor_ok(d):
    if d.opcode not in (OP_DECODE, OP_ENCODE):
        return False
    decode = d.opcode == OP_DECODE
    if not legal_z(d.z) or d.qm not in (1, 2, 4, 6, 8) or d.c < 1:
        return False
    if decode and not 1 <= d.max_it <= 31:
        return False
    if d.tbs == 0 or d.tbs % 8:
        return False
    if d.c == 1:
        if d.kp != d.tbs + crc.tb_crc_length(d.tbs):
            return False
    elif d.tbs <= 3824 or d.c * (d.kp - 24) != d.tbs + 24 or (d.kp - 24) % 8:
        return False
    k = frontend.sys_cols(d.bg) * d.z
    if d.kp > k or d.kp <= 2 * d.z:
        return False
    if d.ncb != 0 and not k - 2 * d.z <= d.ncb <= frontend.full_n(d.bg, d.z):
        return False
    if d.e0_count > d.c:
        return False
    if d.e0_count > 0 and (d.e0 == 0 or d.e0 % d.qm):
        return False
    if d.e0_count < d.c and (d.e1 == 0 or d.e1 % d.qm):
        return False
    if not decode:
        return True
    if d.harq_combine and d.harq_in_addr % 64:
        return False
    if d.harq_write and d.harq_out_addr % 64:
        return False
    return d.status_addr % 4 == 0


def e_max_of(d):
    e_used = ([d.e0] if d.e0_count > 0 else []) + ([d.e1] if d.e0_count < d.c else [])
    return max(e_used)


def repetition_passes(d):
    """W = ceil(E_max / (Ncb - F)), the passes over the circular buffer.

    When K' <= 2Z the span Ncb - F can be zero or negative; it is then taken as 1.
    """
    span = max(d.ncb_full - (frontend.sys_cols(d.bg) * d.z - d.kp), 1)
    return -(-e_max_of(d) // span)


def job_cost(d, n, high, mem_latency, cpi):
    """Cycle cost of a decode job at cap n (interface specification, static cap)."""
    lat = mem_latency
    n_col = frontend.cols(d.bg)
    k_sys = frontend.sys_cols(d.bg)
    ncb = d.ncb_full
    e_max = e_max_of(d)

    harq_read = lat + ceil64(ncb) if d.harq_combine else 0
    passes = repetition_passes(d)

    # an encode of the same ring takes up to one beat in four beside the front end
    read_beats = (ceil64(ncb) if d.harq_combine else 0) + ceil64(e_max)
    # beats read ahead into the normal-ring staging buffer can take R-channel cycles from a code block
    stage = 0 if high else STAGE_BEATS
    t_fe1 = (harq_read + lat + ceil64(e_max) + 1 + 2 * passes + 2 * d.qm + ceil64((n_col - 2) * d.z)
             + n_col + FE_OVH + read_beats // 4 + stage)
    harq_write = lat + ceil64(ncb) + ceil64(ncb) // 4
    t_fe2 = t_fe1 + (harq_write if d.harq_combine and d.harq_write else 0)
    t_swap = k_sys + SWAP_OVH
    t_tail = k_sys + d.kp // 512 + 2 + 2 * lat + TAIL_OVH
    t_0 = lat + DESC_OVH + INT_OVH + t_fe1 + t_tail
    x = t_swap + n * cpi
    y = x + t_fe2 if high else max(x, t_fe2)
    return t_0 + x + (d.c - 1) * y + pack_cost(d, high)


def packable(d, high):
    return not high and d.opcode == OP_DECODE and d.c == 1 and d.z <= PACK_Z_MAX


def pack_cost(d, high):
    """T_pack of a job that can join a pack, charged whatever PACK_CTRL holds."""
    if not packable(d, high):
        return 0
    n_col = frontend.cols(d.bg)
    return ceil64((n_col - 2) * d.z) + n_col


def encode_cost(d, high, mem_latency):
    """Static cycle cost of an encode job (interface specification, encode budget)."""
    n_col = frontend.cols(d.bg)
    intake = 2 * ceil64(frontend.sys_cols(d.bg) * d.z)
    parity = ENC_NNZ[d.bg] + ENC_PAR_OVH
    copy = n_col - 2
    output = ceil64(e_max_of(d)) + 2 * d.qm
    single = intake + parity + copy + output + ENC_CB_OVH
    per_cb = single if high else max(intake + parity, copy + output) + ENC_CB_OVH
    return 4 * mem_latency + DESC_OVH + INT_OVH + TAIL_OVH + ENC_PRE_OVH + single + (d.c - 1) * per_cb


def budget_cost(d, n, high, mem_latency, cpi):
    """The static cost a budget is checked against: the decode cost at cap n, or the encode cost."""
    if d.opcode == OP_ENCODE:
        return encode_cost(d, high, mem_latency)
    return job_cost(d, n, high, mem_latency, cpi)


def static_cap(d, high, mem_latency, cpi):
    """The job's iteration cap, or None when the budget does not cover cap 0."""
    if job_cost(d, 0, high, mem_latency, cpi) > d.budget:
        return None
    cap = 0
    while cap < d.max_it and job_cost(d, cap + 1, high, mem_latency, cpi) <= d.budget:
        cap += 1
    return cap


@dataclass
class CbRecord:
    crc_pass: int = 0
    crc_na: int = 0
    early_term: int = 0
    budget_hit: int = 0
    read_error: int = 0
    harq_suppressed: int = 0
    done: int = 1
    iterations: int = 0
    cap: int = 0

    def word(self):
        return (self.crc_pass | self.crc_na << 1 | self.early_term << 2 | self.budget_hit << 3
                | self.read_error << 4 | self.harq_suppressed << 5 | self.done << 6
                | self.iterations << 8 | self.cap << 16)

    @classmethod
    def from_word(cls, word):
        return cls(word & 1, word >> 1 & 1, word >> 2 & 1, word >> 3 & 1, word >> 4 & 1, word >> 5 & 1,
                   word >> 6 & 1, word >> 8 & 0x1F, word >> 16 & 0x1F)


@dataclass
class JobRecord:
    opcode: int = OP_DECODE
    tag: int = 0
    tb_crc_pass: int = 0
    axi_error: int = 0
    aborted: int = 0
    desc_error: int = 0
    budget_hit: int = 0
    budget_overrun: int = 0
    tb_crc_na: int = 0
    done: int = 1
    cycles: int = 0
    cap: int = 0

    def pack(self):
        word0 = (self.opcode | self.tag << 8 | self.tb_crc_pass << 16 | self.axi_error << 17 | self.aborted << 18
                 | self.desc_error << 19 | self.budget_hit << 20 | self.budget_overrun << 21 | self.tb_crc_na << 22
                 | self.done << 31)
        return struct.pack("<16I", word0, self.cycles, self.cap, *([0] * 13))

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<16I", bytes(data))
        w = words[0]
        return cls(w & 0xFF, w >> 8 & 0xFF, w >> 16 & 1, w >> 17 & 1, w >> 18 & 1, w >> 19 & 1, w >> 20 & 1,
                   w >> 21 & 1, w >> 22 & 1, w >> 31 & 1, words[1], words[2] & 0x1F)


JOB_RECORD_BITS = {"opcode": (0, 0xFF), "tag": (0, 0xFF00), "tb_crc_pass": (0, 1 << 16), "axi_error": (0, 1 << 17),
                   "aborted": (0, 1 << 18), "desc_error": (0, 1 << 19), "budget_hit": (0, 1 << 20),
                   "budget_overrun": (0, 1 << 21), "tb_crc_na": (0, 1 << 22), "cycles": (1, 0xFFFFFFFF),
                   "cap": (2, 0x1F)}
CB_RECORD_OUTCOME = ("crc_pass", "early_term", "budget_hit", "iterations")
CB_RECORD_BITS = {"crc_pass": 1, "early_term": 1 << 2, "budget_hit": 1 << 3, "iterations": 0x1F << 8}


def job_record_mask(unknown=()):
    """Byte mask of a job record, 1 for every compared bit. cycles is never compared."""
    words = [0xFFFFFFFF] * 16
    for name in set(unknown) | {"cycles"}:
        word, bits = JOB_RECORD_BITS[name]
        words[word] &= ~bits
    return struct.pack("<16I", *words)


def cb_record_mask(unknown=()):
    word = 0xFFFFFFFF
    for name in unknown:
        word &= ~CB_RECORD_BITS[name]
    return struct.pack("<I", word)


class Faults:
    """Address ranges that answer with an error response, as the memory model injects them.

    A read beat that overlaps a read range fails. A write burst that overlaps a write
    range fails and writes nothing. Bursts never leave their 512-byte block, so every
    byte of a write in a block that holds a failing beat is undefined.
    """

    def __init__(self, read=(), write=()):
        self.read = list(read)
        self.write = list(write)

    @staticmethod
    def _overlap(ranges, addr, length):
        start, end = addr // 64 * 64, ceil64(addr + length) * 64
        return any(lo < end and start < hi for lo, hi in ranges)

    def read_fails(self, addr, length):
        return self._overlap(self.read, addr, length)

    def write_fails(self, addr, length):
        return self._overlap(self.write, addr, length)

    def write_lost(self, addr, length):
        """Byte mask (True = lost or undefined) of a write of length bytes at addr."""
        lost = np.zeros(length, dtype=bool)
        for lo, hi in self.write:
            for block in range(lo // 512 * 512, hi, 512):
                first, last = max(block, addr), min(block + 512, addr + length)
                if first < last:
                    lost[first - addr:last - addr] = True
        return lost


@dataclass
class CbResult:
    record: CbRecord
    e: int
    k0: int
    hard: np.ndarray = field(repr=False)


@dataclass
class JobResult:
    record: JobRecord
    cap: object
    cbs: list
    writes: list
    encoded: list = field(default_factory=list)

    def summary(self):
        summary = {"cap": self.cap, "record": {f.name: getattr(self.record, f.name) for f in fields(self.record)},
                   "cbs": [{"iterations": cb.record.iterations, "early_term": cb.record.early_term,
                            "crc_pass": cb.record.crc_pass, "budget_hit": cb.record.budget_hit,
                            "read_error": cb.record.read_error, "e": cb.e, "k0": cb.k0}
                           for cb in self.cbs]}
        if self.encoded:
            summary["encoded"] = [{"e": block.e, "k0": block.k0, "start": block.start} for block in self.encoded]
        return summary


def reject_cycles_max(mem_latency):
    return 4 * mem_latency + 512


class Write:
    def __init__(self, addr, data, kind, mask=None, writable=True):
        self.addr = addr
        self.data = bytes(data)
        self.kind = kind
        self.mask = bytes(mask) if mask is not None else b"\xff" * len(self.data)
        self.writable = writable


def run_job(d, slot_addr, high, mem, offsets, mem_latency, cpi, faults=None):
    """Runs one descriptor against the memory image and applies its writes.

    Returns the records and the list of writes, each with its compare mask, in the
    order of the specification's memory layouts.
    """
    faults = faults or Faults()
    writes = []
    record = JobRecord(opcode=d.opcode, tag=d.tag, tb_crc_na=int(d.opcode == OP_ENCODE))
    unknown = set()

    def finish(cap, cbs, encoded=()):
        # a rejected job's record time is a memory round trip or so, which a small budget may not cover
        if cap is None and high and d.budget == 0:
            record.budget_overrun = 1
        elif cap is None and d.budget < reject_cycles_max(mem_latency):
            unknown.add("budget_overrun")
        if faults.write_fails(slot_addr, 64):
            writes.append(Write(slot_addr, record.pack(), "job_record", bytes(64)))
        else:
            writes.append(Write(slot_addr, record.pack(), "job_record", job_record_mask(unknown)))
            mem.write(slot_addr, record.pack())
        return JobResult(record, cap, cbs, writes, list(encoded))

    if faults.read_fails(slot_addr, 64):
        record = JobRecord(opcode=0, tag=0, axi_error=1)
        unknown.add("opcode")
        return finish(None, [])
    if not descriptor_ok(d):
        record.desc_error = 1
        return finish(None, [])
    if d.opcode == OP_ENCODE:
        if encode_cost(d, high, mem_latency) > d.budget:
            record.budget_hit = 1
            return finish(None, [])
        return finish(0, [], run_encode(d, mem, faults, record, unknown, writes))
    cap = static_cap(d, high, mem_latency, cpi)
    if cap is None:
        record.budget_hit = 1
        return finish(None, [])
    record.cap = cap

    z, bg = d.z, d.bg
    ncb = d.ncb_full
    offset = offsets[bg - 1]
    payload = d.kp - d.l_cb
    stream = np.zeros(d.c * payload, dtype=np.uint8)
    stream_known = np.ones(d.c * payload, dtype=bool)
    cbs = []
    cb_masks = []
    stopped = False
    for r in range(d.c):
        e = d.e_of(r)
        harq_in = d.harq_in_addr + r * ncb64(ncb)
        harq_out = d.harq_out_addr + r * ncb64(ncb)
        llrs = np.frombuffer(mem.read(d.llr_start(r), e), dtype=np.uint8)
        base = np.frombuffer(mem.read(harq_in, ncb), dtype=np.uint8) if d.harq_combine else None
        read_error = faults.read_fails(d.llr_start(r), e) or (d.harq_combine and faults.read_fails(harq_in, ncb))

        soft = frontend.recover(llrs, base, bg, z, d.kp, ncb, d.rv, d.qm, e)
        values, mask = frontend.finalize_entries(soft, bg, z, d.kp, ncb)
        result = decode_cb(frontend.app_load(values, mask, bg, z), bg, z, cap, d.max_it, offset)
        hard = result.hard.reshape(-1)[:d.kp]

        cb = CbRecord(iterations=result.iterations, early_term=int(result.early_term), cap=cap)
        cb.budget_hit = int(not result.early_term and result.iterations == cap and cap < d.max_it)
        if d.c > 1:
            cb.crc_pass = int(crc.check(hard, "24B"))
        else:
            cb.crc_na = 1
        cbs.append(CbResult(cb, e, frontend.k0(bg, z, ncb, d.rv), hard))
        stream[r * payload:(r + 1) * payload] = hard[:payload]

        # a job that saw an error starts no further code block, but the next one may already run
        if stopped:
            cb_masks.append(bytes(4))
            stream_known[r * payload:(r + 1) * payload] = False
            if d.harq_write:
                writes.append(Write(harq_out, frontend.harq_writeback(soft, bg, z, d.kp, ncb), "harq", bytes(ncb)))
            continue
        if read_error:
            cb.read_error = 1
            cb.harq_suppressed = d.harq_write
            cb_masks.append(cb_record_mask(CB_RECORD_OUTCOME))
            stream_known[r * payload:(r + 1) * payload] = False
            if d.harq_write:
                writes.append(Write(harq_out, mem.read(harq_out, ncb), "harq_unchanged", writable=False))
            unknown.add("budget_hit")
            record.axi_error = 1
            stopped = True
            continue
        cb_masks.append(cb_record_mask())

        if d.harq_write:
            stored = frontend.harq_writeback(soft, bg, z, d.kp, ncb)
            lost = faults.write_lost(harq_out, ncb)
            if faults.write_fails(harq_out, ncb):
                record.axi_error = 1
                stopped = True
            elif lost.any():
                unknown.update(("axi_error", "tb_crc_pass"))
            writes.append(Write(harq_out, stored, "harq", np.where(lost, 0, 0xFF).astype(np.uint8).tobytes()))
            mem.write(harq_out, stored)

        first_byte, last_byte = r * payload // 8, -(-(r + 1) * payload // 8)
        for addr, length in ((d.out_addr + first_byte, last_byte - first_byte), (d.status_addr + 4 * r, 4)):
            if faults.write_fails(addr, length):
                record.axi_error = 1
                stopped = True
            elif faults.write_lost(addr, length).any():
                unknown.update(("axi_error", "tb_crc_pass"))

    out = np.packbits(stream).tobytes()
    out_known = np.packbits(stream_known).tobytes()
    out_mask = np.frombuffer(out_known, dtype=np.uint8) & ~np.where(faults.write_lost(d.out_addr, len(out)), 0xFF, 0)
    writes.append(Write(d.out_addr, out, "output", out_mask.astype(np.uint8).tobytes()))
    mem.write(d.out_addr, out)

    status = b"".join(struct.pack("<I", cb.record.word()) for cb in cbs)
    status_mask = np.frombuffer(b"".join(cb_masks), dtype=np.uint8)
    status_mask = status_mask & ~np.where(faults.write_lost(d.status_addr, len(status)), 0xFF, 0)
    writes.append(Write(d.status_addr, status, "cb_records", status_mask.astype(np.uint8).tobytes()))
    mem.write(d.status_addr, status)

    record.budget_hit = int(any(cb.record.budget_hit for cb in cbs))
    record.tb_crc_pass = int(crc.check(stream, crc.tb_crc_name(d.tbs)) and not record.axi_error)
    return finish(cap, cbs)


def run_encode(d, mem, faults, record, unknown, writes):
    """Output stream of an encode job, and the untouched bytes of its first and last beat.

    Any error response leaves the whole stream undefined, and a write that only shares
    a 512-byte block with a failing beat leaves axi_error open, as for a decode.
    """
    tb_bytes = d.tbs // 8
    payload = encoder.read_transport_block(mem, d.src_addr, d.tbs)
    stream, encoded = encoder.encode_blocks(d, payload)
    out = encoder.stream_bytes(stream)

    if faults.read_fails(d.src_addr, tb_bytes) or faults.write_fails(d.out_addr, len(out)):
        record.axi_error = 1
    elif faults.write_lost(d.out_addr, len(out)).any():
        unknown.add("axi_error")
    known = not record.axi_error and "axi_error" not in unknown

    # bytes of the first and last beat outside the stream must keep their contents
    end = d.out_addr + len(out)
    for start, stop in ((d.out_addr // 64 * 64, d.out_addr), (end, ceil64(end) * 64)):
        if stop > start:
            writes.append(Write(start, mem.read(start, stop - start), "guard", writable=False))

    writes.append(Write(d.out_addr, out, "output", None if known else bytes(len(out))))
    mem.write(d.out_addr, out)
    return encoded


def input_ranges(d):
    """Byte ranges a job reads besides its descriptor, as (start, end)."""
    if d.opcode == OP_ENCODE:
        return [(d.src_addr, d.src_addr + d.tbs // 8)]
    ranges = [(d.src_addr, d.src_addr + d.g)]
    if d.harq_combine:
        ranges.append((d.harq_in_addr, d.harq_in_addr + d.c * ncb64(d.ncb_full)))
    return ranges


def output_range(d):
    """Bytes of the decoded transport block or of the encoded stream, as (start, end)."""
    bits = d.g if d.opcode == OP_ENCODE else d.c * (d.kp - d.l_cb)
    return d.out_addr, d.out_addr + -(-bits // 8)


def abort_queued_job(d, slot_addr, high, mem, mem_latency, cpi):
    """Record of a job aborted before it started: no data traffic, only the record."""
    record = JobRecord(opcode=d.opcode, tag=d.tag, aborted=1, tb_crc_na=int(d.opcode == OP_ENCODE))
    unknown = {"cap"}
    if not descriptor_ok(d) or budget_cost(d, 0, high, mem_latency, cpi) > d.budget:
        unknown.update(("desc_error", "budget_hit"))
    mem.write(slot_addr, record.pack())
    return JobResult(record, None, [], [Write(slot_addr, record.pack(), "job_record", job_record_mask(unknown))])
