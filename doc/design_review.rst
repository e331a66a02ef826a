Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who worked concrete cases through the plan. A second reading of the plan against the requirements followed. Every fault that was shown with a failing case is listed below with its fix and the test or run that covers it. The status column gives the result of that test or run in the current tree under ``make test`` at seed 1, or of ``make efficiency`` and ``make pack-rate``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 16 12

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - 1
     - BG2, Z = 96, rv 2, Ncb = 4,800, A = 904 (K' = 920, F = 40). Bit selection starts at buffer position 3,168, which is 3,128 in filler-free coordinates. Starting at filler-free 3,168 put every LLR 40 places late and stored a corrupted HARQ buffer.
     - serious
     - k0 is applied in buffer coordinates and fillers are skipped on the way (interface specification, Rate recovery). The encoder follows the same rule.
     - ``unit-dlp_rrec`` (rv 0 to 3 with F > 0), top-level ``harq_rv_sweep``, ``ncb_limited_rv3``
     - passes
   * - 2
     - A normal-ring BG1, Z = 384 finalize with HARQ bursts pending, and a high-ring job whose HARQ bursts win AR and queue in the same in-order client. Neither can drain, so the front end deadlocks.
     - serious
     - LLR, HARQ and encoder reads have one AXI ID and slot queue per ring. Each ring has its own soft buffer and counters, switched at block boundaries, and reads are issued only for a running phase.
     - ``unit-dlp_rrec`` (high-ring block during each normal-ring phase), top-level ``preempt_storm`` with the cycle watchdog
     - passes
   * - 3
     - A HARQ prefetch holding 16 of the 28 normal-ring slots left 12 for LLRs, which gives 29.5 LLRs per cycle at a 208-cycle round trip.
     - moderate
     - The HARQ base is read as the first phase, and phases stream one at a time per ring with up to 26 slots each.
     - ``unit-dlp_rrec`` measures LLRs per cycle in accumulate
     - passes, 63.8 LLRs per cycle measured
   * - 4
     - Every unaligned 64-LLR beat touches two 64-entry rows, so a single 1R1W buffer gave 32 LLRs per cycle, and with Qm = 1 or repetition the next beat re-read a row before its write landed.
     - moderate
     - Even-row and odd-row banks with forwarding for rows in flight. One extra cycle only at the Ncb wrap or the filler span.
     - ``unit-dlp_rrec`` with Qm = 1, E > Ncb and wrap cases
     - passes
   * - 5
     - A = 904 gives B = 920 <= 3,840, so C = 1 and TS 38.212 attaches no CRC24B. The plan checked a CRC24B over 920 bits and stripped 24 bits of data.
     - serious
     - C = 1 has no CRC24B. The record sets ``crc_na``, and the descriptor check accepts K' = B.
     - top-level ``c1_crc16``, ``c1_crc24a``
     - passes
   * - 6
     - An eight-cycle read-after-write loop reached 230 cycles per BG2 iteration at best against 226.
     - serious
     - The pipeline issues a dependent read five cycles after the last read with forwarding into the rotator input, and the schedule generator models this pipeline exactly.
     - ``make efficiency`` per base graph at every one of the 51 lifting sizes
     - passes, 345 and 213 cycles
   * - 7
     - A normal-ring job rung behind a 21,780-cycle job, or a finished encode waiting for an earlier decode's record, completed far past its budget with no flag.
     - serious
     - The budget clock starts at the later of the doorbell and the predecessor's completion and pauses while a high-ring job runs. Within a ring, work is sequential except for the next decode's first front end.
     - top-level ``random_latency`` and ``back_to_back`` check every job's cycles against its budget
     - passes
   * - 8
     - A normal-ring code block delayed by a high-ring job got cap 4 instead of 7, so its output differed from the unpreempted run and from the model.
     - serious
     - One static cap per job from descriptor fields, the cycles per iteration and ``MEM_LATENCY``, reported in every record.
     - top-level ``preempt_storm`` and ``preempt_sweep`` compare caps and iteration counts with the model, ``unit-dlp_sched`` compares preempted against unpreempted decodes
     - passes
   * - 9
     - Budget 800 for BG1, Z = 384: the cap numerator went negative and wrapped, and at cap 0 the job still needed every front end and the tail.
     - serious
     - A budget that does not cover the job at cap 0 completes at once with ``budget_hit``. The cost covers every front end, the tail and the other ring's interference at ``MEM_LATENCY``. Slower memory sets ``budget_overrun``.
     - top-level ``budget_edges``
     - passes
   * - 10
     - An abort of tag 0x23 written just after that job completed stayed pending and aborted the next job with tag 0x23.
     - serious
     - An abort keeps the producer index at its write and matches only the oldest uncompleted job below it. It is dropped and logged once every descriptor below that index has arrived. A job can be claimed until its record AW is issued (interface specification, Abort timing).
     - top-level ``abort_queued``, ``abort_running``, ``abort_stale``
     - passes
   * - 11
     - Two queued decodes of one HARQ process in one ring. The second job's HARQ read is issued while the first job's write-back is still in flight, so it combines with the old buffer.
     - serious
     - HARQ reads wait while an older HARQ write-back of the ring that overlaps their range has not had its last response (interface specification, HARQ write-back). Until the ordering by range, they waited for every earlier HARQ write of the ring.
     - top-level ``same_harq_raw`` with writes visible only at the B response, ``harq_same_buffer_lat20``, ``harq_same_buffer_lat200``
     - passes
   * - 12
     - The cap formula charged the front end once per iteration, so the example high-ring job got cap 4 although six iterations fit.
     - serious
     - The front end is charged once per code block. The high ring, whose single bank cannot load while it decodes, is charged front end plus iterations per code block (interface specification, Static cap).
     - top-level ``example_hi`` expects cap 6
     - passes, cap 6
   * - 13
     - A high-ring encode waits for a whole normal-ring code block in the encoder, which no constant in the budget covers.
     - serious
     - Every encoder stage keeps a normal-ring and a high-ring state and gives the high ring priority at the next circulant, column or output beat. The high ring has its own codeword buffer and circular buffer. The wait is the constant ENC_PRE_OVH of the encode budget.
     - top-level ``enc_preempt_storm`` (normal output equal to the unpreempted model output, every high-ring budget met), ``unit-dlp_enc_code`` and ``unit-dlp_enc`` with dense preemption
     - passes
   * - 14
     - The budget clock stopped at the record's write response, but the record itself carries the cycles and the overrun flag.
     - moderate
     - The record's cycles are sampled when the AW arbiter grants the record write, one cycle before its AW is valid. A completion that turns out late at the write response is logged as a late completion before the completion index advances.
     - top-level ``budget_slow_memory``, ``err_late``, which steers record responses to either side of the budget and compares the code 9 entries, and ``late_at_budget``, which holds record responses to the cycle in which the clock reads the budget or one more
     - passes
   * - 15
     - A read error during an in-place HARQ decode accumulated invalid data and wrote it over the only copy of the combined buffer.
     - serious
     - A code block with a failed LLR or HARQ read suppresses its write-back, leaves HARQ-out unchanged and sets ``read_error`` and ``harq_suppressed``.
     - top-level ``axi_error_harq``
     - passes

Encode path
-----------

The encode path was read against the requirements, the plan and the specification once the decode path was built. These findings changed the plan before the encoder was designed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 16 12

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - 16
     - Example encode (BG1, Z = 384, C = 3, Qm = 8, E = 12,288). Each codeword buffer stayed busy through intake, parity and 192 output cycles, so two normal-ring buffers gave about 54 bits per cycle. Qm reads per cycle at unrelated addresses, or an E-bit output buffer, cannot be built.
     - serious
     - The finished code block is copied without fillers into a circular buffer of 64-bit rows in eight banks, which frees the codeword buffer. The output reads one unaligned 64-bit span per cycle and interleaves through a corner turn.
     - measured cycles per code block, split by stage, of the example encode and of a small-Z block in ``unit-dlp_enc``
     - measured, see the README
   * - 17
     - With reads issued only for a running phase, a 200-cycle memory added 200 cycles to every code block's intake, and unbounded read-ahead could hold up to 28 normal-ring slots and starve the decoder.
     - moderate
     - The encoder read client of each ring holds at most four bursts and prefetches across code blocks. The other normal-ring clients leave it four of their 28 while a normal-ring encode runs, and the decode cap charges floor(R / 4) for the beats the encoder takes.
     - intake cycles of the example encode at 200-cycle memory in ``unit-dlp_enc``, and the decode front-end rate beside an encode in top-level ``enc_fe_rate``
     - measured, see the README
   * - 18
     - A decode writes its transport block to 0xB000_0000 and the next normal-ring job encodes from 0xB000_0000. The encode's read, on another AXI ID, passes the decode's last output burst.
     - serious
     - A descriptor fence bit makes a job start only after every earlier job of its ring has completed. The HARQ rule stays automatic.
     - top-level ``enc_fence_raw`` with writes visible only at the B response, ``enc_loopback``
     - passes
   * - 19
     - The normal ring saturated by BG1, Z = 384 decodes with an encode among them. The encoder idled for tens of thousands of cycles, then the decoder idled.
     - moderate
     - Each engine takes its own jobs of a ring in ring order, so an encode and a decode of one ring run at the same time. Completion stays in ring order.
     - top-level ``enc_dec_mixed``, which requires both engines of a ring busy in the same cycles and checks the completion order
     - passes
   * - 20
     - The example encode with ``max_it`` = 0 failed the decode check, and its ``tb_crc_pass`` of 0 read as a failed CRC.
     - moderate
     - Encodes have their own check list, which ignores ``max_it`` and the HARQ fields, and the record has a ``tb_crc_na`` bit.
     - top-level ``desc_check`` and every ``enc_*`` test compare the record with the model
     - passes
   * - 21
     - C = 2 with A = 1,000 passed the check, but a CRC16 gives B = A + 16 bits, which cannot fill C (K' - 24) = A + 24 bits, so the code blocks were undefined.
     - moderate
     - The check requires A > 3,824 when C > 1.
     - model test ``test_crc16_with_several_code_blocks_is_rejected``
     - passes

Decode path, code review
------------------------

A code review of the landed decode path found the following.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 16 12

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - 22
     - Mutants m01 (late-completion log entry), m20 (abort claim), m27 (termination flag clear) and m32 (read-error report) survived their tests.
     - moderate
     - Tests that read the error log entry by entry, and the concurrent twin ``a_abort_resolved`` of the abort proof in the job-queue checker. m27 was reported as a survivor because the sequencer bench ran past the mutant runner's step limit under load, not because it passed.
     - ``err_late`` catches m01, ``err_abort`` catches m20, ``et_first_layer`` catches m27 and ``err_axi_read`` catches m32, all in ``make mutants-ci``
     - passes, 40 of 40 rows killed
   * - 23
     - A normal-ring finalize offer at the core's task port was withdrawn when a high-ring block became ready, so one handshake did not hold its payload.
     - moderate
     - One offer per ring at the task port, each held until taken and accepted when its own bank is free. The bound checker ``dlp_hs_chk`` asserts on every internal valid/ready handshake that valid and payload hold until taken, except that the descriptor and record commands of ``dlp_jobq`` may give way from a normal-ring to a high-ring command, which ``dlp_jobq_cmd_chk`` checks.
     - every top-level test with ``dlp_hs_chk`` bound, ``preempt_storm``, ``example_hi_loaded``
     - passes
   * - 24
     - ``make efficiency`` measured six lifting sizes, while the target is every Z of both base graphs.
     - minor
     - All 51 lifting sizes of each base graph are measured and the worst is printed.
     - ``make efficiency``
     - passes
   * - 25
     - ``dlp_out`` had grown to about 650 lines of logic.
     - minor
     - Split into readout and placement, CRC, and records and queues.
     - every top-level test
     - passes
   * - 26
     - The accuracy figures rested on four or five frame errors near FER 1e-2.
     - moderate
     - The study runs each bracketing point to at least 50 frame errors.
     - ``scripts/accuracy.py --min-errors 50`` (outside CI)
     - 0.15 dB (BG1) and 0.25 dB (BG2)
   * - 27
     - The checks ran one after another and took 18 minutes.
     - minor
     - CI starts its stages together, and the runs of ``make coverage`` are its test stage, so no test runs twice.
     - ``bash .ci/run``
     - see the README

Job queue, held aborts
----------------------

A reading of the abort rules against the job queue found the following.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 16 12

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - 28
     - A held abort was dropped only in a cycle in which the arrived count equalled its P and no descriptor or abort write of the ring was in flight, while an arriving descriptor was claimed by its tag alone. With a short memory round trip, a failed descriptor fetch just below P and abort writes on consecutive APB transfers, the arrived count could pass P before the drop, and the abort then claimed a later job with its tag that software never aborted.
     - serious
     - A held abort claims an arriving descriptor only below its P, compared modulo 2^16. In every cycle the oldest held abort whose P the arrived count has reached is dropped, whatever else happens in that cycle, so the drop comes at most four cycles after the later of its take and the last arrival below P. An abort taken in a cycle with a drop is held, and the outcome where a claim, a drop, a new abort and a full table meet is given in the interface specification, Abort timing.
     - top-level ``abort_past_p``, ``random_abort`` and ``random_abort_apart``, the port replay in every top-level test, the proof ``jobq_abort_window`` with its checker twin, mutant rows m75 to m79
     - ``abort_past_p`` passes at seeds 1 and 2 and ``random_abort_apart`` at seeds 1 to 8. ``random_abort`` passes at seeds 1 and 3 and fails at seeds 2 and 4 on code 7 events that the model's entry list does not predict

Packed decode
-------------

The plan for packed decode of small lifting sizes was read against the requirements and the specification before its job path was designed. The budget argument and a normal-ring job table of 18 entries held in every case tried. The table has 32 entries.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 16 12

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - 29
     - J2's task is accepted right after J1 issues its last read. A J1 burst returns SLVERR 200 cycles later and is charged to J2, the job of the last task issued, so J2 reports ``axi_error`` and J1, which used the failed data, does not.
     - serious
     - Every read burst carries the ring, descriptor slot and code-block number of the work that issued it, and an error is charged by that tag (interface specification, Errors).
     - top-level ``read_error_charge_llr``, ``read_error_charge_harq``, ``a_rd_err_tag`` in the AXI checker, mutant rows m85 to m88
     - passes
   * - 30
     - J1 writes its HARQ buffer at X and J2, an rv 2 retransmission, combines from X. With reads issued ahead, J2's read goes out before J1's write-back exists, so J2 combines the old buffer.
     - serious
     - A code block's HARQ-out range enters its ring's order table when its task is accepted and leaves at the last write response of its write-back, or when the write-back is suppressed. A HARQ read waits while an older entry overlaps it, and no task is accepted while the table is full.
     - top-level ``harq_same_buffer_lat20``, ``harq_same_buffer_lat200``, ``harq_distinct_buffers``, ``harq_table_full``, ``harq_order_intake``, ``a_read_not_held`` in the order checker, mutant rows m89 to m108
     - passes
   * - 31
     - Normal-ring clients hold 28 read slots and a running phase needs 26, so at most two are left for prefetch, which gives 5.7 jobs per pass of 1,794 cycles against the eight a pack needs. Raising the limit lets unconsumed prefetch data fill the slots, and the example high-ring job then takes about 3,560 cycles.
     - serious
     - Normal-ring prefetch of up to two code blocks ahead into a 128-beat staging buffer, reads issued only with room reserved there, and a running phase that reserves slots only for the bursts it has not issued.
     - top-level ``fe_read_ahead`` (eight small-Z normal-ring decodes at a 200-cycle memory beside the example high-ring job) and ``example_hi_small_z`` (the example job six times beside packs of base graph 2, Z = 48), the staging-buffer checker ``dlp_front_stage_chk``, and the packing throughput targets of ``make pack-rate``
     - passes. ``make pack-rate`` gives 8.00 times (base graph 2, Z = 48) and 4.00 times (base graph 1, Z = 96) the code blocks per cycle of packing off, against 6 and 3.5
   * - 32
     - J0 is dispatched with an offset of 2, software writes 3, and J1 joins the pack as segment 1 and decodes with 2, so its bits and iterations differ from the model.
     - moderate
     - A job joins a pack only when the offset sampled at its dispatch equals that of segment 0.
     - top-level ``pack_close``, which writes ``OMS_OFFSET_BG2`` between two jobs of a forming pack, with the cover point of the offset close reason
     - passes
   * - 33
     - A rejected descriptor fetched ahead behind a held encode is checked thousands of cycles after r + 32, and two arrivals one cycle apart through one 29-cycle checker give the second r + 61.
     - moderate
     - The field check runs in a checker that takes one arrival per cycle and answers at a fixed delay, and only the k0 and cap searches wait for dispatch.
     - top-level ``desc_reject_burst`` and ``desc_fetch_burst_error`` with the error-log port replay
     - passes. Both tests also pass on the design with a field check in dispatch and one fetch at a time
