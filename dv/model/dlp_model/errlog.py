"""Error-log entries and interrupt status of a scenario.

The model lists every entry the instance must log, with the predecessors the
specification fixes for it, and entries that depend on the run (late
completions, aborts without a stated outcome, merged events) as candidates that
the testbench resolves from the records it saw. A dropped abort can be logged
after the entries of events in the DROP_WINDOW cycles after its drop, so no
such entry is ordered behind it. Drops of one ring that no wait keeps apart are
also listed as replaceable, because a later drop of their source can replace one
the log has not taken yet. The scoreboard lets such an entry be missing, and the
replay of the run must then lose exactly that drop. The specification names the
address only for AXI errors. For the other codes the model expects the APB
offset of the access (codes 4 to 6), the descriptor slot (codes 8 and 9) and
zero (code 7).

replay() takes the port trace of a run instead and predicts every entry and the
aborted flag of every job cycle by cycle, by the rules of Error log timing and
Abort timing (python3 -m dlp_model.errlog <trace> --scoreboard <simulation log>).
"""

import re
from bisect import bisect_left
from collections import Counter
from dataclasses import dataclass, field

from .job import OP_ENCODE, ncb64, reject_cycles_max

LOG_DEPTH = 16

AXI_READ = 1
AXI_WRITE = 2
RECORD_WRITE = 3
RING_OVERFLOW = 4
RING_BUSY = 5
APB_UNMAPPED = 6
ABORT_DROPPED = 7
DESCRIPTOR = 8
LATE = 9

CHANNEL_NONE, CHANNEL_READ, CHANNEL_WRITE = 0, 1, 2

ARID_DESC = 0
ARID_LLR = {"lo": 1, "hi": 2}
ARID_HARQ = {"lo": 3, "hi": 4}
AWID_RECORD = 0
AWID_HARQ = {"lo": 1, "hi": 2}
AWID_OUT = {"lo": 3, "hi": 4}
ID_ENC = {"lo": 5, "hi": 6}

REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_ERR_STATUS = 0x048
REG_ERR_POP = 0x054
RING_BLOCK = {"hi": 0x100, "lo": 0x140}
RING_SIZE_MAX = 1024

# listed offsets and how a write to each behaves
GLOBAL_REGS = {0x000: "ro", 0x004: "ro", 0x008: "ro", 0x020: "rw", 0x024: "rw", 0x028: "rw", 0x02C: "ro",
               0x030: "ro", 0x034: "rw", 0x040: "w1c", 0x044: "rw", 0x048: "rw", 0x04C: "ro", 0x050: "ro", 0x054: "wo"}
RING_REGS = {0x00: "base", 0x04: "size", 0x08: "doorbell", 0x0C: "ro", 0x10: "ro", 0x14: "ro", 0x18: "abort",
             0x1C: "ro"}

# an APB transfer takes three cycles without a wait state and four with one
APB_CYCLES_MIN = 3
APB_CYCLES_MAX = 4
FOREVER = float("inf")

# cycles after a drop in which other events can still be logged ahead of its code 7 entry
DROP_WINDOW = 8

# cycles from the later of its take and the last arrival below its P to the drop of a held abort, at most
ABORT_DROP_DELAY = 4


@dataclass
class Item:
    kind: str
    code: int
    ring: str = ""
    channel: int = CHANNEL_NONE
    tag: int = 0
    axi_id: int = 0
    addr_lo: int = 0
    addr_hi: int = 0
    slot: int = 0
    budget: int = 0
    slots: tuple = ()
    group: int = 0
    must: bool = False
    quiet: bool = False
    after: set = field(default_factory=set)
    ident: int = 0
    possible_at: int = 0
    certain_at: object = None
    replaceable: bool = False

    def conditional(self):
        return self.kind != "E"

    def line(self):
        after = ",".join(str(a) for a in sorted(self.after)) or "-"
        ring = int(self.ring == "hi")
        addr = f"{self.addr_lo:08X} {self.addr_hi:08X}"
        if self.kind in ("E", "O"):
            return f"{self.kind} {self.ident} {after} {self.code} {ring} {self.channel} {self.tag} {self.axi_id} {addr}"
        if self.kind == "M":
            return (f"M {self.ident} {after} {self.code} {ring} {self.channel} {self.tag} {self.axi_id} {addr} "
                    f"{self.group} {int(self.must)}")
        if self.kind == "L":
            return f"L {self.ident} {after} {ring} {self.slot:08X} {self.tag} {self.budget} {addr}"
        slots = ",".join(str(s) for s in self.slots) or "-"
        return f"A {self.ident} {after} {ring} {self.tag} {slots} {addr}"


@dataclass
class JobView:
    """What the error log needs to know about one job of the scenario."""
    index: int
    ring: str
    position: int
    slot: int
    d: object
    outcome: str
    doorbell_cmd: int
    candidate: bool = False
    ring_base: int = 0


class Plan:
    def __init__(self):
        self.items = []

    def add(self, kind, code, after=(), **fields):
        after = {a.ident if isinstance(a, Item) else a for a in after}
        item = Item(kind, code, after=after, ident=len(self.items) + 1, **fields)
        self.items.append(item)
        return item

    def closed(self):
        """Every item's predecessors, transitively."""
        by_id = {item.ident: item for item in self.items}
        done = {}

        def walk(ident):
            if ident not in done:
                found = set()
                for before in by_id[ident].after:
                    found.add(before)
                    found |= walk(before)
                done[ident] = found
            return done[ident]

        for item in self.items:
            item.after = walk(item.ident)
        return self.items


def beats(addr, length):
    first = addr // 64 * 64
    return range(first, addr + length, 64)


def failing_bursts(addr, length, fails, what, area=None):
    """Address bounds of each burst that meets a failing beat, one per 512-byte block.

    A burst covers one block at most, so a failing beat at a block's start or at the
    first beat of the area it reads or writes pins the burst address exactly.
    """
    area = addr if area is None else area
    bad = [b for b in beats(addr, length) if fails(b, 64)]
    blocks = {}
    for b in bad:
        blocks.setdefault(b // 512, []).append(b)
    out = []
    for block, hits in sorted(blocks.items()):
        if len(hits) > 1:
            raise ValueError(f"{what}: {len(hits)} failing beats in the 512-byte block at {block * 512:08X}; "
                             "whether they share a burst is not specified")
        low = max(block * 512, area // 64 * 64)
        out.append((low, hits[0]))
    return out


def job_errors(plan, view, faults, fetch_after, slow, mem_latency):
    """Items of one job in three stages: fetch, data and completion.

    While every round trip stays within MEM_LATENCY a job that passes the budget
    check never completes late, and a job that completes at once is late only with
    a budget below a few round trips, so its late-completion candidate is quiet.
    """
    d, ring, slot = view.d, view.ring, view.slot
    fetch, data, done = [], [], []
    add = plan.add

    if view.outcome == "fetch_error":
        fetch.append(add("E", AXI_READ, fetch_after, ring=ring, channel=CHANNEL_READ, tag=0, axi_id=ARID_DESC,
                         addr_lo=slot, addr_hi=slot))
        if faults.write_fails(slot, 64):
            done.append(add("E", RECORD_WRITE, fetch, ring=ring, channel=CHANNEL_WRITE, tag=0,
                            axi_id=AWID_RECORD, addr_lo=slot, addr_hi=slot))
        return fetch, data, done

    if view.outcome == "rejected":
        fetch.append(add("E", DESCRIPTOR, fetch_after, ring=ring, tag=d.tag, addr_lo=slot, addr_hi=slot))
    elif view.outcome == "run":
        data = data_errors(plan, view, faults, fetch_after)
    elif view.outcome in ("aborted_queued", "aborted_running", "budget"):
        if touches(view, faults):
            raise ValueError(f"job {view.index}: error ranges meet a job whose data traffic is not known")

    after = list(fetch_after) + fetch + data
    if faults.write_fails(slot, 64):
        done.append(add("E", RECORD_WRITE, after, ring=ring, channel=CHANNEL_WRITE, tag=d.tag, axi_id=AWID_RECORD,
                        addr_lo=slot, addr_hi=slot))
    at_once = view.outcome not in ("run", "aborted_running")
    quiet = not slow and not (at_once and d.budget < reject_cycles_max(mem_latency))
    done.append(add("L", LATE, after, ring=ring, slot=slot, tag=d.tag, budget=d.budget, addr_lo=slot,
                    addr_hi=slot, quiet=quiet))
    return fetch, data, done


def job_ranges(d, ring):
    """(cb, direction, axi id, start, length, what, area) of every transfer of a job, code block by code block.

    area is where the transfer's burst can start at the lowest: a code block's own
    range for a decode, the whole transport block or stream for an encode, whose
    stages may sweep across code-block boundaries.
    """
    if d.opcode == OP_ENCODE:
        yield from encode_ranges(d, ring)
        return
    ncb = d.ncb_full
    payload = d.kp - d.l_cb
    for r in range(d.c):
        harq_in = d.harq_in_addr + r * ncb64(ncb)
        harq_out = d.harq_out_addr + r * ncb64(ncb)
        if d.harq_combine:
            yield r, "read", ARID_HARQ[ring], harq_in, ncb, "HARQ read", harq_in
        yield r, "read", ARID_LLR[ring], d.llr_start(r), d.e_of(r), "LLR read", d.llr_start(r)
        if d.harq_write:
            yield r, "write", AWID_HARQ[ring], harq_out, ncb, "HARQ write-back", harq_out
        first, last = r * payload // 8, -(-(r + 1) * payload // 8)
        yield r, "write", AWID_OUT[ring], d.out_addr + first, last - first, "output", d.out_addr + first
        yield r, "write", AWID_OUT[ring], d.status_addr + 4 * r, 4, "code-block record", d.status_addr + 4 * r


def encode_ranges(d, ring):
    """Transport-block reads and stream writes of an encode; it writes no code-block records."""
    payload = d.kp - d.l_cb
    tb_bytes = d.tbs // 8
    stream = 0
    for r in range(d.c):
        first, last = r * payload // 8, min(-(-(r + 1) * payload // 8), tb_bytes)
        if last > first:
            yield r, "read", ID_ENC[ring], d.src_addr + first, last - first, "transport block read", d.src_addr
        e = d.e_of(r)
        first, last = stream // 8, -(-(stream + e) // 8)
        yield r, "write", ID_ENC[ring], d.out_addr + first, last - first, "output", d.out_addr
        stream += e


def touches(view, faults):
    for _, direction, _, start, length, _, _ in job_ranges(view.d, view.ring):
        fails = faults.read_fails if direction == "read" else faults.write_fails
        if any(fails(b, 64) for b in beats(start, length)):
            return True
    return False


def data_errors(plan, view, faults, fetch_after):
    """Entries of a job's data transfers up to the first code block with an error.

    A job with an error starts no further code block, so an error range behind it
    would give entries that depend on timing.
    """
    d, ring = view.d, view.ring
    items, chains = [], {}
    stopped = None
    owner = {}
    for r, direction, axi_id, start, length, what, area in job_ranges(d, ring):
        fails = faults.read_fails if direction == "read" else faults.write_fails
        for b in beats(start, length):
            if fails(b, 64) and owner.setdefault((direction, axi_id, b), r) != r:
                raise ValueError(f"job {view.index}: failing beat {b:08X} is shared by two code blocks")
        bursts = failing_bursts(start, length, fails, f"job {view.index} code block {r} {what}", area)
        if bursts and stopped is not None and r > stopped:
            raise ValueError(f"job {view.index}: error range in code block {r}, which may not start after the "
                             f"error in code block {stopped}")
        if not bursts:
            continue
        if direction == "write" and stopped == r and any(i.code == AXI_READ for i in items):
            raise ValueError(f"job {view.index} code block {r}: read and write errors in one code block")
        if what == "HARQ write-back" and any(i.code == AXI_READ for i in items):
            continue
        if what == "output" and d.c > 1 and d.opcode != OP_ENCODE:
            raise ValueError(f"job {view.index}: an output error of a job with several code blocks depends on "
                             "how the blocks share their boundary beats")
        for low, high in bursts:
            key = (direction, axi_id)
            after = list(fetch_after) + ([chains[key]] if key in chains else [])
            item = plan.add("E", AXI_READ if direction == "read" else AXI_WRITE, after, ring=ring,
                            channel=CHANNEL_READ if direction == "read" else CHANNEL_WRITE, tag=d.tag,
                            axi_id=axi_id, addr_lo=low, addr_hi=high)
            chains[key] = item
            items.append(item)
        stopped = r if stopped is None else stopped
    return items


class LogState:
    """Occupancy, overflow and interrupt status of one ordering of the events."""

    def __init__(self):
        self.count = 0
        self.overflow = 0
        self.status = {"hi": 0, "lo": 0, "err": 0}
        self.accepted = {}
        self.completed = set()

    def push(self, item):
        self.status["err"] = 1
        if self.count >= LOG_DEPTH:
            self.overflow = 1
            self.accepted[item.ident] = False
        else:
            self.count += 1
            self.accepted[item.ident] = True

    def complete(self, view):
        if view.index not in self.completed:
            self.completed.add(view.index)
            self.status[view.ring] = 1

    def apply(self, op, words):
        offset = int(words[1], 16) & 0xFFF if op in ("W", "HAMMER") else None
        if op == "ERRLOG":
            self.count = 0
        elif op == "W" and offset == REG_ERR_POP:
            self.count = max(self.count - 1, 0)
        elif op == "W" and offset == REG_ERR_STATUS and int(words[2], 16) >> 8 & 1:
            self.overflow = 0
        elif offset == REG_IRQ_STATUS:
            bits = int(words[2], 16)
            for bit, name in enumerate(("hi", "lo", "err")):
                if bits >> bit & 1:
                    self.status[name] = 0


def parse_command(line):
    words = line.split()
    response = words[-1] if words and words[-1] in ("OK", "ERR") else ""
    if response:
        words = words[:-1]
    return words, response


def register_of(offset):
    if offset in GLOBAL_REGS:
        return None, GLOBAL_REGS[offset]
    for ring, block in RING_BLOCK.items():
        if block <= offset < block + 0x20 and (offset - block) in RING_REGS:
            return ring, RING_REGS[offset - block]
    return None, None


class Ring:
    def __init__(self):
        self.size = 0
        self.rung = 0
        self.waited = 0


class Predictor:
    """Walks the APB program once and collects the items with their predecessors.

    Every item gets the command that makes it possible and the command before
    which it has certainly happened (a WAITDONE that covers its job, or the end of
    the test), which bound where it can sit among the APB-made entries.
    """

    def __init__(self, jobs, faults, timing, merge):
        self.plan = Plan()
        self.faults = faults
        self.lat_min = timing["lat_min"]
        self.slow = timing["slow"]
        self.mem_latency = timing["mem_latency"]
        self.rings = {"hi": Ring(), "lo": Ring()}
        self.by_ring = {ring: [v for v in jobs if v.ring == ring] for ring in self.rings}
        self.apb_last = []
        self.events = []
        self.fetch_last = {"hi": [], "lo": []}
        self.fetch_error_last = {"hi": [], "lo": []}
        self.fetch_failed = {"hi": None, "lo": None}
        self.done_of = {"hi": {}, "lo": {}}
        self.elapsed = [0]
        self.merge = merge or {}
        self.waits = {}
        self.latest = []
        self.steps = []
        self.swaps = []

    def pending_bounds(self, ring, index):
        """Pending entries of a ring at a command, at least and at most.

        A job completes no sooner than a descriptor fetch and a record write after its
        doorbell, so it is still pending while the commands since then cannot have
        taken that long.
        """
        state = self.rings[ring]
        most = state.rung - state.waited
        least = sum(1 for v in self.by_ring[ring][state.waited:state.rung]
                    if self.elapsed[index + 1] - self.elapsed[v.doorbell_cmd] < 2 * self.lat_min)
        return least, most

    def event(self, item, possible, certain):
        item.possible_at, item.certain_at = possible, certain
        self.events.append(item)

    def least_gap(self, first, last):
        """Fewest cycles from the start of command first to the start of command last."""
        least = 0
        for shortest, at in self.steps[first:last]:
            least = least + shortest if at is None else max(least, at - self.latest[first])
        return least

    def trails(self, drop, index, delay):
        """Whether a drop can be logged after an event delay cycles into command index.

        Where the gap depends on timing the drop is let trail, which never fails a
        run that keeps the window.
        """
        first, lead = drop.dropped_from
        return lead + self.least_gap(first, index) + delay <= DROP_WINDOW

    def follow(self, items, index, delay=0):
        """Predecessors of an event, and the drops it may overtake, which stay for later events."""
        after, kept = {}, {}
        for item in items:
            if item.code == ABORT_DROPPED and self.trails(item, index, delay):
                before, passed = self.follow([self.plan.items[i - 1] for i in item.after], index, delay)
                after.update(before)
                kept[item.ident] = item
                kept.update(passed)
            else:
                after[item.ident] = item
        return after, kept

    def apb_entry(self, index, code, ring="", tag=0, addr=0):
        after, kept = self.follow(self.apb_last, index)
        item = self.plan.add("E", code, after.values(), ring=ring, tag=tag, addr_lo=addr, addr_hi=addr)
        self.event(item, index, index)
        self.swaps += [(drop, item) for drop in kept.values()]
        self.apb_last = [item] + list(kept.values())

    def doorbell(self, index, ring, views):
        # a descriptor fetch answers one round trip after the doorbell at the earliest
        after, _ = self.follow(self.apb_last, index, self.lat_min)
        for view in views:
            first = len(self.plan.items)
            # a failed fetch is raised three cycles after its burst, so it can overtake the rejections of
            # the slots fetched just before it, which are raised 32 cycles after their beats
            failed = view.outcome == "fetch_error"
            earlier = self.fetch_error_last[ring] if failed else self.fetch_last[ring]
            fetch_after = earlier + list(after.values())
            fetch, data, done = job_errors(self.plan, view, self.faults, fetch_after, self.slow, self.mem_latency)
            for item in done:
                item.after |= {i.ident for i in self.done_of[ring].get(view.position - 1, [])}
            if failed:
                self.fetch_burst(view, fetch[0])
                self.fetch_error_last[ring] = fetch
                self.fetch_last[ring] = self.fetch_last[ring] + fetch
            elif fetch:
                self.fetch_last[ring] = fetch
            # a record's write error is placed at its response only, so nothing is ordered behind it
            self.done_of[ring][view.position] = [i for i in done if i.code != RECORD_WRITE]
            for item in self.plan.items[first:]:
                item.job = view
                if view.index in self.merge.get("jobs", []) and item.kind == "E" and item not in fetch:
                    item.kind, item.group = "M", 1
                elif view.candidate and item.kind == "E" and item.code in (AXI_READ, AXI_WRITE):
                    item.kind = "O"
                self.event(item, index, None)

    def fetch_burst(self, view, item):
        """Address bounds of the fetch burst that failed on a slot.

        A burst holds up to eight slots of one 512-byte block and never starts below the
        ring base. When the slot failed before lies in the same block at most seven slots
        back and a wait has not shown it completed, the two can share one burst and one
        entry, so this entry becomes optional.
        """
        slot, block = view.slot, view.slot // 512 * 512
        low = max(block, view.ring_base)
        before = self.fetch_failed[view.ring]
        if before is not None and before[1] // 512 * 512 == block and before[1] < slot:
            low = max(low, before[1] + 64)
            if view.position - before[0] < 8 and before[0] >= self.rings[view.ring].waited:
                item.kind = "O"
        item.addr_lo, item.addr_hi = low, slot
        self.fetch_failed[view.ring] = (view.position, slot)

    def abort(self, index, abort, timed=True):
        ring, tag, outcome = abort["ring"], abort["tag"], abort.get("expect")
        state = self.rings[ring]
        if outcome in ("queued", "running"):
            return
        if outcome in ("rejected", "dropped"):
            item = self.plan.add("E", ABORT_DROPPED, self.apb_last, ring=ring, tag=tag)
        elif outcome is None:
            slots = tuple(v.slot for v in self.by_ring[ring][:state.rung] if v.d.tag == tag)
            item = self.plan.add("A", ABORT_DROPPED, self.apb_last, ring=ring, tag=tag, slots=slots)
        else:
            raise ValueError(f"abort outcome '{outcome}' is not known")
        item.abort_ring, item.abort_p = ring, state.rung
        # an ABORTREC write comes at the end of its command
        item.dropped_from = (index, 0) if timed else (index + 1, APB_CYCLES_MIN)
        # a fifth unresolved abort is dropped at once, and so is one with every job up to P completed,
        # since the fetch index has then passed P
        if outcome == "rejected" or (state.waited >= state.rung and item.kind == "E"):
            self.event(item, index, index)
            self.apb_last = [item]
        else:
            self.event(item, index, None)

    def ring_write(self, index, ring, kind, offset, data):
        state = self.rings[ring]
        if kind == "doorbell":
            count = data & 0x7FF
            if count == 0:
                return
            least, most = self.pending_bounds(ring, index)
            if state.size == 0 or least + count > state.size:
                self.apb_entry(index, RING_OVERFLOW, ring=ring, addr=offset)
            elif most + count > state.size:
                raise ValueError(f"doorbell of {count} on ring {ring} overflows only if jobs are still pending")
            else:
                state.rung += count
        elif kind in ("base", "size"):
            # a size above 1024 goes unlogged on an idle ring, and is a write while pending like any other
            least, most = self.pending_bounds(ring, index)
            if least > 0:
                self.apb_entry(index, RING_BUSY, ring=ring, addr=offset)
            elif most > 0:
                raise ValueError(f"write to Q_{ring.upper()}_{kind.upper()} is refused only while jobs are pending")
            elif kind == "size" and data <= RING_SIZE_MAX:
                state.size = data
                state.rung = state.waited = 0

    def waitdone(self, index, ring, count):
        """Entries of the jobs a WAITDONE covers are logged before it returns.

        A record's write error is left out, because the specification does not
        order its entry against the advance of the completion index.
        """
        self.rings[ring].waited = max(self.rings[ring].waited, count)
        for item in self.events:
            view = getattr(item, "job", None)
            if item.certain_at is not None:
                continue
            if view is not None and view.ring == ring and view.position < count:
                item.certain_at = index
            elif getattr(item, "abort_ring", None) == ring and item.abort_p <= count:
                item.certain_at = index
            else:
                continue
            if item.code == ABORT_DROPPED:
                # dropped at most ABORT_DROP_DELAY cycles after the last arrival below P, which comes a
                # round trip before the last of its jobs completed
                item.dropped_from = (index + 1, max(self.lat_min - ABORT_DROP_DELAY, 0))
            if item.code != RECORD_WRITE:
                self.apb_last = self.apb_last + [item]

    def run(self, commands):
        """One pass over the commands, with the earliest cycle each can start and the
        longest it can take."""
        t_min = 0
        latest = 0
        for index, (line, note) in enumerate(commands):
            words, _ = parse_command(line)
            op = words[0] if words else ""
            longest = shortest = 0
            at = None
            if op in ("W", "WS", "R"):
                offset = int(words[1], 16) & 0xFFF
                longest = APB_CYCLES_MAX * (3 if op == "W" and offset == REG_ERR_POP else 1)
                shortest = APB_CYCLES_MIN
            elif op == "AT":
                longest = max(int(words[1]) - t_min, 0)
                at = int(words[1])
            elif op in ("WAITDONE", "WAITPEND", "ABORTREC"):
                longest = FOREVER
                shortest = APB_CYCLES_MIN
            elif op == "ERRLOG":
                longest = APB_CYCLES_MAX * 3 * (LOG_DEPTH + 2)
                shortest = APB_CYCLES_MIN
            elif op == "HAMMER":
                longest = int(words[3]) + APB_CYCLES_MAX
                shortest = int(words[3])
            elif op == "PIN":
                longest = shortest = 1
            self.elapsed.append(self.elapsed[-1] + longest)
            self.latest.append(latest)
            self.steps.append((shortest, at))
            latest = latest + longest if at is None else max(latest, at)

            if op == "AT":
                t_min = max(t_min, int(words[1]))
            elif op in ("W", "WS", "R"):
                strobe = int(words[3], 16) if op == "WS" else 0xF
                t_min += APB_CYCLES_MIN
                ring, kind = register_of(offset)
                if kind is None:
                    self.apb_entry(index, APB_UNMAPPED, addr=offset)
                elif op != "R" and strobe == 0xF and ring is not None:
                    self.ring_write(index, ring, kind, offset, int(words[2], 16))
                if op == "W" and note and "doorbell" in note:
                    self.doorbell(index, *note["doorbell"])
                if op == "W" and note and "abort" in note:
                    self.abort(index, note["abort"])
            elif op == "WAITDONE":
                self.waits[index] = (words[1], int(words[2]))
                self.waitdone(index, words[1], int(words[2]))
            elif op == "WAITPEND":
                # at most n pending means the ring has completed all but n of the jobs rung
                count = self.rings[words[1]].rung - int(words[2])
                self.waits[index] = (words[1], count)
                self.waitdone(index, words[1], count)
            elif op == "ABORTREC":
                t_min += APB_CYCLES_MIN
                self.abort(index, note["abort"], timed=False)
            elif op == "ERRLOG":
                t_min += APB_CYCLES_MIN
            elif op == "HAMMER":
                if int(words[1], 16) & 0xFFF not in (REG_IRQ_STATUS, REG_IRQ_ENABLE):
                    raise ValueError(f"HAMMER of offset {words[1]}: only IRQ_STATUS and IRQ_ENABLE are modelled")
                t_min += int(words[3])
            elif op == "PIN":
                t_min += 1
            elif op not in ("END", "NOTE", "", "MEM", "ABORTSPAN"):
                raise ValueError(f"the error-log model does not know the command '{line}'")

        tails = {}
        for item in self.plan.items:
            view = getattr(item, "job", None)
            if item.kind == "M" and view.index in self.merge.get("keep_last", []) and item.code == AXI_WRITE:
                tails[(view.index, item.axi_id)] = item
        for item in tails.values():
            item.must = True
        self.mark_replaceable()

    def mark_replaceable(self):
        """Drops of one ring can meet in their source unless a wait lies between the one certainly raised
        and the other one becoming possible."""
        drops = [item for item in self.events if item.code == ABORT_DROPPED]
        waits = sorted(self.waits)

        def apart(first, second):
            return first.certain_at is not None and any(first.certain_at <= wait < second.possible_at
                                                        for wait in waits)

        for item in drops:
            item.replaceable = any(other is not item and other.abort_ring == item.abort_ring
                                   and not apart(item, other) and not apart(other, item) for other in drops)


def simulate(commands, events, jobs, waits):
    """Log occupancy with every event as early and as late as it can happen.

    Returns both states and, per command, the interrupt status bits that are the
    same in both orderings, as (value, mask) before the command runs.
    """
    eager, lazy = LogState(), LogState()
    possible, certain = {}, {}
    for item in events:
        possible.setdefault(item.possible_at, []).append(item)
        if not item.conditional():
            certain.setdefault(item.certain_at, []).append(item)
    status_at = []
    for index, (line, note) in enumerate(commands):
        words, _ = parse_command(line)
        op = words[0] if words else ""
        for item in certain.get(index, []):
            if item.possible_at != index:
                lazy.push(item)
        if index in waits:
            ring, count = waits[index]
            for view in jobs:
                if view.ring == ring and view.position < count:
                    lazy.complete(view)
        value = mask = 0
        for bit, name in enumerate(("hi", "lo", "err")):
            if eager.status[name] == lazy.status[name]:
                mask |= 1 << bit
                value |= eager.status[name] << bit
        status_at.append((value, mask))
        eager.apply(op, words)
        lazy.apply(op, words)
        for item in possible.get(index, []):
            if not item.quiet:
                eager.push(item)
            if not item.conditional() and item.certain_at == index:
                lazy.push(item)
        if op == "W" and note and "doorbell" in note:
            for view in note["doorbell"][1]:
                eager.complete(view)
    for item in certain.get(None, []):
        lazy.push(item)
    return eager, lazy, status_at


def predict(commands, jobs, faults, timing, merge=None, contest=False):
    """Error-log plan of a scenario.

    commands is the APB program as played, prologue and epilogue included, as
    (line, annotation) pairs, where an annotation names the jobs a doorbell makes
    visible or the abort a write records. jobs holds a JobView per job, timing the
    shortest memory round trip (lat_min), MEM_LATENCY (mem_latency) and whether a
    round trip can take longer than MEM_LATENCY (slow). With contest set, an entry
    whose room in the log depends on timing becomes optional, and the scenario
    pins the entry count with ERR_STATUS reads. Returns the
    items the log must hold, the final overflow bit ("0", "1", "-" when the run
    decides it, or "M" when it follows the merged and replaced events), the
    interrupt status before each command as (value, mask), and the least number
    of merged events.
    """
    predictor = Predictor(jobs, faults, timing, merge)
    predictor.run(commands)
    eager, lazy, status_at = simulate(commands, predictor.events, jobs, predictor.waits)
    for item in predictor.events:
        if item.conditional():
            if not eager.accepted.get(item.ident, True):
                raise ValueError(f"item {item.ident} (code {item.code}) may arrive at a full log")
        elif eager.accepted.get(item.ident) != lazy.accepted.get(item.ident):
            if not contest:
                raise ValueError(f"whether item {item.ident} (code {item.code}) finds room in the log depends on "
                                 "timing")
            item.kind = "O"
    # a drop and an entry that may overtake it take the last free entry in either order
    for drop, item in predictor.swaps:
        if drop.conditional() or item.conditional():
            continue
        if any(state.accepted.get(drop.ident) != state.accepted.get(item.ident) for state in (eager, lazy)):
            if not contest:
                raise ValueError(f"whether item {item.ident} (code {item.code}) or the dropped abort {drop.ident} "
                                 "finds room in the log depends on their order")
            drop.kind = item.kind = "O"
    lost = {item.ident for item in predictor.events if not item.conditional() and not lazy.accepted[item.ident]}
    kept = [item for item in predictor.plan.closed() if item.ident not in lost]
    for item in kept:
        item.after -= lost
    if merge:
        overflow = "M"
    else:
        overflow = str(eager.overflow) if eager.overflow == lazy.overflow else "-"
    # a replaced drop sets the overflow bit, which a later clear can take back at a time the run decides
    replaceable = [item.possible_at for item in kept if item.replaceable]
    if replaceable and overflow == "0":
        clears = [index for index, (line, _) in enumerate(commands) if clears_overflow(line)]
        overflow = "-" if any(index >= min(replaceable) for index in clears) else "M"
    return kept, overflow, status_at, (merge or {}).get("min_lost", 0)


def clears_overflow(line):
    words, _ = parse_command(line)
    return (len(words) >= 3 and words[0] in ("W", "WS") and int(words[1], 16) & 0xFFF == REG_ERR_STATUS
            and int(words[2], 16) >> 8 & 1)


# replay of a run from its port trace, cycle by cycle, by the rules of Error log timing and Abort timing

SOURCES = 12
SOURCE_FETCH, SOURCE_REJECT, SOURCE_DROP, SOURCE_RECORD, SOURCE_LATE = 0, 1, 2, 3, 4
SOURCE_READ, SOURCE_WRITE = 10, 11
RING_OFFSET = {"hi": 5, "lo": 0}
DESC_DELAY = 3
REJECT_DELAY = 32
READ_DELAY = 2
ABORT_TAKE = 2
ABORT_HELD_MAX = 4
NUMBER_WRAP = 1 << 16
JOB_ENTRIES = {"hi": 8, "lo": 32}
FETCH_BURSTS = 2
REG_ERR_HEAD0 = 0x04C
REG_ERR_HEAD1 = 0x050

# lines of the scoreboard's error-log check in the simulation log
UNLOGGED = re.compile(r"error log: replaceable item \d+ \(ring (\d) tag (\d+)\) not logged( but optional)?$")
CHECKED = re.compile(r"error log: \d+ entries read, \d+ model items$")


@dataclass
class Event:
    code: int
    ring: str = ""
    channel: int = CHANNEL_NONE
    tag: int = 0
    axi_id: int = 0
    addr: int = 0

    def head0(self):
        return (1 << 31 | self.axi_id << 16 | self.tag << 8 | self.channel << 5 | int(self.ring == "hi") << 4
                | self.code)


@dataclass
class PortJob:
    ring: str
    position: int
    slot: int
    doorbell: int
    previous: object = field(default=None, compare=False, repr=False)
    arrival: object = None
    fetch_error: bool = False
    d: object = None
    record_valid: object = None
    record_issued: object = None
    record_done: object = None
    record_word: object = None
    claimed_by: object = None


@dataclass
class PortAbort:
    ring: str
    tag: int
    access: int
    take: int
    p: int
    outcome: str = ""
    job: object = None
    drop_cycle: object = None
    held: bool = False
    passed: object = None


def below(number, p):
    """Whether a descriptor number or arrived count lies below P, modulo the wrap of the numbers."""
    return 1 <= (p - number) % NUMBER_WRAP <= NUMBER_WRAP // 2


def reached(count, p):
    return not below(count, p)


def parse_trace(lines):
    """Port events by kind, each as a tuple starting with its cycle, split at every reset."""
    runs, run = [], None
    for line in lines:
        words = line.split()
        if not words:
            continue
        kind, cycle = words[0], int(words[1])
        if kind == "RST":
            if words[2] == "1":
                run = {"start": cycle, "events": []}
                runs.append(run)
            continue
        if run is None:
            run = {"start": 0, "events": []}
            runs.append(run)
        run["events"].append((cycle, kind, words[2:]))
    return runs


class PortReplay:
    """One run between resets: jobs, aborts and the error events with the cycle each is raised in."""

    def __init__(self, events):
        self.events = sorted(events, key=lambda e: e[0])
        self.base = {"hi": 0, "lo": 0}
        self.size = {"hi": 0, "lo": 0}
        self.jobs = {"hi": [], "lo": []}
        self.aborts = {"hi": [], "lo": []}
        self.raised = []
        self.apb_events = []
        self.reads = []
        self.pops = []
        self.clears = []
        self.problems = []
        self.replaced = []
        self.epochs = []
        self.fetch_next = {"hi": 0, "lo": 0}
        self.record_next = {"hi": 0, "lo": 0}
        self.valid_next = {"hi": 0, "lo": 0}

    def ring_of_slot(self, addr):
        for ring in ("hi", "lo"):
            if self.size[ring] and self.base[ring] <= addr < self.base[ring] + 64 * self.size[ring]:
                return ring
        return None

    def completed_before(self, ring, cycle):
        return sum(1 for job in self.jobs[ring] if job.record_done is not None and job.record_done < cycle)

    def collect(self):
        ar_queue = {}
        aw_queue = []
        aw_by_id = {}
        w_queue = []
        read_failed = {}
        fetch_next, record_next, valid_next = self.fetch_next, self.record_next, self.valid_next
        fetches, fetch_bursts, records, completions = [], [], [], []
        for cycle, kind, words in self.events:
            if kind == "APB":
                self.apb(cycle, int(words[0], 16), words[1] == "1", int(words[2], 16), int(words[3], 16),
                         words[4] == "1")
            elif kind == "AR":
                ar_queue.setdefault(int(words[0]), []).append([int(words[1], 16), 0])
                if int(words[0]) == ARID_DESC:
                    burst = [cycle, self.ring_of_slot(int(words[1], 16)), int(words[2]) + 1, FOREVER]
                    fetches.append(burst)
                    fetch_bursts.append(burst)
            elif kind == "R":
                axi_id, resp, last = int(words[0]), int(words[1]), words[2] == "1"
                burst = ar_queue[axi_id][0]
                addr = burst[0] + 64 * burst[1]
                burst[1] += 1
                if last:
                    ar_queue[axi_id].pop(0)
                    if axi_id == ARID_DESC:
                        fetch_bursts.pop(0)[3] = cycle
                if axi_id == ARID_DESC:
                    # a fetch burst holds one slot per beat, and one entry covers all of its failing beats
                    ring = self.ring_of_slot(addr)
                    if ring is None or ring != self.ring_of_slot(burst[0]):
                        self.problems.append(f"cycle {cycle}: descriptor beat at {addr:08X} is in no ring or "
                                             f"past the last slot of the ring of its burst at {burst[0]:08X}")
                    else:
                        job = self.jobs[ring][fetch_next[ring]]
                        fetch_next[ring] += 1
                        if job.slot != addr:
                            self.problems.append(f"cycle {cycle}: descriptor of {addr:08X} fetched out of order")
                        job.arrival = cycle + DESC_DELAY
                        job.fetch_error = resp != 0
                        if resp:
                            read_failed[ARID_DESC] = ring
                        else:
                            data = int(words[3], 16).to_bytes(64, "little")
                            from .job import Descriptor, descriptor_ok
                            job.d = Descriptor.unpack(data)
                            if not descriptor_ok(job.d):
                                self.raise_event(cycle + REJECT_DELAY, RING_OFFSET[ring] + SOURCE_REJECT,
                                                 Event(DESCRIPTOR, ring, tag=job.d.tag, addr=addr))
                    failed = read_failed.pop(ARID_DESC, None) if last else None
                    if failed is not None:
                        self.raise_event(cycle + DESC_DELAY, RING_OFFSET[failed] + SOURCE_FETCH,
                                         Event(AXI_READ, failed, CHANNEL_READ, 0, ARID_DESC, burst[0]))
                else:
                    if resp:
                        read_failed[axi_id] = True
                    if last and read_failed.pop(axi_id, False):
                        ring, tag = self.owner(cycle, "read", axi_id, burst[0])
                        self.raise_event(cycle + READ_DELAY, SOURCE_READ,
                                         Event(AXI_READ, ring, CHANNEL_READ, tag, axi_id, burst[0]))
            elif kind == "AWV":
                axi_id, addr = int(words[0]), int(words[1], 16)
                ring = self.ring_of_slot(addr) if axi_id == AWID_RECORD else None
                if ring is not None:
                    job = self.jobs[ring][valid_next[ring]]
                    valid_next[ring] += 1
                    job.record_valid = cycle
            elif kind == "AW":
                axi_id, addr, beats = int(words[0]), int(words[1], 16), int(words[2]) + 1
                command = {"id": axi_id, "addr": addr, "beats": beats, "job": None}
                if axi_id == AWID_RECORD:
                    ring = self.ring_of_slot(addr)
                    job = self.jobs[ring][record_next[ring]]
                    record_next[ring] += 1
                    job.record_issued = cycle
                    command["job"] = job
                aw_queue.append(command)
                aw_by_id.setdefault(axi_id, []).append(command)
            elif kind == "W":
                command = aw_queue[0]
                if command["job"] is not None and command.get("word") is None:
                    command["word"] = int(words[1], 16)
                    command["job"].record_word = command["word"]
                command["beats"] -= 1
                if command["beats"] == 0:
                    aw_queue.pop(0)
            elif kind == "B":
                axi_id, resp = int(words[0]), int(words[1])
                command = aw_by_id[axi_id].pop(0)
                job = command["job"]
                if job is not None:
                    job.record_done = cycle
                    records.append((cycle, job.ring))
                    tag = 0 if job.fetch_error else job.d.tag
                    if resp:
                        self.raise_event(cycle + 1, RING_OFFSET[job.ring] + SOURCE_RECORD,
                                         Event(RECORD_WRITE, job.ring, CHANNEL_WRITE, tag, AWID_RECORD, job.slot))
                    if not job.fetch_error:
                        completions.append((cycle, job))
                elif resp:
                    ring, tag = self.owner(cycle, "write", axi_id, command["addr"])
                    self.raise_event(cycle + 1, SOURCE_WRITE,
                                     Event(AXI_WRITE, ring, CHANNEL_WRITE, tag, axi_id, command["addr"]))
        # a high-ring clock still running at a normal-ring record response pauses it too, so lateness waits
        # for every record response of the run
        for cycle, job in completions:
            self.late(cycle, job)
        self.check_fetches(fetches, records)
        self.resolve_aborts()

    def check_fetches(self, fetches, records):
        """Jobs fetched and not completed against the job table, and fetch bursts outstanding per ring.

        An entry taken by a fetch issued in the cycle of a record's write response may be the one that
        response frees, and a burst whose last beat comes in the cycle of the next fetch is over.
        """
        for ring in ("hi", "lo"):
            steps = sorted([(cycle, 0, -1) for cycle, owner in records if owner == ring]
                           + [(burst[0], 1, burst[2]) for burst in fetches if burst[1] == ring])
            held = 0
            for cycle, _, change in steps:
                held += change
                if held > JOB_ENTRIES[ring]:
                    self.problems.append(f"cycle {cycle}: {held} jobs of the {ring} ring fetched and not completed, "
                                         f"more than its {JOB_ENTRIES[ring]} entries")
                    break
            bursts = [burst for burst in fetches if burst[1] == ring]
            for number, (issue, _, _, _) in enumerate(bursts):
                outstanding = sum(1 for other in bursts[:number] if other[3] > issue)
                if outstanding >= FETCH_BURSTS:
                    self.problems.append(f"cycle {issue}: {ring} ring fetch issued with {outstanding} of its fetches "
                                         f"outstanding")
                    break

    def owner(self, cycle, direction, axi_id, addr):
        """Ring and tag of the oldest unfinished job whose transfers of that ID cover the address."""
        for ring in ("lo", "hi"):
            for job in self.jobs[ring]:
                if job.d is None or job.fetch_error or (job.record_done is not None and job.record_done < cycle):
                    continue
                for _, way, ident, start, length, _, _ in job_ranges(job.d, ring):
                    if way == direction and ident == axi_id and start // 64 * 64 <= addr < start + length:
                        return ring, job.d.tag
        self.problems.append(f"cycle {cycle}: {direction} error at {addr:08X} (ID {axi_id}) belongs to no job")
        return "", 0

    @staticmethod
    def clock_start(job):
        """The later of the doorbell's access cycle and the predecessor's record response."""
        if job.previous is not None and job.previous.record_done is not None:
            return max(job.doorbell, job.previous.record_done)
        return job.doorbell

    def hi_pause(self, first, last):
        """Cycles first..last in which the normal-ring clock stands still: every cycle in which a high-ring
        clock advances, from the third after its start to its record response, and the cycle after that."""
        paused = 0
        for job in self.jobs["hi"]:
            if job.record_done is not None:
                paused += max(0, min(job.record_done + 1, last) - max(self.clock_start(job) + 3, first) + 1)
        return paused

    def clock_at(self, job, cycle):
        """The job's budget clock, which reads zero in the second cycle after its start."""
        start = self.clock_start(job)
        clock = cycle - start - 2
        if job.ring == "lo":
            clock -= self.hi_pause(start + 3, cycle)
        return clock

    def late(self, cycle, job):
        word = job.record_word
        if word is None or word >> 21 & 1:
            return
        if self.clock_at(job, cycle) > job.d.budget:
            self.raise_event(cycle + 1, RING_OFFSET[job.ring] + SOURCE_LATE, Event(LATE, job.ring, tag=job.d.tag,
                                                                                 addr=job.slot))

    def raise_event(self, cycle, source, event):
        self.raised.append((cycle, source, event))

    def apb(self, access, offset, write, data, strobe, slverr):
        offset &= 0xFFF
        ring, kind = register_of(offset)
        if not write:
            if offset in (REG_ERR_STATUS, REG_ERR_HEAD0, REG_ERR_HEAD1):
                self.reads.append((access, offset, data))
            if kind is None:
                self.apb_events.append((access, Event(APB_UNMAPPED, addr=offset)))
            return
        if kind is None:
            self.apb_events.append((access, Event(APB_UNMAPPED, addr=offset)))
            return
        if offset == REG_ERR_POP and not slverr:
            self.pops.append(access)
        if offset == REG_ERR_STATUS and not slverr and data >> 8 & 1 and strobe & 2:
            self.clears.append(access)
        if ring is None or strobe != 0xF:
            return
        pending = len(self.jobs[ring]) - self.completed_before(ring, access)
        if kind == "doorbell":
            count = data & 0x7FF
            if count and slverr:
                self.apb_events.append((access, Event(RING_OVERFLOW, ring, addr=offset)))
            elif count:
                for _ in range(count):
                    position = len(self.jobs[ring])
                    previous = self.jobs[ring][-1] if position else None
                    self.jobs[ring].append(PortJob(ring, position, self.base[ring] + 64 * (position % self.size[ring]),
                                                   access, previous))
        elif kind in ("base", "size"):
            if pending > 0 and slverr:
                self.apb_events.append((access, Event(RING_BUSY, ring, addr=offset)))
            elif not slverr:
                if kind == "base":
                    self.base[ring] = data & ~0x3F
                else:
                    self.size[ring] = data & 0x7FF
                    self.epochs.append((ring, self.jobs[ring], self.aborts[ring]))
                    self.jobs[ring], self.aborts[ring] = [], []
                    for index in (self.fetch_next, self.record_next, self.valid_next):
                        index[ring] = 0
        elif kind == "abort" and not slverr:
            p = len(self.jobs[ring])
            self.aborts[ring].append(PortAbort(ring, data & 0xFF, access, access + ABORT_TAKE, p))

    def resolve_aborts(self):
        """Claims and drops of every abort, ring by ring, in the order of their take cycles."""
        for ring, jobs, aborts in self.epochs + [(ring, self.jobs[ring], self.aborts[ring]) for ring in ("hi", "lo")]:
            self.resolve_ring(ring, jobs, aborts)

    def resolve_ring(self, ring, jobs, aborts):
        arrived = [job.arrival for job in jobs if job.arrival is not None]
        if arrived != sorted(arrived) or len(set(arrived)) != len(arrived):
            self.problems.append(f"{ring} ring: descriptors arrive out of order or two in one cycle")
            return
        arrivals = {job.arrival: job for job in jobs if job.arrival is not None}
        for abort in aborts:
            if abort.access + ABORT_TAKE in arrivals:
                abort.take += 1
        takes = {abort.take: abort for abort in aborts}
        steps = sorted(set(arrivals) | set(takes))
        held = []
        step, cycle = 0, None
        while True:
            # a held abort whose P is reached is dropped in one of the next cycles, so walk them one by one
            after = None
            if cycle is not None and any(reached(bisect_left(arrived, cycle + 1), a.p) for a in held):
                after = cycle + 1
            if step < len(steps) and (after is None or steps[step] <= after):
                cycle = steps[step]
                step += 1
            elif after is not None:
                cycle = after
            else:
                break
            self.abort_cycle(cycle, jobs, held, arrivals.get(cycle), takes.get(cycle), bisect_left(arrived, cycle))
        for abort in held:
            abort.outcome = "held"
        for abort in aborts:
            if abort.outcome != "dropped":
                continue
            self.raise_event(abort.drop_cycle, RING_OFFSET[ring] + SOURCE_DROP, Event(ABORT_DROPPED, ring, tag=abort.tag))
            # the descriptor at P arriving while the abort is still held is the case that must not be claimed
            if abort.held and abort.p < len(jobs) and jobs[abort.p].arrival is not None \
                    and jobs[abort.p].arrival <= abort.drop_cycle:
                abort.passed = jobs[abort.p]

    def abort_cycle(self, cycle, jobs, held, arrival, taken, count):
        """One cycle of a ring's aborts: the arrival claim, the drop and the take, on the held aborts of the
        cycle's start."""
        start = list(held)
        claimer = None
        if arrival is not None and not arrival.fetch_error:
            for abort in start:
                if abort.tag == arrival.d.tag and below(arrival.position, abort.p):
                    abort.outcome, abort.job, arrival.claimed_by = "claimed", arrival, abort
                    held.remove(abort)
                    claimer = abort
                    break
        dropped = None
        for abort in start:
            if abort is not claimer and reached(count, abort.p):
                abort.outcome, abort.drop_cycle = "dropped", cycle
                held.remove(abort)
                dropped = abort
                last = max((job.arrival for job in jobs[:abort.p]), default=abort.take)
                if cycle > max(last, abort.take) + ABORT_DROP_DELAY:
                    self.problems.append(f"cycle {cycle}: held abort of tag {abort.tag} dropped more than "
                                         f"{ABORT_DROP_DELAY} cycles after cycle {max(last, abort.take)}")
                break
        if taken is None:
            return
        candidates = [job for job in jobs if job.arrival is not None and job.arrival < cycle and not job.fetch_error
                      and job.claimed_by is None and job.d.tag == taken.tag
                      and (job.record_valid is None or job.record_valid > cycle)]
        if candidates and not below(candidates[0].position, taken.p):
            self.problems.append(f"cycle {cycle}: abort of tag {taken.tag} finds a job at or past its P")
        if candidates:
            taken.outcome, taken.job = "claimed", candidates[0]
            candidates[0].claimed_by = taken
        elif dropped is None and (reached(count, taken.p) or len(start) >= ABORT_HELD_MAX):
            taken.outcome, taken.drop_cycle = "dropped", cycle
        else:
            taken.held = True
            held.append(taken)

    def all_jobs(self):
        return [job for _, jobs, _ in self.epochs for job in jobs] + self.jobs["hi"] + self.jobs["lo"]

    def check_aborted(self):
        out = []
        for job in self.all_jobs():
            ring = job.ring
            if job.record_word is None:
                continue
            got = job.record_word >> 18 & 1
            expected = int(job.claimed_by is not None)
            if got != expected:
                abort = job.claimed_by
                out.append(f"{ring} ring job {job.position} (slot {job.slot:08X}, record AW valid in cycle "
                           f"{job.record_valid}): aborted {got}, expected {expected}"
                           + (f" (abort write in cycle {abort.access}, taken in {abort.take})" if abort else ""))
        return out

    def log(self):
        """The log cycle by cycle, and every read of ERR_STATUS, ERR_HEAD0 and ERR_HEAD1 against it."""
        raised = {}
        for cycle, source, event in self.raised:
            raised.setdefault(cycle, []).append((source, event))
        apb = {}
        for cycle, event in self.apb_events:
            apb.setdefault(cycle, []).append(event)
        reads = {}
        for access, offset, data in self.reads:
            reads.setdefault(access, []).append((offset, data))
        pops, clears = set(self.pops), set(self.clears)
        cycles = sorted(set(raised) | set(apb) | set(reads) | pops | clears)
        if not cycles:
            return [], [], 0
        held = [None] * SOURCES
        self.replaced = []
        last_taken = SOURCES - 1
        taken = None
        entries, overflow, lost_later = [], 0, {}
        mismatches, log_trace = [], []
        cycle = cycles[0]
        end = max(cycles) + 4
        while cycle <= end:
            # reads see the state at the end of the previous cycle
            for offset, data in reads.get(cycle, []):
                if offset == REG_ERR_STATUS:
                    expected, mask = len(entries) | overflow << 8, 0x11F
                elif offset == REG_ERR_HEAD0:
                    expected, mask = entries[0].head0() if entries else 0, 0xFFFFFFFF
                else:
                    expected, mask = entries[0].addr if entries else 0, 0xFFFFFFFF
                if (data ^ expected) & mask:
                    mismatches.append(f"cycle {cycle}: read of {offset:03X} gave {data:08X}, expected "
                                      f"{expected:08X} under {mask:08X}")
            if cycle in clears:
                overflow = 0
            if lost_later.pop(cycle, False):
                overflow = 1
            room = LOG_DEPTH - len(entries)
            if cycle in pops and entries:
                entries.pop(0)
                room += 1
            for event in apb.get(cycle, []) + ([taken] if taken is not None else []):
                if room > 0:
                    entries.append(event)
                    room -= 1
                    log_trace.append(f"{cycle} entered code {event.code} {event.ring} tag {event.tag} "
                                     f"addr {event.addr:08X}")
                else:
                    overflow = 1
                    log_trace.append(f"{cycle} lost for room: code {event.code} {event.ring} tag {event.tag}")
            taken = None
            # the log takes one held event, then the sources raise this cycle's events
            for step in range(1, SOURCES + 1):
                source = (last_taken + step) % SOURCES
                if held[source] is not None and held[source][0] <= cycle:
                    taken = held[source][1]
                    held[source] = None
                    last_taken = source
                    break
            for source, event in raised.get(cycle, []):
                if held[source] is not None:
                    lost_later[cycle + 1] = True
                    self.replaced.append(held[source][1])
                    log_trace.append(f"{cycle} lost to a later event of source {source}: code "
                                     f"{held[source][1].code} tag {held[source][1].tag}")
                held[source] = (cycle + 1, event)
            cycle += 1
            if cycle > max(cycles) and taken is None and all(h is None for h in held):
                break
        return mismatches, log_trace, len(entries)


def scoreboard_unlogged(log_lines):
    """Replaceable drops that the scoreboard found missing from the log, as (ring, tag, optional), or None
    when the scoreboard never checked the log."""
    checked = False
    unlogged = []
    for line in log_lines:
        line = line.rstrip()
        match = UNLOGGED.search(line)
        if match:
            unlogged.append(("hi" if match[1] == "1" else "lo", int(match[2]), bool(match[3])))
        checked |= CHECKED.search(line) is not None
    return unlogged if checked else None


def compare_replaced(replaced, unlogged):
    """Every drop the scoreboard missed must be replaced in the replay, and every replaced drop must be one
    the scoreboard missed, by ring and tag."""
    if unlogged is None:
        return ["the scoreboard did not check the error log, so its missing drops are not known"]
    lost = Counter((event.ring, event.tag) for event in replaced if event.code == ABORT_DROPPED)
    must = Counter((ring, tag) for ring, tag, optional in unlogged if not optional)
    may = Counter((ring, tag) for ring, tag, _ in unlogged)
    out = []
    for (ring, tag), count in sorted(must.items()):
        if lost[(ring, tag)] < count:
            out.append(f"{ring} ring tag {tag}: the scoreboard misses {count} code 7 entries, the replay "
                       f"loses {lost[(ring, tag)]} to a later drop")
    for (ring, tag), count in sorted(lost.items()):
        if may[(ring, tag)] < count:
            out.append(f"{ring} ring tag {tag}: the replay loses {count} code 7 events to a later drop, the "
                       f"scoreboard misses {may[(ring, tag)]} replaceable entries")
    return out


def replay(trace_lines, scoreboard_log=None):
    """Replays every run of a trace.

    With the lines of the simulation log, the drops the scoreboard missed are compared with those the
    replayed log loses to a later event of their source."""
    runs = parse_trace(trace_lines)
    report = {"mismatches": [], "aborted": [], "problems": [], "notes": [], "replaced": []}
    replaced = []
    for number, run in enumerate(runs):
        port = PortReplay(run["events"])
        port.collect()
        mismatches, log_trace, _ = port.log()
        replaced += port.replaced
        report["mismatches"] += [f"run {number}: {m}" for m in mismatches]
        report["aborted"] += [f"run {number}: {m}" for m in port.check_aborted()]
        report["problems"] += [f"run {number}: {p}" for p in port.problems]
        aborts = [a for _, _, epoch in port.epochs for a in epoch] + port.aborts["hi"] + port.aborts["lo"]
        report["notes"].append(
            f"run {number}: {len(port.raised)} source events, {len(port.apb_events)} APB events, "
            f"{len(port.reads)} log reads, {sum(1 for a in aborts if a.outcome == 'claimed')} aborts claimed, "
            f"{sum(1 for a in aborts if a.outcome == 'dropped')} dropped, "
            f"{sum(1 for a in aborts if a.outcome == 'held')} still held")
        # held aborts that saw the descriptor at their P arrive before their drop, the one with their tag first
        for abort in aborts:
            if abort.passed is not None:
                job = abort.passed
                tag = "fetch failed" if job.fetch_error else f"tag {job.d.tag}"
                report["notes"].append(
                    f"run {number}: {abort.ring} ring abort of tag {abort.tag} (write in cycle {abort.access}, P "
                    f"{abort.p}) held past the arrival of descriptor {job.position} ({tag}) in cycle {job.arrival}, "
                    f"dropped in cycle {abort.drop_cycle}")
        report["log"] = log_trace
    if scoreboard_log is not None:
        unlogged = scoreboard_unlogged(scoreboard_log)
        report["replaced"] = compare_replaced(replaced, unlogged)
        drops = sum(1 for event in replaced if event.code == ABORT_DROPPED)
        report["notes"].append(f"{drops} drops replaced in their source, {len(unlogged or [])} replaceable "
                               f"drops missing in the scoreboard")
    return report


def replay_main(argv=None):
    import argparse
    import sys
    parser = argparse.ArgumentParser(description="check a run's error log and aborted flags from its port trace")
    parser.add_argument("trace")
    parser.add_argument("--log", action="store_true", help="print every entry and loss of the replayed log")
    parser.add_argument("--scoreboard", metavar="LOG",
                        help="simulation log whose missing replaceable drops must be the replayed losses")
    args = parser.parse_args(argv)
    scoreboard_log = None
    if args.scoreboard:
        with open(args.scoreboard, errors="replace") as handle:
            scoreboard_log = handle.read().splitlines()
    with open(args.trace) as handle:
        report = replay(handle.read().splitlines(), scoreboard_log=scoreboard_log)
    for note in report["notes"]:
        print(f"TB_INFO replay {note}")
    if args.log:
        for line in report.get("log", []):
            print(f"TB_INFO replay {line}")
    failed = report["mismatches"] + report["aborted"] + report["problems"] + report["replaced"]
    for line in failed[:40]:
        print(f"TB_ERROR replay {line}")
    print(f"TB_INFO replay {len(report['mismatches'])} log reads and {len(report['aborted'])} aborted flags differ")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(replay_main())
