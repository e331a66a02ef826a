Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it and who worked concrete cases through the plan. A second reading of the plan against the requirements followed. Every fault that was shown with a failing case is listed below with its fix and the test or run that covers it. The status column gives the result of that test or run in the current tree under ``make test`` at seed 1, or of ``make efficiency``.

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
     - ``make efficiency`` per base graph at Z = 2, 15, 36, 96, 208 and 384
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
     - An abort keeps the producer index at its write and matches only the oldest uncompleted job below it. It is dropped and logged once the fetch index passes that index.
     - top-level ``abort_queued``, ``abort_running``, ``abort_stale``
     - passes
   * - 11
     - Two queued decodes of one HARQ process in one ring. The second job's HARQ read is issued while the first job's write-back is still in flight, so it combines with the old buffer.
     - serious
     - HARQ reads wait until every earlier HARQ write of the ring has its response (interface specification, HARQ write-back).
     - top-level ``same_harq_raw`` with writes visible only at the B response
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
     - The encoder is not built in this release. The specification requires high-ring preemption of the encoder at circulant and output-beat boundaries with a reserved codeword buffer.
     - not built yet
     - not built
   * - 14
     - The budget clock stopped at the record's write response, but the record itself carries the cycles and the overrun flag.
     - moderate
     - The record's cycles are sampled when the record write is granted inside the instance, at most four cycles before its AW. A completion that turns out late at the write response is logged as a late completion before the completion index advances.
     - top-level ``budget_slow_memory``
     - passes, but the test does not read the late-completion log entry
   * - 15
     - A read error during an in-place HARQ decode accumulated invalid data and wrote it over the only copy of the combined buffer.
     - serious
     - A code block with a failed LLR or HARQ read suppresses its write-back, leaves HARQ-out unchanged and sets ``read_error`` and ``harq_suppressed``.
     - top-level ``axi_error_harq``
     - passes
