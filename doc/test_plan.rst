Test plan
=========

The top-level tests run one Verilator build of ``dlp_top`` at 384 lanes inside the module-based testbench ``tb_top``. Every test is a scenario file in ``dv/tests/cases``. The Python model turns a scenario and a seed into a vector set (initial memory, APB program, expected memory, job list and writable ranges), and the testbench plays the APB program against the design, serves its AXI traffic from a sparse memory and compares the final memory with the model's. Expected values come only from the model. The testbench never reads them from the design.

Running
-------

The testbench is built once into ``build/tb`` and selects the test at run time, so adding a test needs no rebuild.

.. code-block:: text

    make test                              # pytest, unit benches and every top-level test
    make test TEST=harq_rv_sweep SEED=7    # one top-level test at one seed
    make tb-build                          # the testbench binary alone
    make tb-vectors-z_sweep SEED=3         # the vector set alone, in build/vectors/z_sweep_s3

``make test`` runs every test in ``TOP_TESTS`` (``dv/tb/tb.mk``) at ``SEED`` (default 1), and also the tests of ``TB_SEEDS`` at the further seeds given there, each reported as ``<test>_s<seed>``. A test listed in ``dv/known_failing.txt`` is still run and reported as a known failure, and it does not fail the target. The vectors of a test are made again whenever its scenario or the model changes. Each run writes its log to ``build/tb/logs/<test>_s<seed>.log``, and a failing run appends its first errors to ``build/failures_tb.txt``.

The checks run as many at a time as there are usable cores, each with its log in ``build/test``. The top-level testbench is built first, with ``TB_JOBS`` compile jobs (the number of usable cores unless it is set), and the vectors of every test are made while it compiles. The unit benches build beside it, as many at once as the free memory holds at 1.5 GB each. A build or run that takes longer than an hour fails as a time-out.

The simulation starts from random state (``--x-assign unique --x-initial unique`` at build, ``+verilator+rand+reset+2`` at run) with assertions enabled. A test passes when the log ends with ``TEST PASSED`` and no check has failed.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tb_top.sv``
     - Clock, reset, the design, the bus models and monitors, the vector loader and the APB program interpreter
   * - ``dv/tb/dlp_apb_bfm.sv``
     - APB4 requester with ``apb_write``, ``apb_write_strb`` and ``apb_read`` tasks that return PSLVERR. It leaves one idle cycle between transfers, or none when ``back_to_back`` is set, so that transfers issued one after another have their access cycles three cycles apart
   * - ``dv/tb/dlp_axi_mem_bfm.sv``
     - AXI4 subordinate over a sparse byte memory, with random latency, backpressure, response reordering, read interleaving, SLVERR injection and traffic checks
   * - ``dv/tb/dlp_apb_mon.sv``, ``dv/tb/dlp_axi_mon.sv``
     - Port protocol monitors with concurrent assertions
   * - ``dv/tb/dlp_tb_scoreboard.sv``
     - Expected memory under mask, completion order and job records, and for every abort candidate whose record says it was not aborted, its complete results from ``unaborted.txt``
   * - ``dv/tb/dlp_tb_watchdog.sv``
     - Cycle limit of a test
   * - ``dv/tb/dlp_tb_irq_mon.sv``
     - Interrupt lines against their status and enable: a raise needs an event or a new enable, a line stays up until cleared or disabled, and an enabled completion or logged error raises its line within 24 or 64 cycles (bounds of the testbench, not of the specification)
   * - ``dv/tb/dlp_tb_engine_mon.sv``
     - Per ring, the cycles in which the encoder (AXI IDs 5 and 6) and the decoder have bursts outstanding, the LLR read rate of each read phase, and bursts into ranges a scenario marks as not to be accessed. It fails a HARQ read burst that overlaps a HARQ write-back burst of its ring whose write response has not returned, since that write belongs to an older code block, and it counts the HARQ read bursts issued while any HARQ write-back burst of the ring still waits for its response. It also times the record AW of every high-ring job that ends at once (see Checks)
   * - ``dv/tb/dlp_tb_ar_mon.sv``
     - Read bursts at the ports. In every test it follows the descriptor fetches of each ring, unless ``+FETCH_MON=0`` is given. A ring is taken to request a fetch while it holds entries rung and not fetched, fewer than ``JOB_ENTRIES`` jobs fetched without a record response and fewer than two fetches whose last descriptor has not arrived (three cycles after the last R beat). The request dates from the access cycle of the doorbell that made it, or else from the cycle in which the last of these held. A high-ring fetch must be accepted on AR after at most 4 counted cycles from its request. A cycle counts when ARREADY is high, no high-ring fetch is outstanding, so the kept burst is free, and the channel accepts neither another high-ring client's burst nor a burst that was already waiting for ARREADY, which AXI does not let a new command pass. The specification gives no figure here. The bound is the smallest that strict priority allows, the 4 cycles from a doorbell to the fetch AR on an idle port. A normal-ring fetch must not be accepted while a high-ring fetch requested before it waits. The other checks run when a scenario sets ``tb.ar_mon``. It takes each job's input areas from the descriptor beats of ARID 0, one slot per beat from the burst address upwards, and the ring bases and aborts from the APB port, gives every read by its ARID and address to the oldest job in flight of that ring and engine whose input it touches, and fails on a read that touches none. It counts bursts from AR to RLAST and fails when more than 32 are outstanding, more than 31 besides descriptor fetches, more than 28 of IDs 1, 3 and 5 or more than four of ID 5 or of ID 6, and when an AR of ID 1 or 3 takes those two IDs above 24 while ID 5 has bursts outstanding. Reads that a job whose record says aborted issues more than 64 cycles after the abort write must lie in the code blocks it may have started. For a decode these reach two blocks past the last it read before (the block being loaded and the task offered behind it), or its first two blocks, and for an encode the block that holds the byte 1,024 bytes (two queued commands) past the end of its last earlier read. The 64 cycles and these allowances are bounds of the testbench, not of the specification. ``+TRACE_AR=1`` logs every read with its job and code block. With ``tb.ar_mon`` set it also bounds the use of the staging buffer of the normal-ring reads ahead from below. A normal-ring decode burst is staged for certain when, at its AR, a burst of the code block before it in ring order still has beats to come, because that block is still loading. Its beats stay staged at least until the last of those beats has arrived, so the sum over such bursts is a lower bound of the beats staged at once. A burst belongs to the code block of one of its beats that holds no byte of another block, and a burst without such a beat is not counted. The monitor also counts the bursts whose first beat comes in the cycle after their AR
   * - ``dv/tb/dlp_tb_loopback.sv``
     - Turns an encode's output into LLRs once its record has returned, for ``enc_loopback``
   * - ``dv/tb/dlp_tb_port_trace.sv``
     - Writes the port events of a run to the file named by ``+PORT_TRACE``: every APB transfer by its access cycle, AR and R handshakes with the data of descriptor beats, the first valid cycle of every AW, AW, W and B handshakes, and the edges of ``rst_ni``
   * - ``dv/tb/dlp_tb_write_once.sv``
     - Fails when one encode writes an output byte twice
   * - ``dv/tb/dlp_tb_cover.sv``
     - Cover points of this plan (see Coverage). It prints how often each corner case of ``cg_corner`` was met and how many cycles a normal-ring copy was held, and ``+TRACE_COVER=1`` logs every corner case, every decision of a normal-ring decode and the phases of the encoder's copy stage
   * - ``dv/tb/tb_args.py``
     - Plusargs of a scenario's memory-model knobs, error ranges and reset time
   * - ``dv/tb/run_test.sh``
     - Runs one test and collects its result

The AXI memory reads a burst's data when its AR is accepted and writes a burst when its last W beat arrives, or at its B response when ``write_at_b`` is set. A read issued before a write's response then sees the old data, which exposes read-after-write hazards between jobs. Bytes never written read as zero. Responses of one ID keep their order, and responses of different IDs are returned in random order among those whose latency has passed. A write that hits an error range is answered with SLVERR and is not written.

The latency of a burst is drawn uniformly from ``[lat_min, lat_max]`` cycles, measured from the AR handshake to the first R beat and from the last W beat to the B response. Unless a scenario sets them, ``lat_min`` is half of ``MEM_LATENCY`` and ``lat_max`` is ``MEM_LATENCY`` minus 8, so the last beat of an eight-beat burst also arrives within ``MEM_LATENCY``.

.. list-table:: Scenario keys read by the testbench
   :header-rows: 1

   * - Key
     - Plusarg
     - Default
     - Meaning
   * - ``tb.lat_min``, ``tb.lat_max``
     - ``LAT_MIN``, ``LAT_MAX``
     - L / 2, L - 8
     - Burst latency range in cycles
   * - ``tb.ar_ready``, ``tb.aw_ready``, ``tb.w_ready``
     - ``AR_READY``, ``AW_READY``, ``W_READY``
     - 100
     - Percentage of cycles with the ready signal high
   * - ``tb.r_gap``
     - ``R_GAP``
     - 0
     - Percentage of cycles in which no new R beat is offered
   * - ``tb.r_interleave``
     - ``R_INTERLEAVE``
     - 0
     - R beats of different IDs interleave beat by beat
   * - ``tb.reorder``
     - ``REORDER``
     - 1
     - Responses of different IDs are returned out of order
   * - ``tb.write_at_b``
     - ``WRITE_AT_B``
     - 0
     - Writes become visible at their B response
   * - ``tb.w_stall_period``, ``tb.w_stall_len``
     - ``W_STALL_PERIOD``, ``W_STALL_LEN``
     - 0, 0
     - AWREADY and WREADY are held low for the first ``w_stall_len`` cycles of every ``w_stall_period``
   * - ``tb.b_stall_period``, ``tb.b_stall_len``
     - ``B_STALL_PERIOD``, ``B_STALL_LEN``
     - 0, 0
     - No B response is offered in the first ``b_stall_len`` cycles of every ``b_stall_period``
   * - ``tb.hold_b_until``, ``tb.hold_b_id``
     - ``HOLD_B_UNTIL``, ``HOLD_B_ID``
     - 0, all
     - No B response, or none of that AXI ID, is offered before this cycle after reset
   * - ``tb.edge_steer``
     - ``EDGE_STEER``
     - 0
     - Each job record's B response is held until the job's budget clock reads its budget, and the next one of its ring until the clock reads one more, taking the clock from the doorbells and the ring's previous record response with the other ring idle. A record with ``budget_overrun`` set, or whose ring still waits for an earlier record response, gets the drawn latency
   * - ``tb.ar_stall_period``, ``tb.ar_stall_len``
     - ``AR_STALL_PERIOD``, ``AR_STALL_LEN``
     - 0, 0
     - ARREADY is held low for the first ``ar_stall_len`` cycles of every ``ar_stall_period``
   * - ``tb.ar_fetch_stall_len``, ``tb.ar_fetch_stall_delay``
     - ``AR_FETCH_STALL_LEN``, ``AR_FETCH_STALL_DELAY``
     - 0, 0
     - An accepted descriptor fetch holds ARREADY low for ``ar_fetch_stall_len`` / 2 to ``ar_fetch_stall_len`` cycles, starting 1 to ``ar_fetch_stall_delay`` + 1 cycles later. A fetch opens no window until the last one has been over for as long as it lasted
   * - ``tb.ar_stalls``
     - ``AR_STALL<n>``
     - none
     - Up to 32 windows ``[start, end]`` of cycles after reset in which ARREADY is held low
   * - ``tb.ar_mon``
     - ``AR_MON``
     - 0
     - 1 turns on the checks of ``dlp_tb_ar_mon`` together with the requirements of ``ar_backpressure``, 2 the checks alone
   * - ``tb.ahead_min``, ``tb.staged_min``
     - ``AHEAD_MIN``, ``STAGED_MIN``
     - 0, 0
     - Fewest normal-ring decode bursts staged for certain, and the smallest peak of the beats staged for certain at once, that ``dlp_tb_ar_mon`` must count. A test that sets either without ``tb.ar_mon`` fails
   * - ``tb.fetch_beside``
     - ``FETCH_BESIDE``
     - 0
     - Fewest high-ring fetches that must be requested while an older normal-ring fetch waits
   * - ``tb.apb_back_to_back``
     - ``APB_BACK_TO_BACK``
     - 0
     - APB transfers that the program issues one after another follow without an idle cycle
   * - ``tb.harq_beside``
     - ``HARQ_BESIDE``
     - 0
     - Fewest HARQ read bursts that must be issued while a HARQ write-back burst of the same ring waits for its response
   * - ``tb.record_beside``
     - ``RECORD_BESIDE``
     - 0
     - Fewest high-ring records of jobs that end at once that must fall due while high-ring data AWs are issued
   * - ``tb.pack_log``
     - ``PACK_LOG``
     - 0
     - Logs every decode start with its pack's member count and every decode end, which ``make pack-rate`` reads
   * - ``tb.reset_at``, ``tb.reset_hold``
     - ``RESET_AT``, ``RESET_HOLD``
     - none, 4
     - Cycle of a reset in mid-traffic, counted from the end of reset, and its length
   * - ``tb.timeout``
     - ``TIMEOUT``
     - from the budgets
     - Cycle limit of the test
   * - ``slverr``
     - ``SLVERR_RD<n>``, ``SLVERR_WR<n>``
     - none
     - Up to 64 read and 64 write byte ranges answered with SLVERR. ``tb_args.py`` refuses a scenario with more
   * - ``slow_memory``
     - ``ALLOW_OVERRUN``
     - false
     - Memory slower than ``MEM_LATENCY``, so budgets and ``budget_overrun`` are not checked
   * - ``apb_prologue``, ``apb_epilogue``
     - ``APB_PRE``, ``APB_POST``
     - none
     - APB commands played before the model's program and after it
   * - ``random``
     - none
     - none
     - Jobs (and with ``memory`` set, the memory-model knobs) drawn from the seed by ``dv/tb/expand_case.py``
   * - ``abort_random``
     - none
     - none
     - Episodes of jobs, aborts, failed descriptor fetches and the memory-model knobs drawn from the seed by ``dv/tb/expand_case.py``
   * - ``pack_random``
     - none
     - none
     - Episodes of pack members behind a running decode, high-ring decodes, normal-ring encodes, ``PACK_CTRL`` writes, an abort, a read error and the memory-model knobs drawn from the seed by ``dv/tb/expand_case.py``

The APB programs are text files of one command per line. ``W <offset> <data>`` writes, ``WS <offset> <data> <strb>`` writes with a strobe, ``R <offset> <data> <mask>`` reads and compares under the mask, and each of them can end in ``OK`` or ``ERR`` to require PSLVERR low or high. ``PIN <hi> <lo> <err>`` compares the interrupt outputs with 0, 1 or ``-`` (not compared). ``AT <cycle>`` waits until that cycle after reset, ``WAITDONE <ring> <count>`` polls the ring's completion index, ``WAITPEND <ring> <count>`` polls until at most that many entries are pending, and ``END`` ends the program. ``MEM <address> <data>`` writes a descriptor into a freed slot. ``ABORTREC <ring> <tag> <offset> <reference> <target>`` writes an abort at the given offset from the cycle at which the target job's record AW is due, taken as the doorbell-to-record-AW time of the reference job added to the target's doorbell, and ``ABORTSPAN <ring> <low> <high>`` fails unless the aborts placed this way hit every offset in that range, measured against the record AW that each target job actually issued. The testbench prints every such abort with its measured offset and its outcome. The model writes the main program, and a scenario adds the prologue and epilogue. Register values in those are taken from the interface specification. ``+TRACE_APB=1`` logs every command.

Without ``tb.timeout`` the cycle limit is twice the sum of the job budgets plus the last doorbell cycle plus 50,000, at most 2,000,000.

Checks
------

Every test makes the checks below. Any of them failing fails the test, and a vector file that cannot be opened or a line that cannot be parsed is a failure too.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Final memory equals ``expect.hex`` under its mask: decoded transport blocks, code-block records, HARQ-out buffers and job records (the ``cycles`` word is masked)
     - scoreboard
   * - Every job of ``jobs.txt`` writes its record exactly once, in ring order, with the done bit and its tag
     - scoreboard
   * - A record's ``cycles`` does not exceed the job's budget and ``budget_overrun`` is clear, for every budget of at least two memory round trips plus 64 cycles
     - scoreboard
   * - A high-ring job's budget clock at its record B response does not exceed its budget
     - scoreboard
   * - A record's ``cycles`` lies between the budget clock at the first valid cycle of its AW less five cycles and that clock plus one, and ``budget_overrun`` is set exactly when ``cycles`` exceeds the job's budget (not compared for a failed descriptor fetch)
     - scoreboard
   * - No strobed byte is written outside ``writable.txt``
     - AXI memory
   * - Every AR and AW is INCR, 64-byte beats, 1 to 8 beats, 64-byte aligned and inside one 512-byte block, and WLAST marks exactly the last beat
     - AXI memory, AXI monitor
   * - AR, AW and W hold VALID and payload until accepted, and WVALID does not drop inside a burst
     - AXI monitor
   * - While ``rst_ni`` is low and for the two synchronizer cycles after it rises, no VALID, RREADY, BREADY, PREADY or interrupt is high, and afterwards RREADY and BREADY stay high
     - AXI and APB monitors
   * - An APB access has at most one wait state outside reset
     - APB monitor
   * - An interrupt output stays low while its ``IRQ_ENABLE`` bit is clear, allowing two cycles after a write that clears it
     - runner
   * - APB reads of the program compare under mask, including ``ID``, ``CPI_BG1``, ``CPI_BG2`` and the ring status at the end
     - runner
   * - Each test starts with an ``ID`` read whose access phase spans the release of ``rst_ni``, and it must complete with the ID value
     - runner
   * - An abort without a stated outcome either claims a candidate job, whose record then has ``aborted`` set, or is logged with code 7, never both. A candidate with ``aborted`` set must be claimed by such an abort, and a candidate without it must show its complete unaborted results.
     - scoreboard
   * - Every read of ``ERR_STATUS`` (entry count and overflow bit), ``ERR_HEAD0`` and ``ERR_HEAD1`` equals the error log replayed from the port trace, and the ``aborted`` bit of every job record equals the outcome of the aborts replayed from the same trace
     - replay of the port trace
   * - No ring holds more jobs fetched and not completed than its ``JOB_ENTRIES`` or issues a fetch while two of its fetches wait for their last beat
     - replay of the port trace
   * - A high-ring descriptor fetch is accepted on AR within 4 counted cycles of its request (see ``dlp_tb_ar_mon``), and never after a normal-ring fetch requested later
     - AR monitor
   * - The record AW of a high-ring job that ends at once follows within four other AWs, counted from 80 cycles after the job falls due
     - engine monitor

Port replay
~~~~~~~~~~~

``run_test.sh`` runs every test with ``+PORT_TRACE`` and then replays its trace with ``python3 -m dlp_model.errlog <trace> --scoreboard <log>``. The replay applies the rules of Error log timing and Abort timing of the interface specification to the port events alone, cycle by cycle. It finds the error events from the descriptors and the error responses in the trace and from the APB accesses answered with PSLVERR, raises each in its source in the cycle the specification gives, lets the log take one held event per cycle in the rotating source order, and enters, loses and pops entries as specified. Each read of the log is compared with the replayed log at the read's access cycle. Each abort write is taken, claims a job, is held or is dropped by the same rules, and a drop raises its code 7 event. A held abort claims an arriving descriptor only below its P, compared modulo 2^16, and in every cycle the oldest held abort whose P the arrived count has reached is dropped, whatever else happens in that cycle. A held abort dropped more than four cycles after the later of its take and the last arrival below its P is reported as a replay problem, which fails the test, and every held abort that is still held when the descriptor at its P arrives is noted in the log. A test fails when the replay differs, and ``--log`` prints every replayed entry and loss.

A code 7 event can be lost to a later drop of its ring, which depends on the cycles of the drops, so the model's entry list cannot say which one is lost. The model therefore lists as replaceable every drop of a ring that no ``WAITDONE`` or ``WAITPEND`` separates from another drop of that ring. The scoreboard lets a replaceable drop be missing from the log, names it in the simulation log, and counts it as a lost event for the overflow bit. The replay reads these lines and fails the test unless the drops it loses to a later event of their source are exactly the missing ones, counted by ring and tag. A drop that the model also marks optional may be missing without a loss in the replay.

A descriptor fetch is an AR of ARID 0 with one to eight beats, and its beats hold the slots from the AR address upwards, each arriving three cycles after its R beat. A beat outside the ring of the burst's first slot is a replay problem. A burst with any failing beat raises one code 1 event from source 0 or 5, three cycles after its last beat, with the burst's address, and each failing slot completes as a failed fetch. The model's list of expected entries cannot know how the fetches group the slots, so it bounds the address of such an entry by the slot's 512-byte block and the ring base, and makes the entry of a failing slot optional when a failing slot at most seven slots before it in the same block may share its burst. It orders a failed fetch after the failed fetches before it but not after the rejections of the slots fetched just before it, because a code 8 event is raised 32 cycles after its beat and a code 1 event only three cycles after the last beat of its burst.

The replay also counts the jobs of each ring whose descriptor fetch has been issued, one per beat of an AR with ARID 0, and whose record has not had its write response, and fails when they exceed ``JOB_ENTRIES`` (32 for the normal ring and 8 for the high ring). A record response in the cycle of a fetch frees its entry first. It also fails a fetch issued while two earlier fetches of its ring (``FETCH_BURSTS``) still wait for their last beat.

The scoreboard takes the budget clock from the ports alone. It starts at the later of the access cycle of the doorbell that made the job visible and the record B response of the ring's predecessor, and a normal-ring clock does not count the cycles in which a high-ring clock runs, up to that high-ring job's record B response. The record's grant may lead its AW by four cycles, and one more cycle on each side covers the cycle in which the clock counts from, so ``cycles`` must lie between the clock at the AW's first valid cycle less five and that clock plus one. The check runs in every top-level test.

A code 9 entry is expected exactly when the budget clock in the cycle of the record's B handshake exceeds the budget and the record has ``budget_overrun`` clear. The clock reads zero in the second cycle after the job's start. A normal-ring clock also stands still in every cycle from the third after a high-ring job's start up to that job's record B response, in which the high-ring clock advances, and in the cycle after that response. The port events fix the clock exactly, and the scoreboard and the replay both decide from it. A high-ring job whose record returns after that B can still pause the normal-ring clock, so the replay decides once the whole trace has been read.

When ``tb.reset_at`` is set, the runner asserts ``rst_ni`` asynchronously in mid-cycle at that cycle, reloads the initial memory, releases reset and starts an ``ID`` read in the first cycle after the logic leaves reset. It then checks that both completion indices read zero and plays the whole APB program again, so the design must run every job correctly after the reset.

Record priority
~~~~~~~~~~~~~~~

The engine monitor times the records of high-ring jobs that end at once, which are those whose record in ``expect.hex`` has ``desc_error`` set, or ``budget_hit`` set at a cap of 0 with no code block run by the model (the last field of ``jobs.txt``). A decode whose budget covers only a cap of 0 also has ``budget_hit`` and a cap of 0 in its record, but it runs its code blocks. Abort candidates and jobs whose slot is used twice are left out, and so is every job after a reset in mid-traffic. The monitor takes the jobs of the ring from ``jobs.txt`` in slot order, gives each descriptor beat of ARID 0 to the next of them and matches the B responses of AWID 0 with the AWs of that ID in order. A job falls due at the later of its check verdict, 32 cycles after the R beat of its descriptor, and the write response of the ring's record before it, since the records of a ring are written one at a time.

The specification does not say how soon after that the record is requested, so the monitor allows 80 cycles for the dispatch and its setup searches. From then on the record's AW must come before a fifth other AW. Four is the smallest count that serving the high ring first and rotating among its clients allows: one AW already on the port, of either ring, and one from each of the other high-ring write clients (HARQ write-back, output and encoder write). A normal-ring AW granted after the record was requested, or a whole high-ring write backlog ahead of it, exceeds the count. The 80 cycles and the count are bounds of the testbench, not of the specification.

Tests
-----

The status is that of the current tree under ``make test`` at seed 1, and every test was also run on the vectors of seed 2, the directed tests on those of seeds 3 to 5 and the random regressions at seeds 1 to 36. All of them pass except those listed in ``dv/known_failing.txt``. A failing test stays in the suite and is listed in ``dv/known_failing.txt`` with the checker that fires. Assertions are switched off over the first clock edge after time zero, because a reset net that starts low sees no falling edge and its flops keep their random value until that edge. They are on for the rest of the reset.

The packed decode and the small-job path were also run at seeds that ``make test`` does not run: ``random_small_z``, ``random_small_z_memory`` and ``random_pack_mix`` at seeds 4 to 30, ``random_jobs`` and ``random_memory`` at seeds 9 to 20, and ``pack_sizes``, ``pack_early_term``, ``pack_close``, ``pack_preempt``, ``pack_abort``, ``pack_read_error``, ``pack_ctrl_toggle``, ``pack_reset``, ``pack_off_same_image`` and ``example_hi_small_z`` at seeds 2 to 8, 175 runs in all. ``random_small_z`` and ``random_small_z_memory`` at seeds 31 to 40 and ``random_pack_mix`` at seeds 41 to 60 followed, another 40 runs. Every run passed, and no job completed after its budget or set ``budget_overrun``. In these ``random_pack_mix`` runs the core started 78 packs of two to seven members and high-ring decodes preempted a pack 24 times, and the other two random tests started 31 packs of two or three. With the memory answering in exactly 100 cycles, ``pack_close``, ``pack_preempt``, ``pack_abort`` and ``pack_ctrl_toggle`` ran the same number of cycles at every seed, because the seed changes only their LLRs. ``make test`` also runs ``random_pack_mix`` at seed 26 (packs of three, four and seven, three of them preempted, a full pack, a larger cap and a claimed abort) and 48 (a preempted pack of six, ``PACK_CTRL`` cleared and an LLR read error), and ``random_small_z_memory`` at seed 29, which closes a full pack and preempts a pack under drawn memory timing.

Once the dispatcher loaded a decode task only while the front end is ready, every test of ``TOP_TESTS`` was run on the tree of c404f08 at seeds 2 and 3, and ``abort_past_p``, ``random_abort``, ``random_abort_apart``, ``abort_before_arrival``, ``pack_abort``, ``enc_abort_sweep``, ``budget_edges``, ``budget_slow_memory`` and ``enc_budget_edges`` at seeds 4 to 10, 279 runs in all. Every run passed, and their port replays found 1,005 aborts claimed and 3,630 dropped with no ``aborted`` flag or log read differing.

The scenarios of ``ring_wrap``, ``err_log_burst``, ``out_backpressure``, ``enc_offer_wait``, ``abort_at_record``, ``ar_backpressure``, ``enc_rate_cross``, ``preempt_last_layer``, ``enc_copy_wait``, ``abort_past_p``, ``harq_order_intake`` and ``pending_intake`` are written by ``dv/tests/gen_cases.py``, which also holds the offsets measured for ``err_log_burst``, ``preempt_last_layer``, ``enc_copy_wait``, ``harq_order_intake`` and ``pending_intake``. The scenarios of ``enc_intake_sizes``, ``enc_crc_span``, ``enc_abort_sweep``, ``enc_preempt_boundary``, ``enc_desc_crc16_split`` and ``enc_desc_rules`` are written by ``dv/tests/gen_enc_intake.py``, which holds the cycles measured for the last two.

The scenarios of ``read_error_charge_llr``, ``read_error_charge_harq``, ``harq_same_buffer_lat20``, ``harq_same_buffer_lat200``, ``harq_distinct_buffers``, ``harq_table_full``, ``desc_reject_burst``, ``desc_fetch_burst_error``, ``record_clock_aw`` and ``late_at_budget`` are written by ``dv/tests/gen_job_path.py``. Those of ``abort_before_arrival``, ``desc_check_qm6`` and ``hi_fetch_first`` are written by ``dv/tests/gen_fetch_ahead.py``, and those of ``fe_read_ahead_tight`` and ``fe_read_ahead_ar_stall`` by ``dv/tests/gen_read_ahead.py``. The scenario of ``example_hi_small_z`` and the streams of ``make pack-rate`` are written by ``dv/tests/gen_pack_rate.py``.

.. list-table::
   :header-rows: 1
   :widths: 16 44 24 16

   * - Test
     - Scenario and what it checks
     - Covers
     - Status
   * - ``example_hi``
     - The specification's example job on the high ring (BG2, Z = 96, rv 2, Qm 4, E = 2,400, full Ncb, six iterations, budget 3,200), first without HARQ combining and writing its HARQ buffer, then as a retransmission that combines in place
     - first end-to-end decode, review 12
     - passes, seed 1
   * - ``z_sweep``
     - Twenty single-block jobs, ten lifting sizes per base graph from Z = 2 (BG1) and Z = 3 (BG2) up to 384, including odd sizes of every lifting set
     - all Z, both base graphs
     - passes, seed 1
   * - ``harq_rv_sweep``
     - rv 0, 2, 3, 1 as four retransmissions of one HARQ buffer with F > 0, once for BG2 (one code block, F = 40) and once for BG1 (two code blocks, F = 40), all queued at once
     - review 1, review 11
     - passes, seed 1
   * - ``qm_sweep``
     - Qm 1, 2, 4, 6 and 8 on BG2 with every rv, and Qm 6 and 8 on BG1 on the high ring
     - de-interleaver for every Qm
     - passes, seed 1
   * - ``rep_e_gt_ncb``
     - E up to 2.8 times Ncb - F, with and without a random HARQ base, Qm 1 and 6, and a limited Ncb
     - corner case E > Ncb, accumulation order
     - passes, seed 1
   * - ``ncb_limited_rv3``
     - rv 3 under a reduced Ncb for BG1 (Z = 384, Ncb 12,000 and a two-block job) and BG2, and an rv 0 then rv 3 pair combined in one limited buffer
     - corner case rv 3 wrap, review 1
     - passes, seed 1
   * - ``filler_span``
     - k0 of rv 1, 2 and 3 inside the filler span (BG2, Z = 96, K' = 320, Ncb 768, and BG1, Z = 15, Ncb 300) and spans that cross the filler positions from rv 0 and rv 3
     - corner case fillers in the span, review 1
     - passes, seed 1
   * - ``c1_crc16``
     - Single code blocks with CRC16: A = 3,824 on both base graphs (K' = 3,840) and the smallest transport block A = 8
     - review 5
     - passes, seed 1
   * - ``c1_crc24a``
     - Single code blocks with CRC24A on BG1: A = 3,832, the first CRC24A size, and A = 8,424, the largest single block
     - review 5
     - passes, seed 1
   * - ``multi_cb``
     - Three BG1 blocks at Z = 384, three BG2 blocks with an E split (``e0_count`` = 1) and a two-block high-ring job with an E split
     - segmentation, CRC24B, output reassembly
     - passes, seed 1
   * - ``back_to_back``
     - Six jobs in each ring, the normal ring rung at once and the high ring rung every 300 cycles
     - ring order, review 7
     - passes, seed 1
   * - ``random_latency``
     - Latency 1 to 150 cycles with AR, AW and W backpressure, R gaps and interleaved R beats, over normal and high-ring jobs with HARQ
     - AXI robustness, review 7, review 8
     - passes, seed 1
   * - ``harq_sat4``
     - Four in-place retransmissions at 8 dB so that the stored buffer saturates, once with rv 0 and once with Qm 1 over rv 0 and 2 from a random base
     - corner case HARQ saturation over four retransmissions
     - passes, seed 1
   * - ``harq_sat4_bg1``
     - The two chains of ``harq_sat4`` on base graph 1 (Z = 24, K' = 520), the first on the normal ring and the second on the high ring
     - corner case HARQ saturation over four retransmissions, base graph 1
     - passes, seed 1
   * - ``same_harq_raw``
     - Two queued jobs on one HARQ buffer in each ring, with writes visible only at the B response and slow responses
     - review 11
     - passes, seed 1
   * - ``harq_order_intake``
     - 25 pairs of a normal-ring decode that writes its HARQ buffer (base graph 2, Z = 16, E = 480) and its in-place retransmission, each pair rung on an idle instance with the memory answering in exactly 100 cycles. The retransmission's doorbell moves by one cycle per pair over 25 cycles around the point at which its task is taken into the front end in the cycle of the first job's last HARQ write response
     - HARQ order when an entry leaves at the intake of a later code block
     - passes, seeds 1 to 5
   * - ``axi_error_harq``
     - SLVERR on one LLR beat of an in-place HARQ combine. The HARQ buffer must keep the previous job's contents, the record sets ``read_error``, ``harq_suppressed`` and ``axi_error``, and the next retransmission combines with the unchanged buffer
     - review 15
     - passes, seed 1
   * - ``axi_error_write``
     - SLVERR on an output write, on a HARQ write-back and on a high-ring job record. The two jobs set ``axi_error``, the record write error still advances the completion index, and the error log holds three write-channel entries
     - error handling of writes
     - passes, seed 1
   * - ``desc_fetch_error``
     - SLVERR on the descriptor fetch of the second of three normal-ring jobs. Its slot completes with tag 0 and ``axi_error``, and the jobs around it complete normally
     - error handling of descriptor fetches
     - passes, seed 1
   * - ``preempt_storm``
     - Three BG1, Z = 384 normal-ring jobs of twelve iterations with twelve high-ring example jobs rung at irregular times, so preemption meets many layer positions including the capped last iteration
     - preempted equals unpreempted, corner case preemption in the capped iteration, review 2, review 8
     - passes, seed 1
   * - ``preempt_sweep``
     - Sixteen BG2 normal-ring jobs held to cap 2 by their budgets, with sixteen high-ring jobs rung every 523 cycles, so preemption lands at a different layer of each normal-ring decode, including the last layer of the capped iteration
     - corner case preemption in the capped iteration, review 7, review 8
     - passes, seed 1
   * - ``preempt_last_layer``
     - Pairs of a normal-ring decode held to cap 2 by its budget (25 of base graph 1 at Z = 24 and 25 of base graph 2 at Z = 64) and a one-iteration high-ring decode, each pair rung on an idle instance with the memory answering in exactly 100 cycles. The high-ring doorbell moves by one cycle per pair over 25 cycles around the point at which the high-ring context starts in the last layer of the normal decode's capped iteration
     - corner case preemption in the last layer of the capped iteration, both base graphs
     - passes, seeds 1 to 3
   * - ``example_hi_loaded``
     - The example job with HARQ combining rung at cycle 5,000 while two BG1, Z = 384 jobs of twenty iterations decode, with latencies up to ``MEM_LATENCY``
     - end-to-end latency target (3,200 cycles from the doorbell)
     - passes, seed 1
   * - ``budget_edges``
     - Budgets of 0, one below the cost at cap 0, the cost at cap 0, one above it, and one below and at a cap boundary, on both rings, and on the normal ring also for a job that can pack (base graph 2, Z = 48, C = 1), whose cost holds T_pack
     - review 9
     - passes, seed 1
   * - ``budget_slow_memory``
     - Latency of 300 to 420 cycles against ``MEM_LATENCY`` = 200 with tight budgets. Data must still be correct, and budgets are not checked
     - review 14
     - passes, seed 1
   * - ``desc_check``
     - Seven descriptors that fail the check (encode opcode, Qm 3, E not a multiple of Qm, ``max_it`` 0, Ncb below K - 2Z, K' inconsistent with A, Z = 97) followed by a valid job
     - descriptor check
     - passes, seed 1
   * - ``reset_mid_traffic``
     - Reset at cycle 3,000 while a BG1 decode, a HARQ combine and a high-ring job are in flight, then an access in the first cycle after reset and the whole program again
     - reset in mid-traffic and access after reset
     - passes, seed 1
   * - ``reset_mid_load``
     - The same jobs with the reset at cycle 700, while the first descriptors and LLR bursts are in flight
     - reset in mid-traffic and access after reset
     - passes, seed 1
   * - ``reset_early``
     - The same jobs with the reset at cycle 12, while the rings are being programmed
     - reset in mid-traffic and access after reset
     - passes, seed 1
   * - ``abort_queued``
     - Abort of a queued normal-ring job behind a long decode. The following job must complete normally
     - review 10
     - passes, seed 1
   * - ``abort_running``
     - Abort of a running three-block BG1 job, with a high-ring job of the same tag that must not be touched
     - review 10
     - passes, seed 1
   * - ``abort_stale``
     - Abort of tag 0x23 written long after that job completed, then a new job with tag 0x23 that must complete normally, and two aborts of one tag on the high ring
     - review 10
     - passes, seed 1
   * - ``random_jobs``
     - Six to ten jobs drawn from the seed: both rings, both base graphs, one to three code blocks, lifting sizes above the smallest, every Qm and rv, limited Ncb, HARQ retransmissions chained in one ring, budgets from below the cap-0 cost up to the full cap, offsets 0 to 4, doorbells spread over 20,000 cycles and sometimes an abort
     - random regression, no job past its budget
     - passes, seeds 1 to 36
   * - ``random_memory``
     - The same kind of job mix with the memory latency, backpressure, R gaps, interleaving and write visibility also drawn from the seed, and sometimes an SLVERR on one LLR beat of a single-block job
     - random regression, review 7, review 8, review 15
     - passes, seeds 1 to 36
   * - ``regs_errors``
     - Reset values of the registers, a read-only write, a write with a partial strobe, unlisted offsets, the error log with its entry format, pop, overflow and clear, the interrupt status and enable with the output pins, doorbell overflow and a doorbell on an empty ring, then a job in each ring and the completion interrupts
     - registers, error log, interrupts
     - passes, seed 1
   * - ``budget_repetition``
     - Five BG2 jobs with heavy repetition on short circular buffers (up to 334 passes over the buffer, k0 on the first filler position, HARQ combining), each budget a few cycles above the cost at its cap so that the cap binds
     - static cap with the repetition term, no job past its budget
     - passes, seed 1
   * - ``err_axi_read``
     - Code 1 on the descriptor fetch, the LLR read (aligned, and the unaligned first beat) and the HARQ read, on both rings
     - error log, interrupts
     - passes, seed 1
   * - ``err_axi_write``
     - Code 2 on the HARQ write-back, output and code-block record writes, and code 3 on the job record, on both rings
     - error log, interrupts
     - passes, seed 1
   * - ``err_desc``
     - Code 8 for ten rejections on both rings, and no entry for a budget-check failure
     - error log, interrupts
     - passes, seed 1
   * - ``err_apb``
     - Codes 4, 5 and 6, writes to read-only registers and partial strobes (answered with PSLVERR, not logged), and ERR_POP and the write-only registers reading zero
     - error log, interrupts
     - passes, seed 1
   * - ``err_abort``
     - Code 7 for an abort dropped at once (a fifth unresolved abort) and for one dropped later, claims of running and queued jobs, and two aborts of one tag. Once the job table let a third decode of a ring start, the test found a high-ring decode that waited behind two others with its first task already offered to the busy front end, so the abort that claimed it did not stop the task and the job wrote its output. The dispatcher now loads a task only while the front end is ready
     - error log, interrupts
     - passes, seed 1
   * - ``err_late``
     - Code 9 from record responses steered to either side of the budget on both rings, including rejected jobs. The memory places each record response 16 to 24 cycles from the budget, taken from the record's ``cycles``, and the testbench fails on a missing or an extra entry
     - error log, interrupts
     - passes, seed 1
   * - ``err_overflow``
     - Pushes into a full log from fetch, AXI, abort and APB events are lost, set the overflow bit and still set the error status, then pop and the write-1-to-clear of the overflow bit
     - error log, interrupts
     - passes, seed 1
   * - ``err_merge``
     - A late record with a write error meets a run of HARQ write errors. The record error, the late completion and the HARQ write errors are raised by three sources, so the first HARQ write error is lost to the next one of its source. The scoreboard requires at least one lost event, the latest of the run kept and overflow set exactly when an event was lost, and the port replay checks every entry and the overflow bit
     - error log, interrupts
     - passes, seed 1
   * - ``err_abort_apb``
     - Aborts dropped at once, on both rings while they are idle and as fifth unresolved aborts behind a long normal-ring decode, each with a logged APB access (an unlisted offset, a doorbell past the ring size, or a base or size write while jobs are pending) started 0 to 10 idle cycles after the abort write, and the same accesses 0 to 10 idle cycles before one. Claims of a running and of queued high-ring jobs sit between such accesses, and every other access has a read-only write or a partial strobe next to it. The order of each access and the code 7 entry follows the Error log timing section of the specification, which the port replay checks entry by entry, and every field is compared. At seed 1 the access was logged first after 0 and 1 idle cycles and the drop first from 2 on. The scenario is written by ``dv/tests/gen_err_abort_apb.py``
     - error log, abort
     - passes, seeds 1 to 8
   * - ``irq_lines``
     - Each interrupt line against its enable, its status bit and its clear, quiet while disabled
     - error log, interrupts
     - passes, seed 1
   * - ``irq_set_wins``
     - Clears written back to back during 32 completions and 4 read errors, so that a clear meets a new event in the same cycle
     - error log, interrupts
     - passes, seed 1
   * - ``cov_lifting_sets``
     - Five single-block jobs with the lifting sets that ``z_sweep`` leaves out: BG1 set 2 at Z = 10 and 320, BG2 set 3 at Z = 7 and 224, and BG2 set 6 at Z = 52
     - all Z, both base graphs
     - passes, seed 1
   * - ``cov_regs``
     - Misaligned reads and writes of a global and a ring register, ``Q_*_FETCH`` before and after a job in each ring, ``ERR_HEAD1`` of the empty log, and ``PACK_CTRL`` with its reset value of 1, writes of 0, 1 and all ones (reserved bits read 0) and an ignored partial-strobe write
     - registers, error log
     - passes, seed 1
   * - ``enc_example``
     - The example encode on the normal ring: BG1, Z = 384, C = 3, rv 0, Qm 8, E = 12,288, with a budget that covers its static cost
     - first end-to-end encode
     - passes, seed 1
   * - ``enc_z_sweep``
     - Single-block encodes of every lifting size, 51 for BG1 and 50 for BG2, spread over the seeds, with the list of Z printed. BG2 at Z = 2 cannot carry a legal transport block (K = 20 < 24), so it is run as a rejected descriptor
     - all Z, both base graphs, all lifting sets
     - passes, seed 1
   * - ``enc_rv_ncb``
     - rv 0 to 3 with full and limited Ncb, rv 3 wrapping under a reduced Ncb, fillers inside the selected span and E larger than Ncb - F
     - review 1 for the encoder, rate matching
     - passes, seed 1
   * - ``enc_qm_sweep``
     - Qm 1, 2, 4, 6 and 8 with E not a multiple of 64, code blocks starting mid-byte and the output at an odd byte address
     - interleaving, shared bytes, WSTRB
     - passes, seed 1
   * - ``enc_rate_cross``
     - Eighty single-block encodes on both rings, every rv with full and limited Ncb and every Qm, on base graph 1 (Z = 16, K' = 216, Ncb 320 or 700) and base graph 2 (Z = 16, K' = 112, Ncb 128 or 500), with E of 480 or 1,200 and output addresses at byte offsets 0 to 6
     - rate matching and interleaving for every rv, Ncb and Qm on both base graphs
     - passes, seed 1
   * - ``enc_loopback``
     - An encode whose output the testbench maps to LLRs of magnitude m after its record returns, then a fenced decode of those LLRs, which must pass its TB CRC and return the transport block. The testbench compares its LLRs with the ones the model placed, and fails a decode that reads them before the encode completed
     - encoder against decoder, fence
     - passes, seed 1
   * - ``enc_fence_raw``
     - A decode writes its transport block, and the next job of its ring, fenced, encodes from that address, with memory that makes writes visible only at the B response
     - review 18 (fence)
     - passes, seed 1
   * - ``enc_dec_mixed``
     - Encodes and decodes interleaved in both rings. The engine monitor requires windows in which the encoder and the decoder of one ring both have bursts outstanding and prints them
     - review 19 (per-engine ring order), completion order
     - passes, seed 1
   * - ``enc_preempt_storm``
     - High-ring encodes rung at many points of long normal-ring encodes. The normal-ring output must equal the model's unpreempted output and every high-ring encode must meet its budget
     - encoder preemption, review 13
     - passes, seed 1
   * - ``enc_abort``
     - Aborts of a queued and of a running encode on each ring, with the rest of the ring checked
     - abort of encodes
     - passes, seed 1
   * - ``enc_axi_error``
     - Read and write errors during encodes, their records and error-log entries, and the jobs after them
     - AXI errors of the encoder clients
     - passes, seed 1
   * - ``enc_budget_edges``
     - Encodes with budgets below, at and above their static cost on both rings: below completes with budget_hit and no data traffic, the others complete within their budget
     - encode budget
     - passes, seed 1
   * - ``enc_fe_rate``
     - A normal-ring decode whose front end reads while a normal-ring encode runs beside it, at 192-cycle memory; the engine monitor prints the LLR read rate of each read phase
     - review 17, decode front-end rate
     - passes, seed 1
   * - ``ring_wrap``
     - Twenty-five decodes and encodes through a high ring of four slots and a normal ring of five. Each ring is refilled three times as its jobs complete, with doorbells of up to five jobs that cross the end of the ring, one that fills the ring completely and one that fills it from empty, so that the producer, fetch and completion indices wrap several times. The producer index is read after every doorbell, and the fetch and completion indices at the end
     - ring index wrap, slot reuse
     - passes, seeds 1 to 3
   * - ``err_log_burst``
     - Two error events land in one cycle while the log holds 15 or 16 entries: an unmapped APB access against a descriptor rejection on the normal ring and against a failed descriptor fetch on the high ring, an abort dropped at once against a rejection, and a failed fetch against a rejection on the other ring. Memory answers in exactly 64 cycles, and each pair is swept over 17 to 25 cycle offsets around the offset at which the two coincide. With one free entry exactly one of the two is logged and ``ERR_STATUS`` reads 16 entries and overflow. Either of the two is accepted for the last entry. With a full log both are lost
     - error log, overflow
     - passes, seeds 1 to 3
   * - ``out_backpressure``
     - Three-block BG1 and single-block BG2 decodes with HARQ write-back on both rings, with BG1 encodes beside them, while AWREADY and WREADY are held low for 500 of every 1,000 cycles on top of 60 and 70 % readiness, and B responses for 700 of every 1,300 cycles. ``MEM_LATENCY`` is 1,400, so the budgets still hold. Results byte-exact
     - output unit under write backpressure
     - passes, seeds 1 to 3
   * - ``enc_offer_wait``
     - 154 encodes: one small encode per ring with the two doorbells from 24 cycles apart to the same cycle and back, two per ring rung together, long normal-ring encodes back to back with high-ring encodes rung around the hand-over, and an encode queued behind one whose read fails or which is aborted while running
     - encode dispatch, encoder preemption
     - passes, seeds 1 to 3
   * - ``abort_at_record``
     - Aborts written from 1,200 cycles before to 200 cycles after the record AW of their job, and at every cycle from 30 before to 10 after, over 56 decodes and 56 encodes on the normal ring and 30 decodes on the high ring. Each target is rung alone behind a job that carries the tag of the previous target, and the testbench places the abort against the record time of a reference job of the same kind. For every abort either the job's record says aborted, or the job completed with its complete results and the abort was logged with code 7. The job rung after the abort with the same tag must complete normally, and every offset from 12 cycles before to 4 after the record AW must be hit. On a copy of the tree with ``dlp_jobq_ring`` and ``dlp_jobq_chk`` as they were before the job whose record is granted was left out of the abort search, the three aborts written 2 cycles before the record AW (a decode and an encode on the normal ring, a decode on the high ring) are neither claimed nor logged, and the test fails on the missing code 7 entries
     - review 10, abort against the completion of the same job
     - passes, seeds 1 to 3
   * - ``abort_past_p``
     - Thirty-two rounds, 24 on the normal ring and 8 on the high ring, each on an idle instance with memory answering in exactly four cycles and APB transfers back to back. A round rings a job whose descriptor fetch fails (SLVERR on its slot) and writes one to four aborts while ARREADY is held low, so they are held with the failed slot as the last below their P. One of them carries the tag of a job rung right after, past P. When ARREADY rises, four to six more aborts are written on back-to-back transfers, starting from one cycle before to seven cycles after the rise, so that the arrival of the failed descriptor falls on every phase of the burst, including the cycle a + 2 of a write. In four rounds a job with the tag lies below P and is claimed at its arrival by the held abort, and a second abort with that tag stays held beside it. The job past P must complete with its full results and ``aborted`` clear, and every other abort must be logged with code 7. ``ERR_STATUS`` is read on back-to-back transfers after each burst and the log is drained entry by entry after each round, so the port replay checks the cycle of every code 7 entry through the entry counts and the order of the entries. The port events that place a round in the window of the held-abort drop are the error R beat of the failed slot, the abort writes whose cycles a + 2 fall from that arrival to the arrival of the descriptor past P, and the R beat of that descriptor. Its AR comes three cycles after the previous arrival, so at a latency of four cycles it arrives eleven cycles after the failed one. On the tree before the fix the replay found 134 reads that differed at seed 1, among them the read of cycle 1,039 that counted one entry where the drop of cycle 1,036 gives two, because the take of a write in that cycle delayed the drop. The job past P completed with ``aborted`` clear in all 32 rounds there, and also with the latency set to 1 and 2 cycles, so this scenario did not make the old design claim it. The scenario is written by ``dv/tests/gen_cases.py``
     - abort past P, review 28
     - passes, seeds 1 and 2
   * - ``random_abort``
     - Eight to twelve episodes on the normal ring, the high ring or both, each drained before the next. An episode rings one to four short decodes and encodes per ring with tags drawn from 1 to 4, fails the descriptor fetch of at most one job per ring, and writes bursts of one to six aborts (tags 1 to 4, or tags no job carries) right after a doorbell or up to 400 cycles later, so that the table of four fills and further aborts meet drops and arrivals. ARREADY is held low over the doorbells of half of the episodes. The memory latency (1 to 17 cycles, or 40 to 192), response reordering and back-to-back APB transfers are drawn per seed. Results are compared with the model, every job that an abort may claim shows either ``aborted`` or its full results, and the port replay checks every ``aborted`` flag and the cycle of every code 7 entry. When both rings drop aborts in consecutive cycles, a code 7 event can be lost to a later one of its source, as Error log timing specifies. The scoreboard accepts such a missing entry only when the port replay loses that drop (see Port replay). One drop was lost this way at seeds 2 and 4 and two at seed 8. At seed 1 it found that the high-ring rate-recovery fetch filled the lanes past E of its last beat from the shared read bus, so the beat changed while it waited, and the fetch now zeroes those lanes
     - abort past P, reused tags, full abort table, review 28
     - passes, seeds 1 to 8, and ``make test`` runs seeds 1, 2 and 4
   * - ``random_abort_apart``
     - The episodes of ``random_abort`` drawn under their own name, with the second ring of an episode started 1,400 cycles after the first, so that the drops of the two rings do not meet. Seeds 6, 7 and 8 drew latencies of 2 to 14 cycles and the others 56 to 171
     - abort past P, reused tags, full abort table, review 28
     - passes, seeds 1 to 8
   * - ``ar_backpressure``
     - Eleven decodes (HARQ combining from a random base, two retransmissions, one to ten code blocks) and eleven encodes (up to ten code blocks) on both rings at the default memory latency, while ARREADY is high in 70 % of cycles and is held low for 350 of every 3,000 cycles, for 200 to 400 cycles from 1 to 101 cycles after a descriptor fetch (16 to 18 such windows per run), from 120 to 520 cycles after each doorbell rung after the start and from 500 cycles before to 200 cycles after each abort. Three normal-ring encodes, two high-ring encodes and a ten-block high-ring decode are aborted while they read, the last encode of each ring on a quiet port so that its own AR waits across the abort write. ``dlp_tb_ar_mon`` checks the read-burst limits, the job of every read and the reads of each aborted job. The run must also contain an AR that waited 200 cycles, a decode and an encode of each ring whose first read waited 64 cycles, a high-ring job whose first read waited beside a normal-ring job of its engine, and an aborted encode of each ring whose AR was waiting at the abort write. Results, records and the error log are compared with the model. At seeds 1 to 8 at most 31 bursts were outstanding, 28 of IDs 1, 3 and 5, four of each encoder ID and 24 of IDs 1 and 3 beside the normal-ring encoder, and an AR waited up to 1,315 cycles. Before the encoder stopped its reads at the end of its running code block, an aborted encode issued one to four reads after the abort for a code block that it had not started, at every seed
     - AXI read-address backpressure, read-burst limits, abort of an encode with reads queued
     - passes, seeds 1 to 8
   * - ``enc_copy_wait``
     - Twelve pairs of a normal-ring encode and a high-ring encode, each pair rung on an idle instance with the memory answering in exactly 100 cycles. The normal-ring encode has 69 base graph 2 code blocks at Z = 10, K' = 80 and Ncb = 80, so that Ncb - F = 60 and its copy has a wait and an extension phase. Its first nine blocks carry E = 20,000, so their output holds every later copy until a circular buffer frees. The high-ring encode hands its block to the copy stage 2 to 13 cycles after the ninth normal-ring copy starts, one cycle later per pair, so that it meets the normal-ring copy in its wait and in its extension phase. Results byte-exact
     - encoder copy stage, normal-ring copy held in its wait and extension phases
     - passes, seeds 1 to 3
   * - ``out_record_wait``
     - A normal-ring block of exactly 16 output beats with no flush claim and a high-ring block of 15 beats with a claiming flush, while the write channel is held off from cycle 0 for 10,000 of every 16,000 cycles, so that the code-block record request of ``dlp_out`` waits for its beat slot on each ring. Results byte-exact
     - output unit, record request against a full beat queue
     - passes, seeds 1, 2, 3 and 7
   * - ``record_clock_aw``
     - 33 normal-ring and 24 high-ring jobs with the memory answering in 10 to 12 cycles and AWREADY high in 8 % of cycles. Decodes that write their output and HARQ buffers and encodes alternate with jobs that complete as soon as their descriptor is checked (c = 0, a budget one below the static cost, a budget of 3) and small decodes, so that such a record is granted while an AW of a later job waits for AWREADY. The normal ring is rung at once, and the high ring in three groups from cycle 3,000, so that normal-ring clocks both run and pause. A record whose ``cycles`` is taken before the AW arbiter grants it then falls below the range of the record-clock check
     - record ``cycles`` and ``budget_overrun`` at the record AW
     - passes, seed 1
   * - ``enc_intake_sizes``
     - Twenty-two encodes on each ring, all rung at once, so that every encode starts as the one before it leaves. They hold CRC16 single blocks with no fillers (base graph 1 at Z = 8 and 160, base graph 2 at Z = 384 with A = 3,824), with the fewest fillers of odd lifting sizes (two and six), with the most fillers (A = 8 at Z = 11, where K' = 24 is just above 2Z, and at Z = 2) and with K' on a column boundary (base graph 2, Z = 64, K' = 576). A = 3,824 and 3,832 sit on both sides of the CRC switch on both base graphs, where base graph 2 also goes from one to two code blocks. A = 8,424 and 8,440 and A = 16,824 and 16,848 are the sizes at which base graph 1 goes from one to two and from two to three code blocks, and A = 7,608 and 7,632 those at which base graph 2 goes from two to three, with no fillers at A = 8,424, 16,824 and 7,608. One job has ten blocks of 49 bytes. Each transport block ends at a chosen byte of its 64-byte word (the first, the last or an inner byte), the high ring at the mirrored byte, and three multi-block jobs split E unevenly. The memory answers in 16 to 120 cycles with ARREADY high in 60 % of cycles and low for 90 of every 1,700, R gaps in 30 % of cycles and R beats of different IDs interleaved. Results byte-exact
     - encoder intake, CRC attachment and segmentation at the filler and code-block-count edges, unaligned transport blocks under read backpressure
     - passes, seeds 1 to 3, 23,859 cycles at seed 1
   * - ``enc_crc_span``
     - A normal-ring encode of 241 code blocks of base graph 2 at Z = 4 with K' = K = 40 (A = 3,832, 16 payload bits per block), so that the first byte of the CRC24A ends block 239 and its other two bytes are the payload of block 240. A high-ring encode is rung in its middle, and a two-block encode of the same A is queued behind it. The memory answers in 16 to 120 cycles with R gaps in 20 % of cycles. Results byte-exact
     - transport-block CRC across a code-block boundary, no fillers, 241 code blocks
     - passes, seeds 1 to 3, 49,959 cycles at seed 1
   * - ``enc_abort_sweep``
     - Rounds of a victim encode and a follower encode rung together on an idle ring, 22 rounds on the normal ring and 16 on the high ring, with the memory answering in exactly 32 cycles. The victim has three code blocks of base graph 2 at Z = 144 and K' = 1,320, 162 bytes each from byte 5 of a beat, so that both block boundaries lie inside a beat. Its abort is placed against the record AW of a reference victim, as in ``abort_at_record``, once right after the doorbell, so that it is held until the descriptor arrives, and at every cycle of a window of seven (normal ring) or five (high ring) cycles around the last abort that claims the victim before it starts, before its second block starts and before its third block starts. Six more victims get a read error on one beat of their source instead, in each code block. The followers are small single blocks, every third one a base graph 1 block of A = 3,880, and they are compared byte for byte. Each victim must show ``aborted`` or its full results, and the port replay checks its ``aborted`` flag. At seed 1 each window held both outcomes. Measured as the access cycle of the abort write after that of the doorbell, the normal-ring victim started with the abort at 73 cycles and not at 72, and its second and third blocks started with the abort at 149 and 404 cycles and not at 148 and 403. The high-ring victim started at 73 and not 72, and its later blocks at 404 and 695 and not at 403 and 694
     - abort of encodes at their code-block starts, held aborts, read errors in each code block, the encode queued behind a stopped one
     - passes, seeds 1 to 3, 49,434 cycles at seed 1
   * - ``enc_preempt_boundary``
     - Twenty-nine pairs on an idle instance with the memory answering in exactly 32 cycles. Each pair rings the three-block victim of ``enc_abort_sweep`` on the normal ring with a follower queued behind it, and a high-ring encode 4 cycles before to 329 cycles after it. Rung alone, an encode starts about 73 cycles after its doorbell with its first source beat about 37 cycles later, and the victim starts its second and third blocks about 150 and 405 cycles after its doorbell. The high-ring doorbell therefore starts both encodes together in five pairs, and in steps of three cycles moves the high-ring start and its first source beats across the start of the second victim block (40 to 73 cycles) and of the third (296 to 329 cycles). Every fourth high-ring encode has two code blocks. Every third victim is aborted 70 cycles after the high-ring doorbell. The high-ring encodes, the followers and the victims that were not aborted are compared byte for byte
     - encoder preemption at code-block starts, a high-ring start against an abort and against a follower start
     - passes, seeds 1 to 3, 55,966 cycles at seed 1
   * - ``enc_desc_crc16_split``
     - Five descriptors with C > 1 and A <= 3,824 that meet every other rule of the check, C (K' - 24) = A + 24 included, so that they would split a transport block with a CRC16 over several code blocks: encodes of base graph 1 at Z = 26 (A = 1,000, C = 2, K' = 536) and of base graph 2 at Z = 208 and 384 (A = 3,816, C = 2, K' = 1,944), and decodes of base graph 2 at Z = 56 (A = 1,000, C = 2) and of base graph 1 at Z = 26 (A = 2,024, C = 4). Each is rung on its own, on both rings, with a valid job of the same ring behind it. Each must complete with ``desc_error``, a code 8 entry and no data traffic, and the valid job must run
     - descriptor check of the transport-block CRC rule for several code blocks
     - passes, seeds 1 to 3, 7,497 cycles at seed 1. Before ``dlp_jobq_setup`` applied the rule, all five ran as jobs
   * - ``enc_desc_rules``
     - Fourteen encode descriptors on the normal ring and seven of them again on the high ring, each breaking one rule of the check and each followed by a valid encode: A = 0, C = 0, C > 1 with K' - 24 not a multiple of 8 and with C (K' - 24) other than A + 24, K' = 2Z, K' = K + 8, Ncb = N + 1 and K - 2Z - 1, ``e1`` = 0 and ``e0`` = 0 where they are in use, ``e1`` not a multiple of Qm, ``e0_count`` = C + 1, Qm = 5 and Z = 385. Each must complete with ``desc_error``, a code 8 entry and no data traffic, and the error log is drained between the rings. Results byte-exact
     - descriptor check of encodes
     - passes, seeds 1 to 3, 14,325 cycles at seed 1
   * - ``read_error_charge_llr``
     - Six normal-ring decodes rung at once and a high-ring pair rung at cycle 20,000. SLVERR answers the beat that holds the last LLR byte of three normal-ring jobs (a single block, the second block of a two-block job, and a single block whose LLR area starts at byte 35 of a beat) and of the first high-ring job, and the job behind each of them is clean. The failing jobs other than the unaligned one combine a random HARQ buffer and write it back, so a write-back that is not suppressed would show, and the clean ones combine a zeroed buffer and pass their CRC. The model charges each error to the job and code block whose LLR area holds the beat: that job sets ``axi_error``, that code block ``read_error`` and ``harq_suppressed``, the HARQ-out buffer keeps its contents and the code 1 entry carries that job's tag, while the job behind must match the model byte for byte with ``axi_error`` clear
     - read errors charged by tag, error on the last burst of a job
     - passes, seeds 1 to 3, 23,227 cycles at seed 1. The job behind a failing job issued its first read 212 cycles after the failing beat at seed 1, because the front end takes the next code block only once the failing one has entered finalize, so the charge by tag and the charge to the last task issued give the same result until the front end reads ahead
   * - ``read_error_charge_harq``
     - The jobs of ``read_error_charge_llr`` with SLVERR on the beat that holds the last byte of the failing jobs' HARQ-in area instead. The fifth normal-ring job combines without write-back, so its code block sets ``read_error`` alone
     - read errors charged by tag, error on the last HARQ burst of a job
     - passes, seeds 1 to 3, 23,227 cycles at seed 1
   * - ``harq_same_buffer_lat20``
     - Retransmissions queued right behind the job whose HARQ-out they combine, with writes visible only at their B response and the memory answering in 16 to 20 cycles. On the normal ring an rv 0 job writes buffer A, rv 2 combines A in place, rv 3 combines A into buffer B and rv 1 combines B back into A, and a two-block rv 0 job is followed by its rv 2 retransmission. On the high ring an rv 0 and rv 2 pair shares one buffer. Results byte-exact, and the engine monitor fails a HARQ read that overlaps a HARQ write of its ring still waiting for its response
     - HARQ ordering by range, retransmission on one buffer, short latency
     - passes, seeds 1 to 3, 9,119 cycles at seed 1. With the ordering by range, 42 of the 72 normal-ring HARQ read bursts were issued beside a HARQ write of the ring awaiting its response, none of them overlapping it
   * - ``harq_same_buffer_lat200``
     - The jobs of ``harq_same_buffer_lat20`` with the memory answering in 196 to 200 cycles and ``MEM_LATENCY`` at 208
     - HARQ ordering by range, retransmission on one buffer, long latency
     - passes, seeds 1 to 3, 10,191 cycles at seed 1
   * - ``harq_distinct_buffers``
     - Ten normal-ring decodes (two of two blocks) rung at once and three high-ring decodes rung at cycle 3,000, each combining a random HARQ buffer of its own and writing it back in place, with writes visible at their B response. Results byte-exact. The test requires at least one HARQ read burst issued while a HARQ write-back burst of its ring waits for its response (``tb.harq_beside``), which the ordering by range allows and the earlier rule, which held every HARQ read until all earlier HARQ writes of the ring had their responses, did not
     - HARQ reads not held by unrelated writes
     - passes, seeds 1 to 3, 14,554 cycles at seed 1, with 72 of 164 normal-ring and 10 of 30 high-ring HARQ read bursts issued beside a HARQ write of the ring. It fails on the tree before the ordering by range, whose HARQ reads waited for every earlier HARQ write of the ring, where none is
   * - ``harq_table_full``
     - A normal-ring decode of 41 code blocks (base graph 2, Z = 16, K' = 120, Ncb = 256, one iteration) writing its HARQ buffer while the memory holds every B response of AWID 1 until cycle 8,000, and an rv 2 retransmission queued behind it that combines the same buffer in place. Each write-back is one burst, so the HARQ-out ranges fill the ring's HARQ order table before the write client runs out of outstanding bursts, and no further code block is taken until the responses return. Results byte-exact
     - HARQ order table full
     - passes, seeds 1 to 3, 25,924 cycles at seed 1. With the ordering by range, eight write-backs were issued before the first HARQ write response and the LLR reads stopped at block 7 until then. The tree before it issued sixteen, the write client's limit of outstanding bursts, and read up to block 17
   * - ``desc_reject_burst``
     - Ten high-ring descriptors and, from cycle 12,000, eleven normal-ring ones, each ring rung with one doorbell. Thirteen descriptors, each breaking one rule of the check (Qm 3, E not a multiple of Qm, ``max_it`` 0, Ncb below K - 2Z, K' inconsistent with A, Z = 97, an unaligned HARQ-in address, ``e0_count`` above C, A not a multiple of 8, and an encode with Z = 97), sit in runs of up to three consecutive slots between valid decodes and a valid encode, so that a ring fetching ahead sees them arrive in consecutive cycles. The memory answers in exactly 40 cycles, and ``ERR_STATUS`` is read on back-to-back transfers for 500 reads after each doorbell, so that the port replay checks the cycle of every code 8 entry, raised 32 cycles after the descriptor's R beat, through the entry counts. The rings run one after the other, because rejections of both rings in consecutive cycles can lose events to later events of the same source, which the model's list of entries does not predict
     - descriptor check with a fixed delay, rejections back to back
     - passes, seeds 1 to 3, 14,443 cycles at seed 1 with the fetch ahead, where each ring fetched its first eight slots in one burst and the rejections of consecutive slots arrived in consecutive cycles. One slot per fetch, 76 to 82 cycles apart, passes too
   * - ``desc_fetch_burst_error``
     - Eight high-ring decodes and, from cycle 15,000, fourteen normal-ring ones, each ring rung with one doorbell, so that a ring fetching ahead reads several slots per burst. SLVERR answers slot 5 of the high ring and slots 3, 10 and 11 of the normal ring. Each failing slot completes with tag 0 and ``axi_error``, and the other jobs run. The port replay raises one code 1 entry per failing burst three cycles after its last beat, with the burst's address, and ``ERR_STATUS`` is read as in ``desc_reject_burst``. The model expects one entry per failing slot, with an address from the slot's 512-byte block (or the slot after the failing slot before it) up to the slot, and the entry of slot 11 only if it does not share a burst with slot 10
     - descriptor fetch ahead, failing beat inside a fetch burst
     - passes, seeds 1 to 3, 20,645 cycles at seed 1 with the fetch ahead, where slots 0 to 7 of each ring came in one burst, so the high-ring entry and the first normal-ring entry carry the address of slot 0, and slots 10 and 11 came in bursts of their own. The replay of the tree before the burst rule differs from that run in five reads. One slot per fetch passes too, with four entries
   * - ``fe_read_ahead``
     - Eight BG2, Z = 40 decodes on the normal ring at 200-cycle memory, the first four retransmissions (rv 0, 2, 3, 1) on one HARQ buffer with combining from the second on, the last four on buffers of their own, and the example job on the high ring rung at cycle 1,500. The front end reads the HARQ and LLR data of the next job ahead into its staging buffer, the reads of a retransmission wait for the write-back of the job before it, and results are byte-exact
     - normal-ring reads ahead with HARQ ordering
     - passes, seed 1, example job 2,293 cycles
   * - ``abort_before_arrival``
     - Three rounds on the normal ring and then three on the high ring from cycle 30,000, with the memory answering in 100 to 192 cycles and APB transfers back to back, so that every abort is taken before the descriptors below its P arrive. The first round rings three decodes, the first and the third with one tag, and writes an abort of that tag and an abort of a tag that no job carries right after the doorbell. On the high ring ARREADY is also held low over that doorbell for 320 cycles. The first abort is held and claims the first job when its descriptor arrives, while the third job runs. The second is held and is dropped with code 7 once the last descriptor below its P has arrived. The second round rings a long decode (base graph 1, Z = 384) and a fenced decode, and 600 cycles later a decode of another tag and one with the fenced job's tag on a second doorbell, followed at once by an abort of that tag. The abort claims the fenced job at its take, before the second doorbell's descriptors arrive, and the job of the same tag below its P runs. The third round is the same without a second job of the tag below P, so the abort leaves no code 7 entry, and a job of the tag rung past P runs. The claimed jobs are expected to complete with ``aborted`` and no data traffic, and the others are compared byte for byte. ``ERR_STATUS`` is read on back-to-back transfers for 200 reads after each abort, so that the port replay checks the cycle of each code 7 entry and the ``aborted`` flag of every record
     - abort held before its descriptors arrive, claim at the take with descriptors below P still to arrive, tag reuse below and past P
     - passes, seeds 1 to 3, 49,735 cycles at seed 1. At seed 1 the first descriptor of the first round arrived 142 cycles after the take of the first abort on the normal ring and 437 cycles after it on the high ring, and in the second and third rounds the second doorbell's first descriptor arrived 127 to 183 cycles after the take
   * - ``desc_check_qm6``
     - Sixteen descriptors with Qm = 6, twelve on the normal ring rung at once and four on the high ring rung at cycle 12,000. Eight of them use an E that is even but not a multiple of 3, four in ``e0`` (decodes with E = 1,024, 2,402 and 2,410, an encode with 2,426) and four in ``e1`` (decodes with 2,404 and 4,194,298 and ``e0_count`` = 0, a two-block decode with 4,814, an encode with 2,408). Their base-4 digit sums fold to 1, 2, 4, 5 and 7, and the digit sum of a 24-bit E, at most 36, never folds to 8 or 9. Each must complete with ``desc_error``, a code 8 entry and no data traffic. The other eight run with E a multiple of 6, among them a decode with a rejected value in ``e0`` and ``e0_count`` = 0 and one with a rejected value in ``e1`` and ``e0_count`` = C. Results byte-exact
     - descriptor check of E for Qm = 6
     - passes, seeds 1 to 3, 13,868 cycles at seed 1
   * - ``hi_fetch_first``
     - Sixteen rounds 9,000 cycles apart with the memory answering in exactly 184 cycles. Each round rings a normal-ring decode of base graph 1 at Z = 384 with three code blocks, Qm = 8 and HARQ combining, whose HARQ and LLR reads hold all 28 normal-ring read bursts from about 260 cycles after its doorbell. A one-block normal-ring decode is rung 264 cycles after that doorbell in the first round and 6 cycles later in each further round, and a one-block high-ring decode on the next APB transfer, 4 or 5 cycles later. The high-ring fetch is then requested while the normal-ring fetch waits for a read burst, and ``tb.fetch_beside`` requires this in all sixteen rounds. Results byte-exact
     - high-ring fetch beside a waiting normal-ring fetch
     - passes, seed 1, 141,344 cycles. Every high-ring fetch AR came 4 cycles after its doorbell, ahead of the normal-ring fetch, which waited 82 to 172 cycles
   * - ``pending_intake``
     - 25 groups of a normal-ring decode of two code blocks (base graph 2, Z = 208, E = 480, writing its HARQ buffer) and a one-block decode rung on its own doorbell, each group on an idle instance with the memory answering in exactly 100 cycles. The second code block has all its reads issued ahead and waits while the first one finalizes. The one-block decode's doorbell moves by one cycle per group over 25 cycles around the point at which its task is offered in the cycle in which the soft buffer goes idle with that code block waiting. Results byte-exact
     - task intake while a waiting task enters the soft buffer
     - passes, seeds 1 to 3, 99,967 cycles at seed 1
   * - ``example_hi_small_z``
     - The example job with HARQ combining rung six times at irregular points while 48 normal-ring decodes of base graph 2 at Z = 48 (A = 360, QPSK, E = 1,200, HARQ combining and write-back, eight iterations each) are rung at once with packing on, the memory answering in 192 cycles. Every high-ring job must complete within its 3,200-cycle budget from its doorbell. Results byte-exact
     - end-to-end latency target beside packs of small Z
     - passes, seed 1, with one code block per decode, 22,346 cycles
   * - ``et_first_layer``
     - Three decodes of base graph 2 with rv 2, Ncb = 42 Z and E = Z, two on the normal ring (Z = 8 and 96) and one on the high ring (Z = 16), eight iterations each. k0 is then 21 Z, so the only column received is column 23, the degree-1 parity column of row 13, and every other column loads as zero apart from the fillers. Row 13 is the first layer of the base-graph-2 schedule and fails in every lane whose column-23 bit is 1, while no sign ever changes. Each decode must run all eight iterations without ``early_term``. Results byte-exact
     - early termination with a failing check only in the first layer of an iteration, m18
     - passes, seeds 1 to 3, 6,305 cycles at seed 1. The copy with m18 fails at seeds 1 to 3
   * - ``record_ring_priority``
     - Six rounds 30,000 cycles apart, with AWREADY high in 5 % of the cycles and the memory answering in 100 to 192 cycles. Each round rings twelve high-ring jobs that end at once (two of them in all with C = 0, the others decodes and encodes with a budget one below their static cost) ahead of a high-ring job with a write backlog. In four rounds this is a one-iteration decode of base graph 1 at Z = 384 with E = 2,400 that writes back its whole HARQ buffer, and in two it is an encode of ten code blocks. Four normal-ring jobs that end at once are rung with each round and six more 600 to 1,500 cycles later. Every budget is at least 4 L + 512, above which the model expects no late completion of a job that ends at once. The engine monitor times every high-ring record against the other AWs (see Record priority), and at least twelve of them must fall due while high-ring data AWs are issued (``tb.record_beside``)
     - high-ring record beside a normal-ring record and a high-ring write backlog
     - passes, seeds 1 to 3, 153,733 cycles at seed 1, with 72 records timed, 17 of them beside high-ring data writes, and at most one other AW past the grace. It fails on tree ``5bb9a4b``, whose single record command holds a waiting normal-ring record, where at seed 1 four high-ring records came after 24 to 45 other AWs past the grace
   * - ``fe_read_ahead_tight``
     - 56 normal-ring decodes rung at cycles 0, 2,000 and 5,000, and six high-ring decodes rung from cycle 3,100 to 44,000, with the memory answering at latency 0 and ARREADY always high, so that normal-ring bursts are granted back to back and a burst's first beat can come in the cycle after its AR. The normal ring carries 94 code blocks. 48 jobs are single blocks of base graph 1 at Z = 16 to 96 and of base graph 2 at Z = 8 to 192, and eight jobs have two to nine blocks at Z = 32 to 144 with CRC24A, five of them with uneven E. Every Qm and rv occurs, 20 jobs limit Ncb, and ``max_it`` is 1 to 4. 34 jobs combine a HARQ buffer, seven of them retransmissions that combine the buffer of a job up to six slots before and write it back in place. In 23 of the 92 pairs of consecutive code blocks the HARQ and LLR beats of the pair exceed the 128 beats of the staging buffer. ``MEM_LATENCY`` is 16 and every budget is the static cost at ``max_it`` plus 40 cycles. ``tb.ahead_min`` of 30 and ``tb.staged_min`` of 24 require the reads ahead at the ports, and ``dlp_tb_ar_mon`` checks the read-burst limits and the job of every read. Results byte-exact
     - normal-ring reads ahead with R beats right behind their AR grant, staging-buffer room with two code blocks waiting, preemption by the high ring
     - passes, seeds 1 to 5 (``make tb-test-fe_read_ahead_tight`` at tree ``e9029b8``), 56,425 cycles at seed 1. ``dlp_tb_ar_mon`` counted 58 to 73 bursts staged for certain, peaks of 66 to 92 beats staged for certain at once, and 194 to 196 of 706 bursts with their first beat in the cycle after their AR
   * - ``fe_read_ahead_ar_stall``
     - A stream drawn the same way from another seed of the generator: 56 normal-ring decodes with 115 code blocks, 41 of them single blocks and 15 jobs of two to nine blocks, rung at cycles 0, 3,000 and 6,000, and a high-ring decode every 8,000 cycles from cycle 2,500. The memory answers in 0 to 12 cycles, returns the responses of different IDs out of AR order and interleaves their beats. ARREADY is high in 60 % of cycles and low for the first 40 of every 500, so that commands queued during a stall are granted in a run after it. In 37 of the 113 pairs of consecutive code blocks the HARQ and LLR beats exceed 128. Budgets are large, as in ``ar_backpressure``, and the requirements on the reads ahead and the checks of ``dlp_tb_ar_mon`` are those of ``fe_read_ahead_tight``. Results byte-exact
     - normal-ring reads ahead under AR backpressure, with responses out of order and interleaved across IDs
     - passes, seeds 1 to 5 (``make tb-test-fe_read_ahead_ar_stall`` at tree ``e9029b8``), 86,054 cycles at seed 1. ``dlp_tb_ar_mon`` counted 105 to 118 bursts staged for certain and peaks of 41 to 56 beats, and at most 15 normal-ring read bursts were outstanding
   * - ``late_at_budget``
     - Jobs that complete as soon as their descriptor is checked, on one ring at a time with the memory answering reads in exactly 20 cycles: descriptors rejected for ``max_it`` 0, decodes and an encode whose budget is below their static cost, with budgets of 97 to 250 cycles. Each of four phases (high, normal, high, normal ring) rings a group on one doorbell, so that every job after the first starts at its predecessor's record response, and the first two phases then ring four jobs on doorbells of their own. The memory holds every record response until the job's budget clock reads its budget or one more, alternately on each ring (``tb.edge_steer``), and one job per ring has a budget of 20, below its record's ``cycles``, so it sets ``budget_overrun``. The scoreboard and the port replay require a code 9 entry with the job's tag and slot exactly for the responses at budget + 1, and none at the budget or with ``budget_overrun`` set. Each ring must show at least one response at the budget and one at budget + 1 with ``budget_overrun`` clear, and every held response must come in the cycle it was held to
     - late completion at the budget edge on both rings, with the clock started by a doorbell and by the predecessor's response
     - passes, seeds 1 to 5, 20,350 cycles at seed 1, with six responses at the budget and six at budget + 1 on each ring. It fails on tree ``03d5707``, whose rings compared the clock of the cycle after the B, where all twelve responses at the budget were logged with code 9

Packed decode
~~~~~~~~~~~~~

The scenarios of the packed-decode tests are written by ``dv/tests/gen_pack.py``. Most of them ring a noisy decode first, which the core starts alone on an idle core, and its pack members with it. The members load while that decode runs and form a pack in the other normal bank. The model decodes every job alone, so each member's output, HARQ-out buffer, code-block record and job record are compared with those of the same job decoded unpacked, and the scoreboard's budget check applies to every member. A pack of one decodes as an unpacked job, so the tests also pass on a design without packing, in which every normal bank holds one job. Members are single code blocks with E = 3 K' unless stated, so clean inputs terminate early after 2 to 6 iterations and inputs at -1 dB or below run to their cap.

.. list-table::
   :header-rows: 1
   :widths: 16 44 24 16

   * - Test
     - Scenario and what it checks
     - Covers
     - Status
   * - ``pack_sizes``
     - For Z = 2, 48, 64, 72, 96, 144 and 192 of base graph 1 and Z = 3, 48, 52, 96, 104, 144 and 192 of base graph 2, a lone decode and G = min(8, floor(384 / Z)) members with cap 6, a third of them writing their HARQ buffer and a third combining a zeroed one. Base graph 2 carries no transport block at Z = 2, because K' is at least 24 and K is 20, so Z = 3 stands in for it. Results byte-exact
     - packs of one and full packs of every size from 2 to 8, both base graphs
     - passes, seed 1, 129,949 cycles without packing. With packing 95,846 cycles, with one or more full packs of every size from 2 to 8 behind the 14 lone decodes
   * - ``pack_off_same_image``
     - The jobs of ``pack_sizes`` with ``PACK_CTRL`` written 0 before the first doorbell. The model's expectations are those of ``pack_sizes``, so both tests leave the same memory image
     - results independent of ``PACK_CTRL``
     - passes, seed 1, 130,028 cycles without packing and 130,016 with it, where every pack holds one job
   * - ``pack_early_term``
     - Three packs of eight. In the first (base graph 2, Z = 48) segment 0 has cap 8 and the other members caps 1 to 7 with noisy inputs, so one more segment freezes after every iteration. In the second (base graph 1, Z = 32) every cap is 8 and the inputs range from -1 to 8 dB, so the members terminate early after different iterations or run to the cap. In the third (base graph 2, Z = 16) ``max_it`` is 8 and the budgets give caps of 0 to 6, so most members report ``budget_hit``
     - per-segment freeze on early termination and on the cap, cap 0 in a pack
     - passes, seeds 1 and 2, 35,375 cycles at seed 1 without packing. With packing 23,516 cycles and three packs of eight, with 1 to 7 frozen segments at the first write of an iteration
   * - ``pack_close``
     - Behind a decode of base graph 1 at Z = 384, which never packs: nine members at Z = 48 and five at Z = 96, so that the last one finds its pack full; members at Z = 48 and then 40 of base graph 2; members of base graph 2 and then 1 at Z = 48; members with caps 3, 3, 5 and 2, of which the third opens a new pack with its larger cap and the fourth joins it; and two members rung 1,300 cycles after the first two, with ``OMS_OFFSET_BG2`` written from 2 to 3 at cycle 1,200 in between, so the later two decode with offset 3. Memory answers in exactly 100 cycles
     - every close reason of the join rule, the offset sampled at dispatch
     - passes, seeds 1 and 2, 51,816 cycles at seed 1 without packing. With packing 50,610 cycles, with packs of 8, 4 and eight of 2, and the reasons full, Z or base graph, larger cap and offset reached
   * - ``pack_preempt``
     - 13 episodes on an idle instance with the memory answering in exactly 100 cycles. A lone decode and four members with caps 3, 2, 3 and 1 (base graph 2, Z = 48), and the short high-ring decode of ``preempt_last_layer``. Its doorbell moves by five cycles per episode over 60 cycles, from the layers before the last layer of the pack's second iteration, the capped iteration of the second member, to the first layers of the third. Results byte-exact
     - preemption of a pack in the last layer of a member's capped iteration
     - passes, seed 1, 54,425 cycles without packing, where four episodes started the high-ring decode in the last layer of the second iteration. With packing 53,420 cycles and thirteen packs of four
   * - ``pack_abort``
     - Four rounds of a lone decode and four members (base graph 2, Z = 96) with the memory answering in exactly 100 cycles. An abort hits the third member while the lone decode runs, so before its pack starts, and the second, first and fourth member of the later rounds after their pack has started. The aborted member may complete with or without ``aborted``, and the other members are compared byte for byte
     - abort of a member before and after its pack starts
     - passes, seeds 1 and 3, 22,933 cycles at seed 1 without packing. With packing 21,459 cycles and four packs of four
   * - ``pack_read_error``
     - A pack of four (base graph 2, Z = 96) and one of eight (base graph 1, Z = 48), every member writing its HARQ buffer. SLVERR answers the last beat of one member's LLR area and the last beat of the random HARQ-in buffer that another member combines. Records, the suppressed write-backs and the error log are the model's
     - read errors charged to one member of a pack
     - passes, seeds 1 and 3, 23,145 cycles at seed 1 without packing. With packing 14,636 cycles, with a pack of four and one of eight
   * - ``pack_ctrl_toggle``
     - Four rounds of a lone decode and six members (base graph 2, Z = 48) with the memory answering in exactly 100 cycles. The first member opens its pack about 360 cycles after the doorbell, once the lone decode has started. ``PACK_CTRL`` is written 0 before that opening and 1 after it, so the first member decodes alone and the others form the next pack. It is written 0 after the opening, so the others still join, then four times around the opening, and last 0 before the doorbell and 1 2,000 cycles after it. Results byte-exact
     - ``PACK_CTRL`` written with jobs in flight
     - passes, seed 1, 31,460 cycles without packing. With packing 24,238 cycles, where three tasks found their pack opened with ``PACK_EN`` clear
   * - ``pack_reset``
     - A lone decode and eight members with caps 8 and 1 to 7 (base graph 2, Z = 48), with a reset at cycle 3,400, in the pack's pass, then an access in the first cycle after reset and the whole program again
     - reset in mid-pass
     - passes, seed 1, 15,001 cycles without packing. With packing 9,507 cycles, with one pack of eight before the reset and one after it
   * - ``random_small_z``, ``random_small_z_memory``
     - ``random_jobs`` and ``random_memory`` with 12 to 18 jobs over 12,000 cycles, a fifth of them on the high ring, and 70 % of the new decodes single-block at a lifting size that packs (base graph 1 at Z = 32, 96 and 192, base graph 2 at Z = 16, 48 and 144). Retransmissions keep the lifting size of their first transmission. No job may complete after its budget
     - packing in random traffic with the budget check
     - passes, seeds 1 to 40, 13,205 and 13,409 cycles at seed 1 without packing. With packing, seeds 1 to 3 started five packs of two and one of three
   * - ``random_pack_mix``
     - Two or three episodes over 12,000 cycles, each a noisy decode rung first (at the members' base graph and Z, at another, or at base graph 1 and Z = 384) with a cap of 6 to 12, and then 2 to G + 1 single-block members rung over 900 cycles, mostly at one base graph and Z drawn from Z = 16 to 192 of base graph 1 and 8 to 144 of base graph 2. The first member's cap of 2 to 10 bounds the others, a tenth of which get a larger cap and open the next pack. Members draw Qm, rv, E, Ncb, noise from -2 to 5 dB, HARQ write and combining, and a fence bit in one of 20. Once an earlier member of the episode writes its HARQ buffer, three in ten members are retransmissions that combine and write back that buffer in place, so that their HARQ reads wait for write-backs of the forming pack. Half the episodes add a normal-ring encode, one to four high-ring decodes fall anywhere, and ``PACK_CTRL`` is written 0 or 1 one to four times. An abort and a one-beat LLR read error may each hit a member that no retransmission reads, and half the seeds draw the memory timing of ``random_memory``. No job may complete after its budget
     - packing with every join condition, HARQ order and ``PACK_CTRL`` varied together, under the budget check
     - passes, seeds 1 to 60, 18,360 cycles at seed 1. The first 40 runs started 69 packs of two to seven members, 20 of them preempted
   * - ``pack_mixed_caps``
     - Four episodes of a lone decode and 10 to 15 members, at Z = 2 of base graph 1, at Z = 3 of base graph 2 (which carries no transport block at Z = 2) and at Z = 192 of both base graphs. Every member has ``max_it`` 8 and a budget that gives it a cap of 0 to 8, and its input lies between -2 and 8 dB, so that members terminate early after different iterations or stop at their own caps. The caps come in sequences such as 4, 2, 4, 0, 3, 6, 6, 1, in which a cap above that of member 0 closes the pack and opens the next one, and the smaller caps after it join the new pack. A third of the members write their HARQ buffer and a third combine a zeroed one. Results byte-exact
     - the cap rule of the join, caps from the budget and early termination per member, at the smallest and the largest Z that packs
     - passes, seeds 1 to 5, 57,268 cycles at seed 1, with packs of 5, 5, 3 and 2 at Z = 2, of 4, 6 and 4 at Z = 3, and of one and two at Z = 192. Nine packs were closed by a larger cap, seven were full and six started on an idle core. At Z = 192 of base graph 1 the last five members decoded alone. The first of them was closed by the larger cap of the next, and the others started on an idle core before the member behind them had loaded
   * - ``pack_harq_chain_lat20``
     - Three episodes of a lone decode and its members, with writes visible only at their B response and the memory answering in 16 to 20 cycles. Each episode carries transport blocks at 0 dB through rv 0, 2 and 3 as consecutive members, each retransmission combining the HARQ buffer that the member before it wrote and writing its own back. At base graph 2 and Z = 48 two such chains, one in place and one that moves to a new buffer at every step, are interleaved with two members that combine a random buffer of their own, all in one forming pack. At base graph 1 and Z = 96 a chain and one more member fill a pack of four, and at base graph 2 and Z = 192 the chain spans two packs of two. Results byte-exact, and the engine monitor fails a HARQ read that overlaps a HARQ write of its ring still waiting for its response
     - HARQ order between members of one forming pack, short latency
     - passes, seeds 1 to 5, 20,578 cycles at seed 1, with packs of 8, 4, 2 and 2. Every HARQ read of a retransmission was issued five cycles after the last write response of the write-back it combines
   * - ``pack_harq_chain_lat200``
     - The jobs of ``pack_harq_chain_lat20`` with the memory answering in 196 to 200 cycles and ``MEM_LATENCY`` at 208
     - HARQ order between members of one forming pack, long latency
     - passes, seeds 1 to 5, 21,516 cycles at seed 1. The first pack held seven members with both chains, and the eighth member decoded alone
   * - ``job_table_full``
     - Two rounds 34,000 cycles apart, each a lone decode and 63 members of base graph 2 rung on one doorbell, at Z = 96 and then at Z = 48, with the memory answering in 300 to 392 cycles and ``MEM_LATENCY`` at 400. The normal-ring table fills with 32 jobs about 400 cycles after the doorbell and then takes one slot per completion. The member at position 12 of the first round (20 of the second) has ``fence`` set, so the jobs behind it wait in the table. At 2,500 cycles into each round, aborts claim the job at position 20 (28), whose descriptor has arrived and which waits behind the fenced job, and the job at position 52 (44), which the full table still keeps in the ring, so its abort is held until its descriptor arrives. Both must complete with ``aborted`` and no data traffic. The descriptor at position 6 (36) fails the check with ``max_it`` 0, the job at position 30 (9) has a budget of 100 cycles, below its cost at cap 0, and SLVERR answers the fetch of position 40, fetched alone after the table filled, and of position 5 of the second round, inside its first fetch burst. They complete with ``desc_error``, ``budget_hit`` and ``axi_error``, and the error log holds their code 8 and code 1 entries and a code 9 entry for each budget-hit job, whose record response comes after its 100 cycles. A high-ring decode (Z = 96, cap 6) is rung at 3,000 cycles into each round, while the normal-ring table is full. Every job must complete once and in ring order, and every job but the two budget-hit ones within its budget. Results byte-exact, and the port replay fails a ring that holds more fetched and uncompleted jobs than its table
     - normal-ring job table full, fetch ahead stopping and resuming, fence, aborts, rejections and failed fetches in the table and in the ring, a high-ring decode beside a full normal-ring table
     - passes, seeds 1 to 5, 63,500 cycles at seed 1, with packs of up to four in the first round and of up to eight in the second. In its port trace 32 normal-ring jobs were fetched and not completed from cycle 399 and from cycle 34,363, and every later fetch was of one slot, issued four cycles after the write response of a job record. The aborted jobs' descriptors arrived at cycles 729 and 15,159 of the first round, against abort writes at 2,513 and 2,517, and the high-ring decodes completed in 2,351 and 2,217 of their 3,512 budget cycles. The job records of a ring were written one at a time, each AW five cycles after the write response of the record before it, so the table stayed full until the last slot of each round was fetched
   * - ``unit-dlp_sched``, packs
     - Three packs whose members load behind a lone decode of base graph 1 (Z = 384, ten iterations), so that they join one pack in the other normal bank by the join rule of ``dlp_llrmem``. Eight members of base graph 2 at Z = 48 have caps 6, 6 and 5 to 0 at -1.5 dB, four of base graph 1 at Z = 96 have cap 8 from 4 to -1 dB, and eight of base graph 2 at Z = 36 have caps 7, 3, 7, 0, 5, 7, 2 and 7 with mixed noise. The last pack is also preempted by a high-ring decode in the last layer of the capped iteration of members 1 and 6 and in mid-pass, and the second in the last layer of the iteration in which member 1 stops early. The member count and caps at the start, the frozen segments of every APP write and the per-segment result are checked, and after the pass every member's code-block item (segment, ``pack_last``, iterations, early termination) and its whole readout are compared with its own decode in the model, as for an unpacked decode. The reduced build runs the same packs at Z = 8 and 16 behind a decode at Z = 36
     - per-segment freeze, APP write mask of frozen segments and segment readout of the core
     - not yet run on this tree, because the bench's builds did not finish on the loaded machine

Measured latency
----------------

The scoreboard reports, for every high-ring job, the cycles from its doorbell (or its predecessor's completion) to the write response of its record. The figures below were measured at seed 1, those of the three example tests on tree 5addd6a.

.. list-table::
   :header-rows: 1

   * - Test
     - Condition
     - Cycles
     - Target
   * - ``example_hi``
     - Example job alone, latency 100 to 192 cycles
     - 2,120 and 2,273
     - 3,200
   * - ``example_hi_loaded``
     - Example job with HARQ combining while BG1, Z = 384 jobs of twenty iterations decode, latency 192 cycles
     - 2,436
     - 3,200
   * - ``example_hi_small_z``
     - Worst of six example jobs beside a stream of BG2, Z = 48 decodes with HARQ, latency 192 cycles, one code block per decode
     - 2,427
     - 3,200
   * - ``preempt_storm``
     - Worst of twelve example jobs preempting BG1, Z = 384 decodes
     - 2,152
     - 3,200

Lint and elaboration
--------------------

``make lint`` runs Verilator ``-Wall`` with the waivers of ``rtl/lint/waivers.vlt``, and slang with ``-Werror``, on two builds of ``dlp_top``. The shipped build is ``rtl/dlp_top.f``. The macro build is ``syn/sim/macro_top.f``, which defines ``DLP_RAM_MACROS`` as synthesis does and adds the register-file models. Each of the four runs is a check of its own, with its log in ``build/lint``.

``make elab`` reads both builds into Yosys with read_slang (``syn/elab.tcl``), flattens them and fails on a latch, a combinational loop, an undriven or multiply driven net, or a variable that slang ties to x. The macro build takes its defines and register-file models from ``syn/sim/macro_top.f`` and reads the models as black boxes, as synthesis reads the macros' liberty files, so every module of the project is still checked. The check lists the black boxes by type and count. The logs are in ``build/elab``.

Coverage
--------

``make coverage`` runs every check of ``make test`` again on builds with ``--coverage-line --coverage-user`` in ``build/coverage``, and measures line and branch coverage of the RTL and the cover points of the test plan over the unit benches and top-level tests. A ``verilator`` wrapper adds the two options and gives each run of a bench its own data file. The runs use ``SEED`` and report their results as ``make test`` does, and in CI they are the test stage, so that no test runs twice. ``verilator_coverage`` merges the data files into ``build/coverage/merged.dat``, and ``scripts/coverage.py`` reports every file of ``rtl/dlp_top.f`` and the totals. The missed lines and arms are written with their source to ``build/coverage/holes.txt``, and the report itself to ``build/coverage/report.txt``.

A line is any source line in a block that Verilator instruments, and it is hit when its block ran. A branch is one arm of an ``if`` (including the implicit ``else``), of a ``case`` or of a ``?:``. The target is 90 % of the lines and 90 % of the branches in total. ``make coverage`` fails when a total is below the target, when a cover point is missed, when a run fails or leaves no data file, and when an exclusion matches nothing or covers code that ran. A test listed in ``dv/known_failing.txt`` is reported as a known failure, and whatever data it wrote is merged.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion per line as a file pattern, the lines and the reason. Lines are given as numbers, as a pattern of the source text, or as the range from one pattern to the next match of another, so that they follow the code when it moves. Only code that cannot run is excluded: the bound checkers in ``rtl/checkers``, constant functions that build a localparam during elaboration, and the defaults of full cases over reset state registers.

Verilator 5.052 never counts an arm that leaves its function by ``return``, so lookup and saturation functions written that way show missed arms although the tests run them. These arms stay in the totals as missed and are marked in ``holes.txt``.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/tb/dlp_tb_cover.sv``, which is bound into ``tb_top``. It decodes descriptors from the R beats of AXI ID 0 and job records from the W beats of AXI ID 0, and reads the AXI and APB ports, the code-block tasks, code-block completions and encode jobs of ``dlp_top`` the context starts, layer starts and iteration decisions inside ``dlp_core``, and the phases of the copy stage inside ``dlp_enc``. The parameters of a job are sampled when its record is written, provided that a code block of the decode was handed to the front end or the encode was handed to the encoder. Every bin must be hit.

The pack points also read the task port of the core's load side, and the segment counts, member caps and frozen-segment mask inside ``dlp_core``. At the end of a run the testbench prints how many packs of each size the core started and how many the join rule formed from the load port.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Covergroup
     - Bins
     - Test plan item
   * - ``cg_code``
     - Every lifting set on both base graphs, Z = 2 and 384, Qm 1 to 8, rv 0 to 3 with full and limited Ncb, C = 1, 2 and more, an E split, CRC16 and CRC24A single blocks, CRC24B, A = 8, K' = 8,448, HARQ off, write only, combine and write
     - all Z, both base graphs, de-interleaver for every Qm, review 1, review 5, segmentation
   * - ``cg_rate``
     - Per code block, E within Ncb - F, above it and above twice, each with and without combining, and k0 inside the filler span, a span that reaches the fillers from below and one that reaches them after the wrap
     - corner cases E > Ncb, rv 3 wrap and fillers in the span
   * - ``cg_corner``
     - Each corner case on both base graphs. rv 3 with a limited Ncb whose E is more than the positions from k0 to Ncb less the fillers among them, a filler position inside the span of a code block, and E above Ncb are taken per decoded code block. A HARQ write-back beat holding a saturated value (127, -127 or -128) into a beat that the instance wrote three times before in the test is the fourth retransmission. A high-ring context that starts after the normal-ring decode has issued the first read of the last layer of its capped iteration and before that iteration's decision is preemption in the last layer, counted by the layer starts that ``dlp_sched`` reports to ``dlp_term``
     - corner cases rv 3 wrap, fillers in the span, E > Ncb, HARQ saturation over four retransmissions and preemption in the last layer of the capped iteration
   * - ``cg_result``
     - Early termination, ``budget_hit``, ``read_error`` with ``harq_suppressed``, a passing CRC24B and ``crc_na``
     - review 15, review 9
   * - ``cg_job``
     - A passing job on each ring, ``desc_error``, a cap of 0 with ``budget_hit``, a cap below and at ``max_it``, a cap below ``max_it`` with repetition, ``budget_overrun``, an abort of a queued and of a running job, a failed descriptor fetch
     - review 9, review 10, review 14, static cap with the repetition term
   * - ``cg_check``
     - A rejected decode for each check: Z, Qm, ``max_it``, K', Ncb and E
     - descriptor check
   * - ``cg_preempt``
     - A high-ring decode starting while a normal-ring decode is in an earlier iteration and in its capped iteration
     - corner case preemption in the capped iteration, review 2, review 8
   * - ``cg_harq``
     - A HARQ read of a buffer that the instance wrote earlier in the test, and one that holds a saturated value
     - review 11, HARQ saturation over retransmissions
   * - ``cg_axi``
     - AR, AW and W backpressure, interleaved and reordered R beats, SLVERR on a descriptor and an LLR read, and on a record, a HARQ and an output write
     - AXI robustness, error handling of reads and writes
   * - ``cg_reg``
     - PSLVERR, the error-log overflow bit, each interrupt output rising, a doorbell on a ring with pending entries for each ring, and a reset with and without jobs in the rings
     - registers, interrupts, review 7, reset in mid-traffic
   * - ``cg_errlog``
     - Every error code from 1 to 9 read from ``ERR_HEAD0``
     - error log
   * - ``cg_enc``
     - For an encode that ran, every lifting set on both base graphs, Qm 1 to 8, rv 0 to 3 with full and limited Ncb, C = 1, 2 and more, CRC16, CRC24A and CRC24B, E above Ncb - F, k0 inside the filler span, an unaligned source and output address, the fence bit, and each ring
     - ``enc_z_sweep``, ``enc_rv_ncb``, ``enc_qm_sweep``, ``enc_fence_raw``
   * - ``cg_enc_rate``
     - For an encode that ran, base graph, rv, full or limited Ncb and Qm crossed, 80 bins
     - ``enc_rate_cross``
   * - ``cg_enc_job``
     - A completed encode, an encode whose budget does not cover it, the abort of a queued and of a running encode, and an encode with an AXI error, with SLVERR on an encoder read and write in ``cg_axi``
     - ``enc_budget_edges``, ``enc_abort``, ``enc_axi_error``
   * - ``cg_enc_flow``
     - A high-ring encode handed to the encoder while a normal-ring encode is in it, a code block of a decode handed to the front end while an encode of the same ring is in the encoder, for each ring, and a normal-ring copy held by a high-ring copy in its wait phase and in its extension phase. The copy phases are those of the formal cover ``enc_copy_wait_reach``, read from ``dlp_enc_copy`` through the bind
     - ``enc_preempt_storm``, ``enc_dec_mixed``, ``enc_copy_wait``
   * - ``cg_pack_size``
     - Every normal-ring pack size from 1 to 8, read from ``llrmem_sched_segments`` at the normal context's start
     - ``pack_sizes``, ``pack_early_term``
   * - ``cg_pack_close``
     - A normal-ring task offered to the load port that does not join the forming pack, for each reason in this order: the pack was opened with ``PACK_EN`` clear (taken from the APB writes of ``PACK_CTRL``), the pack is full, base graph or Z differ, the offset differs, and the cap is larger than segment 0's. A pack opened while the core holds no normal-ring decode, which starts alone once it is loaded, counts as closed by an idle core. A task or segment 0 with C > 1 or Z above 192 never packs and gives no reason. The forming pack is rebuilt by the join rule from the task handshakes of the load port and the normal context's starts
     - ``pack_close``, ``pack_ctrl_toggle``, ``pack_sizes``
   * - ``cg_pack_preempt``
     - A high-ring start while the normal context holds a pack of two or more, and one in the last layer of the capped iteration of a member other than segment 0, with the member caps read from ``llrmem_sched_caps`` at the start
     - ``pack_preempt``
   * - ``cg_pack_frozen``
     - 0 to 7 frozen segments at the first APP write of a normal-ring iteration, counted in ``sched_llrmem_app_wr_frozen_s6`` over the pack's members. This counts the segments frozen by the decisions of the iterations before
     - ``pack_early_term``

Results
~~~~~~~

The figures below were measured by ``make coverage`` at seed 1 over six unit benches and 69 top-level tests, with every run passing. The tree measured was that of f14c65c without the two encoder checkers that came just before it, and the bound checkers are excluded from the figures anyway.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Measured
   * - Lines of the RTL
     - 90 %
     - 99.2 % (4,049 of 4,081)
   * - Branches of the RTL
     - 90 %
     - 98.4 % (1,683 of 1,711)
   * - Cover points
     - every bin
     - 307 of 307

All 28 missed branches are arms that leave their function by ``return``. They sit in the lookup functions of ``dlp_sched_lookup_pkg``, the Qm check and multiplier ladder of ``dlp_jobq_setup``, the saturation functions of ``dlp_cnu_lane`` and ``dlp_rrec_acc``, the clamp of ``dlp_rrec_fin`` and the program lookup of ``dlp_enc_parity``. ``enc_copy_wait`` reaches the wait and extension phases of a normal-ring copy held by a high-ring copy, which no earlier test did.

Branch arms are excluded by arm exclusions in ``dv/coverage/exclusions.txt`` because a proof of ``make formal`` shows them unreachable: an encode offer that the encoder does not take at once (``enc_offer``), the out-of-range arms of the parity program lookup and of the base graph 1 shift-table lookup, and a non-zero shift of a core op with a = 1 (``enc_parity``). The proof covers the base graph 2 lookup as well, but its out-of-range arm is counted once in the simulations, so it is not excluded.

The ring index wrap, two error-log pushes in one cycle with fewer than two free entries, a ``dlp_out`` flush request that waits and a ``dlp_out`` record request that waits were reached by ``ring_wrap``, ``err_log_burst``, ``out_backpressure`` and ``out_record_wait``.

``TB_JOBS=3 taskset -c 5,6,7 make coverage`` took 17 minutes from an empty build folder, on three cores that other work kept busy at a load average of about 30 on the eight cores of the machine. It used 37 CPU-minutes. The top-level build took 12.8 minutes of it, ``unit-dlp_sched`` with its two models 10 minutes, and the 65 top-level tests 2 to 16 seconds each.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal/`` through ``formal/run_formal.py``, two tasks at a time, and prints one line per property with its engine, its depth or ``unbounded``, the result and the time. It fails on a failed, undecided or timed-out proof and on a missing tool (``sby``, ``yosys``, ``yosys-abc``, ``yosys-smtbmc``, ``yices-smt2``, ``bitwuzla``). On a shared machine it took 11 minutes and 8.7 CPU-minutes, most of them in ``sched_resume``, ``sched_start`` and ``jobq_progress``. The work folders and logs are written to ``build/formal``.

.. code-block:: text

    make formal                                                # every property
    python3 formal/run_formal.py --only jobq_abort,sched_start # chosen properties
    python3 formal/plant_faults.py                             # the planted faults below

Each proof reads the RTL of the tree together with a harness module that drives the block's ports from free inputs, constrains them by assumptions and holds the assertions. Yosys reads a property only as a clocked ``assert property`` of one expression, so the harnesses keep their own bookkeeping. Every proved property except ``jobq_progress`` is also written as concurrent SVA in the bound checker of its block, and these twins run in every simulation that contains the block. The twins of the encoder proofs are in ``dlp_enc_job_chk``, bound to ``dlp_enc``, and ``dlp_enc_parity_chk``, bound to ``dlp_enc_parity``.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``formal/dlp_jobq_ring_fv.sv``, ``formal/dlp_jobq.sby``
     - Harness and tasks of one ring of ``dlp_jobq`` (``dlp_jobq_ring`` with ``dlp_jobq_disp`` and ``dlp_jobq_abort``)
   * - ``formal/stub/dlp_jobq_setup.sv``
     - Stand-in for the k0 and cap searches, with a free outcome and a done at most four cycles after its start
   * - ``formal/stub/dlp_jobq_check.sv``
     - Stand-in for the field check, with a free verdict one cycle after the arrival
   * - ``formal/stub/dlp_ram_1r1w.sv``
     - The RAM wrapper's model with its words in a packed array, so that the invariants can name the stored descriptors
   * - ``formal/dlp_sched_fv.sv``, ``formal/dlp_sched.sby``
     - Harness and tasks of ``dlp_sched`` with both ``dlp_sched_fetch`` streams
   * - ``formal/pkg/dlp_bg_pkg.sv``, ``formal/pkg/dlp_sched_pkg.sv``
     - Reduced base graphs and their schedules, written by hand in the layout of the generated packages
   * - ``formal/dlp_enc_fv.sv``, ``formal/dlp_enc_parity_fv.sv``, ``formal/dlp_enc_copy_fv.sv``, ``formal/dlp_enc.sby``
     - Harnesses and tasks of ``dlp_enc`` with its data stages cut, of ``dlp_enc_parity`` and of ``dlp_enc_copy``
   * - ``formal/dlp_llrmem_app_fv.sv``, ``formal/dlp_llrmem.sby``
     - Harness and task of ``dlp_llrmem_app`` with its APP banks cut to free outputs
   * - ``formal/known_failing.txt``
     - Properties that fail and are reported without failing ``make formal``

Sizes
~~~~~

The job-queue proofs cover the normal ring with a ring size of 4 and a job table of four entries, so the entries map one to one onto the slots. The tasks ending in ``_deep`` run ``jobq_order``, ``jobq_once`` and ``jobq_dispatch`` again with a ring size and job table of 8 (``FV_JOBQ_DEEP``), so that up to eight decodes are in flight. The ring fetches ahead with up to two bursts of one to four slots outstanding, and the beats of the oldest burst arrive first, one per cycle at most. The ring base is fixed and the ring is never cleared. Tags are 0 or 1, and a job has one or two code blocks. Doorbells keep the pending entries within the ring size, and aborts come at least two cycles apart as the register block writes them. The AW grant of a record (``rec_issue_i``) comes only while the record waits for it (``rec_pending_i``), because ``dlp_jobq`` drives both from its record command register. The front end keeps its task ready high until it takes a task, which ``a_task_ready_held`` in ``dlp_rrec_chk`` checks in simulation. The decode completions and the encoder's done are free except that a done comes only for an encode in the encoder. In ``jobq_progress`` the decode completions come in issue order, and every response is bounded: fetch grant and descriptor within 3 cycles, task ready within 3, code-block completion within 4 of the previous one, write drain within 3, record grant and response within 3 each, encode acceptance within 3 and encode done within 4.

The sequencer proofs use the reduced base graphs. Base graph 1 has three layers of 4, 4 and 3 circulants over six columns and base graph 2 two layers of 3 over four columns, with read and write orders that differ so that layers wait on each other's writes. Z is 2 to 15 and every lifting set is allowed. ``dlp_pkg::bg_rows`` holds the product row counts, so the runner writes a copy of ``dlp_pkg`` into the build folder whose ``bg_rows`` takes the counts from the reduced ``dlp_bg_pkg``. ``sched_resume`` and ``sched_start`` run with 2 layer slots, 8 V2C entries and a fetch depth of 4, and ``sched_start_product`` and ``sched_start_reach`` at the product sizes of 8 slots, 64 entries and a fetch depth of 8. The term unit is replaced by its decision timing, one cycle after the last write of an iteration, with a free stop for each segment. The member count and the member caps of each context are free, except that segment 0's cap is the task's cap. Bank H is loaded only while the high context is idle, and the normal context decodes bank A or B. ``a_high_load_idle``, ``a_banks`` and ``a_caps_task`` in ``dlp_sched_chk`` check these assumptions in simulation.

The APP-bank proof runs at the product width of 384 lanes. Any bank can open with any Z from 1 to 384 in any cycle, and the loads, the decode writes with their frozen flags and the readout are free, except that a decode write names one of the three banks.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 44 18 22

   * - Property
     - Statement
     - Proof
     - Twin in the checker
   * - ``jobq_order``
     - Descriptors are fetched and job records written in slot order, and each record carries the tag of the oldest fetched job. The completion index follows.
     - Unbounded, k-induction depth 6 with Yices
     - ``a_order_fetch``, ``a_order_fetch_index``, ``a_order_record``, ``a_done_index``
   * - ``jobq_once``
     - A record is requested only for the oldest job once its descriptor has arrived and while no record is open, and the ring completes only on the response of an open record.
     - Unbounded, k-induction depth 6 with Yices
     - ``a_once_record``, ``a_done_on_response``
   * - ``jobq_progress``
     - With every response within its bound, the oldest fetched job completes within 30 cycles of becoming the oldest.
     - Unbounded, k-induction depth 4 with Yices
     - none, because the bound holds only for the bounded responses of the harness
   * - ``jobq_abort``
     - For each tag, the aborted records and the dropped aborts never outnumber the aborts written, so an abort claims at most one job and is never both dropped and claimed. A claimed decode takes no task after the cycle of its claim.
     - Unbounded, k-induction depth 6 with Yices
     - ``a_abort_once``, ``a_abort_no_task``
   * - ``jobq_abort_resolved``
     - For each tag, the aborts written equal the aborts still pending, the jobs claimed whose record is still to come, the aborted records and the dropped aborts together. Every abort therefore ends in a claim that its record reports, or in a drop with code 7.
     - Unbounded, k-induction depth 12 with Yices
     - ``a_abort_resolved``
   * - ``jobq_dispatch``
     - Jobs start (first code-block task or encode hand-over) in ring order over both engines, only fetched jobs without a fetch error, a fenced job only when every earlier job of its ring has completed, and the later tasks of a decode come before the next start. A task and an encode are never offered together.
     - Unbounded, k-induction depth 6 with Yices
     - ``a_dispatch_one_engine``, ``a_dispatch_in_flight``, ``a_dispatch_order``, ``a_dispatch_fence``, ``a_dispatch_tasks``
   * - ``jobq_order_deep``, ``jobq_once_deep``, ``jobq_dispatch_deep``
     - The statements of ``jobq_order``, ``jobq_once`` and ``jobq_dispatch`` with a ring size and job table of 8.
     - Unbounded, k-induction depth 6 with Yices, 75 to 100 s each
     - as for the ring of 4
   * - ``sched_resume``
     - The reads of each context follow its own schedule walk whatever the other context does in between: the same layer, position, iteration, column and bank at the read, the lifting size, message read, check-node position and offset and record write down the pipeline, and no new layer after the context has stopped. Every APP write spares exactly the segments that the decisions so far have frozen, this cycle's included, and is dropped only when all are frozen. At its end a context reports the bank and, for each segment, the iterations and early termination of its own decisions.
     - Unbounded, k-induction depth 6 with Yices
     - ``a_resume_*``, 12 assertions in the harness
   * - ``sched_start``
     - A high-ring block starts in the cycle it is loaded and issues its first read within one layer plus 40 cycles, which is 44 cycles for the reduced graphs.
     - Unbounded with 2 layer slots, k-induction depth 6 with Bitwuzla
     - ``a_high_ring_start`` (59 cycles at the product sizes), ``a_high_start_on_load``
   * - ``sched_start_product``
     - The bound of ``sched_start`` at the product buffer sizes.
     - Bounded, depth 60, ``abc bmc3``
     - as ``sched_start``
   * - ``enc_offer``
     - The encoder is ready for every encode offer made while its ring has no encode in it, and sends a done only for a job it holds. Its one assumption, that a ring offers only then, is ``a_inv_disp_offer`` of the job-queue proofs. The intake sub-stages, codeword buffer, rate matching and stream writers are cut to free outputs.
     - Unbounded, k-induction depth 4 with Yices
     - ``a_offer_taken``, ``a_done_held``, and ``a_offer_idle`` for the assumption
   * - ``enc_parity``
     - The parity program counter is below the program length at every fetch, every op reads a shift-table entry of its own base graph, and a core op with a = 1 always has shift 0.
     - Unbounded, k-induction depth 4 with Yices
     - ``a_program_pc``, ``a_table_entry``, ``a_core_shift``
   * - ``llrmem_frozen``
     - A decode write enables no lane of a frozen segment of the written bank, that is no lane from i Z to i Z + Z - 1 for a frozen segment i, with the Z that the bank was opened with.
     - Unbounded, k-induction depth 2 with Bitwuzla
     - ``a_frozen_lanes_kept`` in ``dlp_llrmem_app_chk``

The k-induction proofs hold invariants that tie the design's positions, job table, dispatcher, abort table, fetch streams, context registers, layer slots and segment bounds to the harness bookkeeping. These are proved with the property and none of them is assumed. Only the segment bounds have a twin, ``a_bound`` in ``dlp_llrmem_app_chk``.

``jobq_progress`` also ties the harness's queue of open decode tasks to the job table: the tasks open under each job index are those that its decode has issued and not finished, the tasks of older jobs come first, and the decode in the dispatcher is the newest one started. Every started decode of the table can have tasks open, since only the table limits the decodes in flight. On top of this it holds a ranking, the number of cycles the oldest job can still take when every response comes at its bound. The ranking is computed from the job's flags, the dispatcher state, the setup stand-in, the pending task offer, the front end's held ready and the wait counters of the harness. It drops by at least one in every cycle and is 29 for a job whose descriptor has just been requested, so the oldest job's age plus the ranking stays within 30 from every reachable state, not only within a depth.

``sched_start`` runs with the invariants of ``sched_resume`` and adds its own. They tie the column scoreboard, the V2C count and the writes in stages 3 to 5 to the layer slots and the reference walks, so that a read waits only on a write that is on its way, and they hold the high context in step with its wait count from its start until its first read reaches the head of its queue. From then on a ranking bounds the rest of the wait: six cycles for each read left in a normal-ring layer in progress, plus the refill of the normal-ring read queue, plus the writes of the older layer slot, whose release the first read of a new layer waits for. The ranking drops by at least one in every cycle and is at most 31 when the first read reaches the head, five cycles after the start, so the first high-ring read comes within 44 cycles of the start from every reachable state. The proof uses Bitwuzla, because Yices had not finished the same induction after ten minutes.

``llrmem_frozen`` uses Bitwuzla as well: its induction closed in 93 s in all, where Yices took 474 s alone on two cores and ran past the 600-second limit of ``formal/dlp_llrmem.sby`` in a CI run beside the other stages.

``jobq_progress_reach`` and ``sched_start_reach`` are cover runs that show the two bounds are not vacuous: a fifth job completes, back in slot 0, at step 19 of 44, and a high-ring block that waited at least six cycles behind a normal-ring layer starts at step 11 of 60. ``enc_offer_reach`` shows a second job taken by the encoder on each ring at step 11, and ``enc_copy_wait_reach`` reaches a normal-ring copy held in its wait and extension phases by a high-ring copy at steps 7 and 8.

``jobq_abort_resolved`` runs with the invariants of ``jobq_abort``. It covers an abort taken after its job's record is granted and before the record's AW is issued. ``dlp_jobq_ring`` still offers that job to the abort search, and a claim then marks the held record through ``rec_claim_o``, so the record reports it like any other. The pending aborts and the claimed jobs are not visible at the ports, so its twin reads them from ``dlp_jobq_abort`` and the job table through the bind.

Planted faults
~~~~~~~~~~~~~~

``formal/plant_faults.py`` copies ``rtl`` and ``formal`` into ``build/formal_faults``, plants one fault per property in the copy and runs that property's proof there. For the k-induction proofs the copy runs a bounded check with ``abc bmc3`` and without the invariants, so that the property itself is the one that fails. The check is 30 cycles deep, except for the two bounds, which need 44 cycles (``jobq_progress``) and 60 cycles (``sched_start``) to run out. It took about ten minutes on a shared machine.

.. list-table::
   :header-rows: 1

   * - Property
     - Fault
     - Failing assertion
   * - ``jobq_order``
     - The record is written over the slot of the job in the dispatcher instead of the oldest
     - ``a_order_record``
   * - ``jobq_once``
     - The oldest job requests its record again while the first one is open
     - ``a_once_record``
   * - ``jobq_progress``
     - An encode handed to the encoder is never closed
     - ``a_once_progress``
   * - ``jobq_abort``
     - An abort claims every claimable job with its tag
     - ``a_abort_once``
   * - ``jobq_abort``
     - A decode task is loaded while the front end is not ready, so it waits at the port
     - ``a_abort_no_task``
   * - ``jobq_abort_resolved``
     - A claim after the record grant does not reach the record
     - ``a_abort_resolved``, at step 10
   * - ``jobq_abort_window``
     - A held abort claims an arriving descriptor by its tag alone and is dropped only at its exact P in a cycle without an arriving descriptor or a new abort
     - ``a_window_arrive``
   * - ``jobq_dispatch``
     - The fence bit is ignored
     - ``a_dispatch_fence``
   * - ``jobq_order``
     - Every entry of a fetch burst takes the burst's first slot
     - ``a_order_record``
   * - ``jobq_progress``
     - The dispatcher passes over every second job of the table
     - ``a_once_progress``
   * - ``jobq_abort_resolved``
     - An abort waits for as long as descriptors arrive, so the next abort write overwrites it
     - ``a_abort_resolved``
   * - ``jobq_dispatch``
     - A stored job is taken with the descriptor that arrives in the same cycle
     - ``a_dispatch_fence``
   * - ``sched_resume``
     - A high-ring start restarts the schedule walk of the normal ring
     - ``a_resume_read_col``
   * - ``sched_resume``
     - A high-ring start reloads the segment caps and flags of the normal ring
     - ``a_resume_lifting``
   * - ``sched_start``
     - The normal ring goes first at a layer boundary
     - ``a_high_start``
   * - ``sched_start_product``
     - The normal ring goes first at a layer boundary
     - ``a_high_start``
   * - ``enc_offer``
     - A ring's job stays busy in ``dlp_enc`` after its done
     - ``a_offer_taken``
   * - ``enc_parity``
     - A loaded code block starts its parity program at the last counter value
     - ``a_program_pc``
   * - ``llrmem_frozen``
     - The lanes of segment 7 follow the frozen flag of segment 6
     - ``a_frozen_lanes_kept``

Not proved
~~~~~~~~~~

The proofs cover one ring, so the fetch and record arbitration between the rings in ``dlp_jobq`` and its queue of the rings of outstanding fetch bursts are not part of them, and neither are ring clears, tags above 1, jobs of more than two code blocks, a job table larger than the ring or than eight entries (the product's normal ring has 32), bursts across a 512-byte boundary or the field check itself, whose verdict the stand-in gives one cycle after the arrival. At 8 entries the induction of ``jobq_abort`` did not finish within 240 s and that of ``jobq_progress`` within 6 minutes, so the abort and progress properties are proved for the table of 4 only. ``sched_resume`` does not check the rotation amounts, which are data, or that the writes of each context go to its own bank, and it does not state that a preempted decode resumes at all. That is left to the top-level tests, whose results would differ. The ranking of ``sched_start`` counts on two layer slots, so the unbounded proof runs at the reduced buffer sizes. At the product sizes the bound is checked by ``sched_start_product`` only for the 60 cycles after reset.

``dlp_jobq_cmd_chk``, bound to ``dlp_jobq``, checks the descriptor and record commands and the record clock of both rings in every simulation that contains ``dlp_jobq``. No proof of ``make formal`` reads ``dlp_jobq``, so these assertions are checked in simulation only and no fault is planted for them. The high-ring descriptor and record commands are held until taken by ``u_desc_cmd_hs_chk`` and ``u_rec_cmd_hs_chk`` of ``dlp_axi_chk``, which check each command only while it is a high-ring one.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_lo_waits``, ``a_lo_kept``
     - A normal-ring command that was offered and not taken stays offered, in its own place or behind high-ring commands, and is offered again unchanged. ``g_give_way[0]`` checks the descriptor command and ``g_give_way[1]`` the record command.
   * - ``a_fetch_hi_offered``, ``a_fetch_hi_not_held``
     - A high-ring fetch is offered in the cycle after its grant, and a high-ring fetch request is granted at once while no high-ring command is offered, whatever normal-ring command waits.
   * - ``a_fetch_order_room``
     - A descriptor command is taken only while fewer than four of its bursts are outstanding, so the fetch order queue of ``dlp_jobq`` never overflows.
   * - ``a_fetch_beat_ring``
     - Every descriptor beat goes to the ring of the oldest outstanding burst, taken from a reference queue of eight entries that records the ring at each command handshake.
   * - ``a_rec_cycles_at_grant``
     - The ``cycles`` and ``budget_overrun`` of a job record's W beat equal the ring's budget clock and overrun in the cycle of the record's AW handshake with ``dlp_axi_wr``.
   * - ``a_late_after_record``
     - At a record's write response, code 9 is raised exactly when the ring's clock in the cycle of the B handshake, one cycle before the response reaches the ring, exceeded the budget and the record was sent without ``budget_overrun``.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the mutant table. Every row is a deliberate test bug: a one-line fault in the RTL of the shipped build, given as the line's old and new text, and the test that must fail with it. The faults are applied to copies of the committed tree, never to the working tree. Rows are only added, and an id is never given to a second fault. The rule for the table is that a row leaves it only when its fault does not build or its line is gone. The rows that left, those whose text was rewritten and the faults that came back are listed under Table history.

.. code-block:: text

    make mutants-ci                                    # every row against its named test, as in CI
    make mutants IDS=m05,m20                           # chosen rows
    make mutants IDS=m45 TEST=enc_abort,unit-dlp_enc   # chosen rows against the tests given
    python3 scripts/mutants.py draw --add 30           # add 30 rows
    python3 scripts/mutants.py draw --at rtl/job/dlp_regs.sv:397   # one row on a named line
    python3 scripts/mutants.py prune                   # follow moved lines

A chosen row runs against its named test. A row without one runs against its unit's bench, or against every top-level test in order when its unit has no bench, until one fails. ``make mutants`` then writes the killing test into the row, and removes a row whose fault does not build in its own copy.

Draw
~~~~

``scripts/mutants.py draw --add N`` reads every file of ``rtl/dlp_top.f`` except the bound checkers, as committed. Its lines of logic are those that are not blank, comments, declarations, ports, instance headers, ``begin`` or ``end``, and that do not name the reset. The generated tables ``dlp_bg_pkg`` and ``dlp_sched_pkg`` hold constants only and have none. Every line of logic to which an operator applies is listed once, so a file's share of a draw follows its lines of logic. The list is put in order by ``shuf`` with ``dv/mutants/random_source.bin`` as the random source, and the draw takes lines in that order until it has N / 2 control lines and N / 2 datapath lines. A control line is an ``if`` or ``case`` condition, a case label, an assignment to a state, valid, ready, enable, count, pointer or flag name, or an assignment of a comparison or a logical expression. A continuation line counts as the statement it belongs to.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - ``invert``
     - An ``if`` condition negated, ``==`` and ``!=`` exchanged, or the condition of a conditional operator negated
   * - ``constant``
     - A sized literal or a plain number one smaller (one larger for 0), a single bit or ``'0`` and ``'1`` flipped, outside indices and replication counts
   * - ``swap``
     - The operands of ``-``, a shift or an ordering compare exchanged, or the two arms of a conditional operator
   * - ``drop``
     - The last term of a ``&&``, ``||``, ``&``, ``|``, ``^``, ``+`` or ``-`` removed
   * - ``force``
     - A single-signal ``if`` condition made ``1'b1``, or an assignment to an enable, valid, ready, fire, push, pop or start name made ``'1``
   * - ``off_by_one``
     - ``<`` and ``<=`` or ``>`` and ``>=`` exchanged, or an index ``[i]`` made ``[i + 1]``

Each drawn line takes the operator that applies to it and has been used least in the draw so far, in the order of the table. A fault that does not elaborate with slang in a copy of the tree is passed over for the next operator, and a line with no such fault for the next line. The draw of m45 to m74 passed over one line of ``dlp_top.sv``.

``draw --at`` adds one row on each named line of the committed shipped build, for example on the new lines of a fix. The named lines are put in order by ``shuf`` with the same random source and each takes its operator by the same rule, but they are not held to the half of control lines. A named line that already has a row, or that has no fault that elaborates, stops the draw with no row added.

m01 to m44 were drawn from ``rtl/core``, ``rtl/front``, ``rtl/job``, ``rtl/out`` and ``rtl/enc`` alone, with the operators of that time. m45 to m74 were drawn from the whole shipped build, which had 4,450 lines of logic at the time. The table below counts every row of these draws by unit, including the rows that have since left.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines of logic
     - m01 to m44
     - m45 to m74
   * - ``dlp_enc``
     - 1,311
     - 10
     - 12
   * - ``dlp_jobq``
     - 738
     - 13
     - 4
   * - ``dlp_rrec``
     - 581
     - 3
     - 5
   * - ``dlp_sched``
     - 415
     - 1
     - 4
   * - ``dlp_out``
     - 285
     - 4
     - 1
   * - ``dlp_axi``
     - 265
     - 5
     - 0
   * - ``dlp_regs``
     - 187
     - 1
     - 2
   * - ``dlp_llrmem``
     - 178
     - 2
     - 1
   * - ``dlp_top``
     - 130
     - 0
     - 0
   * - ``dlp_cnu``
     - 66
     - 1
     - 0
   * - ``dlp_harq``
     - 59
     - 1
     - 0
   * - ``dlp_term``
     - 36
     - 3
     - 0
   * - ``dlp_cmd_queue``
     - 14
     - 0
     - 1
   * - Others (``dlp_shift``, ``dlp_pkg``, the RAM wrappers, ``dlp_crc``, ``dlp_rdgen``, ``dlp_core``, ``dlp_rst_sync``, ``dlp_front``)
     - 185
     - 0
     - 0

``scripts/mutants.py prune`` keeps a row whose line still holds its old text. Otherwise it moves the row to the line of its file that holds that text, the one nearest the old number when several do, or else to the one other file of the unit that holds the text. It removes the row when neither is found. Until the nearest line was taken, a row whose text is repeated in its file was removed when its line moved, although the line was still there, and m02 left in this way. The texts of m13, m18, m27, m39, m43, m45, m49, m51, m56 and m80 are each repeated in their files, so a large move of one of their lines can put the row on another copy of its text.

Selector copy
~~~~~~~~~~~~~

The runner unpacks the committed tree into ``build/mutants/base`` and rewrites there the statement of every row, so that one build of each bench serves all rows. A rewritten statement is the row's new text when ``dlp_mutant_pkg::sel`` equals the row's number and its old text otherwise. The package exists only in the copy, appended to ``rtl/pkg/dlp_pkg.sv``. Its variable is set from the plusarg ``+dlp_mutant=<n>``, or to 0 without it, and the simulation prints it as ``dlp_mutant <n>``.

.. list-table::
   :header-rows: 1

   * - Statement
     - Rewritten form
     - Example
   * - Procedural assignment or ``return``
     - ``if (dlp_mutant_pkg::sel == n) begin <new> end else begin <old> end``
     - m21
   * - Continuous assignment
     - ``assign <name> = (dlp_mutant_pkg::sel == n) ? (<new>) : (<old>);``
     - m03
   * - ``if`` or ``else if`` condition
     - ``if ((dlp_mutant_pkg::sel == n) ? (|(<new>)) : (|(<old>))) begin``
     - m12
   * - Case label
     - ``((dlp_mutant_pkg::sel == n) ? (<new>) : (<old>)): <statement>``
     - m19

Each form is exactly the old statement under any other number and exactly the new one under the row's number, for the following reasons.

* The whole statement is rewritten, from the line after the previous statement's end to its own ``;`` or ``begin``. The new statement is the old one with the row's line replaced, so a fault on a continuation line (m20, m29) changes the expression as the plain fault does, precedence included. Rows on one statement are chained (m07 with m18, m23 with m34, m76 with m83).
* The rewritten statement is placed on the statement's first line and its other lines are left empty, so every line keeps its number in messages.
* In the procedural form each branch is the old or the new statement unchanged.
* The operands of a conditional operator take the width of the assignment, as the right-hand side did before. No operator of the draw makes an expression wider than the assignment, so neither side is evaluated wider than alone. A conditional operator is unsigned unless both operands are signed, so a continuous assignment or case label that names a signed variable, ``$signed`` or a signed literal is not rewritten.
* An ``if`` condition is self-determined, so each side is reduced with ``|`` before the selection and neither is widened by the other.
* slang elaborates the copy. A rewritten statement that does not elaborate, because it is a generate condition, a parameter or part of a function evaluated as a constant, is put back to its old text and its row gets a build of its own.
* An assignment pattern has no type inside a conditional operator, so in the continuous form each pattern is typed with the assigned name (``type(<name>)'{...}``), which is the type the untyped pattern took before.
* Every named test must pass on the copy with no row selected and print ``dlp_mutant 0`` before its rows run, and each row's run must print its own number.

A row with a build of its own gets a copy of the selector tree with its plain fault, in which its bench is built and run by its make target. In the current table these are m35, a generate condition in ``dlp_enc_rate``, and m42 and m48, functions of ``dlp_enc_parity_pkg`` that build a constant program.

Runs
~~~~

The runner builds the top-level testbench and every unit bench that the table names in the selector copy, makes the vectors of the named top-level tests once and runs each named test there with no row selected. A row runs once its test has passed that run. Rows with a build of their own start first, and then the rows whose test took longest with no row selected. A top-level row runs ``dv/tb/run_test.sh`` on a wrapper of the copy's binary that adds ``+dlp_mutant=<n>`` and ``+TIMEOUT`` at twice the cycles of the run with no row selected plus 10,000, ahead of the test's own ``+TIMEOUT``, so that a row that hangs the instance ends at its cycle watchdog in about twice the time of its test. A unit-bench row runs the simulations of the bench's make target one after another, on the vectors of the run with no row selected, each with ``+dlp_mutant=<n>``. A run that has printed its row's number is ended at its first failure (a ``FAIL``, ``TB_ERROR`` or ``TEST FAILED`` line, ``%Error``, ``%Fatal`` or a failed assertion), which the finished run would have reported all the same, and the row counts as killed. A row whose test column reads ``equivalent: <reason>`` runs ``python3 formal/mutant_equiv.py <id>`` instead. It passes as proved equivalent when the script exits with 0 and fails otherwise, also when the script is missing. Such a row is not a waiver. Only one build of the 384-lane top-level testbench runs at a time, because its Verilator run alone takes 1.1 GB. ``make mutants-ci`` writes its counts to ``build/checks/mutants.txt`` like the other stages.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``MUTANT_JOBS``
     - usable cores
     - Rows at once
   * - ``MUTANT_BUILD_JOBS``
     - 2
     - Builds at once (3 in CI)
   * - ``MUTANT_COMPILE_JOBS``
     - ``MUTANT_JOBS``
     - C++ compile jobs of one build (4 in CI)
   * - ``MUTANT_STAGE_LIMIT``
     - 1800
     - Seconds after which no build, test or row starts and a running one ends as a time-out (3600 in CI)

In the two-core run of ``bash .ci/run`` on tree ``edc428c`` (see CI runs), ``make mutants-ci`` took 36.6 minutes after coverage for 67 rows and 16 tests, of which the builds and the runs with no row selected took the first 14 minutes. A row then took at most 68 seconds with a top-level test, except m52 and m55, which run ``random_memory`` to its cycle watchdog in 178 seconds. A row with a build of its own took at most 116 seconds, and m27 took 158 seconds, which only the last run of the product ``dlp_sched`` bench stops. Rows m47 and m67 took 9.6 minutes each to the watchdog of the product bench, and the reduced bench, which now runs first, stops them in 12 seconds. On the loaded eight-core machine, ``make mutants IDS=m13,m27,m46,m47,m67`` with three jobs took 874 seconds with the runner of tree ``444c2c6``, whose rows ran the whole make target, and 465 seconds with that of tree ``fc38594``.

No row names ``unit-dlp_sched`` or ``random_memory``, so the stage neither builds that bench nor runs that test. On the loaded eight-core machine, ``make mutants IDS=m13,m27,m46,m47,m55,m67,m180`` on tree ``ccfe1ba`` with the new test column killed m13, m27, m46, m55 and m180 within 5 seconds each. m67 ran to the watchdog of ``example_hi`` in 63 seconds and m47 to that of ``budget_slow_memory`` in 123 seconds, because the top-level checkers see neither fault before the decode stalls. The smallest watchdog among the tests with a base graph 1 decode is that of ``budget_slow_memory``, and m47 does not touch base graph 2.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

.. code-block:: text

    python3 formal/mutant_equiv.py m49                 # one row, in build/mutant_equiv/m49
    BUILD=build/x python3 formal/mutant_equiv.py m49   # the same in build/x/mutant_equiv/m49

``formal/mutant_equiv.py`` copies the shipped build twice, applies the row to the second copy as ``scripts/mutants.py`` does, and renames every module of that copy with the suffix ``_mutant``. A miter feeds both copies the same free inputs, asserts the reset in the first cycle only and asserts that every output is equal in every cycle. SymbiYosys proves the miter by k-induction of depth 2, with Yices or, for m64, m65, m74 and m157, Bitwuzla. The script exits with 0 only when the proof passes. A missing tool, an elaboration error, a counterexample, an induction that does not close and the time limit of 1,800 seconds all give a non-zero exit.

Every flop of the mutated copy is asserted to equal its twin in the original, except the loose flops that the script lists for the row. The rest of the mutated copy reads the twin in place of each asserted flop, so that the logic both copies share merges and the solver is left with the cone of the fault. This is sound because in the first cycle in which a flop differs from its twin, its assertion fails before any logic has read the substitute. ``formal/mutants/<id>.sv`` is included in the miter. It gives the conditions under which each loose flop equals its twin, and the row's assumptions. Flops without reset start from the same value in both copies. Each memory of the mutated copy is read from its twin's contents, and its writes are asserted to be the twin's, where a write outside the memory counts as none. The row's file may read the original's memories, which adds read ports to them only. Undefined values, such as a read past the end of an array, are taken as zero in both copies.

A row whose module is not equivalent on its own is proved in a larger scope. m73 is proved in ``dlp_rrec``, whose context logic gives the run start that clears ``block_beat_q``. The abort tag of m70 is an output of ``dlp_regs`` that only ``dlp_jobq`` reads, so m70 is proved in ``formal/mutants/dlp_regs_jobq_fv.sv``, which connects the two modules as ``dlp_top`` does and leaves the other ports of ``dlp_jobq`` free. m74 is proved in ``dlp_rrec_acc`` with two assumptions on its inputs. ``dlp_rrec`` takes the buffer size and the HARQ read data from its own inputs, so it would need the same assumptions. The read clear of each ring's ``dlp_harq_order`` is read by the high ring's context and by the normal ring's ``dlp_rrec_issue``, which issues that ring's reads ahead of its context. m103 is therefore proved in ``formal/mutants/dlp_rrec_order_fv.sv``, which joins both rings' contexts, the normal ring's read issue and both order tables as ``dlp_rrec`` and ``dlp_front`` join them and leaves the last write responses free. In ``dlp_harq_order`` alone, a run at depth 5 fails in the cycle after the handshake of a task without HARQ combining, in which the compare flop of the mutated copy is set and its read clear is low. m145 is proved in ``dlp_front_stage`` with one assumption on its inputs: the read port shows the LLR client a beat only within a burst granted to it. ``dlp_axi_rd`` fills a client's slots only from that client's own ARs, and ``a_beat_has_record`` checks the same in every run. Without the assumption the induction does not close, because a beat at a client with no burst recorded meets the stale record at the head of the empty record queue.

m156 resets the job index that ``dlp_jobq_disp`` copies into each task to all ones. The index is read only in the dispatch state, and the decode start that enters that state writes it. ``formal/mutants/m156.sv`` asserts that both copies hold the same index in the dispatch state. The file does not depend on the condition under which a task is offered.

m157 drops the started flag from the test that lets a code-block completion or a decode write error reach an entry of the job table. The two tests differ only for a valid entry of a decode that has not started, and no completion or write error of the shipped instance names such an entry. A completion belongs to a code block that the ring handed out, and a write error to a write that a started decode issued, whose entry is freed only after its write count has returned to zero. The row is proved in ``formal/mutants/dlp_jobq_rings_fv.sv``, which holds both rings at their shipped table sizes of 8 and 32 entries and leaves all of their ports free. ``formal/mutants/m157.sv`` gives each ring five assumptions on its ports, listed in the table below, and asserts invariants of the original. The ring positions are in order and mark the valid and arrived entries, no entry at or past the take position has started or issued its record, and a record in flight belongs to the oldest entry. The job in hand is valid and not yet dispatched, it has started exactly in the dispatch and offer states, and its encode flag matches the descriptor in the store or in the dispatcher. A job's code blocks out equal its issued count minus its finished count, and a job with code blocks out, with some in the cycle before or with a write counted in the cycle before is a started decode whose record has not been issued. The encode flag of a stored descriptor is read from the descriptor store. Yices had not closed the induction of the 32-entry ring alone after the limit of 1,800 s, while Bitwuzla closes both rings. Run with the fault turned into a test for entries that have not started, the same file fails on the flops of the job table.

The third assumption holds by construction. ``dlp_out`` queues a code block's data commands ahead of its record and completes the code block only after the record's AW has issued. ``dlp_harq`` keeps the job of a HARQ write-back busy in ``dlp_axi_resp`` from the cycle after the write-back's start, while its code block is still in the front end, until the cycle after its last AW grant, from which the burst is counted. Before that flag was added, the last AWs of a write-back could still wait after the code block's completion, and the assumption rested on their being granted before the job's record. ``a_cb_done_owner`` of ``dlp_jobq_chk`` checks in every run that a completion names exactly one started decode, which is part of the first assumption, and no assertion checks the others. A check of all five assumptions and of the fault's condition, added to a copy of ``dlp_jobq_ring`` and not committed, found no violation in 22 top-level tests at seed 1: ``axi_error_write``, ``axi_error_harq``, ``err_axi_write``, ``harq_sat4``, ``random_memory``, ``random_jobs``, ``out_backpressure``, ``harq_same_buffer_lat200``, ``harq_table_full``, ``read_error_charge_harq``, ``multi_cb``, ``enc_dec_mixed``, ``random_pack_mix``, ``pack_read_error``, ``preempt_storm``, ``budget_slow_memory``, ``random_small_z_memory``, ``back_to_back``, ``abort_running``, ``random_abort``, ``pack_abort`` and ``harq_rv_sweep``.

m165 changes the room of a pack whose first member has Z > 192, for which ``pack_room`` finds no count of two or more. A joining job must have the Z of the first member and Z <= ``PACK_Z_MAX``, so ``task_fits`` is low there and the room is never read. ``formal/mutants/m165.sv`` asserts that ``PACK_Z_MAX`` is at most half the lanes and that neither copy joins a job to such a pack. The proof holds for the shipped 384 lanes only. At fewer lanes ``pack_room`` also returns 1 for packable Z, and the row is then equivalent only while the member count of an open pack is never zero.

m170 resets a ring's descriptor command address to all ones. The address reaches ``jobq_axi_rd_cmd_o`` while no command is valid, so ``dlp_jobq`` alone is not equivalent, but ``dlp_axi_rd`` reads a client's command only in the cycle of its AR grant, which needs the command's valid. The row is therefore proved in ``formal/mutants/dlp_jobq_desc_fv.sv``, which passes every port of ``dlp_jobq`` through and shows the descriptor command only while it is valid. ``formal/mutants/m170.sv`` asserts that each ring's address equals its twin, or holds the reset value of its own copy while the ring has no command. The ring's first fetch grant writes both copies before its command is offered.

The times below were taken with ``python3 formal/mutant_equiv.py <id>`` on the shared eight-core machine at a load average of about 22.

.. list-table::
   :header-rows: 1

   * - Row
     - Scope
     - Loose flops and the condition under which they equal their twins
     - Assumptions
     - Result
   * - m49
     - ``dlp_enc_wr``
     - ``held_final_q``, while ``held_valid_q`` is set
     - none
     - proved, Yices, 70 s
   * - m57
     - ``dlp_enc_cwbuf``
     - ``copy_rd_buffer_q`` and ``copy_rd_col_q``, while ``copy_rd_q`` is set
     - none
     - proved, Yices, 124 s
   * - m61
     - ``dlp_sched``
     - The layer slots. Every field but ``reads_done`` is always equal. ``reads_done`` may be set in the mutated copy alone while the slot is invalid or its last write is in stage 3, 4 or 5, and the write pointer is then one to three slots past it
     - none
     - proved, Yices, 349 s
   * - m70
     - ``dlp_regs`` joined to ``dlp_jobq``
     - ``regs_jobq_abort_tag_o``, while an abort valid is set
     - none
     - proved, Yices, 101 s
   * - m73
     - ``dlp_rrec``
     - ``block_beat_q`` of each ring, after the ring's first run start. Before it, the run flag of the ring's context is low
     - none
     - proved, Yices, 421 s
   * - m74
     - ``dlp_rrec_acc``
     - ``s2_q`` and ``s3_q``. The mutated copy holds all ones in ``s2_q`` in the first cycle after reset and in ``s3_q`` in the second. From then on valid and write enables are equal, and the whole record is equal while either is set. The merge stage never holds the bank address 255 of that record
     - Every segment ends within the 25,344 LLRs of the soft buffer, as the ncb of every checked descriptor does, and no HARQ base row arrives in the two cycles after reset, because a base row answers a read of a code block. The write ports of the mutated copy carry the reset record in those cycles
     - proved, Bitwuzla, 197 s
   * - m103
     - both rings of ``dlp_rrec_ctx`` and ``dlp_harq_order``, with the normal ring's ``dlp_rrec_issue``
     - ``compare_q`` and ``hold_q`` of each order table, except from the handshake of a task without HARQ combining to the next handshake. The high ring's pending task then does not combine, or with no task pending its HARQ read is not waiting, and the normal ring's read issue is not waiting for a HARQ read. The high ring holds at most one pending task, and only in the idle or finalize phase of the one before it
     - none
     - proved, Yices, 5 s
   * - m145
     - ``dlp_front_stage``
     - none
     - The read port shows the LLR client a beat only while a burst granted to it two or more cycles before has not ended. The miter counts these bursts from its own register of the grants and the handshakes of last beats and asserts that the count equals that of the client's record queue, which takes each burst in the cycle after its grant
     - proved, Yices, 8 s
   * - m156
     - ``dlp_jobq_disp``
     - ``task_job_q``, in the dispatch state
     - none
     - proved, Yices, 3 s
   * - m157
     - both rings of ``dlp_jobq_ring`` at their shipped table sizes
     - none
     - The core completes only code blocks that the ring handed out, with their job index. A decode write error names a job with a write counted in ``dlp_axi_resp``, which counts a write from its AW issue to the cycle after its response. That count rises only while the job has code blocks out or in the cycle after its last completion. A record is granted only on request and answered only after its grant. Descriptors arrive only for fetches already granted
     - proved, Bitwuzla, 328 s
   * - m165
     - ``dlp_llrmem_pack``
     - none
     - none
     - proved, Yices, 3 s at a load average of about 4
   * - m170
     - ``dlp_jobq`` with the descriptor command shown only while it is valid
     - ``fetch_cmd_addr_q`` of each ring, after the ring's first fetch grant. Before it, the ring has no command
     - none
     - proved, Yices, 96 s at a load average of 10 to 20

The proofs are checked against rows that tests kill. m59 in ``dlp_enc_wr`` and m60 in ``dlp_regs`` end with an induction that does not close, and the script exits with 1 for both.

eqy was tried on m49, m57 and m70 and proves none of them in a time comparable to ``formal/mutant_equiv.py``, so that script proves every row. ``python3 formal/mutant_equiv_eqy.py <id>`` gives eqy the row's scope with the same reset, depth and engine. It matches only the ports, the flops outside the row's loose list and the wires of ``formal/mutants/<id>_eqy.sv``, which hold each loose flop masked by its condition, and it merges all partitions into one, so that the matched flops of the earlier cycles form the induction hypothesis. Memories are mapped to flops, and flops without reset start from zero in both copies. eqy compares a bit only where the original is not x. With xprop off, SymbiYosys gives that x a free value in every cycle, so the comparisons of the earlier cycles constrain nothing, and the induction of m49 failed after 149 s. With xprop on, Yices has to match the two copies bit by bit, because nothing merges their shared logic as the substituted twins of ``formal/mutant_equiv.py`` do. With the default match of every name, the partitioning of ``dlp_enc_wr`` alone had not finished after 10 minutes. m61, m73 and m74 were not tried with eqy, because the three smaller rows already took more than ten times as long. m61 and m73 would also need invariants of the original alone, and a match in eqy can only state that two nets are equal. The times below were taken on the shared eight-core machine at a load average between 4 and 29.

.. list-table::
   :header-rows: 1

   * - Row
     - ``formal/mutant_equiv.py``
     - ``formal/mutant_equiv_eqy.py`` with xprop on
   * - m49
     - proved, 15 s
     - base case passed after 36 s, induction not closed when stopped at 25 minutes
   * - m57
     - proved, 64 s
     - model built in 14 minutes, base case passed, induction not closed when stopped at 25 minutes
   * - m70
     - proved, 72 s
     - base case passed after 10 minutes, induction not closed at the limit of 800 s

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Form
     - Test
     - Result
   * - m01
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``err_late``
     - killed, error log compare
   * - m05
     - ``dlp_out_queue.sv``
     - continuous
     - ``example_hi``
     - killed, write outside the expected ranges
   * - m07
     - ``dlp_term.sv``
     - if condition
     - ``z_sweep``
     - killed, output compare
   * - m08
     - ``dlp_axi_wr.sv``
     - continuous
     - ``example_hi``
     - killed, assertion ``a_w_after_aw``
   * - m09
     - ``dlp_rrec_fetch.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, watchdog
   * - m12
     - ``dlp_axi_resp.sv``
     - if condition
     - ``example_hi``
     - killed, watchdog
   * - m13
     - ``dlp_sched.sv``
     - if condition
     - ``example_hi``
     - killed, assertion ``a_segments_legal``
   * - m14
     - ``dlp_out_place.sv``
     - continuous
     - ``example_hi``
     - killed, assertion ``a_beat_last``
   * - m15
     - ``dlp_axi_resp.sv``
     - if condition
     - ``z_sweep``
     - killed, assertion ``a_wr_pending_room``
   * - m16
     - ``dlp_llrmem.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_high_load_idle``
   * - m18
     - ``dlp_term.sv``
     - if condition
     - ``et_first_layer``
     - killed, code-block record compare
   * - m19
     - ``dlp_jobq_check.sv``
     - case label
     - ``qm_sweep``
     - killed, register read compare
   * - m20
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``err_abort``
     - known failure (``dv/known_failing.txt``). Killed by assertion ``a_abort_resolved`` before ``err_abort`` came to fail with no row selected, and not judged since
   * - m21
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``example_hi``
     - killed, watchdog
   * - m22
     - ``dlp_axi_rd.sv``
     - procedural
     - ``example_hi``
     - killed, register read compare
   * - m23
     - ``dlp_out_queue.sv``
     - continuous
     - ``example_hi``
     - killed, assertion ``a_reserved_bound``
   * - m24
     - ``dlp_rrec.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, bench compare
   * - m26
     - ``dlp_cnu_lane.sv``
     - procedural
     - ``unit-dlp_cnu``
     - killed, bench compare
   * - m27
     - ``dlp_term.sv``
     - if condition
     - ``et_first_layer``
     - killed, code-block record compare
   * - m28
     - ``dlp_harq.sv``
     - continuous
     - ``harq_rv_sweep``
     - killed, assertion ``a_valid_held``
   * - m29
     - ``dlp_llrmem.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_one_event``
   * - m30
     - ``dlp_jobq_setup.sv``
     - procedural
     - ``harq_rv_sweep``
     - killed, output compare
   * - m31
     - ``dlp_jobq_log.sv``
     - procedural
     - ``axi_error_write``
     - killed, register read compare
   * - m32
     - ``dlp_axi_rd.sv``
     - continuous
     - ``err_axi_read``
     - killed, error log compare, before the fetch ahead. The ``make mutants-ci`` run on tree ``b4de5c7`` counted it killed, without recording the failing check
   * - m33
     - ``dlp_jobq_ring.sv``
     - continuous
     - ``example_hi``
     - killed, assertion ``a_order_record``
   * - m34
     - ``dlp_out_queue.sv``
     - continuous
     - ``example_hi``
     - killed, assertion ``a_reserved_bound``
   * - m35
     - ``dlp_enc_rate.sv``
     - own build
     - ``unit-dlp_enc``
     - killed, watchdog
   * - m36
     - ``dlp_enc_intake_app.sv``
     - if condition
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m37
     - ``dlp_enc_parity.sv``
     - continuous
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m38
     - ``dlp_enc_rm.sv``
     - procedural
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m39
     - ``dlp_enc_copy.sv``
     - if condition
     - ``unit-dlp_enc``
     - killed, assertion ``a_write_filling``
   * - m40
     - ``dlp_enc_rm.sv``
     - case label
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m41
     - ``dlp_enc_intake_beat.sv``
     - continuous
     - ``unit-dlp_enc``
     - killed, assertion ``a_launch_streams_empty``
   * - m42
     - ``dlp_enc_parity_pkg.sv``
     - own build
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m43
     - ``dlp_enc_rm_setup.sv``
     - procedural
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m44
     - ``dlp_enc_intake.sv``
     - procedural
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m45
     - ``dlp_enc_intake_seg.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_enc_intake`` under two assumptions, 109 s
   * - m46
     - ``dlp_sched.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_amount_below_z``
   * - m47
     - ``dlp_sched_lookup_pkg.sv``
     - procedural
     - ``budget_slow_memory``
     - killed, watchdog
   * - m48
     - ``dlp_enc_parity_pkg.sv``
     - own build
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m49
     - ``dlp_enc_wr.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_enc_wr``, 70 s
   * - m50
     - ``dlp_out_queue.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_beat_last``
   * - m51
     - ``dlp_enc_intake_beat.sv``
     - procedural
     - ``unit-dlp_enc``
     - killed, assertion ``a_launch_streams_empty``
   * - m53
     - ``dlp_enc_parity.sv``
     - procedural
     - ``unit-dlp_enc``
     - killed, assertion ``a_parity_write_own_buffer``
   * - m55
     - ``dlp_cmd_queue.sv``
     - procedural
     - ``err_abort``
     - killed, assertion ``a_shadow_count``
   * - m56
     - ``dlp_enc_rm_setup.sv``
     - if condition
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m57
     - ``dlp_enc_cwbuf.sv``
     - if condition
     - ``equivalent``
     - proved equivalent in ``dlp_enc_cwbuf``, 124 s
   * - m58
     - ``dlp_jobq_ring.sv``
     - if condition
     - ``example_hi``
     - killed, assertion ``a_order_record``
   * - m59
     - ``dlp_enc_wr.sv``
     - continuous
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m60
     - ``dlp_regs.sv``
     - procedural
     - ``example_hi``
     - killed, error log compare
   * - m61
     - ``dlp_sched.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_sched``, 349 s
   * - m62
     - ``dlp_rrec_ctb.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, bench compare
   * - m64
     - ``dlp_enc_intake.sv``
     - continuous
     - ``equivalent``
     - proved equivalent in ``dlp_enc_intake`` under three assumptions, 105 s
   * - m65
     - ``dlp_enc_intake_crc.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_enc_intake`` under two assumptions, 127 s, once ``dlp_jobq_setup`` refused C > 1 for A <= 3824
   * - m66
     - ``dlp_enc_intake_seg.sv``
     - continuous
     - ``unit-dlp_enc``
     - killed, bench compare
   * - m67
     - ``dlp_sched.sv``
     - continuous
     - ``example_hi``
     - killed, watchdog
   * - m69
     - ``dlp_enc_code.sv``
     - procedural
     - ``unit-dlp_enc``
     - killed, assertion ``a_cb_e``
   * - m70
     - ``dlp_regs.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_regs`` joined to ``dlp_jobq``, 101 s
   * - m71
     - ``dlp_rrec_ctx.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, assertion ``a_row_start``
   * - m72
     - ``dlp_rrec_fin.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, bench compare
   * - m73
     - ``dlp_rrec_fetch.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_rrec``, 421 s
   * - m74
     - ``dlp_rrec_acc.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_rrec_acc`` under two assumptions, 197 s
   * - m75
     - ``dlp_jobq_abort.sv``
     - procedural
     - ``abort_stale``
     - killed
   * - m76
     - ``dlp_jobq_abort.sv``
     - procedural
     - ``abort_before_arrival``
     - killed, write outside the writable ranges and replay compare, then assertion ``a_abort_resolved``
   * - m77
     - ``dlp_jobq_abort.sv``
     - procedural
     - ``abort_stale``
     - killed
   * - m78
     - ``dlp_jobq_abort.sv``
     - procedural
     - ``abort_stale``
     - killed
   * - m79
     - ``dlp_jobq_abort.sv``
     - procedural
     - ``abort_stale``
     - killed
   * - m80
     - ``dlp_jobq_disp.sv``
     - if condition
     - ``example_hi``
     - killed, assertion ``a_cb_done_owner``
   * - m81
     - ``dlp_regs.sv``
     - procedural
     - ``example_hi``
     - killed, register read compare
   * - m83
     - ``dlp_jobq_abort.sv``
     - procedural
     - ``abort_before_arrival``
     - killed, as m76
   * - m84
     - ``dlp_llrmem_load.sv``
     - procedural
     - ``example_hi``
     - killed, output compare
   * - m86
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``axi_error_harq``
     - killed, error log compare
   * - m87
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``axi_error_harq``
     - killed, error log, record and memory compare
   * - m88
     - ``dlp_jobq_ring.sv``
     - if condition
     - ``axi_error_harq``
     - killed, error log compare
   * - m89
     - ``dlp_harq_order.sv``
     - procedural
     - ``harq_rv_sweep``
     - killed, failing check not recorded
   * - m90
     - ``dlp_harq_order.sv``
     - procedural
     - ``harq_order_intake``
     - killed, assertion ``a_read_not_held``
   * - m91
     - ``dlp_harq_order.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m92
     - ``dlp_harq.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m93
     - ``dlp_harq_order.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m94
     - ``dlp_harq.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m95
     - ``dlp_harq_order.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m96
     - ``dlp_harq_order.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m97
     - ``dlp_rrec_ctx.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m98
     - ``dlp_harq_order.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m99
     - ``dlp_harq.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m101
     - ``dlp_harq_order.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m102
     - ``dlp_harq_order.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m103
     - ``dlp_harq_order.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in both rings of ``dlp_rrec_ctx`` joined to ``dlp_harq_order`` and the read issue, 5 s
   * - m104
     - ``dlp_harq_order.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m105
     - ``dlp_harq_order.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m106
     - ``dlp_harq.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m107
     - ``dlp_harq_order.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, failing check not recorded
   * - m109
     - ``dlp_shift.sv``
     - procedural
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m110
     - ``dlp_shift.sv``
     - procedural
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m111
     - ``dlp_shift.sv``
     - procedural
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m112
     - ``dlp_shift.sv``
     - procedural
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m113
     - ``dlp_shift.sv``
     - procedural
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m114
     - ``dlp_shift.sv``
     - if condition
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m115
     - ``dlp_shift.sv``
     - procedural
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m116
     - ``dlp_shift.sv``
     - if condition
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m117
     - ``dlp_shift.sv``
     - if condition
     - ``unit-dlp_shift``
     - killed, failing check not recorded
   * - m118
     - ``dlp_jobq_check.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_check_delay``
   * - m119
     - ``dlp_jobq_check.sv``
     - procedural
     - ``c1_crc16``
     - killed
   * - m120
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``desc_fetch_error``
     - killed, error log and replay compare
   * - m121
     - ``dlp_jobq_ring.sv``
     - if condition
     - ``example_hi``
     - killed, assertion ``a_fetch_burst``
   * - m122
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_done_index``
   * - m123
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``desc_fetch_error``
     - killed, interrupt status read, error log and replay compare
   * - m124
     - ``dlp_jobq_check.sv``
     - procedural
     - ``back_to_back``
     - killed, output compare
   * - m125
     - ``dlp_jobq.sv``
     - procedural
     - ``example_hi``
     - killed
   * - m127
     - ``dlp_jobq_check.sv``
     - continuous
     - ``example_hi``
     - killed
   * - m128
     - ``dlp_jobq_ring.sv``
     - continuous
     - ``example_hi``
     - killed, assertion ``a_dispatch_tasks``
   * - m129
     - ``dlp_jobq_check.sv``
     - procedural
     - ``example_hi``
     - killed, error log compare
   * - m130
     - ``dlp_jobq_check.sv``
     - procedural
     - ``desc_check_qm6``
     - killed, write outside the writable ranges
   * - m131
     - ``dlp_jobq_ring.sv``
     - if condition
     - ``example_hi``
     - killed, assertion ``a_fetch_burst``
   * - m132
     - ``dlp_jobq_disp.sv``
     - continuous
     - ``err_desc``
     - killed, error log compare
   * - m133
     - ``dlp_jobq_ring.sv``
     - continuous
     - ``desc_check``
     - killed
   * - m134
     - ``dlp_jobq_check.sv``
     - continuous
     - ``err_desc``
     - killed
   * - m135
     - ``dlp_jobq_disp.sv``
     - if condition
     - ``example_hi``
     - killed, watchdog
   * - m136
     - ``dlp_jobq_check.sv``
     - procedural
     - ``random_jobs``
     - killed, output compare
   * - m137
     - ``dlp_jobq.sv``
     - procedural
     - ``example_hi``
     - killed, assertion ``a_fetch_last``
   * - m138
     - ``dlp_rrec_ctx.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, watchdog
   * - m139
     - ``dlp_front_stage.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, assertion ``a_unread_in_range``
   * - m140
     - ``dlp_rrec_issue.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, assertion ``a_read_in_order``
   * - m141
     - ``dlp_front_stage.sv``
     - continuous
     - none
     - survives ``pending_intake`` and ``fe_read_ahead``, equivalent at the top level by argument, induction in ``dlp_front`` not closed
   * - m142
     - ``dlp_front_stage.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, assertion ``a_pop_from_stage``
   * - m143
     - ``dlp_rrec_ctx.sv``
     - continuous
     - ``pending_intake``
     - killed, output compare
   * - m144
     - ``dlp_front_stage.sv``
     - procedural
     - ``unit-dlp_rrec``
     - killed, bench compare
   * - m145
     - ``dlp_front_stage.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_front_stage`` with one input assumption, 8 s
   * - m146
     - ``dlp_front_stage.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, assertion ``a_record_budget``
   * - m147
     - ``dlp_front_stage.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, assertion ``a_stage_no_overflow``
   * - m148
     - ``dlp_rrec_issue.sv``
     - if condition
     - ``unit-dlp_rrec``
     - killed, preemption phase wait, then watchdog
   * - m149
     - ``dlp_front_stage.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, watchdog
   * - m150
     - ``dlp_rrec_ctx.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, assertion ``a_one_read``
   * - m151
     - ``dlp_rrec_ctx.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, watchdog
   * - m152
     - ``dlp_rrec.sv``
     - continuous
     - ``unit-dlp_rrec``
     - killed, assertion ``a_record_budget``
   * - m153
     - ``dlp_sched.sv``
     - if condition
     - ``example_hi``
     - killed, failing check not recorded
   * - m154
     - ``dlp_llrmem_pack.sv``
     - procedural
     - ``pack_close``
     - killed, failing check not recorded
   * - m155
     - ``dlp_sched.sv``
     - procedural
     - ``example_hi``
     - killed, failing check not recorded
   * - m156
     - ``dlp_jobq_disp.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_jobq_disp``, 3 s
   * - m157
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in both rings with five input assumptions, 328 s
   * - m158
     - ``dlp_jobq_ring.sv``
     - procedural
     - ``enc_axi_error``
     - killed, memory compare of the job records and the decode output

   * - m159
     - ``dlp_jobq_ring.sv``
     - if condition
     - ``axi_error_write``
     - killed, failing check not recorded
   * - m160
     - ``dlp_llrmem.sv``
     - continuous
     - ``pack_early_term``
     - killed, failing check not recorded
   * - m161
     - ``dlp_llrmem.sv``
     - continuous
     - ``example_hi``
     - killed, failing check not recorded
   * - m162
     - ``dlp_llrmem.sv``
     - procedural
     - ``pack_early_term``
     - killed, failing check not recorded
   * - m164
     - ``dlp_llrmem_load.sv``
     - procedural
     - ``example_hi``
     - killed, failing check not recorded
   * - m165
     - ``dlp_llrmem_pack.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_llrmem_pack`` at the shipped 384 lanes, 3 s
   * - m166
     - ``dlp_llrmem_load.sv``
     - procedural
     - ``example_hi``
     - killed, failing check not recorded
   * - m167
     - ``dlp_axi_resp.sv``
     - continuous
     - ``example_hi``
     - killed, failing check not recorded
   * - m168
     - ``dlp_term.sv``
     - procedural
     - ``example_hi``
     - killed, failing check not recorded
   * - m169
     - ``dlp_jobq.sv``
     - continuous
     - ``example_hi``
     - killed, failing check not recorded
   * - m170
     - ``dlp_jobq.sv``
     - procedural
     - ``equivalent``
     - proved equivalent in ``dlp_jobq`` with the descriptor command shown only while it is valid, 96 s
   * - m173
     - ``dlp_jobq_ring.sv``
     - if condition
     - ``err_late``
     - killed, failing check not recorded
   * - m174
     - ``dlp_jobq.sv``
     - continuous
     - ``ar_backpressure``
     - killed, failing check not recorded
   * - m175
     - ``dlp_jobq.sv``
     - procedural
     - ``example_hi``
     - killed, failing check not recorded
   * - m178
     - ``dlp_jobq.sv``
     - if condition
     - ``example_hi``
     - killed, failing check not recorded
   * - m179
     - ``dlp_jobq.sv``
     - continuous
     - waived
     - survived ``record_clock_aw``. The ring's record request falls in the cycle after its grant, so the dropped term never matters. ``formal/mutant_equiv.py`` in ``dlp_jobq`` with Bitwuzla left the induction undecided at depth 2 after 124 s
   * - m180
     - ``dlp_jobq.sv``
     - if condition
     - ``example_hi``
     - killed, record compare
   * - m181
     - ``dlp_jobq.sv``
     - procedural
     - ``abort_at_record``
     - killed, failing check not recorded
   * - m182
     - ``dlp_jobq.sv``
     - continuous
     - ``example_hi``
     - killed, failing check not recorded
   * - m183
     - ``dlp_jobq.sv``
     - procedural (reset)
     - ``example_hi``
     - killed at the watchdog, failing check not recorded


The mutant table holds 161 rows. 144 are killed by their named tests, 15 are proved equivalent and m179 is waived with its reason. m141 survives with no test or proof found and is listed in ``dv/known_failing.txt``. For m89 to m117, other than m90 and m103, and for m153 on, the runs recorded the killing test but not the check that failed. ``make mutants`` on tree ``931927f`` killed m169 and m173 to m175 and m178, proved m170 equivalent, and killed or proved again the older rows m70, m125, m137 and m157 of the changed files. ``make mutants IDS=m179,m180,m181,m182,m183`` on tree ``a795bc3`` killed m180 to m183.

Of the 78 rows before the fetch ahead, 69 were killed, nine were proved equivalent, and none survived or was waived. ``make mutants-ci`` over the whole table on tree ``d6fe094``, before m65 was proved, ended with ``mutant table: 78 rows, 69 killed, 8 proved equivalent, 0 waived, 1 known failures, 0 failed``. The stage took 24 minutes with three jobs (``MUTANT_JOBS=3``). m52 and m55 were first reported as time-outs, because the baseline of every top-level test on the loaded machine used up the stage limit before their runs ended. Run again against the faster tests, both hang and end at the watchdog of ``random_memory``.

After ``149dae0`` the table holds 94 rows. ``make mutants`` ran the 19 older rows on the changed files of ``dlp_jobq`` and on ``dlp_axi_rd.sv`` against their named tests, and the 20 new rows against ``example_hi``, ``desc_check``, ``err_desc``, ``back_to_back``, ``ring_wrap``, ``abort_stale``, ``err_abort``, ``qm_sweep``, ``enc_desc_rules`` and ``random_jobs`` in that order. 16 older rows and 16 new rows are killed, and m119 is killed by ``c1_crc16``, whose A = 3824 is the one size at which its compare differs. m32 does not run, because ``err_axi_read`` fails with no row selected. Five rows survived and were listed in ``dv/known_failing.txt``: m76 and m83, m120 and m123, and m130.

These five are now killed. ``make mutants IDS=m120,m123,m76,m83,m130 TEST=desc_fetch_error,desc_fetch_burst_error,abort_before_arrival,desc_check_qm6`` ran each row against the four tests in that order until one failed, on tree ``6887b34``, and ``make mutants IDS=m130,m76 TEST=desc_check_qm6,err_abort,abort_past_p,random_abort,abort_queued`` ran m130 again on ``c78a005`` after four of its values moved to ``e1``. m120 and m123 change the code 1 entry of a descriptor burst whose failing beat is not its last. ``desc_fetch_error`` rings its three jobs with one doorbell, so the failing second slot sits in a burst of three, and with the error-log model and the port replay logging a failed fetch once per burst it kills both rows. m120 gives a second entry and m123 none. The fault of m76 and m83 drops an abort that finds no job at its take, although it should be held until the last descriptor below its P has arrived, and holds one that claims a job at its take while descriptors below its P are still to arrive. The first effect is not limited to aborts taken before the doorbell has arrived, so the older abort tests do see it. In the second run m76 survived ``desc_check_qm6`` and was killed by ``err_abort``, whose queued jobs ran and wrote outside the writable ranges, and run by hand on the same copy at seed 1 it was also killed by ``abort_past_p`` (the same writes) and ``random_abort`` (the replay), while ``abort_queued`` passed. The survival in ``err_abort`` reported above was not seen on this tree. ``abort_before_arrival`` writes every abort right after a doorbell, at a memory latency of at least 100 cycles. In its first round the first effect lets the claimed job run, which writes outside the writable ranges, and the replay sees the code 7 entry from the read of cycle 51. In its second round ``a_abort_resolved`` fails when the abort is taken. Run on the second and third rounds alone with ``+verilator+error+limit+100000``, so that the assertion does not end the run, the second effect made the job of the same tag below P complete with ``aborted`` on both rings and left a code 7 entry for each abort of the third round, and the scoreboard and the replay both failed. m130 accepts every even E with Qm = 6 whose digit sum does not fold to 9, and ``desc_check_qm6`` fails on the writes of the first rejected descriptor that it runs. On tree ``e4d8137``, with the reads ahead of the front end merged, ``make mutants IDS=m76,m83,m120,m123,m130`` against the named tests killed all five again, and ``abort_before_arrival`` and ``desc_check_qm6`` passed at seeds 1 to 3 with the same cycle counts.

m49 and m57 were waived as equivalent by a reading of the RTL until they were proved. An eqy run of m57 on ``dlp_enc_cwbuf`` had split the 384-lane read data into 802 partitions at about two seconds each and was stopped.

m65, the default of ``crc_o`` in ``dlp_enc_intake_crc`` set to all ones, survived every test until the descriptor check was fixed. Every bit of a CRC24 is assigned after the default, and the ones of a CRC16 land in the byte after the CRC16. The specification refuses C > 1 for A <= 3824, so that byte lies beyond the only code block. ``dlp_jobq_setup`` passed such a descriptor when C (K' - 24) = A + 24, and its last code block then ended with that byte. A bounded run of ``formal/mutant_equiv.py`` with base graph 2, Z = 4, A = 8, C = 2 and K' = 40 held on ``job_i`` reached a segmenter chunk of the second code block that differed, 27 cycles after reset, and ``enc_desc_crc16_split`` showed five such descriptors running as jobs. With the rule added to the check in ``dlp_jobq_setup``, the row is proved equivalent under the same two assumptions as m45. The fix was made because the specification requires the refusal, and the test fails without it.

m90 survived every test until ``harq_order_intake`` was added. Its fault keeps an entry that leaves in the cycle of the task handshake in the older mask. In the 14th pair of that test the retransmission is taken into the front end in the cycle of the first job's last HARQ write response, so the mutated table holds its read after the entry has left, and ``a_read_not_held`` fails. The pairs before and after it see the entry present or gone at the handshake. Before the reads ahead it was the 13th pair. The window was not retuned, because the row is still killed and the test passes at seeds 1 to 3.

Of the 15 rows drawn on the reads ahead, 12 are killed by ``unit-dlp_rrec``. m143 writes a task taken in the cycle in which the normal ring's soft buffer goes idle with one task waiting into the second pending slot, so that the next code block loads a stale task. Only a task offered in exactly that cycle shows it. Three one-block decodes rung together never reach it, because with two decodes of the ring in flight the third waits until the first has completed, and the soft buffer then has no task waiting. ``pending_intake`` therefore rings a decode of two code blocks and sweeps the offer of a one-block decode over 25 cycles around that cycle, and the mutated copy loads a stale task in the 13th group. m145 is proved equivalent under one input assumption (see Equivalence proofs).

m158 charges an encoder write error to every valid job of the ring except the running encode. ``enc_axi_error`` rings two encodes and a decode on the high ring together, and the first encode's output range answers with SLVERR while the other two jobs wait in the table. With the fault, the records of tags 61 and 62 carry ``axi_error`` and the decode of tag 62 writes no output, which the memory compare reports. The encode itself still completes with ``axi_error``, because the encoder's done reports the write error as well, so a ring holding only the failing encode would not show the fault. m156 and m157 are proved equivalent (see Equivalence proofs).

m141 survives and is listed in ``dv/known_failing.txt``. Its running flag differs only while the ids of the ring's youngest task and of the code block in the soft buffer are equal outside the load phase. That happens only after the youngest code block has left its load phase, and every read of it has then been loaded, as long as each burst ends exactly after its command's length and the load takes all the LLRs of the code block. At the ports of ``dlp_front`` the row is not equivalent, since a read port that ends a burst after more beats than its command can complete the load while commands are still to be loaded.

``python3 formal/mutant_equiv.py m141`` compares ``dlp_front`` under the burst contract of ``formal/mutants/m141.sv``: a normal-ring client of ``dlp_front_stage`` sees a beat only while it has a burst recorded, and the last flag comes exactly after its command's beats. ``dlp_axi_rd`` fills a client's slots only from that client's ARs and sets the last flag where ``drain_beat`` equals ``slot_len_q`` of the slot at the head of the client's queue. No assertion of ``dlp_axi_chk`` checks the client-side last flag, and ``a_beat_has_record`` checks the first half of the contract in every run. The base case passes at depth 2, and the induction did not close in 15 runs of about two minutes each. The file holds invariants on the id difference, the issue, context and fetch states, the beats of each code block from the read generators through the stage's records and staged counts to the fetch, and the last beat through ``dlp_rrec_ctb``, ``dlp_rrec_seg`` and ``dlp_rrec_acc``. The last runs fail only on tasks that the job queue never sends. A task with E = 0 leaves its fetch with one raw beat and no beat to send, and ``dlp_jobq_check`` refuses E = 0. A combining task with Ncb = 0 can end its load while its base reads still wait for the HARQ order table, and ``dlp_jobq_setup`` replaces Ncb = 0 by N. The file now assumes E > 0, and 0 < Ncb <= 66 x 384 for a combining task, at the normal-ring task port of ``dlp_front``, which ``dlp_jobq_check`` and ``dlp_jobq_setup`` guarantee, and holds invariants that the held tasks keep these fields and that no read command waits once the youngest code block has left its load phase. With them the base case passes, and neither Yices nor Bitwuzla closed or refuted the induction within the 1800 s limit.

m15 survived ``example_hi`` once the data writes were counted per ring and job index, because its line counts only the normal ring's writes and ``example_hi`` runs high-ring jobs alone. With the fault, a normal-ring counter counts down in every cycle without an issue or a response of its job, so it wraps to all ones, and ``a_wr_pending_room`` fails at a data write of ``z_sweep`` issued while the counter of its job reads all ones.

m18 survived ``z_sweep`` after the per-segment reduction of ``dlp_term``. At the decision of an iteration its fault clears the parity and sign-change flags of the context's other iteration parity instead of those of the deciding one. The deciding parity's flags are cleared at the next decision, before they are read again, so the fault only drops what the next iteration has recorded up to and including the decision cycle. In the cycle model of ``scripts/gen_sched.py``, the last read of the first layer reaches stage 3 exactly in the decision cycle for base graph 2, whose first layer is row 13, and 14 cycles after it for base graph 1, whose first layer is row 0. The fault therefore shows only with base graph 2, in an iteration that changes no sign while every failing check lies in row 13. The mutated copy then stops with ``early_term`` set where the design goes on. Noisy code blocks of random payloads practically never reach that state. With the model's termination ignoring the first layer of base graph 2 from the second iteration on, no model decode of any scenario at seed 1 differed, and neither did about 270,000 model decodes of small base-graph-2 code blocks with random payloads and drawn rv, E, Ncb, SNR and HARQ bases. In the model only decodes of the all-zero codeword showed it, whose erased columns read as their true value.

``et_first_layer`` sets the state up directly. With rv 2 and Ncb = 42 Z, k0 is 21 Z, and E = Z receives column 23 alone. The loaded values never change in the model, because every check of these code blocks holds at least two columns at zero, so its messages are zero. Row 13 holds the punctured columns 0 and 1 and the core parity column 13, which stay at zero, and column 23, which keeps its received signs, so it fails in the lanes whose column-23 bit is 1 and in no iteration does a sign change. The design runs all eight iterations of each decode without early termination. ``make mutants IDS=m15,m18`` on tree ``f0fb523`` killed m18 by ``et_first_layer`` in 3 seconds, where the mutated copy stopped all three decodes after their second iteration with ``early_term`` set (code-block record bytes 0x46 0x02 in place of 0x42 0x08), and m15 by ``z_sweep`` in 5 seconds.


Table history
~~~~~~~~~~~~~

The rows were added in the commits below. Each commit left the test column of its new rows empty, and the catching tests were recorded in later commits.

.. list-table::
   :header-rows: 1

   * - Rows
     - Commit
     - Origin
   * - m01 to m30
     - ``ea9ae41``
     - Draw of 30 lines of ``rtl/core``, ``rtl/front``, ``rtl/job`` and ``rtl/out``
   * - m31
     - ``6010ae7``
     - Draw of one line in place of m04
   * - m32 to m34
     - ``bc1a857``
     - Draw of three lines in place of m02, m17 and m25
   * - m35 to m44
     - ``004d591``
     - Draw of ten lines of ``rtl/enc``, five of them control lines
   * - m45 to m74
     - ``5fd02c6``
     - Draw of 30 lines of the whole shipped build
   * - m75 to m79
     - ``7d85aa5``
     - ``draw --at`` on the compare and drop lines of the held-abort fix
   * - m80 to m84
     - ``bfcb30f``
     - Not drawn. The faults of m02, m17, m25, m54 and m68, each on the line that now does the job of its old line
   * - m85 to m88
     - ``fddcd4f``
     - ``draw --at`` on the lines that charge a read error by the tag of its burst. The lines of ``dlp_rrec`` that build the tags of the front-end reads were named first, and their only fault, an index one past the ring, does not elaborate
   * - m89 to m108
     - ``d6a52c6``
     - ``draw --at`` on the lines of the HARQ order table and of the write-back ends and read clear that it takes from ``dlp_harq`` and ``dlp_rrec_ctx``, drawn as m85 to m104 beside other draws and renumbered before they were merged
   * - m109 to m117
     - ``91cbd43``
     - ``draw --at`` on the lines of the segmented lane select of ``dlp_shift``
   * - m118 to m137
     - ``149dae0``
     - ``draw --at`` on the first 20 new lines of the field check and the fetch ahead of ``dlp_jobq``, in the draw's shuffled order
   * - m138 to m152
     - ``d557b63``
     - ``draw --at`` on 15 lines of the normal-ring reads ahead in ``dlp_front_stage``, ``dlp_rrec_issue``, ``dlp_rrec_ctx`` and ``dlp_rrec``. The script numbered the first of them m108, which had just left, and it was renumbered m152 before the table was committed
   * - m153 to m167
     - ``081f711``
     - ``draw --at`` on 16 of the lines that packed decode and the job index added or changed in ``rtl/core``, ``rtl/job``, ``rtl/out`` and ``rtl/front``, taken in the order of ``shuf`` with the table's random source until eight control and eight datapath lines were found. The line of ``dlp_term`` among them has no fault that elaborates, so 15 rows were added
   * - m168
     - ``cee5db6``
     - ``draw --at`` on the line of ``dlp_term`` that took over m163's assignment when the lane loops were rewritten
   * - m169 to m178
     - ``a837d0c``
     - ``draw --at`` on ten of the lines that the per-ring descriptor command and the record clock at the AW grant added to ``dlp_jobq`` and ``dlp_jobq_ring``, taken in the order of ``shuf`` with the table's random source until five control and five datapath lines with a fault that elaborates were found. Lines 228, 241 and 242 of ``dlp_jobq.sv`` were passed over, because their only fault indexes past the second ring

No id has been drawn a second time or given to another fault. Apart from line moves, which changed only the file or line column, the rows below are the only ones that left the table or had their text rewritten. A row that came back under its own id carries the same fault as before.

.. list-table::
   :header-rows: 1

   * - Row
     - Drawn
     - Left
     - Came back as
     - Text changes
     - Before leaving
   * - m02
     - ``ea9ae41``
     - ``bc1a857``
     - m80 (``bfcb30f``)
     - none
     - no result recorded
   * - m04
     - ``ea9ae41``
     - ``6010ae7``
     - not restored
     - none
     - no result recorded
   * - m06
     - ``ea9ae41``
     - ``149dae0``
     - not restored
     - none
     - killed by ``example_hi``
   * - m10
     - ``ea9ae41``
     - ``ebabcb4``, and again ``149dae0``
     - m10 (``351f091``), not restored after ``149dae0``
     - The dispatch-state term, which the RTL line had lost, removed at its return
     - killed by ``desc_check``
   * - m11
     - ``ea9ae41``
     - ``a837d0c``
     - not restored
     - none
     - killed by ``example_hi``
   * - m14
     - ``ea9ae41``
     - ``0d5adbd``
     - m14 (``c64f7ce``)
     - The ``if`` condition of the drain state rewritten as the assignment of ``drain_done_o`` in ``dlp_out_place`` (``1a6b5a0``)
     - killed by ``example_hi``
   * - m17
     - ``ea9ae41``
     - ``bc1a857``
     - m81 (``bfcb30f``)
     - none
     - no result recorded
   * - m20
     - ``ea9ae41``
     - ``ebabcb4``
     - m20 (``351f091``)
     - The queue index ``seq`` renamed ``idx`` at its return
     - survived its tests
   * - m21
     - ``ea9ae41``
     - ``ebabcb4``
     - m21 (``351f091``)
     - The queue index ``seq`` renamed ``idx`` at its return
     - killed by ``example_hi``
   * - m23
     - ``ea9ae41``
     - ``0d5adbd``
     - m23 (``c64f7ce``)
     - The port names of the split of ``dlp_out`` (``1a6b5a0``)
     - killed by ``example_hi``
   * - m25
     - ``ea9ae41``
     - ``bc1a857``
     - m82 (``bfcb30f``)
     - none
     - no result recorded
   * - m28
     - ``ea9ae41``
     - did not leave
     - none
     - ``cmd_valid_q`` renamed ``cmd_valid`` with the shared command queue (``ec7cb11``)
     - killed by ``harq_rv_sweep`` before the change
   * - m34
     - ``bc1a857``
     - ``0d5adbd``
     - m34 (``c64f7ce``)
     - The port names of the split of ``dlp_out`` (``1a6b5a0``)
     - killed by ``example_hi``
   * - m52
     - ``5fd02c6``
     - ``149dae0``
     - not restored
     - none
     - killed by ``random_memory``
   * - m54
     - ``5fd02c6``
     - ``8d5df53``
     - m83 (``bfcb30f``)
     - none
     - killed by ``abort_queued``, assertion ``a_abort_resolved``
   * - m63
     - ``5fd02c6``
     - ``149dae0``
     - not restored
     - none
     - killed by ``example_hi``
   * - m68
     - ``5fd02c6``
     - ``29133c2``
     - m84 (``bfcb30f``)
     - none
     - killed by ``example_hi``
   * - m85
     - ``fddcd4f``
     - ``a837d0c``
     - not restored
     - none
     - killed by ``example_hi``, assertion ``a_rd_desc_tag_zero``
   * - m100
     - ``046a310``
     - ``d557b63``
     - m151 (``d557b63``)
     - none
     - killed by ``unit-dlp_rrec``
   * - m108
     - ``046a310``
     - ``d557b63``
     - not restored
     - none
     - killed by ``unit-dlp_rrec``
   * - m126
     - ``149dae0``
     - ``a837d0c``
     - not restored
     - none
     - killed by ``err_desc``
   * - m163
     - ``081f711``
     - ``cedda37``
     - not restored, m168 carries the same fault on the line that replaced it
     - none
     - no result recorded

m02 left although its line was still there. The edit ``641f727`` had moved it down by four lines, and ``prune`` found its text ``if (task_offer) begin`` twice in ``dlp_jobq_ring.sv``. m17 and m25 left in the same commit because ``641f727`` had rewritten their lines, the strobe compare ``4'hF`` as ``'1`` and ``rec_order_q`` as its ``valid`` field. No run of m02, m04, m17 or m25 was recorded before they left, so it is not known whether a test caught them. m80, m81 and m82 carry the same faults on those statements as they read today, m80 in ``dlp_jobq_disp.sv``, which has held the dispatch since the encode jobs were added (``a9207fc``).

m04 is not restored. Its fault broke the compare that let a beat of the row last walked in ``dlp_rrec_seg`` take its walk from the register of the previous beat instead of from the table. ``752fbbc`` (no bypass of finished rows) removed that bypass seven minutes before m04 left, and every beat now reads the table, so no line does the job of the old one.

m10, m20 and m21 left when the encode dispatch renamed the queue index of ``dlp_jobq_ring`` and took the dispatch-state term out of m10's line. They came back under their own ids on the rewritten lines. m20 had survived the tests of that time, and ``err_abort`` was named as its catching test after its return (``194040e``).

m14, m23 and m34 had been rewritten with the split of ``dlp_out`` when a mutant run that had started before the split wrote its older copy of the table back. ``prune`` then found their old texts gone and removed them, and they came back with the texts of the split 17 minutes later. The runner now reads the table again before it records a catching test (``62494b8``).

m06, m10, m52 and m63 left in ``149dae0``. The field check had moved from ``dlp_jobq_setup`` into the pipeline of ``dlp_jobq_check``, where the Ncb range of m06 and the HARQ-out alignment of m63 are compared on registered fields, and the code 8 event of m10 is now raised by the verdict. The flag of the one fetch at a time that m52 cleared is gone with the fetch ahead. m19 followed its Qm check into ``dlp_jobq_check``, the one other file of the unit that holds its text.

m54 left when the held-abort fix ``4eab0a3`` rewrote its line. Its fault, the inverted ``job_hit_o == '0`` of ``abort_store``, had already been drawn on the rewritten line as m76, so m83 repeats m76 in file, line, old text and new text. m68 left when the split of ``dlp_llrmem`` (``d921f84``) moved the column select of a load into ``dlp_llrmem_load``, where m84 puts its fault.

m100 and m108 left when the reads ahead rewrote the read start and the task ready of ``dlp_rrec_ctx``. The read start of the high ring is still built on m100's line, and m151 puts the same fault on it. The normal ring's task ready no longer tests a pending task alone, so m108's fault has no line of its own, and m138 and m150 were drawn on the two lines that replaced it.

m11, m85 and m126 left in ``a837d0c``. Each ring now has its own descriptor command register, so the lines that offered the one shared command (m11, its valid, and m85, its payload) and loaded its length from the picked ring (m126) are gone. None of them was restored. Among the rows drawn on the new lines, m175 never makes a command valid, as m11 did, and m169 takes the address from the other ring's register, as m126 took the length from the other ring.

m03, m82, m171, m172, m176 and m177 left when each ring got its own record command, which replaced the lines of the one shared record command: its load (m82) and grant (m03), its abort mark (m171 and m176) and its clock at the AW grant (m172 and m177). m180 and m181 put faults on the per-ring abort mark, m179 on the per-ring grant, and m182 on the ring select of the AW grant.

Besides the catching tests that runs recorded, the test column of m49 and m57 changed from a waiver to ``equivalent:`` when their proofs passed (``88d4881``), and the reasons of m70, m73 and m74 were reworded to begin with ``equivalent:`` (``b195fa7``).


CI runs
-------

These runs of ``bash .ci/run`` were taken on clean clones. The machine has eight cores and 23 GB, and seven other users and a layout run worked on it at the same time, which kept its load average far above eight, so no time below is that of an idle machine. Runs on fewer cores were pinned with ``taskset`` (``-c 0,1`` or ``-c 2-7``) and started with an empty ``HOME``, and other work was kept off cores 0 and 1 during the two-core runs. On six or more cores the stages ran side by side. On two cores the proofs ran alone first, lint, elab and coverage with the tests followed side by side, and the mutants followed coverage. Stage times are in minutes.

.. list-table::
   :header-rows: 1

   * - Cores
     - Tree
     - Load average and other work
     - Time
     - Stages
     - Result
   * - 8
     - ``c4c9073``
     - 20 to 46
     - 21.4 min
     - lint 2.9, elab 17.2, formal 8.8, coverage 21.3, mutants 18.5
     - 553 passed, 32 failed. 30 mutant rows had no test yet, and the proofs ``sched_resume`` and ``jobq_progress`` ran past their wall-clock time-outs under the load
   * - 8
     - ``7314c6a``
     - 3 to 40, a second CI run beside it for its first 18 min
     - 26.4 min
     - lint 3.4, elab 14.5, formal 11.0, coverage 22.5, mutants 26.4
     - 586 passed, 0 failed, 7 known failures (the surviving mutant rows) and 2 waived mutant rows skipped
   * - 2
     - ``edc428c``
     - 10 to 28 in samples
     - 80.7 min
     - formal 4.2, then lint 2.6, elab 15.3 and coverage 39.7 (16.5 of it the coverage build of the testbench), then mutants 36.6
     - 597 passed, 1 failed, 7 known failures (the surviving mutant rows) and 2 waived mutant rows skipped
   * - 6
     - ``f3d292f``
     - 8 to 34, the two-core run below and a layout beside it
     - 24.2 min
     - lint 2.6, elab 13.1, formal 10.8, coverage 24.1, mutants 19.8
     - 610 passed, 0 failed, 3 known failures (the surviving mutant rows)
   * - 2
     - ``f3d292f``
     - 8 to 34, the six-core run above and a layout beside it
     - 68.1 min, 4.6 GiB peak
     - formal 3.9, then lint 2.8, elab 10.6 and coverage 35.0, then mutants 29.1, most of it in the builds and in the runs of the 16 named tests with no row selected
     - 610 passed, 0 failed, 3 known failures (the surviving mutant rows)
   * - 2
     - ``b6bad40``
     - 13 to 14 in two samples, two layouts, a netlist build and the six-core run below beside it for its last 16 min
     - 71.2 min, 4.6 GiB peak
     - formal 4.6, then lint 2.8, elab 15.0 and coverage 39.0, then mutants 27.6
     - 630 passed, 0 failed. The mutant stage closed with ``mutant table: 78 rows, 69 killed, 9 proved equivalent, 0 waived, 0 known failures, 0 failed``
   * - 6
     - ``091a891``
     - not sampled, two layouts and the two-core run above beside it for its first 16 min
     - 29.1 min
     - lint 2.4, elab 15.6, formal 12.3, coverage 29.1, mutants 24.8
     - 630 passed, 0 failed, with the same mutant counts
   * - 2
     - ``2b98f68``
     - 10 to 14, a layout, two layouts of parts and one taken to global routing beside it
     - 62.0 min, 4.6 GiB peak
     - formal 4.5, then lint 2.1, elab 12.8 and coverage 33.8, then mutants 23.7
     - 630 passed, 0 failed, with the same mutant counts
   * - 2
     - ``8bb90d4``
     - about 15, two layouts, six other builds and runs beside it
     - 54.8 min, 4.8 GiB peak
     - formal 3.8, then lint 1.5, elab 5.5 and coverage 22.4, then mutants 28.5
     - 715 passed, 1 failed, 6 known failures (surviving mutant rows). The mutant stage closed with ``mutant table: 140 rows, 124 killed, 9 proved equivalent, 0 waived, 6 known failures, 1 failed``. The failure is the proof of m103, whose harness no longer elaborated after the reads ahead renamed the pending task of ``dlp_rrec_ctx``
   * - 8
     - ``b4de5c7``
     - 1 to 15, two layouts beside it
     - 26.3 min, 4.8 GiB peak
     - lint 1.5, elab 6.7, formal 8.0, coverage 14.5, mutants 26.3
     - 728 passed, 0 failed, 1 known failure (m141). The mutant stage closed with ``mutant table: 140 rows, 128 killed, 11 proved equivalent, 0 waived, 1 known failures, 0 failed``
   * - 2
     - ``5addd6a``
     - near 10, a layout and seven other builds beside it
     - 104.3 min
     - formal 17.9, then lint, elab and coverage 39.4, then mutants 46.6
     - 782 passed, 9 failed, the checks listed in ``dv/known_failing.txt`` after that run
   * - 2
     - ``d439f73``
     - 10 to 22, three layout runs and five other builds on the other six cores
     - 70.6 min, 11.0 GiB peak
     - formal 10.1, then lint 1.3, elab 7.6 and coverage 27.5, then mutants 32.9
     - 786 passed, 0 failed, 9 known failures (``err_abort``, ``err_abort_apb`` and the mutant rows m15, m18, m20, m141, m156, m157 and m158). The mutant stage closed with ``mutant table: 155 rows, 136 killed, 12 proved equivalent, 0 waived, 7 known failures, 0 failed``
   * - 8
     - ``3f56e5b``
     - 1 to 12, one layout and one other build beside it
     - 39.2 min, 11.0 GiB peak
     - lint 1.6, elab 7.4, formal 19.9, coverage 17.3, mutants 39.2, the last 23.5 min of it the row m126 against ``err_desc``
     - 809 passed, 0 failed, 1 known failure (m141). The mutant stage closed with ``mutant table: 155 rows, 140 killed, 14 proved equivalent, 0 waived, 1 known failures, 0 failed``
   * - 2
     - ``5bb9a4b``
     - 30 to 49, seven other builds and a layout beside it
     - ended after 71 min
     - formal 19.5, then lint 21.5 beside elab and coverage. The OOM killer ended the elaboration when two other elaborations ran beside it, and the run was stopped
     - no result
   * - 2
     - ``a795bc3``
     - 4 to 8, nothing else heavy beside it
     - not finished when recorded
     - formal 19.1, then lint 4.6, elab 37.3 for both builds and coverage 60.6 (lines 99.3 %, branches 98.4 %, 331 of 331 cover points), then mutants started and stopped with the run
     - no total. 662 passed and 0 failed up to the mutant stage. The table of this tree named a test for m179, which a later commit waives
   * - 2
     - ``a86baa7`` and ``b8cb8fa``
     - 8 to 10, a layout, and later ``make synth``, on the other six cores
     - stages one at a time
     - formal 11.0 alone on ``a86baa7``, then lint 4.7 beside coverage 49.3 on ``a86baa7``, then mutants 53.5 alone on ``b8cb8fa``, of which 11 min the builds and 14 min the 32 named tests with no row selected
     - every stage passed. The mutant stage closed with ``mutant table: 161 rows, 144 killed, 15 proved equivalent, 1 waived, 1 known failures, 0 failed``
   * - 2
     - ``922fe0e``
     - not sampled, builds and runs of mutant rows on the other six cores
     - stopped after 62 min
     - formal 12.4, then lint 4.6, elab 37.8 for both builds and coverage, which had run 587 checks when the run was stopped
     - no total. ``random_small_z_memory`` at seed 1 would have failed the record-priority check of the engine monitor, which timed a decode that runs at a cap of 0 as a job that ends at once. The check takes that set from the model since tree ``61f4fc2``
   * - 2
     - ``61f4fc2``
     - 9 to 13, the mutant stage of the stopped run above on the same two cores for the first 45 min, and the run below on two other cores from the 71st min
     - 148.6 min
     - formal 27.2, then lint 7.4, elab 45.1 for both builds and coverage 74.5 (lines 99.3 %, branches 98.4 %, 331 of 331 cover points), then mutants 46.8
     - 823 passed, 0 failed, 1 known failure (m141) and the waived row m179 skipped. The mutant stage closed with ``mutant table: 161 rows, 144 killed, 15 proved equivalent, 1 waived, 1 known failures, 0 failed``
   * - 2
     - ``0792b5a``
     - 9 to 13, the run above on cores 0 and 1, pinned to cores 2 and 3
     - not finished when recorded
     - formal 12.8, then lint 5.1, elab 34.6 for both builds and coverage 62.5, then mutants
     - every check passed up to the mutant stage
   * - 2
     - ``09ef49e``
     - a layout run on four other cores throughout, and simulations on two others for the first 20 min
     - 63.5 min
     - formal 5.8, then lint 2.7, elab 16.1 for both builds and coverage 31.0 (lines 99.3 %, branches 98.4 %, 331 of 331 cover points), then mutants 26.6
     - 831 passed, 0 failed, 1 known failure (m141) and the waived row m179 skipped, with an 11.0 GB peak. The mutant stage closed with ``mutant table: 161 rows, 144 killed, 15 proved equivalent, 1 waived, 1 known failures, 0 failed``

The failure on tree ``edc428c`` is m54, whose line in ``dlp_jobq_abort.sv`` the held-abort fix had rewritten in that tree, so the runner no longer found its text. In that run rows m47 and m67 ran the product ``dlp_sched`` bench to its cycle watchdog in 9.6 min each. The reduced bench runs first from ``fc38594`` on and stops both in 12 s. In the six-core run on tree ``091a891`` the proofs of the six equivalent mutant rows took 16 CPU-minutes of the mutant stage.

In the two-core run on tree ``2b98f68``, coverage with the tests spent much of its time in the build of the 384-lane testbench with coverage, and the mutant stage most of its time in the selector build and in the runs of the named tests with no row selected. No test runs twice on one build.


Not covered
-----------

The following are not checked by the top-level tests today:

* A pop and a push in the same cycle on a full error log cannot be told apart at the ports from a pop followed by a push, so that case is not checked.
* The start-latency target (first check-node update within one layer plus 40 cycles of the last LLR) is an internal event and is not measured at the ports.
* Decode efficiency is measured by ``make efficiency``, not by these tests.
* The packing throughput is measured by ``make pack-rate``, not by ``make test``. It runs 64 normal-ring decodes that do not converge (eight iterations each, HARQ combining and write-back, memory answering in 192 cycles) twice, with packing on and after a write of 0 to ``PACK_CTRL``, for base graph 2 at Z = 48 and base graph 1 at Z = 96, each run a top-level test compared with the model. From the decode starts and ends logged with ``tb.pack_log`` it takes the code blocks per cycle between the end of the second decode and the end of the last but one, the mean pack size and the share of those cycles in which a decode has started and not ended. It fails unless the rate with packing on is at least 6 (base graph 2) and 3.5 (base graph 1) times the rate with packing off, every pack with packing off has one member and all four runs pass.
