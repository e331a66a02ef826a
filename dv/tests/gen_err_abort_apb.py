#!/usr/bin/env python3
"""Write the scenario of err_abort_apb to dv/tests/cases/err_abort_apb.json.

usage: gen_err_abort_apb.py

The scenario carries a "generated_by" key naming this script.
"""

from gen_cases import write

RINGS = {"hi": {"base": "0x80000000", "size": 64}, "lo": {"base": "0x80010000", "size": 64}}
BLOCK = {"hi": 0x100, "lo": 0x140}

# an APB transfer starts three cycles after the one before it when no cycle is left idle
TRANSFER = 3
IDLE = range(11)

# every pair starts at a cycle that the drain before it has certainly passed, so that the model
# knows each gap between an abort write and an access exactly
PAIR_SPACING = 100
DRAIN_EVERY = 5
DRAIN_SPACING = 300


def address(value):
    return f"0x{value:08X}"


def logged_access(ring, turn):
    """An APB access that is logged: unlisted offsets (code 6) and a doorbell past the ring size (code 4)."""
    block = BLOCK[ring]
    choices = [
        "R 0F8 00000000 FFFFFFFF ERR",
        "W 0F4 5A5A5A5A ERR",
        f"W {block + 0x08:03X} 000007FF ERR",
        f"R {block + 0x20:03X} 00000000 FFFFFFFF ERR",
    ]
    return choices[turn % len(choices)]


def silent_access(turn):
    """An APB access answered with PSLVERR and not logged: a read-only write or a partial strobe."""
    return ["W 000 00000000 ERR", "WS 044 00000000 3 ERR"][turn % 2]


class Scenario:
    def __init__(self):
        self.jobs, self.aborts, self.commands = [], [], []
        self.drop_tag = 0x80
        self.pairs = 0

    def decode(self, ring, tag, at, large=False):
        index = len(self.jobs)
        if large:
            job = {"ring": ring, "tag": tag, "bg": 1, "tbs": 8424, "e": 17000, "rv": 0, "qm": 8, "ncb": "full",
                   "max_it": 20, "snr_db": -1.0}
        else:
            job = {"ring": ring, "tag": tag, "bg": 2, "z": 96, "tbs": 904, "e": 2400, "rv": index % 4, "qm": 4,
                   "ncb": "full", "max_it": 6, "snr_db": 2.0}
        job.update({"budget": 60000, "harq_combine": 0, "harq_write": 0,
                    "llr": address(0xA0000000 + index * 0x10000), "harq_in": address(0x90000000 + index * 0x40000),
                    "harq_out": address(0x90000000 + index * 0x40000), "out": address(0xB0000000 + index * 0x2000),
                    "status": address(0xB1000000 + index * 0x100), "doorbell_at": at})
        self.jobs.append(job)

    def access(self, at, lines):
        self.commands.append({"at": at, "cmds": lines})

    def abort(self, ring, tag, at, expect):
        self.aborts.append({"ring": ring, "tag": tag, "at": at, "expect": expect})

    def drop_tag_next(self):
        self.drop_tag += 1
        return self.drop_tag

    def drain(self, at):
        self.access(at, ["ERRLOG"])
        return at + DRAIN_SPACING

    def pair(self, at, ring, expect, idle, abort_first):
        """A dropped abort and a logged access, idle cycles apart, with every other one a silent access
        on the far side of the logged one."""
        turn = self.pairs
        self.pairs += 1
        silent = [silent_access(turn // 2)] if turn % 2 else []
        if abort_first:
            self.abort(ring, self.drop_tag_next(), at, expect)
            self.access(at + TRANSFER + idle, [logged_access(ring, turn)] + silent)
        else:
            self.access(at, silent + [logged_access(ring, turn)])
            self.abort(ring, self.drop_tag_next(), at + TRANSFER * (len(silent) + 1) + idle, expect)
        at += PAIR_SPACING
        if self.pairs % DRAIN_EVERY == 0:
            at = self.drain(at)
        return at

    def sweep(self, at, rings, expect):
        for abort_first in (True, False):
            for idle in IDLE:
                at = self.pair(at, rings[idle % len(rings)], expect, idle, abort_first)
        return self.drain(at)


def build():
    scenario = Scenario()

    # both rings idle, so every abort is dropped at once
    at = scenario.sweep(1000, ("hi", "lo"), "dropped")

    # claims of a running and of queued high-ring jobs between logged accesses; the running second decode
    # is claimed last, so that no queued job can start in its place
    hi_start = at
    scenario.decode("hi", 0x40, hi_start, large=True)
    for tag in range(0x41, 0x46):
        scenario.decode("hi", tag, hi_start)
    claims = [(0x40, "running"), (0x42, "queued"), (0x43, "queued"), (0x44, "queued"), (0x45, "queued"),
              (0x41, "running")]
    idle_before = [1, 3, 5, 7, 9, 0]
    idle_after = [0, 2, 4, 6, 8, 10]
    at = hi_start + 1500
    for number, (tag, expect) in enumerate(claims):
        scenario.access(at - TRANSFER - idle_before[number], [logged_access("hi", number)])
        scenario.abort("hi", tag, at, expect)
        scenario.access(at + TRANSFER + idle_after[number],
                        [logged_access("hi", number + 1), silent_access(number)])
        at += PAIR_SPACING
    at = scenario.drain(at)

    # four aborts of unused tags stay unresolved behind a long normal-ring decode, so every later abort
    # of the ring is a fifth one and is dropped at once
    lo_start = at
    scenario.decode("lo", 0x10, lo_start, large=True)
    for tag in range(0x11, 0x16):
        scenario.decode("lo", tag, lo_start)
    for tag in range(0x70, 0x74):
        scenario.abort("lo", tag, lo_start, "dropped")

    # writes to the ring's base and size while its jobs are pending, close to the doorbell
    scenario.abort("lo", scenario.drop_tag_next(), lo_start + 40, "rejected")
    scenario.access(lo_start + 40 + TRANSFER + 2, [f"W {BLOCK['lo']:03X} 80020000 ERR"])
    scenario.access(lo_start + 80, [f"W {BLOCK['lo'] + 4:03X} 00000020 ERR"])
    scenario.abort("lo", scenario.drop_tag_next(), lo_start + 80 + TRANSFER + 1, "rejected")
    at = scenario.sweep(scenario.drain(lo_start + 120), ("lo",), "rejected")

    jobs = sorted(scenario.jobs, key=lambda job: job["ring"] == "lo")
    aborts = sorted(scenario.aborts, key=lambda abort: abort["at"])
    return {"name": "err_abort_apb", "generated_by": "dv/tests/gen_err_abort_apb.py", "mem_latency": 200,
            "oms_offset": [2, 2], "rings": RINGS, "jobs": jobs, "aborts": aborts, "apb_at": scenario.commands}


if __name__ == "__main__":
    case = build()
    name = case.pop("name")
    generator = case.pop("generated_by")
    write(name, case, ("jobs", "aborts", "apb_at"), generator)
