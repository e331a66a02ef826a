#!/usr/bin/env python3
"""Print the testbench plusargs of a scenario: memory model knobs, error ranges, reset timing."""

import json
import sys
from pathlib import Path

KNOBS = {
    "lat_min": "LAT_MIN",
    "lat_max": "LAT_MAX",
    "ar_ready": "AR_READY",
    "aw_ready": "AW_READY",
    "w_ready": "W_READY",
    "r_gap": "R_GAP",
    "r_interleave": "R_INTERLEAVE",
    "reorder": "REORDER",
    "write_at_b": "WRITE_AT_B",
    "reset_at": "RESET_AT",
    "reset_hold": "RESET_HOLD",
    "resp_batch": "RESP_BATCH",
    "hold_b_until": "HOLD_B_UNTIL",
    "hold_b_id": "HOLD_B_ID",
    "w_stall_period": "W_STALL_PERIOD",
    "w_stall_len": "W_STALL_LEN",
    "b_stall_period": "B_STALL_PERIOD",
    "b_stall_len": "B_STALL_LEN",
    "ar_stall_period": "AR_STALL_PERIOD",
    "ar_stall_len": "AR_STALL_LEN",
    "ar_fetch_stall_len": "AR_FETCH_STALL_LEN",
    "ar_fetch_stall_delay": "AR_FETCH_STALL_DELAY",
    "ar_mon": "AR_MON",
    "ahead_min": "AHEAD_MIN",
    "staged_min": "STAGED_MIN",
    "fetch_beside": "FETCH_BESIDE",
    "late_steer": "LATE_STEER",
    "irq_phases": "IRQ_PHASES",
    "late_pct": "LATE_PCT",
    "late_margin": "LATE_MARGIN",
    "edge_steer": "EDGE_STEER",
    "timeout": "TIMEOUT",
    "engine_overlap": "ENGINE_OVERLAP",
    "fe_rate": "FE_RATE",
    "rate_gap": "RATE_GAP",
    "rate_min_beats": "RATE_MIN_BEATS",
    "apb_back_to_back": "APB_BACK_TO_BACK",
    "harq_beside": "HARQ_BESIDE",
    "record_beside": "RECORD_BESIDE",
    "pack_log": "PACK_LOG",
}


# error ranges per channel that the runner reads
SLVERR_RANGES = 64


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


# a budget relative to the static cost is resolved by the model, so take a generous bound here
def job_budget(job):
    budget = job.get("budget", 0)
    return 20_000 if isinstance(budget, dict) else number(budget)


def plusargs(scenario, folder):
    latency = number(scenario.get("mem_latency", 200))
    tb = scenario.get("tb", {})
    unknown = sorted(set(tb) - set(KNOBS) - {"no_access", "ar_stalls"})
    if unknown:
        raise SystemExit(f"unknown testbench knobs: {', '.join(unknown)}")

    # the last beat of an 8-beat burst still arrives within MEM_LATENCY
    values = {"LAT_MIN": latency // 2, "LAT_MAX": max(latency - 8, 1)}

    # watchdog from the budgets, so that a hang fails in bounded time
    jobs = scenario.get("jobs", [])
    budgets = sum(job_budget(job) for job in jobs)
    last_doorbell = max((number(job.get("doorbell_at", 0)) for job in jobs), default=0)
    values["TIMEOUT"] = min(2 * budgets + last_doorbell + 50_000, 2_000_000)
    # front-end read phases end at a pause longer than a memory round trip
    if "fe_rate" in tb:
        values["RATE_GAP"] = latency
    for key, value in tb.items():
        if key in KNOBS:
            values[KNOBS[key]] = number(value)
    if scenario.get("slow_memory", False):
        values["ALLOW_OVERRUN"] = 1
    args = [f"+{name}={value}" for name, value in values.items()]

    counts = {"read": 0, "write": 0}
    for entry in scenario.get("slverr", []):
        channel = entry["channel"]
        if channel not in counts:
            raise SystemExit(f"slverr channel must be read or write, not {channel}")
        if counts[channel] == SLVERR_RANGES:
            raise SystemExit(f"at most {SLVERR_RANGES} error ranges per channel")
        name = "SLVERR_RD" if channel == "read" else "SLVERR_WR"
        args.append(f"+{name}{counts[channel]}={number(entry['start']):08x}:{number(entry['end']):08x}")
        counts[channel] += 1
    for index, entry in enumerate(tb.get("no_access", [])):
        args.append(f"+NOACCESS{index}={number(entry['start']):08x}:{number(entry['end']):08x}")
    # windows of cycles after reset in which ARREADY stays low, as many as the runner reads
    if len(tb.get("ar_stalls", [])) > 32:
        raise SystemExit("at most 32 AR stall windows")
    for index, (start, end) in enumerate(tb.get("ar_stalls", [])):
        args.append(f"+AR_STALL{index}={number(start)}:{number(end)}")
    if (folder / "loopback.txt").exists():
        args.append(f"+LOOPBACK={folder / 'loopback.txt'}")
    for key, name, plusarg in (("apb_prologue", "apb_pre.txt", "APB_PRE"),
                               ("apb_epilogue", "apb_post.txt", "APB_POST")):
        if key in scenario:
            args.append(f"+{plusarg}={folder / name}")
    return args


if __name__ == "__main__":
    path = Path(sys.argv[1])
    print(" ".join(plusargs(json.loads(path.read_text()), path.parent)))
