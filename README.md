# Dieburg-LDPC

Dieburg-LDPC is a 3GPP NR (TS 38.212) LDPC codec instance for a 5G base-station baseband SoC, written in SystemVerilog. It decodes uplink code blocks with rate recovery and HARQ soft combining, and encodes downlink transport blocks with rate matching, for both base graphs and all 51 lifting sizes up to Z = 384, on 384 check-node lanes. Software drives it through two descriptor rings over APB4, and the instance moves its data over one 512-bit AXI4 manager port. High-priority jobs preempt normal ones at layer boundaries in the decoder and within a few cycles in the encoder, and every job has a hard cycle budget. The target is ASAP7 at 320 MHz with one clock for the core and both ports.

```
 APB4 --- dlp_regs --- dlp_jobq ------------------------------------------+
                          | code-block tasks, encode jobs                 | code-block done, encode done
                          v                                               |
 AXI4 === dlp_axi === dlp_front ------> dlp_core --------------------> dlp_out
            ||        dlp_rrec          dlp_llrmem  dlp_sched             1-bit dlp_shift
            ||        dlp_harq          dlp_shift   dlp_cnu   dlp_term    dlp_crc
            ||        soft buffers                                        |
            ||=============================================================+ output, HARQ and record writes
            ||
            ++======= dlp_enc: intake, parity (1-bit dlp_shift), copy, rate matching and interleaving, stream writes
```

The ports, registers and descriptors are specified in `doc/interface.rst` and the units are described in `doc/architecture.rst`. `doc/test_plan.rst` covers the testbench, proofs and mutants, and `syn/README.md` the synthesis and layout flows. Software takes the register and descriptor layout from `sw/include/dlp_regs.h`.

## Features

- Decode and encode jobs on two rings (high and normal), with descriptor checks, a fence bit, in-order completion records, abort by tag, AXI error reporting, an error log and three interrupt lines.
- Descriptors fetched ahead of dispatch in bursts of up to eight slots, each checked in a pipelined field check that answers a fixed number of cycles after its arrival.
- Read bursts tagged with the job and code block that issued them, so a read error is charged to the work that used the data.
- Two engines per ring. An encode and a decode of one ring run at the same time, each engine in ring order, and completion stays in ring order.
- Rate recovery at 64 LLRs per cycle: de-interleaving for Qm 1, 2, 4, 6 and 8, bit de-selection from k0 for rv 0 to 3 with full or limited Ncb, filler skipping and saturating repetition.
- HARQ combining in 8-bit saturating storage, prefetched while the previous code block decodes, with the write-back suppressed after a read error. A HARQ read waits only for the older write-backs of its ring whose ranges overlap it.
- Normal-ring reads of up to two code blocks ahead into a 128-beat staging buffer, so that short code blocks do not wait for a memory round trip each.
- Packed decode of small code blocks: up to eight normal-ring decode jobs with C = 1, one base graph and Z <= 192 share one pass across the 384 lanes, each on its own lane segment with its own cap, early termination and records, bit-identical to the job decoded alone. `PACK_CTRL` turns it off.
- Layered offset min-sum decoding with a generated schedule per base graph, a two-stage cyclic shifter for every legal Z, compressed check-to-variable messages, early termination on a zero syndrome and a programmable offset per base graph.
- A static iteration cap per decode and a static cost per encode, both taken from the cycle budget, so results never depend on memory timing.
- Preemption of a normal decode by a high-priority one at the next layer boundary, with separate APP banks and a separate half of the message store, bit-identical to the unpreempted decode.
- CRC24B per code block, CRC24A or CRC16 per transport block, and transport-block reassembly at any byte offset.
- Encoding: transport-block read at any byte alignment, CRC attachment, segmentation with CRC24B and fillers, dual-diagonal encoding of both base graphs at one circulant per cycle, rate matching from k0 with filler skipping and wrap, bit interleaving for Qm 1 to 8 at 64 bits per cycle, and one continuous MSB-first output stream with byte strobes. A high-ring encode takes every encoder stage at its next circulant, column or beat, and the normal-ring encode resumes bit-identically.

## Building and testing

The test command of CI is `bash .ci/run`. It installs NumPy, py3gpp 0.6.0 and pytest, starts `make lint`, `make elab`, `make formal`, `make coverage` and `make mutants-ci` together, each with its own log, prints the logs in turn and closes with a line `N passed, N failed`. The runs of `make coverage` are the test stage. They run every check of `make test` on builds with coverage and count the results as `make test` does, so no test runs twice. On fewer than six cores the proofs run first and alone, because their time-outs are wall-clock limits, and the mutants start once coverage is done.

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with the Yices and Bitwuzla solvers, and Python 3.11. `make synth` and `make pnr` need the OpenROAD flow scripts (`FLOW_HOME`) and are not part of CI.

On all eight cores a clean clone's run on tree b4de5c7 took 26.3 min with a 4.8 GiB peak and ended with 728 passed, 0 failed and one known failure (mutant row m141). On two cores (`taskset -c 0,1`) the run on tree 8bb90d4 took 54.8 min and ended with 715 passed and 1 failed, the proof of m103, whose harness b4de5c7 rebuilt for the reads ahead. Both shared the machine with other work. On two cores the run on tree 5addd6a, with packed decode, took 104.3 min at a load average near 10 and ended with 782 passed and 9 failed. The run on tree d439f73 took 70.6 min (proofs 10.1 min, then coverage and the tests 27.5 min, then the mutant stage 32.9 min) with an 11.0 GiB peak, and ended with 786 passed, 0 failed and 9 known failures. Three layouts and five other builds worked on the other six cores at a load average of 10 to 22, so neither gives the time on an idle machine. On eight cores the run on tree 3f56e5b took 39.2 min and ended with 809 passed, 0 failed and one known failure (m141). Its mutant stage was the last to end, because the row m126 ran 23.5 min against `err_desc`, against 12.4 min in the two-core run on tree d439f73. On two cores the run on tree 09ef49e took 63.5 min (proofs 5.8 min, then coverage and the tests 31.0 min beside lint and elab, then the mutant stage 26.6 min) with an 11.0 GB peak, and ended with 831 passed, 0 failed and one known failure (m141), while a layout run worked on four other cores. The test plan lists every run with its stage times under CI runs.

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build and on the RAM-macro build of synthesis, with the waivers of `rtl/lint/waivers.vlt` |
| `make test` | Model tests, unit benches and every top-level test. `make test TEST=harq_rv_sweep SEED=7` runs one |
| `make elab` | Yosys elaboration of both builds, failing on latches, combinational loops and undriven or multiply driven nets. The macro build (`syn/sim/macro_top.f`) reads its register-file macros as black boxes |
| `make formal` | SymbiYosys proofs of the job queue, the sequencer and the encoder's job handshake and parity program |
| `make coverage` | The checks of `make test` on coverage builds, with line, branch and cover-point coverage |
| `make mutants-ci` | Every row of `dv/mutants/mutants.tsv` against its named test. `make mutants IDS=m05` runs chosen rows |
| `make efficiency` | Decoder cycles per iteration at every lifting size of both base graphs |
| `make pack-rate` | Code blocks per cycle of small-Z normal-ring streams with packing on against `PACK_CTRL` = 0, with the mean pack size and the busy share of the core |
| `make synth` | ORFS synthesis of the 384-lane instance unit by unit, linked into one netlist and timed at the slow corner |
| `make synth-flat` | The same instance in one ORFS run |
| `make synth-unit UNIT=<unit>` | One unit alone, each port constrained to 30 % of the period |
| `make pnr UNIT=<run>` | Layout of one unit or part through detailed routing, timed at both corners. Without `UNIT` every run of `PNR_UNITS`, one after another |
| `make pnr-reset` | The routed `dlp_regs` netlist in Icarus from unknown flops |
| `make netlist-rtl` | `harq_sat4_bg1` and `enc_example` on the RTL at 24 lanes (`NETLIST_LANES`) |
| `make netlist-reset` | The 24-lane netlist of the `make synth` flow in Icarus from unknown flops |
| `make netlist-test` | `harq_sat4_bg1` and `enc_example` on the same netlist in Verilator |
| `make netlist-cells` | The sequential cell models of `syn/sim/asap7_seq.v` against the platform's UDP tables |
| `make netlist-jobq` | The 24-lane `dlp_jobq` netlist beside its RTL, cycle by cycle |
| `make model-vectors TEST=<t> SEED=<s>` | One vector set into `build/vectors` |

## Measured results

Each figure was taken by the target of its row. A row without a tree gives the figure as last recorded, and the tree it was taken on was not recorded.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decode efficiency, BG1 | at most 1.15 cycles per circulant (363 per iteration) | 345 cycles per iteration (1.092 per circulant) at each of the 51 lifting sizes | `make efficiency` at tree 5addd6a |
| Decode efficiency, BG2 | at most 1.15 cycles per circulant (226 per iteration) | 213 cycles per iteration (1.081 per circulant) at each of the 51 lifting sizes | `make efficiency` at tree 5addd6a |
| High-ring start, last LLR into bank H to first check-node update | one layer plus 40 cycles (59) | 15 cycles at worst over the preemption runs | `make test TEST=unit-dlp_sched` at tree d41d184 |
| High-ring start under a saturated normal ring | 59 cycles | never exceeded, `a_high_ring_start` held throughout the run at seed 1 | `make test TEST=example_hi_loaded` at tree 9b5eacf |
| Example job under a saturated normal ring (BG1, Z = 384, 20 iterations, memory latency up to 200 cycles) | 3,200-cycle budget | 2,438 cycles from doorbell to completion at seed 1, with the budget clock at 2,436 at the record's B | `make test TEST=example_hi_loaded` at tree 9b5eacf |
| Packed decode, BG2, Z = 48 (A = 360, QPSK, E = 1,200, HARQ combining, 8 iterations, memory answering in 192 cycles with `MEM_LATENCY` = 200) | at least 6 times the code blocks per cycle of `PACK_CTRL` = 0 | 8.00 times (0.004651 against 0.000581 code blocks per cycle), mean pack size 8.00, core busy 99.9 % of the cycles | `make pack-rate` at tree d41d184 |
| Packed decode, BG1, Z = 96 (A = 2,048, QPSK, E = 3,000, HARQ combining, 8 iterations, memory answering in 192 cycles with `MEM_LATENCY` = 200) | at least 3.5 times the code blocks per cycle of `PACK_CTRL` = 0 | 4.00 times (0.001441 against 0.000360 code blocks per cycle), mean pack size 4.00, core busy 100.0 % of the cycles | `make pack-rate` at tree d41d184 |
| Example job beside a normal-ring stream of BG2, Z = 48 jobs with HARQ and packing on (memory latency 192 cycles) | 3,200-cycle budget | 2,461 cycles at worst over six doorbells at seed 1, with the budget clock at 2,459 at the record's B, each preempting a pack of eight | `make test TEST=example_hi_small_z` at tree 9b5eacf |
| Jobs past their budget in the random regressions | none | none in `random_jobs` and `random_memory` at seeds 1 to 8 | `make test TEST=random_jobs SEED=<n>` |
| Rate recovery with 200-cycle memory, over the read phase of a code block that has a free bank, HARQ base beats included | 64 LLRs per cycle. A code block with HARQ combining takes its HARQ base beats and its LLR beats at one beat per cycle in all while the memory returns the bursts of the phase in their AR order. LLR bursts returned ahead of the last HARQ base bursts wait for them in read slots, so the rate is then lower | 63.8 (BG1 Z = 384 Qm 8, normal ring) and 63.8 (BG2 Z = 384 Qm 2, high ring), both without HARQ combining | `make test TEST=unit-dlp_rrec` at tree d41d184 |
| Decode front end beside a normal-ring encode, 192-cycle memory | 64 LLRs per cycle without the encoder | 57.2 beside the encoder (0.894 beats per cycle, 1,598 beats in 1,788 cycles at seed 1), which misses the 64 of the target and is listed under Known issues. The same scenario without the encoder gave 64.0 when last recorded, on a tree that was not recorded | `make test TEST=enc_fe_rate` at tree d41d184 |
| Encode of the example job per code block (BG1, Z = 384, C = 3, rv 0, Qm = 8, E = 12,288, normal ring), 200-cycle memory | intake 264, parity 380, copy 66, output 208 cycles | intake 123 to 129, parity 315 to 321, copy 72, output 201 (61.1 bits per cycle), and 1,777 cycles from job to done | `make test TEST=unit-dlp_enc` |
| Encode per code block at small Z (BG2, Z = 16, K' = 120, Qm = 2, E = 1,200) | intake 6, parity 261, copy 50, output 23 cycles | intake 1, parity 215, copy 54, output 22 with 20 span reads | `make test TEST=unit-dlp_enc` |
| Line and branch coverage, all benches and top-level tests at seed 1 | 90 % each | 99.2 % of lines (4,049 of 4,081), 98.4 % of branches (1,683 of 1,711), 307 of 307 cover points | `make coverage` |
| Clock of the 384-lane instance at the slow corner, ideal wires | 3,125 ps (320 MHz) | met with +93.3 ps, from `m_axi_awready_i` into the write-response bookkeeping of `dlp_axi`, +628.2 ps from flop to flop. 1,298,404 cells and 363,941 um2, of which 200,954 um2 in 1,039 register files | `make synth` at tree d41d184 |
| The same clock, the instance in one run | 3,125 ps | met with +75.1 ps, +645.8 ps from flop to flop, 1,680,911 cells and 455,004 um2 | `make synth-flat` at tree 7aaf786, before the area cuts |
| Encoder alone, ports at 70 % of the period | 3,125 ps | met with +983.5 ps from port to port and +1,872 ps from flop to flop. At tree 8244e94 the run gave 157,728 cells and was not timed | `make synth-unit UNIT=dlp_enc` at tree d6d3748 |
| Rate recovery and HARQ alone, ports at 70 % of the period | 3,125 ps | `dlp_rrec` +530 ps, `dlp_rrec_ctb` +962 ps, `dlp_harq` at least +1,346 ps on its AXI ready inputs | `make synth-unit UNIT=<unit>` |
| Cells of the encoder in the instance | below 150,000, the aim of the area cuts | 138,998 without its 1-bit shifter, 155,209 with it, against 501,392 before the cuts | `make synth` at tree d41d184 |
| Logic of `dlp_llrmem` beside its register files | below 200,000 cells, the aim of the area cuts | 136,932 cells beside its 827 register files in the instance against 303,290 before the cuts, and 101,905 in its own run with the function modules kept against 307,472 | `make synth` at tree d41d184, `make synth-unit UNIT=dlp_llrmem` at tree c4a447b |
| Routed `dlp_regs` netlist in Icarus from unknown flops | every output known after reset | met on each of the 16 cycles after reset, in both layouts | `make pnr-reset` at trees 44a88a5 and e4a0c40 |
| Netlist of the `make synth` flow at 24 lanes in Icarus from unknown flops | every control output known after reset | met on each of the 16 cycles after reset | `make netlist-reset` at tree 61845e4 |
| Top-level tests on the same netlist in Verilator | one top-level test passes | `harq_sat4_bg1` and `enc_example` pass with the cycles of `make netlist-rtl` | `make netlist-test` at tree 61845e4 |
| Sequential cell models against the UDP tables | same function | 79,952 samples of the 33 cells equal in Icarus and Verilator | `make netlist-cells` at tree 61845e4 |
| `dlp_jobq` netlist beside its RTL | outputs equal on every cycle | 64,000 cycles equal | `make netlist-jobq` at tree 61845e4 |

Encode cycles are taken at the encoder's ports and its code-block handoff. Intake spans the source beats of a code block at the read client, parity runs from the later of its last source beat and the previous handoff to its own handoff, and the copy takes one cycle per column, skips filler columns and adds six cycles of codeword-buffer latency and pipeline, which the per-block overhead of the encode budget covers. `syn/README.md` gives the run times, worst paths and area by unit of the synthesis rows, and the netlist runs in detail.

Accuracy is measured by `scripts/accuracy.py` on QPSK with 8 iterations, as the gap to layered sum-product at FER 1e-2, with at least 50 frame errors at every point that brackets it. The target is 0.3 dB for the offset of the product (2), and offsets 1 and 3 are given for comparison. Frames are drawn per grid position, so the sum-product points at the head of every grid of a code decode the same frames in all its runs and give the same crossing.

| Code | Offset 1 | Offset 2 | Offset 3 |
|---|---|---|---|
| BG1, Z = 384 | 0.32 dB (3.50 and 3.82 dB) | 0.15 dB (3.50 and 3.65 dB) | 0.21 dB (3.50 and 3.71 dB) |
| BG2, Z = 96 | 0.47 dB (-0.58 and -0.10 dB) | 0.25 dB (-0.58 and -0.32 dB) | 0.42 dB (-0.58 and -0.16 dB) |

```
python3 scripts/accuracy.py --frames 2000 --batch 100 --min-errors 50 --max-frames 10000 --offsets 2 --codes bg1_z384 --snr 3.45 3.5 3.6 3.65 --jobs 4
python3 scripts/accuracy.py --frames 2000 --batch 200 --min-errors 50 --max-frames 12000 --offsets 2 --codes bg2_z96 --snr -0.65 -0.6 -0.55 -0.5 -0.4 -0.35 -0.3 --jobs 7
python3 scripts/accuracy.py --frames 2000 --batch 100 --min-errors 50 --offsets 1 --codes bg1_z384 --snr 3.45 3.5 3.75 3.8 3.85 3.9 --jobs 2
python3 scripts/accuracy.py --frames 2000 --batch 100 --min-errors 50 --offsets 3 --codes bg1_z384 --snr 3.45 3.5 3.65 3.7 3.75 --jobs 1
python3 scripts/accuracy.py --frames 2000 --batch 200 --min-errors 50 --offsets 1 3 --codes bg2_z96 --snr -0.65 -0.6 -0.55 -0.2 -0.15 -0.1 -0.05 0.0 --jobs 1
```

### Place and route

A layout meets the target when every net is routed and it has no DRC or antenna violation and no failing setup or hold endpoint at the slow (WC) and fast (BC) corners at 3,125 ps. `make pnr` lays out a unit of up to about 60,000 cells whole, and a larger one in parts or at a reduced lane count (`syn/pnr_runs.mk`). `syn/layout.py` prints one row of this table per run, and `syn/README.md` describes the flow and each run.

| Run | Tree | Make target | Setup slack at WC | Hold slack at BC | Failing setup and hold endpoints | DRC | Antenna | Cells | Core area and utilization | Wall time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_regs` | 44a88a5 | flow of `make pnr UNIT=dlp_regs`, started by hand | +570.6 ps | +17.1 ps | 0 and 0 of 1,418 | 0 | 0 | 7,993 | 2,325 um2, 44.5 % | 1 h 38 min | 3.5 GiB | met |
| `dlp_cnu_lane` | 897beba | `make pnr UNIT=dlp_cnu_lane` | +252.1 ps | +0.2 ps | 0 and 0 of 120 | 0 | 0 | 1,130 | 264 um2, 49.8 % | 24 min | 1.6 GiB | met |
| `dlp_regs` | e4a0c40 with local changes | `make pnr UNIT=dlp_regs PNR_CORES=3` | +511.3 ps | +1.5 ps | 0 and 0 of 1,418 | 0 | 0 | 7,307 | 2,325 um2, 42.3 % | 1 h 36 min | 3.2 GiB | met |
| `dlp_cnu_lane` | e4a0c40 | `make pnr UNIT=dlp_cnu_lane PNR_CORES=3` | +251.9 ps | +15.4 ps | 0 and 0 of 120 | 0 | 0 | 1,053 | 264 um2, 47.7 % | 34 min | 1.4 GiB | met |
| `dlp_term`, LANES=384 | f853a27 | `make pnr UNIT=dlp_term PNR_CORES=3` | +958.6 ps | +2.3 ps | 0 and 0 of 2,329 | 0 | 0 | 11,025 | 3,417 um2, 44.2 % | 51 min | 4.4 GiB | met |
| `dlp_harq`, ROWS_W=9 WR_DEPTH=32 | f853a27, routed on 4e76e41 | `make pnr UNIT=dlp_harq PNR_CORES=3` | +834.7 ps | -8.3 ps | 0 and 6 of 5,810 | 0 | 0 | 17,811 | 10,671 um2, 44.5 % | 2 h 48 min of flow steps | 6.7 GiB | not met |
| `dlp_shift_WIDTH1`, LANES=384 WIDTH=1 | 4e76e41 | `make pnr UNIT=dlp_shift_WIDTH1 PNR_CORES=3` | not reached | not reached | - | - | - | - | - | 3 h 0 min | 6.0 GiB | not finished, time limit in detailed routing |
| `dlp_harq`, ROWS_W=9 WR_DEPTH=32 | e485ae2 | `make pnr UNIT=dlp_harq PNR_TIMEOUT=4h PNR_CORES=4` | +831.5 ps | +11.8 ps | 0 and 0 of 5,810 | 0 | 0 | 18,566 | 10,671 um2, 45.1 % | 2 h 27 min | 7.7 GiB | met |
| `dlp_shift_WIDTH1`, LANES=384 WIDTH=1, 25 % core | f58c136 | `make pnr UNIT=dlp_shift_WIDTH1 PNR_CORES=3 PNR_TIMEOUT=210m` | +1,040.8 ps | +17.9 ps | 0 and 0 of 1,564 | 0 | 0 | 15,623 | 7,540 um2, 25.7 % | 2 h 49 min | 6.8 GiB | met |
| `dlp_rrec_ctx`, QM_MAX=8 ROWS_W=9 | 839d9de | `make pnr UNIT=dlp_rrec_ctx PNR_CORES=2 PNR_TIMEOUT=2h` | +973.0 ps | +14.0 ps | 0 and 0 of 3,533 | 0 | 0 | 9,030 | 2,320 um2, 48.5 % | 38 min | 2.9 GiB | met |
| `dlp_rrec_seg`, QM_MAX=8 | 750fbf2 | `make pnr UNIT=dlp_rrec_seg PNR_CORES=2 PNR_TIMEOUT=2h` | +175.8 ps | +10.6 ps | 0 and 0 of 2,710 | 0 | 0 | 11,149 | 2,761 um2, 49.5 % | 57 min | 3.6 GiB | met |
| `dlp_llrmem_load`, LANES=384, 20 % core | fadf265 | `make pnr UNIT=dlp_llrmem_load PNR_CORES=2 PNR_TIMEOUT=2h` | +11.7 ps | +17.4 ps | 0 and 0 of 2,210 | 0 | 0 | 14,756 | 5,938 um2, 23.3 % | 1 h 8 min of flow steps | 5.7 GiB | met |
| `dlp_enc_copy` | 3cb14c4 | `make pnr UNIT=dlp_enc_copy PNR_CORES=2 PNR_TIMEOUT=2h` | +1,081.2 ps | +14.9 ps | 0 and 0 of 1,830 | 0 | 0 | 15,237 | 4,248 um2, 41.9 % | 1 h 8 min | 4.7 GiB | met |
| `dlp_enc_cwbuf`, with 18 `fakeregfile_128x64` | 750fbf2 | `make pnr UNIT=dlp_enc_cwbuf PNR_CORES=2 PNR_TIMEOUT=2h` | not reached | not reached | - | - | - | - | - | 15 min | 0.6 GiB | not finished, stopped in the hold repair at CTS |
| `dlp_enc_cwbuf`, with 18 `fakeregfile_128x64`, writes registered on the falling edge | e4ae7bb | `make pnr UNIT=dlp_enc_cwbuf` | +200.9 ps | +11.9 ps | 0 and 0 of 3,419 | 0 | 0 | 13,975 | 16,275 um2, 41.8 % | 58 min | 8.5 GiB | met |
| `dlp_enc_intake` | 2144b43 | `make pnr UNIT=dlp_enc_intake` | +812.1 ps | +16.4 ps | 0 and 0 of 2,815 | 0 | 0 | 18,318 | 5,736 um2, 42.1 % | 1 h 16 min | 6.5 GiB | met |
| `dlp_enc_rm`, with 16 `fakeregfile_128x64` | 2144b43 | `make pnr UNIT=dlp_enc_rm` | +142.7 ps | +7.3 ps | 0 and 0 of 2,904 | 0 | 0 | 19,686 | 15,858 um2, 42.5 % | 1 h 9 min | 8.7 GiB | met |
| `dlp_enc_wr`, BEAT_DEPTH=16, with 13 `fakeregfile_32x46` | 2144b43 | `make pnr UNIT=dlp_enc_wr` | +1,347.0 ps | +10.0 ps | 0 and 0 of 4,587 | 0 | 0 | 21,405 | 10,427 um2, 41.4 % | 1 h 6 min | 8.7 GiB | met |
| `dlp_cnu_LANES32`, LANES=32, 20 % core | eccd95d | `make pnr UNIT=dlp_cnu_LANES32` | +3.5 ps | +17.8 ps | 0 and 0 of 3,900 | 0 | 0 | 33,319 | 17,304 um2, 23.5 % | 1 h 7 min | 13.2 GiB | met |
| `dlp_enc_parity`, with its 1-bit `dlp_shift` | 090113f | `make pnr UNIT=dlp_enc_parity` | +1,348.1 ps | +20.3 ps | 0 and 0 of 2,952 | 0 | 0 | 31,454 | 9,416 um2, 40.4 % | 1 h 24 min | 10.7 GiB | met |
| `dlp_llrmem_pack`, LANES=384 | 56cbd56 | `make pnr UNIT=dlp_llrmem_pack PNR_CORES=2 PNR_TIMEOUT=3h` | +772.8 ps | +14.4 ps | 0 and 0 of 402 | 0 | 0 | 1,088 | 286 um2, 49.1 % | 6 min | 1.2 GiB | met |
| `dlp_regs`, default parameters | 56cbd56 | `make pnr UNIT=dlp_regs PNR_CORES=2 PNR_TIMEOUT=3h` | +325.4 ps | +17.5 ps | 0 and 0 of 1,421 | 0 | 0 | 7,375 | 2,351 um2, 42.4 % | 1 h 3 min | 6.5 GiB | met |
| `dlp_llrmem_load`, LANES=384, CORE_UTILIZATION=20 | 56cbd56 | `make pnr UNIT=dlp_llrmem_load PNR_CORES=2 PNR_TIMEOUT=3h` | +13.9 ps | +14.0 ps | 0 and 0 of 2,287 | 0 | 0 | 14,697 | 6,063 um2, 22.8 % | 49 min | 5.4 GiB | met |
| `dlp_sched_seg`, default parameters | e506b11 | `make pnr UNIT=dlp_sched_seg PNR_CORES=2 PNR_TIMEOUT=3h` | +641.1 ps | +11.5 ps | 0 and 0 of 262 | 0 | 0 | 946 | 258 um2, 45.6 % | 6 min | 1.2 GiB | met |
| `dlp_jobq_check`, JOB_W=5 DELAY=29 | e506b11 | `make pnr UNIT=dlp_jobq_check PNR_CORES=2 PNR_TIMEOUT=3h` | +1255.0 ps | +15.9 ps | 0 and 0 of 670 | 0 | 0 | 3,654 | 1,110 um2, 44.3 % | 11 min | 1.9 GiB | met |
| `dlp_term_LANES192`, LANES=192 | e506b11 | `make pnr UNIT=dlp_term_LANES192 PNR_CORES=2 PNR_TIMEOUT=3h` | +773.4 ps | +11.6 ps | 0 and 0 of 3,262 | 0 | 0 | 20,959 | 5,934 um2, 42.7 % | 1 h 33 min | 7.6 GiB | met |
| `dlp_jobq_disp`, RING_HI=0 | 60fcb3b | `make pnr UNIT=dlp_jobq_disp PNR_CORES=2 PNR_TIMEOUT=3h` | +852.2 ps | +16.8 ps | 0 and 0 of 2,690 | 0 | 0 | 16,727 | 5,374 um2, 42.8 % | 31 min | 5.2 GiB | met |
| `dlp_jobq_abort`, POS_W=16 JOBS=32 | e506b11 | `make pnr UNIT=dlp_jobq_abort PNR_CORES=2 PNR_TIMEOUT=3h` | -242.9 ps | +14.2 ps | 13 and 0 of 294 | 0 | 0 | 10,317 | 2,194 um2, 49.3 % | 54 min | 3.4 GiB | not met |
| `dlp_out_queue`, default parameters | e506b11 | `make pnr UNIT=dlp_out_queue PNR_CORES=2 PNR_TIMEOUT=3h` | not reached | not reached | - | - | - | - | - | 13 min | 0.7 GiB | not finished, status 2, [ERROR GRT-0116] Global routing finished with congestion. Check the congestion regions in the DRC Viewer, in 5_1_grt (global routing) |
| `dlp_out_queue`, default parameters, CORE_UTILIZATION=20 PLACE_DENSITY=0.50 | 60fcb3b | `make pnr UNIT=dlp_out_queue PNR_CORES=2 PNR_TIMEOUT=3h` | +1132.9 ps | +11.9 ps | 0 and 0 of 4,496 | 0 | 0 | 16,292 | 19,818 um2, 22.9 % | 47 min | 7.9 GiB | met |
| `dlp_out_place`, LANES=384 | e506b11 | `make pnr UNIT=dlp_out_place PNR_CORES=2 PNR_TIMEOUT=3h` | not reached | not reached | - | - | - | - | - | 42 min | 9.0 GiB | not finished, killed by signal 9 in detailed routing (5_2_route) when the machine ran out of memory |
| `dlp_jobq_logic`, default parameters, DLP_CUT_UNITS=dlp_jobq_ring dlp_jobq_log CORE_UTILIZATION=1.5 | 3b5d3d2 | `make pnr UNIT=dlp_jobq_logic PNR_CORES=2 PNR_TIMEOUT=3h` | not reached | not reached | - | - | - | - | - | 1 h 4 min | 0.8 GiB | not finished, status 2, [ERROR RSZ-0060] Max buffer count reached, in 4_1_cts (CTS) |
| `dlp_jobq_logic`, default parameters, DLP_CUT_UNITS=dlp_jobq_ring dlp_jobq_log DLP_DROP_FEEDTHROUGHS=1 CORE_UTILIZATION=15 | 40e8b28 | `make pnr UNIT=dlp_jobq_logic PNR_CORES=2 PNR_TIMEOUT=3h` | +879.6 ps | +15.6 ps | 0 and 0 of 1,893 | 0 | 0 | 7,509 | 5,244 um2, 19.0 % | 32 min | 4.4 GiB | met |
| `dlp_jobq_ring`, RING_HI=0 JOBS=32 FETCH_BURSTS=2, DLP_CUT_UNITS=dlp_jobq_check dlp_jobq_disp dlp_jobq_abort CORE_UTILIZATION=25 | 3b5d3d2 | `make pnr UNIT=dlp_jobq_ring PNR_CORES=4 PNR_TIMEOUT=3h` | not reached | not reached | - | - | - | - | - | about 2 h 30 min, stopped | 14.9 GiB in the router | not finished, stopped in detailed routing (5_2_route) with 1,060 violations after its third pass |
| `dlp_jobq_ring`, RING_HI=0 JOBS=32 FETCH_BURSTS=2, DLP_CUT_UNITS=dlp_jobq_check dlp_jobq_disp dlp_jobq_abort CORE_UTILIZATION=25 | 3b5d3d2 to global routing, 1d1877b after | `make pnr UNIT=dlp_jobq_ring PNR_CORES=4 PNR_TIMEOUT=5h`, resumed from the global route of the run above | +10.8 ps | +1.5 ps | 0 and 0 of 10,556 | 0 | 0 | 35,150 | 20,277 um2, 26.7 % | 2 h 37 min of flow steps | 14.7 GiB | met |
| `dlp_jobq_ring`, RING_HI=0 JOBS=32 FETCH_BURSTS=2, DLP_CUT_UNITS=dlp_jobq_check dlp_jobq_disp dlp_jobq_abort CORE_UTILIZATION=25 | b9d7815 | `make pnr UNIT=dlp_jobq_ring PNR_CORES=4 PNR_TIMEOUT=5h` | not reached | not reached | - | - | - | - | - | 17 min | 1.1 GiB | not finished, status 2, [ERROR GRT-0116] Global routing finished with congestion. Check the congestion regions in the DRC Viewer, in 5_1_grt (global routing) |
| `dlp_jobq_ring`, RING_HI=0 JOBS=32 FETCH_BURSTS=2, DLP_CUT_UNITS=dlp_jobq_check dlp_jobq_disp dlp_jobq_abort CORE_UTILIZATION=25 PLACE_DENSITY=0.45 | 962929d | `make pnr UNIT=dlp_jobq_ring PNR_CORES=4 PNR_TIMEOUT=5h` | not reached | not reached | - | - | - | - | - | 24 min | 1.1 GiB | not finished, status 2, [ERROR GRT-0116] Global routing finished with congestion. Check the congestion regions in the DRC Viewer, in 5_1_grt (global routing) |
| `dlp_jobq_ring`, RING_HI=0 JOBS=32 FETCH_BURSTS=2, DLP_CUT_UNITS=dlp_jobq_check dlp_jobq_disp dlp_jobq_abort CORE_UTILIZATION=20 | 3892ca0 | `make pnr UNIT=dlp_jobq_ring PNR_CORES=4 PNR_TIMEOUT=5h` | not reached | not reached | - | - | - | - | - | 22 min | 1.2 GiB | not finished, status 2, [ERROR GRT-0116] Global routing finished with congestion. Check the congestion regions in the DRC Viewer, in 5_1_grt (global routing) |
| `dlp_jobq_ring`, RING_HI=0 JOBS=32 FETCH_BURSTS=2, DLP_CUT_UNITS=dlp_jobq_check dlp_jobq_disp dlp_jobq_abort CORE_UTILIZATION=25 FASTROUTE_TCL=syn/pnr_fastroute_ring.tcl | 09ef49e | `make pnr UNIT=dlp_jobq_ring PNR_CORES=4 PNR_TIMEOUT=5h` | +29.0 ps | +8.7 ps | 0 and 0 of 10,558 | 0 | 0 | 36,424 | 20,285 um2, 27.1 % | 59 min | 14.5 GiB | met |

The area of every unit in `make synth` is given in `syn/README.md` under Area by unit.

## Release 1.0

Release 1.0 is tree 2144b43, where `VERSION` reads 0x0001_0000. This tree reads 0x0001_0001 (`DLP_VERSION_VALUE` in `sw/include/dlp_regs.h`) and adds packed decode with the job path that keeps the packs full: descriptor fetch ahead in bursts of up to eight slots with the pipelined field check, a normal-ring job table of 32 entries, read bursts tagged with their job and code block, HARQ ordering by range, the normal-ring reads ahead, the `PACK_CTRL` register and the packing term of the static cap. A failed fetch burst is logged once, as `doc/interface.rst` specifies. The release criteria of the requirements are not all met: most units are not laid out whole, and the test command takes longer than the half hour aimed at on two cores. These and the other open points are listed below.

## Known issues

Checks listed in `dv/known_failing.txt` are run and reported as known failures without failing their target.

| Issue | Reason |
|---|---|
| The test command takes an hour on two cores | `bash .ci/run` on two cores (`taskset -c 0,1`, empty `HOME`, clean clone of tree 09ef49e) passed every check, 831 in all with one known failure and one waived row, in 63.5 minutes, against the half hour aimed at in the requirements. The proofs took 5.8 minutes, then lint 2.7, elab 16.1 for both builds and coverage with the tests 31.0 side by side, then the mutants 26.6. A layout run worked on four other cores throughout. Most of the time goes to the 384-lane builds, the tests under coverage and the mutant rows. The test plan lists every run under CI runs. |
| The mutant runner is not a short script | `scripts/mutants.py` has 880 lines for the draw, the selector copy, the runs and the report, against 183 to 344 lines for each of the other check scripts. |
| Most units are not laid out whole | Only `dlp_regs`, `dlp_cnu_lane`, `dlp_harq`, the 1-bit `dlp_shift`, nine parts of larger units and `dlp_cnu` at 32 lanes meet every check (Place and route), besides the parts of the units changed by packed decode listed below. Each unit that fits one run but is not laid out needs the shared machine alone for about three hours with 15 to 18 GB. |
| Not every unit that packed decode changed is laid out again | After packed decode `dlp_regs`, `dlp_llrmem_pack`, the load port, the segment state of `dlp_sched`, the field check, the normal-ring dispatcher, the normal ring without its dispatcher, abort search and field check, and the logic without rings and log of `dlp_jobq`, and `dlp_term` at 192 lanes meet every check (Place and route). `dlp_term` at 384 lanes did not finish in two layouts, the second still in detailed routing at 14 GB. The normal-ring abort search misses setup by 242.9 ps on its own, on port-to-port paths from `head_i` that start at a register in the unit and have at least +947 ps in its unit run. The queues of `dlp_out` meet every check on a 20 % core after a first run stopped in global routing with congestion at 40 %, and the placement with its shifter (`dlp_out_place`) was killed in detailed routing at 9.0 GiB when the machine ran out of memory. The APP banks (42,257 cells) and `dlp_axi` (54,566) are above the split limit with no parts to split along, and the logic of `dlp_sched` and `dlp_out` themselves has no run (`syn/README.md`, Parts not laid out). The logic of `dlp_jobq` without its rings, log and feedthroughs meets every check on a 15 % core, after a first run with the feedthroughs kept stopped in the hold repair at CTS. The normal ring without the sub-modules laid out on their own meets every check on a 25 % core with a global-routing layer adjustment of 0.20, with +29.0 ps of setup at WC on a port-to-port path and +8.7 ps of hold at BC, after three runs with the platform's adjustment of 0.25 ended global routing with congestion. |
| The encoder intake exceeds its own stage term at small Z | The intake writes one codeword column per cycle, so at BG1 Z = 16 it takes 25 cycles where I = 2 ceil64(K) gives 12. Intake and parity together stay below I + P at every Z, and the encode budget uses only that sum. |
| The decode front end slows beside an encode of its ring | It takes 57.2 instead of 64 LLRs per cycle, because the encoder keeps four read bursts and takes beats on the R channel. The static cap charges floor(R / 4) for it, which covers down to 0.8 beats per cycle. The rate fell slightly with the normal-ring reads ahead, from 0.896 beats per cycle to the 0.894 that `enc_fe_rate` measures at seed 1 on tree d41d184 (1,598 beats in 1,788 cycles). It is taken over the read phases of the decodes, and the reads ahead add up to 127 beats of the next code block to each phase. With the encoder's beats on the channel, only the first 24 bursts of a phase return back to back. Later ones come at the pace at which the read port frees their slots, eight beats in nine cycles, because the port hands over one beat per cycle to all its clients. The phases of a three-block decode then hold 50, 34 and 18 bursts instead of 34 each, and 64 encoder beats fall inside them instead of 40. A copy of this tree that issues normal-ring reads only for the code block in the soft buffer measures 0.929, and the decodes of both complete in the same cycles. |
| Base graph 2 at Z = 2 has no encode | K = 20 is smaller than the 24 bits of the smallest transport block with its CRC16, so no descriptor passes the check, and `enc_z_sweep` runs it as a rejected descriptor. |
| Coverage holes | Verilator 5.052 never counts a branch arm that leaves its function by `return`, so 28 such arms count as missed although they run. Arms that the proofs `enc_offer` and `enc_parity` show unreachable are excluded in `dv/coverage/exclusions.txt`. |
| Mutant row m141 survives | Its fault in the staging buffer of the reads ahead changes nothing at the ports of the instance by argument, but `formal/mutant_equiv.py` in `dlp_front` under the read port's burst contract did not close its induction, also with an assumption on the task fields that the descriptor check and the job setup guarantee. No test kills it, and it is listed in `dv/known_failing.txt`. |
| Mutant proofs rest on input assumptions, and eqy proves none | Of the 161 rows, 144 are killed, 15 are proved equivalent by `formal/mutant_equiv.py`, m179 is waived with its reason and m141 is a known failure. m45, m64, m65, m74, m145 and m157 assume properties of their inputs. eqy had not closed the induction of m49, m57 or m70 at ten times that script's time, so it proves no row (test plan, Equivalence proofs). |
| The netlist checks run at 24 lanes | The 384-lane netlist (1,143,744 cells) did not compile in Icarus within 11 GiB and does not fit one Verilator run in 8 GiB. At 24 lanes the encoder, front end, job and bus units are those of the 384-lane instance, and `make netlist-reset NETLIST_LANES=384` runs the full netlist where memory allows. |
| The netlist tests use cell models of their own | Verilator 5.052 does not simulate the UDP tables of the platform's sequential cells as written, so `make netlist-test` uses `syn/sim/asap7_seq.v`, which `make netlist-cells` compares with the tables. `syn/README.md` gives the failure and the one race left out of the comparison. |
| The scoreboard's check of a record's `cycles` is looser than the rule | The check counts the clock at the record's AW from the start event itself rather than from the cycle in which the clock reads zero, and gives one cycle of slack on each side. Against the rule (the clock at the grant, zero to four cycles before the AW) it accepts values up to three above the clock at the AW and would reject a grant four cycles before the AW. The late-completion checks of the scoreboard and the port replay compute the clock at the B handshake exactly. |
| Three slips of the staging-buffer grant registers are seen by assertions only, or not at all | Planted one at a time in copies of `dlp_front_stage`, a record room that leaves out the burst granted in the previous cycle and a command shadow that shifts one cycle late are caught in the unit bench of `dlp_rrec` by `a_record_budget`, but pass every top-level test at the ports, the first because the 28 normal-ring read slots never fill the 32 burst records. A staged count that takes the code-block id of the count cycle instead of the grant cycle passes every test, because no run granted a staged burst in the cycle in which the ring accepted a new code block. Whether the command order rules that cycle out was not analysed. |
| The unit bench of `dlp_rrec` exits with status 0 on its watchdog | It prints a FAIL line and calls `$finish`, so only the log scan of `make test` counts the failure. |
| Code 7 entries can be lost | A ring drops at most one abort per cycle, so when both rings drop aborts in consecutive cycles the log loses code 7 events as for any source that raises events faster than the log takes them. Software then sees fewer drop entries than dropped aborts. |
| `abort_past_p` was not shown to reach the window of the old held-abort rule | On the design before the fetch ahead, no sequence found at the ports made the old rule claim a job past P, because a ring then fetched one descriptor at a time, and the old rule was not tried against the fetch ahead. The rule is proved by `jobq_abort_window` and checked by its twin in every simulation. |
| Bounded parts of the proofs | `sched_start` is unbounded only with two layer slots, eight V2C entries and a fetch depth of four, and is the bounded check `sched_start_product` of depth 60 at the product sizes. `jobq_progress` has no simulation twin, because its bound assumes memory responses within a bound that a simulation does not keep. The job-queue proofs run at a table of four entries, and `jobq_order`, `jobq_once` and `jobq_dispatch` also at eight. No proof runs at the normal ring's 32 entries, and `jobq_abort` and `jobq_progress` did not finish at eight within four and six minutes. |
| `dlp_jobq_ring` is longer than the file guideline | It has about 690 lines, against about 600 lines of logic per file, since the job index and the 32-entry table were added. |
| Two mutant rows name one fault | m76 and m83 carry the same fault on the same line of `dlp_jobq_abort`, as they have since before packed decode. |
| Repeated code | Checkers, `dlp_top`, the testbench and the proof harnesses restate unit port lists, records share fields, and each proved job-queue property is written in its harness and again as its SVA twin. Queue pointers and vector loaders repeat where their signals or file formats differ, and the bit order of the AXI byte lanes is written in both `dlp_enc_wr` and `dlp_out_queue`, because a shared function would move lines that the mutant table names by number. |
| Job records of a ring are written one at a time | Each record's AW waits for the write response of the record before it, so a ring completes at most one job per memory round trip. In `job_table_full`, with memory answering in 300 to 392 cycles, the normal-ring table stayed full and packs of three to six formed instead of eight. `make pack-rate` at 192 cycles meets both packing targets. |
| Two tests reach their window by timing alone | `harq_order_intake` (m90) and `pending_intake` (m143) sweep a doorbell over a window found from the port trace or against the mutated copy. If the design's timing moves, they can stop reaching the window and still pass, and only `make mutants` shows it. |
