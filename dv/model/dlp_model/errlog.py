"""Error-log entries and interrupt status of a scenario.

The model lists every entry the instance must log, with the predecessors the
specification fixes for it, and entries that depend on the run (late
completions, aborts without a stated outcome, merged events) as candidates that
the testbench resolves from the records it saw. A dropped abort can be logged
after the entries of events in the DROP_WINDOW cycles after its drop, so no
such entry is ordered behind it. The specification names the address only for
AXI errors. For the other codes the model expects the APB offset of the access
(codes 4 to 6), the descriptor slot (codes 8 and 9) and zero (code 7).
"""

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
               0x030: "ro", 0x040: "w1c", 0x044: "rw", 0x048: "rw", 0x04C: "ro", 0x050: "ro", 0x054: "wo"}
RING_REGS = {0x00: "base", 0x04: "size", 0x08: "doorbell", 0x0C: "ro", 0x10: "ro", 0x14: "ro", 0x18: "abort",
             0x1C: "ro"}

# an APB transfer takes three cycles without a wait state and four with one
APB_CYCLES_MIN = 3
APB_CYCLES_MAX = 4
FOREVER = float("inf")

# cycles after a drop in which other events can still be logged ahead of its code 7 entry
DROP_WINDOW = 8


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
            fetch_after = self.fetch_last[ring] + list(after.values())
            fetch, data, done = job_errors(self.plan, view, self.faults, fetch_after, self.slow, self.mem_latency)
            for item in done:
                item.after |= {i.ident for i in self.done_of[ring].get(view.position - 1, [])}
            if fetch:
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
                # dropped at the latest when the fetch index reached P, a round trip before the last
                # of its jobs completed
                item.dropped_from = (index + 1, self.lat_min)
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
    decides it, or "M" when it follows the merged events), the interrupt status
    before each command as (value, mask), and the least number of merged events.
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
    return kept, overflow, status_at, (merge or {}).get("min_lost", 0)
