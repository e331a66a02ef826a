#!/usr/bin/env python3
"""Plant one fault per property in a copy of the tree and check that its proof fails."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BOUNDED_DEPTH = 30

# the bound properties need a deeper check to run out of their bound
BOUNDED_DEPTH_OF = {"jobq_progress": 44, "sched_start": 60}

# property, file, text in the design, its faulty replacement, what the fault does
FAULTS = [
    ("jobq_order", "rtl/job/dlp_jobq_ring.sv",
     "assign rec_addr_o = regs_ring_base_i + (AXI_ADDR_W'(done_job.slot) << SLOT_BYTES_W);",
     "assign rec_addr_o = regs_ring_base_i + (AXI_ADDR_W'(job_q[disp_idx].slot) << SLOT_BYTES_W);",
     "the record goes to the slot of the job in the dispatcher, not the oldest"),
    ("jobq_once", "rtl/job/dlp_jobq_ring.sv",
     "      && !done_job.rec_issued;",
     "      ;",
     "the oldest job asks for its record again while the first one is open"),
    ("jobq_progress", "rtl/job/dlp_jobq_disp.sv",
     "|| wait_drop || task_close || enc_fire;",
     "|| wait_drop || task_close;",
     "an encode handed to the encoder is never closed, so it never completes"),
    ("jobq_abort", "rtl/job/dlp_jobq_abort.sv",
     "if (!found && job_claimable_i[idx] && job_tag_i[idx] == abort_in_tag_q) begin",
     "if (job_claimable_i[idx] && job_tag_i[idx] == abort_in_tag_q) begin",
     "an abort claims every claimable job with its tag"),
    ("jobq_abort", "rtl/job/dlp_jobq_disp.sv",
     "assign task_offer = state_q == DS_DISPATCH && !task_valid_q && !task_stop && task_ready_i;",
     "assign task_offer = state_q == DS_DISPATCH && !task_valid_q && !task_stop;",
     "a decode task is loaded while the front end is not ready, so it waits at the port"),
    ("jobq_abort_resolved", "rtl/job/dlp_jobq_ring.sv",
     "assign rec_claim_o = abort_job_hit[done_idx] && done_job.rec_issued;",
     "assign rec_claim_o = 1'b0;",
     "a claim after the record grant does not reach the record"),
    ("jobq_abort_window", "rtl/job/dlp_jobq_abort.sv",
     "      arrive_match[entry] = desc_arrive_i && abort_q[entry].valid && abort_below[entry]\n"
     "          && abort_q[entry].tag == desc_tag_i;\n"
     "      sweep_match[entry] = abort_q[entry].valid && !abort_below[entry];\n",
     "      arrive_match[entry] = desc_arrive_i && abort_q[entry].valid\n"
     "          && abort_q[entry].tag == desc_tag_i;\n"
     "      sweep_match[entry] = !desc_valid_i && !abort_in_valid_q && abort_q[entry].valid\n"
     "          && abort_q[entry].pos == proc_pos_i;\n",
     "a held abort claims an arrival by its tag alone and drops only at its exact P in a free cycle"),
    ("jobq_dispatch", "rtl/job/dlp_jobq_disp.sv",
     "assign start_ok  = (!desc_q.fence || fence_clear_i) && (!op_encode || enc_room_i);",
     "assign start_ok  = (!op_encode || enc_room_i);",
     "the fence bit is ignored"),
    ("jobq_order", "rtl/job/dlp_jobq_ring.sv",
     "job_q[idx].slot <= fetch_idx_q + RING_IDX_W'(alloc_age[idx]);",
     "job_q[idx].slot <= fetch_idx_q;",
     "every entry of a fetch burst takes the burst's first slot"),
    ("jobq_progress", "rtl/job/dlp_jobq_ring.sv",
     "take_pos_q <= take_pos_q + 1'b1;",
     "take_pos_q <= take_pos_q + 2'd2;",
     "the dispatcher passes over every second job of the table"),
    ("jobq_abort_resolved", "rtl/job/dlp_jobq_abort.sv",
     "assign abort_take = abort_in_valid_q && (!desc_valid_i || abort_in_waited_q);",
     "assign abort_take = abort_in_valid_q && !desc_valid_i;",
     "an abort waits as long as descriptors arrive, and the next abort write overwrites it"),
    ("jobq_dispatch", "rtl/job/dlp_jobq_ring.sv",
     "assign take_now = take_ready && !take_arrived && !desc_err_i;",
     "assign take_now = take_ready && desc_valid_i && !desc_err_i;",
     "a stored job is taken with the descriptor that arrives in the same cycle"),
    ("sched_resume", "rtl/core/dlp_sched.sv",
     ".start_i         (fetch_start[ctx]),",
     ".start_i         (fetch_start[ctx] || (ctx == 0 && fetch_start[1])),",
     "a high-ring start restarts the schedule walk of the normal ring"),
    ("sched_resume", "rtl/core/dlp_sched.sv",
     ".ctx_start_i     (fetch_start[ctx]),",
     ".ctx_start_i     (fetch_start[ctx] || (ctx == 0 && fetch_start[1])),",
     "a high-ring start reloads the segment caps and flags of the normal ring"),
    ("sched_start", "rtl/core/dlp_sched.sv",
     "issue_ctx   = ctx_can_start[PRIO_HI] ? 1'b1 : 1'b0;",
     "issue_ctx   = ctx_can_start[PRIO_LO] ? 1'b0 : 1'b1;",
     "the normal ring goes first at a layer boundary"),
    ("enc_offer", "rtl/enc/dlp_enc.sv",
     "end else if (enc_jobq_done_valid_o[ring] && jobq_enc_done_ready_i[ring]) begin",
     "end else if (1'b0) begin",
     "a ring's job stays busy after its done"),
    ("enc_parity", "rtl/enc/dlp_enc_parity.sv",
     "pc_q[ctx] <= '0;",
     "pc_q[ctx] <= '1;",
     "a loaded code block starts its program at the last counter value"),
    ("sched_start_product", "rtl/core/dlp_sched.sv",
     "issue_ctx   = ctx_can_start[PRIO_HI] ? 1'b1 : 1'b0;",
     "issue_ctx   = ctx_can_start[PRIO_LO] ? 1'b0 : 1'b1;",
     "the normal ring goes first at a layer boundary"),
    ("llrmem_frozen", "rtl/core/dlp_llrmem_app.sv",
     "for (int segment = 1; segment < SEGMENTS_MAX; segment++) begin",
     "for (int segment = 1; segment < SEGMENTS_MAX - 1; segment++) begin",
     "the lanes of segment 7 follow the frozen flag of segment 6"),
]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal_faults")
    parser.add_argument("--only", default="", help="comma-separated property names")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    missed = 0
    for prop, path, text, fault, what in FAULTS:
        if args.only and prop not in args.only.split(","):
            continue
        copy = build / prop
        shutil.rmtree(copy, ignore_errors=True)
        copy.mkdir(parents=True)
        for part in ("rtl", "formal"):
            shutil.copytree(ROOT / part, copy / part)
        target = copy / path
        source = target.read_text()
        if source.count(text) != 1:
            print(f"faults: {prop:19s} pattern not found in {path}, not run")
            missed += 1
            continue
        target.write_text(source.replace(text, fault))
        (copy / "formal" / "known_failing.txt").write_text("")

        # an induction run would stop at the first broken invariant, so the copy runs a bounded
        # check of the property alone
        for sby in (copy / "formal").glob("*.sby"):
            config = sby.read_text()
            for define in ("-D FV_JOBQ_INV ", "-D FV_SCHED_INV ", "-D FV_ENC_INV ",
                           "-D FV_PAR_INV ", "-D FV_LLRMEM_INV "):
                config = config.replace(define, "")
            depth = BOUNDED_DEPTH_OF.get(prop, BOUNDED_DEPTH)
            for tag in re.findall(r"^(\S+): mode prove$", config, re.MULTILINE):
                config = config.replace(f"{tag}: mode prove", f"{tag}: mode bmc")
                config = re.sub(rf"^{tag}: depth \d+$", f"{tag}: depth {depth}", config,
                                flags=re.MULTILINE)
                config = re.sub(rf"^{tag}: (smtbmc \w+|abc pdr)$", f"{tag}: abc bmc3", config,
                                flags=re.MULTILINE)
            sby.write_text(config)
        result = subprocess.run([sys.executable, str(copy / "formal" / "run_formal.py"),
                                 "--build", str(copy / "out"), "--only", prop],
                                capture_output=True, text=True)
        log = copy / "out" / prop / "logfile.txt"
        failed = sorted(set(re.findall(r"failed assertion \S+?\.\\?(\S+?) at",
                                       log.read_text()))) if log.exists() else []
        caught = result.returncode != 0 and bool(failed)
        if not caught:
            missed += 1
        verdict = "caught by " + ", ".join(failed) if caught else "MISSED"
        print(f"faults: {prop:19s} {what}: {verdict}")
    print(f"faults: {missed} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
