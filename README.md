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

## Features

- Decode and encode jobs on two rings (high and normal), with descriptor checks, a fence bit, in-order completion records, abort by tag, AXI error reporting, an error log and three interrupt lines.
- Two engines per ring: an encode and a decode of one ring run at the same time, each engine in ring order, and completion stays in ring order.
- Rate recovery at 64 LLRs per cycle: de-interleaving for Qm 1, 2, 4, 6 and 8, bit de-selection from k0 for rv 0 to 3 with full or limited Ncb, filler skipping and saturating repetition.
- HARQ combining with 8-bit saturating storage, prefetched while the previous code block decodes, and suppressed write-back after a read error.
- Layered offset min-sum decoding with a generated schedule per base graph, a two-stage cyclic shifter for every legal Z, compressed check-to-variable messages, early termination on a zero syndrome, and a programmable offset per base graph.
- A static iteration cap per decode and a static cost per encode from the cycle budget, so results never depend on memory timing.
- Preemption of a normal decode by a high-priority one at the next layer boundary, with separate APP banks and a separate half of the message store, bit-identical to the unpreempted decode.
- CRC24B per code block, CRC24A or CRC16 per transport block, and transport-block reassembly at any byte offset.
- Encoding: transport-block read at any byte alignment, CRC attachment, segmentation with CRC24B and fillers, dual-diagonal encoding of both base graphs at one circulant per cycle, rate matching from k0 with filler skipping and wrap, bit interleaving for Qm 1 to 8 at 64 bits per cycle, and one continuous MSB-first output stream with byte strobes. A high-ring encode takes every encoder stage at its next circulant, column or beat, and the normal-ring encode resumes bit-identically.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL by area (`pkg`, `common`, `core`, `front`, `job`, `out`, `enc`), bound checker modules in `rtl/checkers`, file lists (`rtl/dlp_top.f` is the shipped build) |
| `dv/model/` | Bit-exact transaction-level reference model in Python with its py3gpp cross-checks |
| `dv/tb/` | Top-level testbench with APB4 and AXI4 bus-functional models, monitors and cover points |
| `dv/unit/` | Unit benches of dlp_shift, dlp_cnu, dlp_rrec, dlp_sched, the encoder's code stage and the whole encoder |
| `dv/tests/cases/` | Top-level scenarios |
| `dv/coverage/` | Coverage exclusions with their reasons |
| `dv/mutants/` | Mutant table and its fixed random source |
| `formal/` | SymbiYosys proofs and their harnesses |
| `doc/` | Interface specification, architecture, design review, test plan |
| `sw/include/dlp_regs.h` | Register and descriptor layout for software |
| `scripts/` | Table and schedule generators, check runner, mutant runner, efficiency and accuracy studies |
| `syn/` | Yosys elaboration script, and the OpenROAD flow configuration, constraints, unit planner, netlist linker and report scripts of `make synth` and `make pnr` |

## Building and testing

The test command is `bash .ci/run`. It installs the Python packages it uses (NumPy, py3gpp 0.6.0, pytest) and starts `make lint`, `make elab`, `make formal`, `make coverage` and `make mutants-ci` together, each with its own log. It prints the logs in turn and closes with a line `N passed, N failed`. In CI the runs of `make coverage` are also the test stage. It runs every check of `make test` on builds with coverage and counts their results as `make test` does, so no test runs twice. On fewer than six cores the proofs run first and alone, because their time-outs are wall-clock limits, and the mutants start once coverage is done. The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with the Yices and Bitwuzla solvers, and Python 3.11. `make synth` and `make pnr` need the OpenROAD flow scripts (`FLOW_HOME`) and run outside CI.

The times below were taken with `bash .ci/run` on clean clones. The machine has eight cores and 23 GB, and seven other users and a layout run worked on it at the same time, which kept its load average far above eight, so no figure below is that of an idle machine.

| Cores | Tree | Load average of the machine | Time | Result |
|---|---|---|---|---|
| 8 | `c4c9073` | 20 to 46 | 21.4 min. The stages took 2.9 min (lint), 17.2 (elab), 8.8 (formal), 21.3 (coverage with the tests) and 18.5 (mutants) side by side. | 553 passed, 32 failed. 30 mutant rows had no test yet, and the proofs `sched_resume` and `jobq_progress` ran past their wall-clock time-outs under the load. |
| 8 | `7314c6a` | 3 to 40, a second CI run beside it for its first 18 min | 26.4 min. The stages took 3.4 min (lint), 14.5 (elab), 11.0 (formal), 22.5 (coverage with the tests) and 26.4 (mutants) side by side. | 586 passed, 0 failed, 7 known failures (the surviving mutant rows) and 2 waived mutant rows skipped |
| 2 (`taskset -c 0,1`, empty `HOME`) | `edc428c` | 10 to 28 in samples, with other work kept off cores 0 and 1 | 80.7 min. The proofs took 4.2 min alone. Lint (2.6 min), elab (15.3) and coverage with the tests (39.7, of which 16.5 for the build of the testbench with coverage) followed side by side, and the mutants (36.6) followed coverage. Rows m47 and m67 ran the product `dlp_sched` bench to its cycle watchdog in 9.6 min each. The reduced bench runs first from `fc38594` on and stops both in 12 s. | 597 passed, 1 failed, 7 known failures (the surviving mutant rows) and 2 waived mutant rows skipped. The failure is m54, whose line in `dlp_jobq_abort.sv` the held-abort fix had rewritten in that tree, so that the runner no longer found its text. |
| 6 (`taskset -c 2-7`, empty `HOME`) | `f3d292f` | 8 to 34, the two-core run below and a layout beside it | 24.2 min. The stages took 2.6 min (lint), 13.1 (elab), 10.8 (formal), 24.1 (coverage with the tests) and 19.8 (mutants) side by side. | 610 passed, 0 failed, 3 known failures (the surviving mutant rows) |
| 2 (`taskset -c 0,1`, empty `HOME`) | `f3d292f` | 8 to 34, the six-core run above and a layout beside it, with other work kept off cores 0 and 1 | 68.1 min, 4.6 GiB peak. The proofs took 3.9 min alone. Lint (2.8 min), elab (10.6) and coverage with the tests (35.0) followed side by side, and the mutants (29.1, of which the builds and the runs of the 16 named tests with no row selected take most) followed coverage. | 610 passed, 0 failed, 3 known failures (the surviving mutant rows) |
| 2 (`taskset -c 0,1`, empty `HOME`) | `b6bad40` | 13 to 14 in two samples, two layouts, a netlist build and the six-core run below beside it for its last 16 min, with other work kept off cores 0 and 1 | 71.2 min, 4.6 GiB peak. The proofs took 4.6 min alone. Lint (2.8 min), elab (15.0) and coverage with the tests (39.0) followed side by side, and the mutants (27.6) followed coverage. | 630 passed, 0 failed. The mutant stage closed with `mutant table: 78 rows, 69 killed, 9 proved equivalent, 0 waived, 0 known failures, 0 failed`. |
| 6 (`taskset -c 2-7`, empty `HOME`) | `091a891` | not sampled, two layouts and the two-core run above beside it for its first 16 min | 29.1 min. The stages took 2.4 min (lint), 15.6 (elab), 12.3 (formal), 29.1 (coverage with the tests) and 24.8 (mutants) side by side. | 630 passed, 0 failed, with the same mutant counts |
| 2 (`taskset -c 0,1`, empty `HOME`) | `2b98f68` | 10 to 14, a layout, two layouts of parts and one taken to global routing beside it, with other work kept off cores 0 and 1 | 62.0 min, 4.6 GiB peak. The proofs took 4.5 min alone. Lint (2.1 min), elab (12.8) and coverage with the tests (33.8) followed side by side, and the mutants (23.7) followed coverage. | 630 passed, 0 failed, with the same mutant counts |

| Target | Function |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build, with the waivers in `rtl/lint/waivers.vlt` |
| `make test` | Model tests, unit benches and every top-level test, spread over the cores; `make test TEST=harq_rv_sweep SEED=7` runs one |
| `make elab` | Yosys reads the design and fails on latches, combinational loops, undriven or multiply driven nets |
| `make mutants-ci` | Every row of `dv/mutants/mutants.tsv` against its named test, on one copy of the tree in which a run-time selector turns each row on; `make mutants IDS=m05` runs chosen rows |
| `make formal` | SymbiYosys proofs of the job queue and the sequencer at reduced sizes and of the encoder's job handshake and parity program, all unbounded, and a bounded check of the high-ring start at the product buffer sizes |
| `make coverage` | The checks of `make test` on builds with coverage, the line and branch coverage of the RTL over them, and the test plan's cover points |
| `make efficiency` | Decoder cycles per iteration for every lifting size of both base graphs against the target |
| `make synth` | ORFS synthesis of the 384-lane instance unit by unit, the unit netlists linked into one and timed at the slow corner |
| `make synth-flat` | The same instance synthesized in one ORFS run, the reference for the mapping of each unit |
| `make synth-unit UNIT=<unit>` | One unit alone, its ports constrained to 30 % of the period each |
| `make pnr UNIT=<run>` | Layout of one unit in ASAP7 through detailed routing, timed after routing at both corners; `make pnr` lays out every unit that fits one run, one after another |
| `make pnr-reset` | The routed `dlp_regs` netlist in Icarus from unknown flops, every output checked after reset |
| `make netlist-rtl` | `harq_sat4_bg1` and `enc_example` on the RTL with `dlp_top` at 24 lanes (`NETLIST_LANES`), the lane count of the netlist checks |
| `make netlist-reset` | A netlist of the `make synth` flow at 24 lanes in Icarus from unknown flops, every control output checked after reset |
| `make netlist-test` | `harq_sat4_bg1` and `enc_example` in Verilator on the same netlist, each unit verilated into a library of its own, with the behavioural models of the sequential cells in `syn/sim/asap7_seq.v` |
| `make netlist-cells` | The behavioural sequential cell models against the platform's UDP tables, in Icarus and Verilator |
| `make netlist-jobq` | The 24-lane `dlp_jobq` netlist beside its RTL, outputs compared on every cycle |
| `make model-vectors TEST=<t> SEED=<s>` | Writes one vector set into `build/vectors` |

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Decode efficiency, BG1 | at most 1.15 cycles per circulant (363 cycles) | 345 cycles per iteration, 1.092 per circulant, at each of the 51 lifting sizes | `make efficiency` |
| Decode efficiency, BG2 | at most 1.15 cycles per circulant (226 cycles) | 213 cycles per iteration, 1.081 per circulant, at each of the 51 lifting sizes | `make efficiency` |
| High-ring start latency, last LLR written into bank H to first check-node update | one layer plus 40 cycles (59) | 15 cycles at worst over the preemption runs | `make test TEST=unit-dlp_sched` |
| High-ring start latency under a saturated normal ring | 59 cycles | never exceeded: the checker assertion `a_high_ring_start` holds in every top-level run | `make test TEST=example_hi_loaded` |
| End-to-end latency of the example job under a saturated normal ring (BG1, Z = 384, 20 iterations), memory latency up to 200 cycles | within its 3,200-cycle budget | 2,438 cycles, doorbell to completion, seed 1 | `make test TEST=example_hi_loaded` |
| Jobs completing past their budget in the random regressions, encodes included | none | none in `random_jobs` and `random_memory` at seeds 1 to 8 | `make test TEST=random_jobs SEED=<n>` |
| Accuracy, BG1 Z = 384, QPSK, 8 iterations, offset 2 | within 0.3 dB of layered sum-product at FER 1e-2 | 0.15 dB (3.50 and 3.65 dB), at least 50 frame errors at every bracketing point | `python3 scripts/accuracy.py --frames 2000 --batch 100 --min-errors 50 --max-frames 10000 --offsets 2 --codes bg1_z384 --snr 3.45 3.5 3.6 3.65 --jobs 4` |
| Accuracy, BG2 Z = 96, QPSK, 8 iterations, offset 2 | within 0.3 dB | 0.25 dB (-0.58 and -0.32 dB), at least 50 frame errors at every bracketing point | `python3 scripts/accuracy.py --frames 2000 --batch 200 --min-errors 50 --max-frames 12000 --offsets 2 --codes bg2_z96 --snr -0.65 -0.6 -0.55 -0.5 -0.4 -0.35 -0.3 --jobs 7` |
| Accuracy, BG1 Z = 384, QPSK, 8 iterations, offset 1 | no target, compared with offset 2 | 0.32 dB (3.50 and 3.82 dB), at least 50 frame errors at every bracketing point | `python3 scripts/accuracy.py --frames 2000 --batch 100 --min-errors 50 --offsets 1 --codes bg1_z384 --snr 3.45 3.5 3.75 3.8 3.85 3.9 --jobs 2` |
| Accuracy, BG1 Z = 384, QPSK, 8 iterations, offset 3 | no target, compared with offset 2 | 0.21 dB (3.50 and 3.71 dB), at least 50 frame errors at every bracketing point | `python3 scripts/accuracy.py --frames 2000 --batch 100 --min-errors 50 --offsets 3 --codes bg1_z384 --snr 3.45 3.5 3.65 3.7 3.75 --jobs 1` |
| Accuracy, BG2 Z = 96, QPSK, 8 iterations, offsets 1 and 3 | no target, compared with offset 2 | 0.47 dB for offset 1 (-0.58 and -0.10 dB) and 0.42 dB for offset 3 (-0.58 and -0.16 dB), at least 50 frame errors at every bracketing point | `python3 scripts/accuracy.py --frames 2000 --batch 200 --min-errors 50 --offsets 1 3 --codes bg2_z96 --snr -0.65 -0.6 -0.55 -0.2 -0.15 -0.1 -0.05 0.0 --jobs 1` |
| Rate recovery throughput, 200-cycle memory | 64 LLRs per cycle | 63.5 LLRs per cycle (BG1 Z = 384 Qm 8, normal ring) and 63.8 (BG2 Z = 384 Qm 2, high ring) | `make test TEST=unit-dlp_rrec` |
| Decode front-end rate with a normal-ring encode beside it, 192-cycle memory | 64 LLRs per cycle without the encoder | 57.4 LLRs per cycle (0.896 beats per cycle over 1,598 beats in six read phases), against 64.0 in the same scenario without the encoder | `make test TEST=enc_fe_rate` |
| Encode per code block, example job (BG1, Z = 384, C = 3, rv 0, Qm = 8, E = 12,288, normal ring), 200-cycle memory | intake 2 ceil64(K) = 264, parity NNZ + 64 = 380, copy n_col - 2 = 66, output ceil64(E) + 2 Qm = 208 cycles | intake 123 to 129, parity 315 to 321 (one circulant per cycle), copy 72, output 201 with 192 span reads (61.1 bits per cycle), and 1,777 cycles from the job to its done | `make test TEST=unit-dlp_enc` |
| Encode per code block, small Z (BG2, Z = 16, K' = 120, Qm = 2, E = 1,200), 200-cycle memory | intake 6, parity 261, copy 50, output 23 cycles | intake 1, parity 215, copy 54, output 22 with 20 span reads | `make test TEST=unit-dlp_enc` |
| Line and branch coverage of the RTL, all benches and top-level tests at seed 1 | 90 % each | 99.2 % of lines (4,049 of 4,081), 98.4 % of branches (1,683 of 1,711), 307 of 307 cover points | `make coverage` |
| Clock of the whole 384-lane instance at the slow corner (ASAP7 RVT SS, 0.63 V, 100 C), ideal wires, nets above 16 loads buffered | 3,125 ps (320 MHz) | met: worst slack +136.9 ps, no failing endpoint. The ten worst paths run from `m_axi_arready_i` into the two-entry command queues of the read generators, from `paddr_i` into the register block and from `m_axi_wready_i` into a write queue of the HARQ unit. Worst slack from flop to flop +651.9 ps, from the rate-recovery fetch into the AXI read bookkeeping. 1,145,972 cells and 341,659 um2, of which 1,013 macros (537 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 410 `fakeregfile_32x46`) take 197,050 um2 (see Area by unit) | `make synth`, unit by unit, at tree e485ae2 (1 h 47 min with two unit runs at a time on a machine with a load average between 9 and 17, 6.3 GiB peak in the timing run) |
| The same clock, the instance synthesized in one run | 3,125 ps (320 MHz) | met: worst slack +75.1 ps from `paddr_i` into the register block, then +170.3 ps from `m_axi_arready_i` into the encoder intake's command queue; flop to flop +645.8 ps. 1,680,911 cells, 455,004 um2, the same 1,237 macros | `make synth-flat` at tree 7aaf786, before the area cuts of the encoder and of `dlp_llrmem`. That tree has the same read generators without the shared queue module and without the encoder's read stop (2 h 31 min of synthesis, 5.6 GiB) |
| Encoder alone, ports constrained to 70 % of the period | 3,125 ps | +983.5 ps from port to port, +1,872 ps from flop to flop, no failing endpoint; 173,655 cells, 33,783 um2, of which 34 `fakeregfile_128x64` and 26 `fakeregfile_32x46` take 11,500 um2. After the register cuts (tree 8244e94) the same run gave 157,728 cells, or 141,597 without the 1-bit shifter that `make synth` counts in a run of its own, and its timing is not recorded | `make synth-unit UNIT=dlp_enc` with the stages kept (`syn/README.md`), at tree d6d3748 |
| Cells of the encoder in the whole instance | below 150,000 cells, the aim of the area cuts | 135,011 cells and 28,142 um2 with its 60 register files, against 501,392 before the cuts. The 1-bit shifter of its parity stage is synthesized in a run of its own and adds 16,165 cells, which gives 151,176, so the encoder is below the aim without the shifter and above it with the shifter | `make synth` at tree e485ae2, against tree 7aaf786 |
| Rate recovery and HARQ alone, ports constrained to 70 % of the period | 3,125 ps | `dlp_rrec` +530 ps, `dlp_rrec_ctb` +962 ps, `dlp_harq` at least +1,346 ps on its AXI ready inputs after its write commands were queued | `make synth-unit UNIT=<unit>` |
| Logic of `dlp_llrmem` beside its register files | below 200,000 cells, the aim of the area cuts | 101,905 cells, of which 20,646 flip-flops, against 307,472 before the cuts, and 820 register files (420 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 334 `fakeregfile_32x46`) instead of 1,060. Standard cells take 17,504 um2 and register files 158,240 um2, against 37,541 um2 and 202,271 um2 | `make synth-unit UNIT=dlp_llrmem` with its function modules kept (see `syn/README.md`), at tree c4a447b against tree d921f84 |
| Logic of `dlp_llrmem` in the whole instance | below 200,000 cells, the aim of the area cuts | 121,595 cells and 16,622 um2 beside 820 register files of 158,240 um2, against 303,290 cells before the cuts. The single module maps to more cells than the 101,905 of the run with its function modules kept | `make synth` at trees 444c2c6 and e485ae2, which give the same cells, against tree 7aaf786 |
| Routed `dlp_regs` netlist in Icarus, flops starting unknown | every control output known after reset | every output known on each of the 16 cycles after reset | `make pnr-reset` on the netlists of both layouts of `dlp_regs` |
| Netlist of the `make synth` flow at 24 lanes (562,170 cells) in Icarus, flops starting unknown | every control output known after reset | met: every control output known on each of the 16 cycles after reset. Nine AXI payload outputs of the AW, W and AR channels were still unknown with their valids low | `make netlist-reset` at tree 61845e4, whose RTL is that of e485ae2 (compile 1 min 56 s with 5.7 GiB, run 1 min 37 s with 2.0 GiB) |
| Top-level tests on the same netlist in Verilator, against the model | one top-level test passes | met: `harq_sat4_bg1` (eight decodes, passed at cycle 10,526) and `enc_example` (73 output beats, no mismatching byte, passed at cycle 2,340) both pass. Every pass line, record cycle and budget figure is the same as in `make netlist-rtl` | `make netlist-test` at tree 61845e4 (28 min 46 s in all, of which 25 min 13 s for the unit libraries, 3.0 GiB peak) |
| ASAP7 sequential cell models against the platform's UDP tables | the models used by `make netlist-test` give the function of the tables | met: 79,952 samples of the 33 sequential cells equal in Icarus and Verilator to the UDP tables in Icarus | `make netlist-cells` at tree 61845e4 (33 s) |
| `dlp_jobq` netlist beside its RTL, on the descriptors of both netlist tests | outputs equal on every cycle | met: 64,000 cycles equal, with 1,766 descriptor fetches, 1,005 code-block tasks, 81 encode jobs and 1,047 error entries. Both copies start with every flop at zero, and payload outputs are compared while their valid is high | `make netlist-jobq` at tree 61845e4 (build 2 min 6 s, run 18 s, 0.9 GiB) |

Offset 2 has the smallest gap to sum-product of the offsets 1, 2 and 3 for both base graphs. Frames are drawn per grid position, so the sum-product points at the head of every grid of a code decode the same frames in all its runs and give the same crossing.

The encode figures are taken at the encoder's ports and its code-block handoff. Intake spans the source beats of a code block at the read client, and parity runs from the later of its last source beat and the previous handoff to its own handoff. The copy takes one cycle per column, skips filler columns and adds six cycles of codeword-buffer latency and pipeline, which the per-block overhead of the encode budget covers. At small Z the intake writes one column per cycle, so it takes up to 25 cycles where the intake term allows fewer (12 at BG1 Z = 16), while intake and parity together stay below I + P, which is what the budget uses. The decode front end reads at 0.896 beats per cycle beside an encode, which the floor(R / 4) term of the static cap covers down to 0.8.

### Place and route

The target of every layout is that of the requirements: every net routed, no DRC violation left by the router, and no negative setup or hold slack at the slow and fast corners at 3,125 ps. A run is counted as met when it has no DRC or antenna violation and no failing setup or hold endpoint at either corner. `syn/layout.py` prints one row of this table for each run of `make pnr`, and `syn/README.md` describes the flow and each run.

| Run | Tree | Make target | Setup slack at WC | Hold slack at BC | Failing setup and hold endpoints | DRC | Antenna | Cells | Core area and utilization | Wall time | Peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_regs`, default parameters | 44a88a5 | flow of `make pnr UNIT=dlp_regs`, started by hand | +570.6 ps | +17.1 ps | 0 and 0 of 1,418 | 0 | 0 | 7,993 | 2,325 um2, 44.5 % | 1 h 38 min | 3.5 GiB | met |
| `dlp_cnu_lane`, default parameters | 897beba | `make pnr UNIT=dlp_cnu_lane` | +252.1 ps | +0.2 ps | 0 and 0 of 120 | 0 | 0 | 1,130 | 264 um2, 49.8 % | 24 min | 1.6 GiB | met |
| `dlp_regs`, default parameters | e4a0c40 with local changes | `make pnr UNIT=dlp_regs PNR_CORES=3` | +511.3 ps | +1.5 ps | 0 and 0 of 1,418 | 0 | 0 | 7,307 | 2,325 um2, 42.3 % | 1 h 36 min | 3.2 GiB | met |
| `dlp_cnu_lane`, default parameters | e4a0c40 | `make pnr UNIT=dlp_cnu_lane PNR_CORES=3` | +251.9 ps | +15.4 ps | 0 and 0 of 120 | 0 | 0 | 1,053 | 264 um2, 47.7 % | 34 min | 1.4 GiB | met |
| `dlp_term`, LANES=384 | f853a27 | `make pnr UNIT=dlp_term PNR_CORES=3` | +958.6 ps | +2.3 ps | 0 and 0 of 2,329 | 0 | 0 | 11,025 | 3,417 um2, 44.2 % | 51 min | 4.4 GiB | met |
| `dlp_harq`, ROWS_W=9 WR_DEPTH=32 | f853a27, detailed routing resumed on 4e76e41 | `make pnr UNIT=dlp_harq PNR_CORES=3` | +834.7 ps | -8.3 ps | 0 and 6 of 5,810 | 0 | 0 | 17,811 | 10,671 um2, 44.5 % | 2 h 48 min of flow steps | 6.7 GiB | not met |
| `dlp_shift_WIDTH1`, LANES=384 WIDTH=1 | 4e76e41 | `make pnr UNIT=dlp_shift_WIDTH1 PNR_CORES=3` | not reached | not reached | - | - | - | - | - | 3 h 0 min | 6.0 GiB | not finished |
| `dlp_harq`, ROWS_W=9 WR_DEPTH=32 | e485ae2 | `make pnr UNIT=dlp_harq PNR_TIMEOUT=4h PNR_CORES=4` | +831.5 ps | +11.8 ps | 0 and 0 of 5,810 | 0 | 0 | 18,566 | 10,671 um2, 45.1 % | 2 h 27 min | 7.7 GiB | met |
| `dlp_shift_WIDTH1`, LANES=384 WIDTH=1, on a 25 % core | f58c136 | `make pnr UNIT=dlp_shift_WIDTH1 PNR_CORES=3 PNR_TIMEOUT=210m` | +1,040.8 ps | +17.9 ps | 0 and 0 of 1,564 | 0 | 0 | 15,623 | 7,540 um2, 25.7 % | 2 h 49 min | 6.8 GiB | met |
| `dlp_rrec_ctx` of `dlp_rrec`, QM_MAX=8 ROWS_W=9 | 839d9de | `make pnr UNIT=dlp_rrec_ctx PNR_CORES=2 PNR_TIMEOUT=2h` | +973.0 ps | +14.0 ps | 0 and 0 of 3,533 | 0 | 0 | 9,030 | 2,320 um2, 48.5 % | 38 min | 2.9 GiB | met |
| `dlp_rrec_seg` of `dlp_rrec`, QM_MAX=8 | 750fbf2 | `make pnr UNIT=dlp_rrec_seg PNR_CORES=2 PNR_TIMEOUT=2h` | +175.8 ps | +10.6 ps | 0 and 0 of 2,710 | 0 | 0 | 11,149 | 2,761 um2, 49.5 % | 57 min | 3.6 GiB | met |
| `dlp_llrmem_load` of `dlp_llrmem`, LANES=384, on a 20 % core | fadf265 | `make pnr UNIT=dlp_llrmem_load PNR_CORES=2 PNR_TIMEOUT=2h` | +11.7 ps | +17.4 ps | 0 and 0 of 2,210 | 0 | 0 | 14,756 | 5,938 um2, 23.3 % | 1 h 8 min of flow steps | 5.7 GiB | met |
| `dlp_enc_copy` of `dlp_enc` | 3cb14c4 | `make pnr UNIT=dlp_enc_copy PNR_CORES=2 PNR_TIMEOUT=2h` | +1,081.2 ps | +14.9 ps | 0 and 0 of 1,830 | 0 | 0 | 15,237 | 4,248 um2, 41.9 % | 1 h 8 min | 4.7 GiB | met |
| `dlp_enc_cwbuf` of `dlp_enc`, with its 18 `fakeregfile_128x64` | 750fbf2 | `make pnr UNIT=dlp_enc_cwbuf PNR_CORES=2 PNR_TIMEOUT=2h` | not reached | not reached | - | - | - | - | - | 15 min | 0.6 GiB | not finished, stopped in the hold repair at CTS |

The runs on tree e4a0c40 and later take their port delays from the clock arrival at a reference flop of the unit, and the two earlier runs from the ideal clock edge. Only the second run of `dlp_harq` used the 15 ps hold repair margin that the flow now has. Its repairs left every hold endpoint at +15 ps or more with estimated parasitics, and the extraction after detailed routing took up to 11.7 ps of that away (`syn/README.md` compares the two runs). Setup at BC and hold at WC were positive in every finished run, at least +757.9 ps and +3.1 ps (both in the lane on tree 897beba). The local changes of tree e4a0c40 were edits of documentation only.

The `dlp_regs` layout on tree 44a88a5 ran the flow command of `make pnr UNIT=dlp_regs` before the target and its hooks existed, and its reports were written on its final database afterwards. The run of `dlp_harq` lost its first detailed routing when the machine ran out of memory. The routing was resumed from the global route on tree 4e76e41, which has the RTL and flow files of f853a27, so its wall time is the sum of the flow steps without the lost attempt (2 h 34 min in its last launch). `dlp_shift_WIDTH1` reached the 3 h limit of the flow in detailed routing, after passing CTS and global routing with 16,374 instances at 40.7 % of a 4,718 um2 core and no setup or hold violation. Its router had 1,539 violations at the end of its second optimization iteration and 1,198 at 30 % of the third. Its peak memory is that of the router, from its own log, because the router was stopped before `time -v` could count it.

### Area by unit

The cells and area of each kept unit come from the same `make synth` run at tree e485ae2 as the whole-instance figures, beside the cells of the run at tree 444c2c6. Each unit is counted without the kept units below it, and a register file counts as one cell with its area included. No unit changed by more than 2 % between the two trees, and `syn/README.md` gives the changes.

| Unit | Cells | Area | Register files | Cells at tree 444c2c6 |
|---|---|---|---|---|
| `dlp_cnu` with its 384 lanes of 849 cells | 326,192 | 41,376 um2 | none | 326,192 |
| `dlp_shift`, 10 bits, in the core | 149,404 | 17,661 um2 | none | 149,404 |
| `dlp_enc` | 135,011 | 28,142 um2 | 34 `fakeregfile_128x64`, 26 `fakeregfile_32x46` | 134,130 |
| `dlp_rrec` | 124,969 | 32,370 um2 | 64 `fakeregfile_128x64` | 124,300 |
| `dlp_llrmem` | 122,415 | 174,862 um2 | 420 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 334 `fakeregfile_32x46` | 122,415 |
| `dlp_rrec_ctb` | 49,708 | 6,945 um2 | none | 49,708 |
| `dlp_axi` | 49,101 | 11,824 um2 | 19 `fakeregfile_128x64` | 49,012 |
| `dlp_jobq` | 45,306 | 6,169 um2 | none | 44,823 |
| `dlp_sched` | 41,956 | 5,090 um2 | none | 41,956 |
| `dlp_out` | 40,083 | 7,297 um2 | 26 `fakeregfile_32x46` | 39,977 |
| `dlp_shift`, 1 bit, two instances in `dlp_out` and `dlp_enc` | 32,330 | 3,792 um2 | none | 32,330 |
| `dlp_harq` | 12,580 | 3,814 um2 | 24 `fakeregfile_32x46` | 12,580 |
| `dlp_term` | 9,722 | 1,376 um2 | none | 9,722 |
| `dlp_regs` | 7,189 | 940 um2 | none | 7,189 |
| `dlp_rst_sync` and the cells of `dlp_top` itself | 6 | 1 um2 | none | 6 |
| Total | 1,145,972 | 341,659 um2 | 537 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 410 `fakeregfile_32x46` (197,050 um2) | 1,143,744 |

## Release 1.0

Release 1.0 is the tree that carries this README. `VERSION` reads 0x0001_0000 (`DLP_VERSION_VALUE` in `sw/include/dlp_regs.h`). It contains every feature listed above for decode and encode on both rings, with the register map, descriptors, records, error log and abort rules of `doc/interface.rst`. The figures in Measured results were taken by the make target named in each row, on the tree it gives where the row gives one and otherwise on the trees of this release. The release criteria of the requirements are not all met. Only `dlp_regs`, `dlp_cnu_lane`, `dlp_term`, `dlp_harq` and the 1-bit `dlp_shift` are laid out whole and meet every check, and the test command takes 62 minutes on two cores against the half hour aimed at. These and the other open points are listed below.

## Known issues

Checks listed in `dv/known_failing.txt` are run and reported as known failures without failing their target.

| Issue | Reason |
|---|---|
| The test command takes longer than half an hour on two cores | A clean clone's `bash .ci/run` took 62 minutes on two cores of the shared machine (tree `2b98f68`) and 29 minutes on six of them (tree `091a891`, see Building and testing), against the half hour that the requirements aim the full run at. It has not been timed on an idle machine. On two cores, coverage with the tests took 34 minutes, much of it in the build of the 384-lane testbench with coverage, and the mutants took 24 minutes after it, most of it in the selector build and in the runs of the named tests with no row selected. The proofs of the six equivalent mutant rows took 16 CPU-minutes of that stage in the six-core run. No test runs twice on one build. |
| The mutant runner is not a short script | `scripts/mutants.py` has 880 lines for the draw of rows, the selector copy that turns each row on at run time, the runs with and without a row, and the report, against the few short scripts that the requirements ask for. The other check scripts are 183 (`run_checks.py`), 344 (`coverage.py`) and 194 (`checks_common.py`, shared) lines. |
| Most units are not laid out whole | `make pnr` lays out one unit per run, up to about 60,000 cells, or one part of a larger unit (`syn/pnr_runs.mk`), and every run is listed under Place and route. `dlp_regs`, `dlp_cnu_lane`, `dlp_term`, `dlp_harq` and the 1-bit `dlp_shift` are laid out whole and meet every check. `dlp_harq` failed hold at BC by up to 8.3 ps in its first run and met it with +11.8 ps in its second, with the 15 ps hold margin, and the 1-bit `dlp_shift` ran past the 3 h limit in detailed routing on a 40 % core and met every check on a 25 % core. Of the parts of the units above one run, the context and segmentation of `dlp_rrec`, the load port of `dlp_llrmem` and the copy stage of `dlp_enc` meet every check. The codeword buffers of `dlp_enc` stopped in the hold repair at CTS with 1,226 endpoints failing hold at BC, the worst -93.8 ps at a register-file write-data pin fed from the inputs of the part without a flop, and have had one attempt. Not laid out, because each needs the shared machine alone for about three hours with about 15 to 18 GB: `dlp_axi` (49,101 cells in `make synth` on tree e485ae2), `dlp_jobq` (45,306), `dlp_sched` (41,956), `dlp_out` with its 1-bit shifter (56,248) and `dlp_rrec_ctb` (49,708), which fit one run each. `make pnr UNIT=dlp_axi PNR_STOP=grt PNR_TIMEOUT=2h dlp_axi_SETTINGS=CORE_UTILIZATION=22` on tree 55ff4cc took `dlp_axi` through placement and CTS (its 9,496 ports need the larger core, and the setting is not yet in `syn/pnr_runs.mk`). After CTS it had +43.3 ps of setup at WC and +15.0 ps of hold at BC with placement parasitics, after 3,109 hold buffers. Its global routing reached the 2 h limit in the 24th of 30 congestion iterations, with about 1,600 overflowing gcells left around the read-slot register files and the client beat buses, so it has no figure after global routing. Not laid out in the time available: the APP banks, forwarding and 96-lane record module of `dlp_llrmem`, the intake, parity, rate-matching and writer stages of `dlp_enc`, the fetch and finish of `dlp_rrec`, `dlp_cnu` at 32 lanes and the ten-bit `dlp_shift` at 64 lanes. These runs are defined in `syn/pnr_runs.mk`. Without a run: the accumulation of `dlp_rrec` (54,244 cells and 64 `fakeregfile_128x64`, above one run, with no parameter that reduces it), the logic of `dlp_llrmem`, `dlp_enc` and `dlp_rrec` around their parts, and the assembly of the units into `dlp_top`. For the parts not laid out, the slack of `make synth` remains a lower bound on the delays after layout (`syn/README.md` lists each part with its cells and reason). |
| The encoder intake exceeds its own stage term at small Z | The intake writes one codeword column per cycle, so at BG1 Z = 16 it takes 25 cycles where I = 2 ceil64(K) gives 12. Intake and parity together stay below I + P at every Z, and the encode budget only uses that sum, so no encode runs past its budget. |
| The decode front end slows beside an encode of its ring | 57.4 instead of 64 LLRs per cycle (`make test TEST=enc_fe_rate`), because the encoder keeps four read bursts and takes beats on the R channel. The static cap charges floor(R / 4) for it. |
| Base graph 2 at Z = 2 has no encode | K = 20 is smaller than the 24 bits of the smallest transport block with its CRC16, so no descriptor passes the check. `enc_z_sweep` runs it as a rejected descriptor and encodes the other 50 sizes. |
| Coverage holes | Verilator 5.052 never counts a branch arm that leaves its function by `return`, so 28 such arms count as missed although they run. The arms that the proofs `enc_offer` and `enc_parity` show unreachable are excluded by name in `dv/coverage/exclusions.txt`. |
| Mutant proofs rest on input assumptions, and eqy proves none | No row survives and none is waived. m45, m49, m57, m61, m64, m65, m70, m73 and m74 are proved equivalent by `formal/mutant_equiv.py`, a Yosys miter of the committed and the mutated module proved by SymbiYosys. The proofs of m45, m64 and m65 in `dlp_enc_intake` assume that the job record passes the descriptor check and holds for the whole job (m64 also that read beats arrive only for open bursts), and that of m74 assumes two properties of its inputs. m65 was proved once `dlp_jobq_setup` refused C > 1 for A <= 3824, which the specification requires and `enc_desc_crc16_split` checks. eqy was tried on m49, m57 and m70 and had not closed the induction of any of them at more than ten times the time of `formal/mutant_equiv.py`, so it proves no row. Of the 82 rows of the table, the other 73 are killed. m02, m04, m17, m25, m54 and m68 left the table, and m80 to m84 carry the faults of all but m04 on the lines that now do their jobs. The test plan gives the reason for each row and the history of the table. |
| `make synth` was run on tree e485ae2 | The whole-instance figures and the area by unit are from tree e485ae2. The RTL did not change between that tree and tree 11a7beb, and an RTL change after that is not in these figures. `make synth-flat` was last run on tree 7aaf786, before the area cuts of the encoder and of `dlp_llrmem`. |
| The netlist checks run at 24 lanes | The Icarus compile of the 384-lane netlist of `make synth` (1,143,744 cells) ran out of memory after 10 min with an 11 GiB limit, and one Verilator run over a netlist of that size does not fit in 8 GiB. `make netlist-reset` and `make netlist-test` therefore check the netlist of the same flow at 24 lanes, the fewest that hold the decodes of `harq_sat4_bg1`. In it the encoder, the front end and the job and bus units are those of the 384-lane instance, and the core and `dlp_out` have 24 lanes. `make netlist-reset NETLIST_LANES=384` runs the full netlist where the memory allows. |
| The netlist tests use cell models of their own | Verilator 5.052 reads the UDP tables of the platform's sequential cell models without an error but does not simulate them as written. With those models the `dlp_jobq` netlist of tree dfdc32b left its RTL at cycle 61 of the `make netlist-jobq` bench, and both netlist tests failed. `make netlist-test` therefore takes the behavioural models of `syn/sim/asap7_seq.v`, which `make netlist-cells` compares with the tables. That bench does not reproduce the fault of Verilator, which shows only on whole netlists. Releasing the set and reset of `DFFASRHQNx1_ASAP7_75t_R` in the same step is a race in the table itself and is left out of the bench, and every such flop of the netlist has its set tied high. `make netlist-reset` keeps the platform's models in Icarus, because it checks their unknown states. |
| `random_abort` fails at seeds 2, 4 and 8 | When both rings drop aborts in consecutive cycles, some code 7 events are lost to later events of the same source, as Error log timing specifies. The port replay predicts these losses and matches every read of the log and every `aborted` flag, but the scoreboard's list of expected log entries, which the model writes, does not, so the scoreboard reports the lost entries as missing. `make test` runs seed 1, which passes, as do seeds 3, 5, 6 and 7 and `random_abort_apart` at seeds 1 to 8. |
| Code 7 entries can be lost | A ring drops at most one abort per cycle, so when both rings drop aborts in consecutive cycles the log loses code 7 events as it does for any source that raises events faster than the log takes them, even with an empty log. Software then sees fewer drop entries than aborts that were dropped. |
| `abort_past_p` does not reach the window of the old held-abort rule | The old rule dropped a held abort only in a cycle without an abort write or arrival of its ring. A ring fetches its descriptors one at a time, so the descriptor past P arrives at least eight cycles after the one before it, and no sequence found at the ports made the old design claim a job past P. The test does tell the old design from the new by the cycle of its code 7 entries (134 log reads differed at seed 1). The rule that no held abort claims a job at or past its P is proved by `jobq_abort_window` and checked by its twin in every simulation. |
| The error-log replay allows two outcomes near the budget | A late completion within a cycle or two of its budget is accepted either way by the port replay, at most eight times per run, because the specification lets a record's `cycles` be taken up to four cycles before its AW, so the clock at the write response is known from the ports only within a few cycles. |
| Bounded parts of the proofs | `sched_start` is unbounded only with two layer slots, eight V2C entries and a fetch depth of four. At the product buffer sizes it is the bounded check `sched_start_product` of depth 60. `jobq_progress` has no simulation twin, because its bound assumes memory responses within a bound that a simulation does not keep. |
| Repeated code | In `rtl/`, the bound checkers and `dlp_top` restate the port lists of the units they check or connect, and units on one interface declare the same ports. The generated table packages hold rows of one shape, and `dlp_sched_lookup_pkg` has one lookup function per generated table, because each table has its own size and entry width. Records and pipeline tags of different interfaces share fields (`dlp_pkg`, `dlp_sched`). The per-ring set and clear flags of `dlp_enc_code` and the queue pointers of `dlp_sched` and `dlp_sched_fetch` have one shape with different signals and conditions. The beat queue of `dlp_enc_wr` writes a held beat into the slot after the queued beats, so it keeps its own pointers beside `dlp_fifo`, and the flop FIFO `dlp_rrec_fifo` shares only its port list with `dlp_fifo`. The MSB-first bit order of the AXI byte lanes is written out in both `dlp_enc_wr` and `dlp_out_queue`, because a shared function would move lines of `dlp_out_queue` that the mutant table names by number. In `dv/` the repeats are the scoreboard's loaders of the vector files, one per file format, and the signal taps of the cover module and the monitors. The netlist reset benches of `dlp_regs` and `dlp_top` in `syn/sim/` share their reset sequence and output check, and the `dlp_top` bench restates the top's port list as the testbench does. The equivalence harness of m70 restates how `dlp_top` joins `dlp_regs` to `dlp_jobq`, and each proved property of the job queue is written twice, in its harness and as its SVA twin in the bound checker, because the proofs read immediate assertions and Verilator reads the concurrent twin. |
