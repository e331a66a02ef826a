# Synthesis

The instance is synthesized for the ASAP7 PDK with the OpenROAD flow scripts (ORFS) and timed with OpenSTA at the slow corner against the 320 MHz target. The whole 384-lane `dlp_top` in one flow took between 2 h 31 min and 4 h 13 min in two runs (`make synth-flat`), which is more than the two hours allowed for `make synth`. `make synth` therefore synthesizes every kept unit in a flow run of its own, synthesizes `dlp_top` with the units as black boxes, links the netlists into one design and times that design. Both targets need `FLOW_HOME` to point at the ORFS `flow` directory and are not part of CI.

```
make synth                                  # unit by unit into build/synth-units
make synth SYNTH_JOBS=2                     # at most two unit runs at once (default 4)
make synth-flat                             # the whole instance in one flow into build/synth
make synth-flat SYNTH_BUILD=build/x         # another build folder
```

Both print the same summary: the cells and area of every unit, the macros by type (in `make synth` also those of each unit netlist), WNS and TNS, the number of failing endpoints and the ten worst paths, one per pair of start and end registers with bit and instance indices folded. `report.py` exits with an error when a report or one of its sections is missing or cannot be read.

## Flow

| File | Contents |
|---|---|
| `config.mk` | ORFS design configuration, shared with the layout flow |
| `constraints.sdc` | Clock, port delays and false paths |
| `keep.tcl` | Cuts sub-modules out of a layout part and, where asked, drops the feedthroughs this leaves, marks the unit modules to keep their hierarchy, and gives black-boxed units a gate cost |
| `stitch.mk` | Steps of `make synth`, run by the top-level `Makefile` |
| `plan.py` | Finds the unit runs and the instances of every unit |
| `link.py` | Links the top netlist with the unit netlists |
| `link.tcl` | OpenROAD script that loads the linked netlist and counts its cells |
| `sta.tcl` | OpenROAD script of the slow-corner timing run |
| `report.py` | Reads the synthesis and timing reports and prints the summary of `make synth` |
| `reports.py` | Readers of the flow's reports, shared by `report.py` and `layout.py` |
| `pnr.sdc` | Clock, port delays and reset of `make pnr` |
| `pnr_runs.mk` | Flow settings of single layout runs, and the module and parameters of each part of a unit above one run |
| `pnr_cts.tcl` | Flow hook before CTS that starts timing the reset |
| `pnr_report.tcl` | Flow hook after the final report that writes the endpoint, area and cell reports of `make pnr` |
| `layout.py` | Reads the layout reports and prints the place-and-route table of `make pnr` |
| `sim/` | Simulation models of the register-file macros, to run the testbench over the macro mapping, behavioural models of the ASAP7 sequential cells for the netlist runs in Verilator with their cell bench (`make netlist-cells`), the gate-level reset benches of `dlp_regs` (`make pnr-reset`) and `dlp_top` (`make netlist-reset`), and the bench of the `dlp_jobq` netlist beside its RTL (`make netlist-jobq`) |
| `elab.tcl` | Structural checks of `make elab` (not part of synthesis) |

The design is read by the slang front end with `SYNTHESIS` and `DLP_RAM_MACROS` defined and without the bound checkers. Synthesis is hierarchical. The units (`dlp_regs`, `dlp_jobq`, `dlp_axi`, `dlp_rrec` with `dlp_rrec_ctb`, `dlp_harq`, `dlp_llrmem`, `dlp_sched`, `dlp_shift`, `dlp_cnu` with its lanes, `dlp_term`, `dlp_out`, `dlp_enc`) and the reset synchronizer keep their own modules, and everything else is flattened into its parent. Yosys runs without its internal ABC pass (`SYNTH_ARGS = -noabc`) and without the platform adder map, so ORFS maps the logic in its own ABC step. The flow gives ABC a target period only from `ABC_CLOCK_PERIOD_IN_PS` or from a literal period in the SDC, so `config.mk` sets it to 3,125 ps. The libraries are those of the WC corner (RVT, SS, 0.63 V, 100 C), which is also the corner of the timing run.

### Unit by unit

`make synth` runs these steps, each writing into `build/synth-units/`:

| Step | Script | Output |
|---|---|---|
| Plan | `plan.py` | `plan.json`, `plan.mk`, `flow.mk` with the flow variables |
| Synthesis, at most `SYNTH_JOBS` runs at once, largest first | ORFS up to the Yosys netlist | `<run>/` in the ORFS layout, `<run>/synth_time.txt` |
| Link | `link.py`, `link.tcl` | `link/dlp_top.v`, `link/dlp_top.odb`, `link/cells.txt` |
| Timing | `sta.tcl` | `sta/`, `sta_time.txt` |
| Summary | `report.py` | `summary.txt`, and `synth_time.txt` with the run time of the whole target |

`plan.py` elaborates `dlp_top` with every kept unit black-boxed and reads the parameters of each unit instance from the black-box cells. It then elaborates each unit the same way, with those parameters, to find the units inside it. Every distinct pair of unit and header parameters becomes one run. A unit module with more than one parameter set gets one run per set, named after the parameters that differ between the sets and, in each run, from their declared defaults: `dlp_shift_SEGMENTS_MAX8` is the segmented shifter of the core, and `dlp_shift_WIDTH1` serves the two 1-bit shifters of `dlp_out` and `dlp_enc`. A run synthesizes its module as `DESIGN_NAME` with its parameters in `VERILOG_TOP_PARAMS` and the units directly below it in `SYNTH_BLACKBOXES`, so `dlp_cnu_lane` is synthesized once and `dlp_cnu` contains 384 black boxes of it. The top run is given `constraints.sdc` and the unit runs `unit.sdc`. The flow only copies them, because the period for ABC comes from `config.mk`.

The slang front end declares a black-boxed module once per run, with the ports of the instance it meets first, and Yosys resizes the connections of any other instance to those ports. `plan.py` therefore fails when a black box of a run has ports that differ from the elaborated unit, and `link.py` fails on any `Resizing cell port` line in the log of a run. The keep estimate of the hierarchical flow stops at a black box without a gate cost, so `keep.tcl` gives every black-boxed unit a cost of zero.

Yosys writes each black box as an instance of the unit module with its parameters. `link.py` checks that every run netlist holds its module alone, renames the module after the run and points every black-box instance at the run of its parameter set. The parameters are dropped on the way, because the Verilog reader of OpenSTA does not accept them. The link fails on a missing netlist, on a black box that was not planned or not found, on parameters that differ from the plan and on a connection to a port that the unit netlist does not have. `link.tcl` reads the platform LEF and liberty files and the linked netlist, and `link_design` fails on any instance whose module is still missing. It writes the cells of the linked design by type, and `report.py` fails unless these equal the cells of the run netlists, each counted once per instance.

### Timing

`sta.tcl` loads the netlist into OpenROAD and times it with its OpenSTA engine at the WC corner, against `constraints.sdc`. In `make synth` the netlist is the linked design, so paths that cross units are timed from flop to flop as in `make synth-flat`. Yosys buffers only inside each module, so a net that fans out across module ports or into macro pins (an enable into all 384 check-node lanes, a read enable into 240 register files) is left as one gate driving thousands of pins. Before timing, every net with more than 16 loads except the clock and the two reset nets is therefore split into a balanced tree of `BUFx4_ASAP7_75t_R`, at most 16 loads per net. There is no placement, so wires are ideal and the figures are a lower bound on the delays after layout. OpenROAD's own `repair_design` is not used here, because without placement it only resizes cells and its pre-placement mode takes over an hour on this netlist.

Each kept module is mapped on its own in both targets, so ABC sees every module input as arriving at the clock edge and every output as unconstrained. A path that crosses modules can therefore come out of synthesis slower than its logic depth suggests, which the layout flow's timing repair addresses. No optimization crosses a kept boundary in either target, so the logic behind a unit port that its parent ties to a constant is kept in both.

A unit run maps the same elaborated module as the single flow, but the mapping of a module also depends on the rest of the design it is mapped with. The check-node lane, whose elaborated module is the same in both targets, maps to 849 cells in `make synth` and to 799 in `make synth-flat`. The cells of a unit therefore differ between the two targets by up to 6.3 %, and the totals by less than 1 %.

The read-only tables of the schedule and the base graphs are inferred as memories and then mapped to logic. Because the flow's memory check (`SYNTH_MEMORY_MAX_BITS`) counts them as well, its limit is raised, and `report.py` fails the run when an array with a write port above 4,096 bits remains in flops.

### Results

Both targets were run on the same tree (7aaf786). Against later trees it has the same read generators without their shared queue module, and the encoder without its read stop.

| Figure | `make synth` | `make synth-flat` |
|---|---|---|
| Cells | 1,692,169 | 1,680,911 |
| Area | 456,062 um2 | 455,004 um2 |
| Macros | 281 `fakeregfile_128x64`, 546 `fakeregfile_64x64`, 410 `fakeregfile_32x46` | the same |
| Worst slack | +77.6 ps, `m_axi_arready_i` into the spare command register of the rate-recovery read generator | +75.1 ps, `paddr_i` into the ring-pending register of `dlp_regs` |
| Failing endpoints | none | none |
| Worst slack from flop to flop | +701.4 ps, the rate-recovery fetch into the AXI read bookkeeping | +645.8 ps, from the same register into the same bookkeeping |
| Run time | 55 min 56 s, of which 17 min 39 s timing | 2 h 31 min for synthesis alone |
| Peak memory | 9.0 GiB in the timing run, 2.6 GiB in the largest unit run (`dlp_llrmem`) | 5.6 GiB in synthesis |

The split run is accepted when its cell total lies within 1 % and its area within 0.5 % of the single flow on the same tree, and its macros are the same in number and type. It had 0.67 % more cells and 0.23 % more area. The ten worst paths of both runs start at the APB address or the AXI read-address ready and end in `dlp_regs`, in the three read generators or, once, in the AXI read queue, with slack between 75 ps and 200 ps.

| Run | Instances | Cells each | Flow run time | Peak memory |
|---|---|---|---|---|
| `dlp_enc` | 1 | 501,392 | 35 min 45 s | 1.6 GiB |
| `dlp_llrmem` | 1 | 304,350 | 30 min 6 s | 2.6 GiB |
| `dlp_shift_WIDTH10` | 1 | 149,404 | 13 min 35 s | 0.6 GiB |
| `dlp_rrec` | 1 | 123,671 | 11 min 1 s | 0.8 GiB |
| `dlp_cnu_lane` | 384 | 849 | 16 s | 0.2 GiB |
| 12 further runs | 13 | 1 to 49,708 | at most 5 min 49 s | at most 0.5 GiB |

`make synth` was run again at tree 444c2c6, after the area cuts of the encoder and of `dlp_llrmem`. `make synth-flat` was not run on that tree. The machine had a load average near 20 during the run, so its times are not those of an idle machine. The cells and area of each unit are given under Area by unit.

| Figure | `make synth` at tree 444c2c6 |
|---|---|
| Cells | 1,143,744 |
| Area | 341,500 um2, of which 197,050 um2 are register files |
| Macros | 537 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 410 `fakeregfile_32x46` |
| Worst slack | +147.4 ps, `paddr_i` into the ring-pending register of `dlp_regs` |
| Failing endpoints | none |
| Worst slack from flop to flop | +757.1 ps, the rate-recovery fetch into the AXI read bookkeeping |
| Run time | 1 h 59 min 45 s, of which 14 min 16 s timing |
| Peak memory | 6.3 GiB in the timing run, 3.0 GiB in the largest unit run (`dlp_llrmem`) |

The longest unit runs were `dlp_llrmem` (1 h 3 min), `dlp_enc` (45 min), `dlp_shift_WIDTH10` (28 min) and `dlp_rrec` (25 min). The ten worst paths start at `paddr_i`, `m_axi_arready_i` or `m_axi_awready_i` and end in `dlp_regs`, in the command queues of the read generators of `dlp_harq`, `dlp_rrec` and the encoder intake, or in the AXI write bookkeeping, with slack between 147 ps and 244 ps.

`make synth` was run a third time at tree e485ae2, with two unit runs at a time (`SYNTH_JOBS=2`) on a machine with a load average between 9 and 17. Five commits after tree 444c2c6 change synthesized RTL: the held-abort rule of `dlp_jobq_abort`, the refusal of C > 1 for A up to 3,824 in `dlp_jobq_setup`, the write mask of `dlp_ram_1r1w` that replaces `dlp_ram_1r1w_mask`, the shared `dlp_fifo` that replaces the identical `dlp_enc_wr_fifo` and `dlp_out_fifo`, and the zeroed lanes past E of the last beat of the rate-recovery fetch.

| Figure | `make synth` at tree e485ae2 |
|---|---|
| Cells | 1,145,972 |
| Area | 341,659 um2, of which 197,050 um2 are register files |
| Macros | 537 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 410 `fakeregfile_32x46` |
| Worst slack | +136.9 ps, `m_axi_arready_i` into the spare command register of a read generator of `dlp_harq` |
| Failing endpoints | none |
| Worst slack from flop to flop | +651.9 ps, the rate-recovery fetch into the AXI read bookkeeping |
| Run time | 1 h 46 min 51 s, of which 23 min 40 s timing |
| Peak memory | 6.3 GiB in the timing run, 3.0 GiB in the largest unit run (`dlp_llrmem`) |

The longest unit runs were `dlp_llrmem` (34 min), `dlp_shift_WIDTH10` (26 min), `dlp_rrec` (22 min) and `dlp_enc` (17 min). The ten worst paths start at `m_axi_arready_i`, `paddr_i` or `m_axi_wready_i` and end in the command queues of the read generators of `dlp_harq`, `dlp_rrec` and the encoder intake, in `dlp_regs`, or in the read pointer of the priority-0 write queue of `dlp_harq`, with slack between 137 ps and 227 ps.

Against tree 444c2c6 the instance has 2,228 more cells (0.19 %) and about 160 um2 more area, with the same register files, and no unit changed by more than 2 % (see Area by unit). `dlp_jobq` grew by 483 cells (1.1 %), 7 of them flip-flops, with the held-abort rule and the descriptor check. `dlp_enc` (+881 cells), `dlp_rrec` (+669), `dlp_out` (+106) and `dlp_axi` (+89) have the same flip-flops as before and differ only in their mapped logic, by less than 0.7 %. Of these only `dlp_rrec` has new logic, in its fetch. The others share the rewritten RAM wrapper, and the encoder and `dlp_out` also the shared FIFO, which keep their function but hand ABC a different netlist. Which of the two moved each mapping was not checked. Every other unit maps to the same cells as before. In `dlp_harq` the only difference is the write mask of the padding bits of a partly used register-file column, which the wrapper now ties low.

The worst slack fell by 10.5 ps. The path from `paddr_i` into `dlp_regs` kept its +147.4 ps, because `dlp_regs` maps to the same netlist. The path from `m_axi_arready_i` through `dlp_axi` into `dlp_harq` had +167.3 ps at tree 444c2c6 and now has +136.9 ps, so its 30.4 ps were lost in `dlp_axi` and the fanout buffers of the path. The worst flop-to-flop path lost 105.2 ps, 64 ps of them inside `dlp_rrec` and 41 ps inside `dlp_axi`. The run times of the two trees are not comparable, because both runs shared the machine under different loads.

`make synth` was run a fourth time at tree b8cb8fa, with four unit runs at a time (`SYNTH_JOBS=4`) beside other work on the machine, and once more at tree 5bb9a4b, before the per-ring fetch and record commands of `dlp_jobq`. The two runs differ only in `dlp_jobq`, which has 503 more cells (0.5 %) and 80.6 um2 more area at b8cb8fa, and they time the same ten worst paths to the same slack. The instance misses the clock at the slow corner by 37.4 ps on nine endpoints, on paths from `m_axi_arready_i` through the read-address arbiter of `dlp_axi` into the counters of the staging buffer of the normal-ring reads ahead (`u_front.u_stage`), which the grant updates in its own cycle. The reads ahead came after tree e485ae2, so no earlier run timed these paths. The staging buffer was changed for the fifth run below.

| Figure | `make synth` at tree b8cb8fa |
|---|---|
| Cells | 1,299,614 |
| Area | 364,052 um2, of which 200,954 um2 are register files |
| Macros | 546 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 427 `fakeregfile_32x46` |
| Worst slack | -37.4 ps, `m_axi_arready_i` into `staged_cnt_q` of the staging buffer, then -13.2 ps into its `used_q` |
| Failing endpoints | 9, total -242.0 ps |
| Worst slack from flop to flop | +635.2 ps, the rate-recovery fetch into the AXI read bookkeeping |
| Run time | 33 min 35 s, of which 12 min 50 s timing |
| Peak memory | 7.1 GiB in the timing run, 5.2 GiB in the largest unit run (`dlp_term`) |

The longest unit runs were `dlp_llrmem` (14 min), the 10-bit `dlp_shift` of the core (11 min), `dlp_enc` (7 min) and `dlp_term` (7 min). After the failing paths, the ten worst run from `m_axi_arready_i` into the tail pointer and pending count of the staging buffer and into a spare command register of the encoder intake, from `m_axi_awready_i` into the write bookkeeping of `dlp_axi`, and from `paddr_i` into `dlp_regs`, with slack up to +194.9 ps.

`make synth` was run a fifth time at tree d41d184, with four unit runs at a time beside a layout run and simulations. Against tree b8cb8fa the staging buffer takes a granted burst into its counters, its tail pointer and its burst records in the cycle after the grant, from registers of the grant, so `m_axi_arready_i` ends at these registers and at the shadow of the command queue. The rings of `dlp_jobq` also register their overrun compare for the late completion. The instance meets the clock at the slow corner with no failing endpoint, and the half-cycle paths into and out of the falling-edge write stage of `dlp_enc_cwbuf` are among the endpoints timed.

| Figure | `make synth` at tree d41d184 |
|---|---|
| Cells | 1,298,404 |
| Area | 363,941 um2, of which 200,954 um2 are register files |
| Macros | 546 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 427 `fakeregfile_32x46` |
| Worst slack | +93.3 ps, `m_axi_awready_i` into the pending-response bookkeeping of `dlp_axi` (`u_axi/u_resp`) |
| Failing endpoints | none |
| Worst slack from flop to flop | +628.2 ps, the rate-recovery fetch into the AXI read bookkeeping |
| Run time | 24 min 27 s, of which 7 min 35 s timing |
| Peak memory | 7.1 GiB in the timing run, 5.4 GiB in the largest unit run (`dlp_term`) |

The longest unit runs were `dlp_llrmem` (10 min), the 10-bit `dlp_shift` of the core (8 min), `dlp_term` (6 min) and `dlp_enc` (6 min). After the two paths from `m_axi_awready_i`, the worst run from `m_axi_arready_i` into a spare command register of the encoder intake (+187.2 ps) and from `paddr_i` into `dlp_regs` (+188.9 ps). Against tree b8cb8fa the instance has 1,210 fewer cells, 711 of them in `dlp_jobq` and 499 in `dlp_top` with the staging buffer, and every other unit maps to the same cells.

### Area by unit

The cells and area of each kept unit come from the `make synth` run at tree d41d184, beside the cells of the run at tree e485ae2. Each unit is counted without the kept units below it, and a register file counts as one cell with its area included. `dlp_top` itself now holds the front end with its staging buffer, whose RAM takes 9 register files.

| Unit | Cells | Area | Register files | Cells at tree e485ae2 |
|---|---|---|---|---|
| `dlp_cnu` with its 384 lanes of 849 cells | 326,192 | 41,376 um2 | none | 326,192 |
| `dlp_shift`, 10 bits, in the core | 169,821 | 19,430 um2 | none | 149,404 |
| `dlp_enc` | 138,998 | 28,844 um2 | 34 `fakeregfile_128x64`, 26 `fakeregfile_32x46` | 135,011 |
| `dlp_llrmem` | 137,759 | 177,107 um2 | 420 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 341 `fakeregfile_32x46` | 122,415 |
| `dlp_rrec` | 128,046 | 32,887 um2 | 64 `fakeregfile_128x64` | 124,969 |
| `dlp_jobq` | 98,327 | 13,955 um2 | 10 `fakeregfile_32x46` | 45,306 |
| `dlp_axi` | 54,299 | 12,559 um2 | 19 `fakeregfile_128x64` | 49,101 |
| `dlp_rrec_ctb` | 49,708 | 6,945 um2 | none | 49,708 |
| `dlp_sched` | 43,080 | 5,224 um2 | none | 41,956 |
| `dlp_out` | 40,882 | 7,409 um2 | 26 `fakeregfile_32x46` | 40,083 |
| `dlp_term` | 38,882 | 4,697 um2 | none | 9,722 |
| `dlp_shift`, 1 bit, two instances in `dlp_out` and `dlp_enc` | 32,422 | 3,790 um2 | none | 32,330 |
| `dlp_top` itself and `dlp_rst_sync` | 18,615 | 4,734 um2 | 9 `fakeregfile_128x64` | 6 |
| `dlp_harq` | 14,130 | 4,036 um2 | 24 `fakeregfile_32x46` | 12,580 |
| `dlp_regs` | 7,243 | 950 um2 | none | 7,189 |
| Total | 1,298,404 | 363,941 um2 | 546 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 427 `fakeregfile_32x46` (200,954 um2) | 1,145,972 |

## Constraints

| Item | Value |
|---|---|
| Clock `clk` on `clk_i` | 3,125 ps, ideal, no uncertainty |
| Input delay, APB4 and AXI4 inputs | 1,875 ps (60 % of the period) |
| Output delay, APB4, AXI4 and interrupt outputs | 1,875 ps (60 % of the period) |
| Input driver | `BUFx2_ASAP7_75t_R` |
| Output load | 4 fF |
| False paths | from `rst_ni`, and through the synchronized reset `u_rst_sync/rst_no` |

The ports keep 40 % of the period (1,250 ps) for the logic between a port and the first or last flop inside the instance. The reset net is unbuffered before placement, so its recovery and removal checks are left to the layout flow, and only data pins are timed here.

## Unit runs

`make synth-unit UNIT=<module>` runs the flow of `make synth-flat`, its timing script and report on one unit at 384 lanes, with the unit's ports constrained, to check a unit on its own. The unit becomes the top of the run and is read from the shipped file list with `DLP_RAM_MACROS`. Its parameters keep their defaults, which are the values `dlp_top` uses, and `UNIT_PARAMS` passes others as name and value pairs. The units of `DLP_KEEP_UNITS` below it keep their own modules as in `make synth-flat` (in `dlp_enc` this is the 1-bit `dlp_shift`). The run writes into `build/synth-unit/<module>/` in the layout of `make synth-flat`, and the summary adds every endpoint with less than 150 ps of slack (`UNIT_MARGIN`) and the run time and peak memory of the flow. Because the flow depends on every file of the list, a change in any RTL file starts the unit's synthesis again.

```
make synth-unit UNIT=dlp_enc                   # into build/synth-unit/dlp_enc
make synth-unit UNIT=dlp_shift UNIT_PARAMS="WIDTH 1"   # the 1-bit shifter of dlp_out and dlp_enc
make synth-unit UNIT=dlp_shift UNIT_PARAMS="SEGMENTS_MAX 8"   # the segmented shifter of the core
```

| Item (`unit.sdc`) | Value |
|---|---|
| Clock `clk` on `clk_i` | 3,125 ps, ideal, no uncertainty |
| Input delay, every input except `clk_i` | 937.5 ps (30 % of the period) |
| Output delay, every output | 937.5 ps (30 % of the period) |
| Input driver and output load | `BUFx2_ASAP7_75t_R` and 4 fF |
| False path | from `rst_ni` |

A unit port faces another unit of the instance, which usually drives the port from a flop or registers it after a few gates. The 30 % covers its clock-to-output or setup time, those gates and the fanout buffers between the units, and the unit keeps 70 % (2,187.5 ps) between a port and its own flops. A path with deep logic on both sides of a unit boundary is not checked by this split, so the full run remains the reference for it. The period is written as a literal in `unit.sdc`, because the flow passes to ABC only a period it finds as a number on a `set clk_period` or `-period` line.

| Unit | Cells | Area | Macros | Worst slack | Endpoints below 150 ps | Flow run time | Measured by |
|---|---|---|---|---|---|---|---|
| `dlp_enc` | 173,655 | 33,783 um2 | 34 `fakeregfile_128x64`, 26 `fakeregfile_32x46` | +983.5 ps from port to port, +1,872 ps from flop to flop | none | 1 h 12 min, 0.8 GiB | `make synth-unit UNIT=dlp_enc` with the stages kept, at tree d6d3748 |

Two runs of the flow on the sources before the circular buffers moved into register files took 33 and 45 minutes on a shared machine and gave 524,429 cells and 82,370 um2. The run at tree d6d3748 took 1 h 12 min on a machine running several other flows. The timing run after the flow took another 16 minutes and 2.8 GiB on the `dlp_enc` netlist.

### Units changed by packed decode

The units whose RTL changed with packed decode and with the job path for small jobs were run at tree 5addd6a, one at a time, on the shared machine beside one layout run. Every run used the default keep list, so `dlp_out` keeps its 1-bit shifter. `dlp_llrmem` was run with its function modules kept as for the function table under Decoder memories by function, with `dlp_llrmem_pack` added to the list. That module is instantiated in `dlp_llrmem` itself, beside the load port. Cells and area include the register files, each counted as one cell, and the flip-flops are the `DFF` cells of the synthesis report.

| Unit | Cells | Area | Flip-flops | Worst slack | Failing endpoints | Flow run time | Peak memory | Make command | Tree |
|---|---|---|---|---|---|---|---|---|---|
| `dlp_regs` | 7,243 | 950 um2 | 1,046 | no path from port to port, +1,126.0 ps from port to flop, +2,023.0 ps from flop to flop | none | 57 s | 0.3 GiB | `make synth-unit UNIT=dlp_regs` | 5addd6a |
| `dlp_term` | 38,882 | 4,697 um2 | 3,546 | no path from port to port, +1,498.0 ps from port to flop, +2,411.0 ps from flop to flop | none | 11 min 10 s | 5.3 GiB | `make synth-unit UNIT=dlp_term` | 5addd6a |
| `dlp_axi` | 54,566 with 19 `fakeregfile_128x64` | 12,585 um2 | 8,461 | +396.7 ps from port to port, +1,600.0 ps from flop to flop | none | 3 min 8 s | 0.4 GiB | `make synth-unit UNIT=dlp_axi` | 5addd6a |
| `dlp_out` with its 1-bit shifter | 57,201 (41,016 and 16,185) and 26 `fakeregfile_32x46` | above the split limit, and laid out by sub-module. The queues (`dlp_out_queue`) meet every check on a 20 % core with a placement density of 0.5, after a first layout at the default 40 % stopped in global routing with congestion. The layout of the placement with its shifter (`dlp_out_place`) was killed in detailed routing at 9.0 GiB when the shared machine ran out of memory. The CRC is unchanged by packed decode and was not run, and the logic of `dlp_out` itself (808 cells) has no run |
| `dlp_sched` | 43,080 | 5,224 um2 | 4,365 | +818.8 ps from port to port, +1,661.0 ps from flop to flop | none | 4 min 6 s | 0.4 GiB | `make synth-unit UNIT=dlp_sched` | 5addd6a |
| `dlp_jobq` | 97,948 with 10 `fakeregfile_32x46` | 13,876 um2 | 13,555 | +809.6 ps from port to port, +1,497.0 ps from flop to flop | none | 7 min 16 s | 0.6 GiB | `make synth-unit UNIT=dlp_jobq` | 5addd6a |
| `dlp_llrmem` with its function modules kept | 121,937 with 420 `fakeregfile_128x64`, 66 `fakeregfile_64x64` and 341 `fakeregfile_32x46` | 178,366 um2, of which 158,817 um2 register files | 21,055 | +635.1 ps from port to port, +1,630.0 ps from flop to flop | none | 13 min 21 s | 3.0 GiB | `DLP_KEEP_UNITS="dlp_llrmem dlp_llrmem_load dlp_llrmem_app dlp_llrmem_fwd dlp_llrmem_rec dlp_llrmem_pack" make synth-unit UNIT=dlp_llrmem` | 5addd6a |

No run has an endpoint below 150 ps. The run time and peak memory are those of the flow up to the netlist, and the whole target with its timing run took between 1 min 9 s (`dlp_regs`) and 16 min 8 s (`dlp_llrmem`). The flow of `dlp_term` held more memory than that of `dlp_llrmem`. The summary of `report.py` gives the area of the register files rounded to three digits, as the design hierarchy section of the synthesis report prints it, so the areas above are taken from the area line of each module and from the macro libraries.

Against the cells under Area by unit (tree e485ae2), `dlp_jobq` grew the most, by 52,642 cells to more than twice its size, and from 6,169 um2 to 13,876 um2. Its job table now holds 32 jobs for the normal ring and 8 for the high ring, in 3,328 and 832 flip-flops, against 4 jobs a ring before. Each ring keeps the descriptors fetched ahead in a RAM of its own. The 32 descriptors of the normal ring take the 10 register files, and the 8 of the high ring (2,768 bits) stay in flops below the macro limit. `dlp_term` grew fourfold, from 9,722 cells and 1,376 um2. It keeps the segment index and the used flag of every lane for both contexts in 2,688 flip-flops and compares them into a lane mask per segment for the read and for the write of each layer. `dlp_axi` grew by 5,465 cells (11.1 %). Its per-job write counters take 280 flip-flops against 28 for the four counters before, and the address store of its 32 read slots grew from 1,024 to 1,664 bits in flops, because it now holds the tag of every burst for the tagged read errors. `dlp_sched` grew by 1,124 cells (2.7 %), `dlp_out` by 933 (2.3 %) with its shifter 20 cells above before, and `dlp_regs` by 54 (0.8 %) with `PACK_CTRL`.

Against the second step of the function table (tree c4a447b), the standard cells of `dlp_llrmem` grew by 19,205 to 121,110 and its flip-flops by 409 to 21,055. Most of it is in the APP banks (`dlp_llrmem_app`), with 42,257 cells and 529 flip-flops against 24,839 and 400, which now hold the segment bounds of every bank, the frozen-lane write mask and the segment readout shift. `dlp_llrmem_pack` has 813 cells and 149 flip-flops, the load port grew by 245 cells to 13,011, and `dlp_llrmem` itself by 729 cells to 5,630 and by 7 `fakeregfile_32x46`, which hold the tasks of the members of a pack. Forwarding and the record module map to the same cells as before. The standard cells take 19,549 um2 and the register files 158,817 um2. The figure of `dlp_llrmem` at tree e485ae2 under Area by unit (122,415 cells) is that of the unit in one module, and is not comparable with these.

The worst paths of `dlp_term` run through the per-segment reduction. The write context (`sched_term_wr_ctx_s6_i`) selects the lane segments of one context and reaches the stop decision (`term_sched_decide_stop_o`) through the lane masks at +1,498.0 ps, and Z (`sched_term_z_i`) reaches the lane flags (`lane_used_q`) through the segment bounds at +1,509.0 ps. From flop to flop, the read signs of stage 6 (`sign_read_s6`) reach the stop decision at +2,411.0 ps. In `dlp_sched` the two worst paths from port to port end in the segment logic of `dlp_sched_seg`. `term_sched_decide_ctx_i` reaches the write enable of the APP banks (`sched_llrmem_app_wr_en_s6_o`), which is squashed once every segment of the context is frozen, at +818.8 ps, and the frozen flags of the write (`sched_llrmem_app_wr_frozen_s6_o`) at +961.3 ps. In `dlp_jobq` the worst path runs from `axi_jobq_wr_resp_valid_i` through the order of the record writes (`rec_order_q`) into the completion of the normal ring (`jobq_regs_done_adv_o`), at +809.6 ps, and most of its delay is the buffer chain that carries the record response into the ring. The ring size reaches the fetch position at +859.1 ps and the job table (`job_q`) at +882.7 ps, and from flop to flop the done position reaches the fetch position at +1,497.0 ps. The worst path of `dlp_axi` runs through the read arbitration, from the command valid of one read client to the command ready of another (+396.7 ps). Its per-job write counters (`pending_lo_q`, `pending_hi_q`) have at least +1,046.0 ps from `m_axi_awready_i` and +1,795.0 ps from flop to flop.

In `dlp_llrmem` the worst paths start at the load beat (`rrec_core_beat_i`). One ends at `rrec_core_beat_ready_o` (+635.1 ps, against +532.9 ps at tree c4a447b), and the others pass the lane-mask compares of the load port and the write-mask select of the APP banks into the `wmask_in` pins of bank 0 (+802.5 ps). The frozen-lane write mask has at least +1,406.0 ps from `sched_llrmem_app_wr_frozen_s6_i` to the same pins, the segment readout shift +2,368.0 ps from its base register (`ro_base_s1`) into the readout register, and the paths into and out of `dlp_llrmem_pack` at least +1,108.0 ps and +1,581.0 ps. These figures come from `report_checks` with `-from` and `-to` on the netlist of the run, after the fanout split of `sta.tcl`.

### Encoder stages

The cells of each encoder stage are counted in one unit run in which the stage modules keep their own hierarchy:

```
make synth-unit UNIT=dlp_enc DLP_KEEP_UNITS="dlp_shift dlp_enc_intake dlp_enc_parity dlp_enc_cwbuf dlp_enc_copy dlp_enc_rm dlp_enc_wr dlp_enc_wr_fifo"
```

The summary then lists every instance of these modules with its own cells, and the logic of `dlp_enc_code`, `dlp_enc_rate` and `dlp_enc` (job bookkeeping, the record queues and the circular-buffer states) is counted as `dlp_enc`. No logic is optimized across a kept boundary, so the total can be slightly above that of the plain unit run. In `make synth` the 1-bit `dlp_shift` of the parity stage is a run of its own and is not counted in `dlp_enc`.

| Stage | Modules | Cells at tree d6d3748 | Cells at tree 8244e94 |
|---|---|---|---|
| Intake, two | `dlp_enc_intake` | 22,079 and 22,331 | 18,001 and 17,800 |
| Parity | `dlp_enc_parity` | 16,600 | 16,587 |
| Parity rotation | `dlp_shift`, 1 bit | 16,151 | 16,131 |
| Codeword buffers, 18 `fakeregfile_128x64` | `dlp_enc_cwbuf` | 8,552 | 8,725 |
| Copy | `dlp_enc_copy` | 16,670 | 14,976 |
| Rate matching and circular buffers, 16 `fakeregfile_128x64` | `dlp_enc_rm` | 15,510 | 16,489 |
| Writers, two | `dlp_enc_wr` | 22,023 and 21,678 | 20,859 and 21,025, beat queues included |
| Writer beat queues, 13 `fakeregfile_32x46` each | `dlp_enc_wr_fifo` | 102 and 102 | in `dlp_enc_wr` |
| Writer command queues | `dlp_enc_wr_fifo` | 3,232 and 3,232 | 871 and 871 |
| Job and code-block control | `dlp_enc` | 5,393 | 5,393 |
| Total | | 173,655, or 157,504 without `dlp_shift` | 157,728, or 141,597 without `dlp_shift` |

The run at tree 8244e94 has the encoder sources of the later changes (the intake column and byte window, the parity write, the codeword-buffer read requests, the copy's bank register, and the writers' held beat and command queue). Its timing run was not finished when these figures were written.

## Decoder memories by function

`dlp_llrmem` is split into one module per function (see the architecture document), and its cells by function come from one `make synth-unit` run in which these modules keep their hierarchy. `DLP_KEEP_UNITS` is given on the command line, so the run differs from the plain unit run only in the kept modules:

```
DLP_KEEP_UNITS="dlp_llrmem dlp_llrmem_load dlp_llrmem_app dlp_llrmem_fwd dlp_llrmem_rec" make synth-unit UNIT=dlp_llrmem
```

The count of each module is read from `synth_stat.txt` of the run. Cells are the standard cells of the module with its fanout buffers and without the register files, and flip-flops are the `DFF` cells among them. The tree before the cuts holds the same logic as the single module of `make synth`, split into modules of its own (`dlp_llrmem_msg` held the two message stores). No optimization crosses the module ports, so its 308,532 cells with the register files are 1.4 % above the 304,350 that `make synth` counted for the unsplit module.

| Function | Module | Before | First step | Second step |
|---|---|---|---|---|
| Load port | `dlp_llrmem_load` | 64,000 (7,747) | 12,740 (67) | 12,766 (67) |
| Bank write and read selects, readout | `dlp_llrmem_app` | 68,246 (397) | 24,839 (400) | 24,839 (400) |
| Forwarding | `dlp_llrmem_fwd` | 32,067 (3,850) | 32,067 (3,850) | 23,534 (3,850) |
| Message store | `dlp_llrmem_msg`, then a RAM in `dlp_llrmem` | 34,143 (1) | 0 | 0 |
| Record queue and the record of the write phase | `dlp_llrmem_rec` | 104,115 (15,360) | 69,999 (15,364) | 35,865 (15,364) |
| Bank states and hand-over, V2C buffer | `dlp_llrmem` | 4,901 (965) | 4,901 (965) | 4,901 (965) |
| Total | | 307,472 (28,320) | 144,546 (20,646) | 101,905 (20,646) |
| Register files | | 180 `fakeregfile_128x64`, 546 `fakeregfile_64x64`, 334 `fakeregfile_32x46` | 420 `fakeregfile_128x64`, 66 `fakeregfile_64x64`, 334 `fakeregfile_32x46` | as the first step |
| Area of standard cells and of register files | | 37,541 um2 and 202,271 um2 | 21,301 um2 and 158,240 um2 | 17,504 um2 and 158,240 um2 |

Each entry gives the cells and, in parentheses, the flip-flops among them, which are the pipeline and state registers of the function. A flip-flop with an enable takes two more cells for its hold multiplexer. The V2C buffer is a RAM without logic of its own in all three trees. Before is tree d921f84, the first step is tree 3501e3a (beat writes under a lane mask, one message store, the record queue read again instead of a held record) and the second step is tree c4a447b (no enables on the stage 7 word and the last-record register, one-hot forward select). The synthesis step of the flow took 1 h 22 min, 1 h 6 min and 53 min on the shared machine, with peaks of 2.5, 3.0 and 3.0 GiB. Both steps meet the clock in their unit runs, with no endpoint below 150 ps. The worst slack from port to port, from `rrec_core_beat_i` to `rrec_core_beat_ready_o`, is +613.6 ps after the first step and +532.9 ps after the second, and from flop to flop +1,842.0 ps and +1,788.0 ps.

What remains serves the decode pipeline at one circulant per cycle. The record path keeps a 15,360-bit register and a three-way select, because a layer whose writes start as its record is finished needs that record again in the next cycle, when the accumulator has moved on and a register-file read issued then still returns the old word. Forwarding keeps the 3,840-bit stage 7 word and the select between stages 6 and 7 and the bank word, because the sequencer lets a read pass a pending write in that write's stages 5 and 6, which the efficiency figures rely on. The one-hot select still maps to four cells per bit in this run. Each APP bank keeps a 3,840-bit select between its load and the decode write, because both share the bank's one write port, and the load port keeps its 64-lane rotation and the lane-mask compares.

## Layout

`make pnr UNIT=<run>` takes one run of the plan of `make synth`, or one part of a unit above one run, through the whole ORFS flow on the ASAP7 platform: synthesis, floorplan, macro placement, placement, CTS, global and detailed routing, and the final report on parasitics extracted by OpenRCX. The run names and parameters are those of `plan.py` (`dlp_shift_WIDTH1` is the 1-bit shifter) and, for the parts, those of `pnr_runs.mk`, but nothing is black-boxed, so a run holds every unit below it. `make pnr` without `UNIT` lays out the runs of `PNR_UNITS` one after another and prints one summary of all of them. A run writes into `build/pnr/<run>/` in the ORFS layout, with the flow log, the output of `time -v` and the commit of the tree beside it. The target needs `FLOW_HOME` and is not part of CI.

```
make pnr UNIT=dlp_axi                                 # into build/pnr/dlp_axi
make pnr                                              # every run of PNR_UNITS, one at a time
make pnr UNIT=dlp_harq PNR_CORES=2 PNR_TIMEOUT=2h
make pnr UNIT=dlp_axi PNR_STOP=grt                    # up to global routing
```

The flow takes about 18 GB for 60,000 cells, and a run of about 30,000 cells routes in an hour, so a unit above 40,000 cells is laid out in parts where its modules allow it. `PNR_UNITS` holds the kept units without parts and every part. `dlp_jobq`, `dlp_sched`, `dlp_out` and `dlp_term` are laid out by their parts only. What is not laid out is listed with its reason under the results.

| Setting (layout block of `config.mk`) | Value |
|---|---|
| Core | 40 % utilization, aspect ratio 1, 2 um margin |
| Placement density | 0.60 |
| Macros | placed by the flow with a 2 um halo, their M4 power pins tied to the M5 stripes by the platform's macro grid |
| Timing repair | every failing endpoint after CTS and after global routing (`TNS_END_PERCENT` 100), no last-gasp pass |
| Hold repair margin | 15 ps (`HOLD_SLACK_MARGIN`) |
| Corners | WC (RVT SS, 0.63 V, 100 C) and BC (RVT FF, 0.77 V, 0 C), both seen by every repair |
| Threads and time limit | 4 (`PNR_CORES`) and 3 h (`PNR_TIMEOUT`) |
| Hooks | `pnr_cts.tcl` before CTS, `pnr_report.tcl` after the final report |

### Constraints

| Item (`pnr.sdc`) | Value |
|---|---|
| Clock `clk` on `clk_i` | 3,125 ps, ideal until CTS and propagated from then on |
| Clock uncertainty | 50 ps for setup, 20 ps for hold |
| Input delay, every input and `rst_ni` | 937.5 ps maximum (30 % of the period), 20 ps minimum, from the clock arrival at the reference flop |
| Output delay, every output | 937.5 ps maximum, -20 ps minimum, from the clock arrival at the reference flop |
| Reference flop | the flop of the unit whose clock pin comes first by name, macros excluded |
| Input driver and output load | `BUFx2_ASAP7_75t_R` and 4 fF |
| Reset `rst_ni` | false path until CTS, then timed, with recovery and removal checks at the flops |

The maximum port delays are those of `unit.sdc`. The minimum input delay is the earliest a neighbouring flop can change its output, and the minimum output delay makes the unit hold its outputs 20 ps past the edge for a neighbour that registers them without logic in between. Before CTS the placement repair buffers the reset net for slew but does not time it, because recovery and removal against an ideal clock mean little. `pnr_cts.tcl` removes the false path before CTS, so every timing step from CTS on includes these checks, and the summary counts the reset pins among the setup and hold endpoints.

Every port delay is given with `-reference_pin` on the clock pin of the reference flop. In the assembled instance the neighbouring units hang on the same clock tree as the unit, so their flops launch and capture at about the insertion delay of the unit's own sinks, and OpenSTA adds the propagated arrival at the reference pin to the port delay from CTS on. Before CTS the arrival is that of the ideal clock, so nothing changes there. Port delays taken from the ideal edge after CTS would start every input path and end every output path early by the whole insertion delay. The run of `dlp_harq` on tree 44197bc stopped in CTS for this reason. Its 20 ps input delay arrived about 200 ps before the clock at the register files and at the flops, and the hold repair reached its buffer limit. A clock latency on the ports or on a virtual clock would not serve, because the flow's propagated clock replaces a latency given without `-source`, and a source latency delays the capturing flops by the same amount.

A layout of `dlp_harq` on tree 444c2c6 was taken through CTS with the repair turned off (`SKIP_CTS_REPAIR_TIMING=1`) and timed at BC with placement parasitics, once with its own constraints and once with those of the reference flop:

| Failing hold endpoints at BC before repair | Ports from the ideal edge | Ports from the reference flop |
|---|---|---|
| Input port to register-file write data or write enable | 1,070, worst -246.3 ps | 628, worst -43.2 ps |
| Input port to a flop, at 568 data pins and 425 reset pins | 993, worst -201.2 ps | none |
| Flop to a register-file input | 7, worst -21.2 ps | 7, worst -21.2 ps |

The remaining failures are real. The register file needs 50 ps of hold, more than the 20 ps minimum input delay and the 20 ps uncertainty leave, and its clock pins arrive up to about 25 ps after the reference flop and after the read-pointer flop of the worst path. The hold repair at CTS buffers them.

### Summary

`pnr_report.tcl` runs in the flow's final step, after extraction, and writes into `reports/asap7/<module>/base/layout/` every setup and hold endpoint at both corners in the end format of `report_checks`, the five worst paths of setup at WC and hold at BC, and the die and core area, utilization, cells and macros by type. `layout.py` reads these reports, the router's violation report (checked against the router's last count in the route log), the antenna check after routing, `time.txt` and `tree.txt`, and prints one row per run in the columns of the place-and-route table of the top-level README. A run meets the target when it has no DRC or antenna violation and no failing endpoint in any of the four checks (setup and hold at WC and at BC), and the result is then met, otherwise not met. The make target is rebuilt from the flow command in `time.txt`, and the settings of the run that are not common to every layout (those of `pnr_runs.mk` or of the command line) follow its parameters in the first column. A run that stopped early (time limit, killed, or a failed step) is given as not finished with its reason and the last step it reached, and the script then exits with an error. The peak memory is the largest of `time.txt`, the step logs and the router's own figures, because a stopped router is not counted by `time -v`. For a run resumed from a later step the run time is the sum of its step times. A run whose flow finished fails when a report or one of its figures is missing or when a line cannot be read, and a run folder without a step log fails as well. The slack at the other two corners, the total negative slack and the worst paths are read from the reports in `layout/` themselves (`setup_BC.txt`, `hold_WC.txt`, `setup_WC_paths.txt` and `hold_BC_paths.txt`).

### Runs stopped after global routing

`PNR_STOP=grt` ends the flow after global routing, which needs far less memory than detailed routing. The repairs at CTS and after global routing are made as in a whole run. The stopped run passes `pnr_report.tcl` to the flow as its hook after global routing (`POST_GLOBAL_ROUTE_TCL`), so the endpoint, area and cell reports are written on the global route with the parasitics that the flow estimates from it. `layout.py` reads them as for a whole run. Such a run has no DRC or antenna figures, and its result is "stopped after global routing". Its slack is that of the estimate, which differs from the extracted slack after detailed routing as shown for `dlp_harq` under Results.

`dlp_axi` was taken through placement and CTS on tree 55ff4cc by `make pnr UNIT=dlp_axi PNR_STOP=grt PNR_TIMEOUT=2h dlp_axi_SETTINGS=CORE_UTILIZATION=22`. Its 9,496 ports need the larger core, and the setting is not yet in `pnr_runs.mk`. After CTS it had +43.3 ps of setup at WC and +15.0 ps of hold at BC with placement parasitics, after 3,109 hold buffers. Its global routing reached the 2 h limit in the 24th of 30 congestion iterations, with about 1,600 overflowing gcells left around the read-slot register files and the client beat buses, so the run has no figure after global routing.

### Sub-blocks and reduced sizes

The units above one run are laid out in parts of fewer than 40,000 cells. `PNR_PARTS` in `pnr_runs.mk` names these runs and gives each its module (`<run>_MODULE`) and parameters (`<run>_PARAMS`). A sub-module is laid out with the parameters that its parent passes it in the 384-lane instance, and a run at a reduced lane count is named after it. The parts use the same `config.mk`, `pnr.sdc` and hooks as the units, and `make pnr` without `UNIT` lays them out after the units.

```
make pnr UNIT=dlp_enc_parity                          # the parity stage with its 1-bit shifter
make pnr UNIT=dlp_cnu_LANES32                         # dlp_cnu at 32 lanes
```

The cells are those of the synthesis step of each run's own layout flow, on tree 839d9de (f9e6a61 for the record module at 96 lanes). They are standard cells, with the register files counted apart.

| Run | Module and parameters | Part of | Cells | Register files |
|---|---|---|---|---|
| `dlp_llrmem_load` | `dlp_llrmem_load`, `LANES` 384 | `dlp_llrmem`, load port | 12,754 | none |
| `dlp_llrmem_app` | `dlp_llrmem_app`, `LANES` 384 | `dlp_llrmem`, the three APP banks with their write and read selects and the readout | 24,868 | 180 `fakeregfile_128x64` |
| `dlp_llrmem_fwd` | `dlp_llrmem_fwd`, `LANES` 384 | `dlp_llrmem`, forwarding | 23,534 | none |
| `dlp_llrmem_rec_LANES96` | `dlp_llrmem_rec`, `LANES` 96, `SLOTS` 8 | `dlp_llrmem`, record queue and the record of the write phase, at a quarter of its lanes | 33,298 | 84 `fakeregfile_32x46` |
| `dlp_enc_intake` | `dlp_enc_intake` | `dlp_enc`, one of the two intakes | 17,841 | none |
| `dlp_enc_parity` | `dlp_enc_parity` | `dlp_enc`, parity with its 1-bit `dlp_shift` | 32,879 | none |
| `dlp_enc_cwbuf` | `dlp_enc_cwbuf` | `dlp_enc`, codeword buffers | 8,690 | 18 `fakeregfile_128x64` |
| `dlp_enc_copy` | `dlp_enc_copy` | `dlp_enc`, copy | 14,973 | none |
| `dlp_enc_rm` | `dlp_enc_rm` | `dlp_enc`, rate matching and circular buffers | 15,420 | 16 `fakeregfile_128x64` |
| `dlp_enc_wr` | `dlp_enc_wr`, `BEAT_DEPTH` 16 | `dlp_enc`, one of the two writers | 21,183 | 13 `fakeregfile_32x46` |
| `dlp_rrec_ctx` | `dlp_rrec_ctx`, `QM_MAX` 8, `ROWS_W` 9 | `dlp_rrec`, context of one priority | 6,546 | none |
| `dlp_rrec_fetch` | `dlp_rrec_fetch` | `dlp_rrec`, fetch of one priority | 18,107 | none |
| `dlp_rrec_seg` | `dlp_rrec_seg`, `QM_MAX` 8 | `dlp_rrec`, segmentation | 8,094 | none |
| `dlp_rrec_fin` | `dlp_rrec_fin`, `ROWS_W` 9, `OUT_DEPTH` 4 | `dlp_rrec`, finish | 15,866 | none |
| `dlp_cnu_LANES32` | `dlp_cnu`, `LANES` 32 | `dlp_cnu`, the array of lanes with its broadcast logic, at 32 of 384 lanes | 27,322 | none |
| `dlp_shift_WIDTH10_LANES64` | `dlp_shift`, `LANES` 64, `WIDTH` 10, `SEGMENTS_MAX` 8 | `dlp_shift_SEGMENTS_MAX8` at 64 of 384 lanes | 22,113 in `make synth-unit` on tree 456e6d1 | none |

The reduced lane counts are lifting sizes, so each is a configuration that the RTL supports. The ten-bit shifter runs at 64 lanes, the size of the reduced build of the core's unit bench, because at 128 lanes it maps to 40,056 cells. `dlp_cnu` grows by 849 cells a lane and would stay below 40,000 cells up to 46 lanes. It runs at 32, for which the layout flow needs an estimated 11 GB. The record module maps to 133,138 cells and 334 `fakeregfile_32x46` at 384 lanes in a run of its own, almost eight cells of logic beside the flop for each of the 15,360 bits of its record select and register, against the 35,865 cells of the same module in the function table above. The cause of the difference was not looked into.

These parts have no run:

| Part | Cells | Reason |
|---|---|---|
| `dlp_rrec_acc` | 54,244 and 64 `fakeregfile_128x64` | above one run, and no parameter reduces it. Its datapath has the 64 lanes of the front end (`FE_LANES` in `dlp_pkg`), and `ROWS` only sets the depth of its banks and its row flags |
| Bank states, message store and V2C buffer of `dlp_llrmem` | 4,901 in the function table, 240 `fakeregfile_128x64` and 66 `fakeregfile_64x64` | logic of `dlp_llrmem` itself, and register files without logic of their own beside the tile select of the wrapper |
| Job and code-block control of `dlp_enc` | 5,393 in the table of the encoder stages | logic of `dlp_enc`, `dlp_enc_code` and `dlp_enc_rate` themselves |
| Logic of `dlp_rrec` around its sub-modules | not measured | logic of `dlp_rrec` itself. `dlp_rrec_ctb` is a unit run of its own |

Some parts have more ports than a 40 % core has pin positions on its edge, about ten per micrometre with the pin layers of the platform. Their runs get a larger core in `pnr_runs.mk`: 20 % for `dlp_llrmem_load` and `dlp_cnu_LANES32`, 25 % for `dlp_llrmem_rec_LANES96` and 4 % for `dlp_llrmem_fwd`, whose 11,541 ports face 23,534 cells. The first run of `dlp_llrmem_load` at 40 % stopped in pin placement with 3,288 pins for 2,380 positions.

The parts were laid out one at a time, smallest first, with `PNR_CORES=2 PNR_TIMEOUT=2h`, beside three other layout and timing flows on the shared machine. The synthesis step of every run except `dlp_rrec_seg` ran before its layout in the same build folder, for under three minutes each, and is not in its run time.

| Run | Tree | Cells | Setup at WC, WNS and TNS | Hold at BC, WNS and TNS | Failing endpoints | DRC and antenna violations | Die and core | Utilization | Macros | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_rrec_ctx` | 839d9de | 9,030 | +973.0 ps, 0 | +14.0 ps, 0 | none of 3,533 | 0 and 0 | 2,738 um2 and 2,320 um2 | 48.5 % | none | 38 min | 2.9 GiB |
| `dlp_rrec_seg` | 750fbf2 | 11,149 | +175.8 ps, 0 | +10.6 ps, 0 | none of 2,710 | 0 and 0 | 3,224 um2 and 2,761 um2 | 49.5 % | none | 57 min | 3.6 GiB |
| `dlp_llrmem_load`, 20 % core | fadf265 | 14,756 | +11.7 ps, 0 | +17.4 ps, 0 | none of 2,210 | 0 and 0 | 6,604 um2 and 5,938 um2 | 23.3 % | none | 1 h 8 min | 5.7 GiB |
| `dlp_enc_copy` | 3cb14c4 | 15,237 | +1,081.2 ps, 0 | +14.9 ps, 0 | none of 1,830 | 0 and 0 | 4,813 um2 and 4,248 um2 | 41.9 % | none | 1 h 8 min | 4.7 GiB |
| `dlp_enc_cwbuf` | 750fbf2 | 12,024 after placement | not reached | not reached | not reached | not reached | 15,325 um2 core | 41.2 % after placement | 18 `fakeregfile_128x64` | 15 min, stopped in CTS | 0.6 GiB |
| `dlp_enc_cwbuf`, 4 cores and 3 h | e4ae7bb | 13,975 | +200.9 ps, 0 | +11.9 ps, 0 | none of 3,419 | 0 and 0 | 17,370 um2 and 16,275 um2 | 41.8 % | 18 `fakeregfile_128x64` | 58 min | 8.5 GiB |
| `dlp_enc_intake`, 4 cores and 3 h | 2144b43 | 18,318 | +812.1 ps, 0 | +16.4 ps, 0 | none of 2,815 | 0 and 0 | 6,396 um2 and 5,736 um2 | 42.1 % | none | 1 h 16 min | 6.5 GiB |
| `dlp_enc_rm`, 4 cores and 3 h | 2144b43 | 19,686 | +142.7 ps, 0 | +7.3 ps, 0 | none of 2,904 | 0 and 0 | 16,931 um2 and 15,858 um2 | 42.5 % | 16 `fakeregfile_128x64` | 1 h 9 min | 8.7 GiB |
| `dlp_enc_wr`, `BEAT_DEPTH` 16, 4 cores and 3 h | 2144b43 | 21,405 | +1,347.0 ps, 0 | +10.0 ps, 0 | none of 4,587 | 0 and 0 | 11,291 um2 and 10,427 um2 | 41.4 % | 13 `fakeregfile_32x46` | 1 h 6 min | 8.7 GiB |
| `dlp_cnu_LANES32`, 20 % core, 4 cores and 3 h | eccd95d | 33,319 | +3.5 ps, 0 | +17.8 ps, 0 | none of 3,900 | 0 and 0 | 18,414 um2 and 17,304 um2 | 23.5 % | none | 1 h 7 min | 13.2 GiB |
| `dlp_enc_parity`, 4 cores and 3 h | 090113f | 31,454 | +1,348.1 ps, 0 | +20.3 ps, 0 | none of 2,952 | 0 and 0 | core 9,416 um2 | 40.4 % | none | 1 h 24 min | 10.7 GiB |

At the other corners `dlp_rrec_ctx` had +1,097.9 ps for setup at BC and +27.9 ps for hold at WC, `dlp_rrec_seg` +733.8 ps and +32.1 ps, `dlp_llrmem_load` +641.5 ps and +43.6 ps, and `dlp_enc_copy` +1,675.2 ps and +48.2 ps. The worst setup endpoints at WC are outputs, `harq_rd_start_o` in the context, `in_ready_o` in the segmentation, whose next endpoints have more than +380 ps, and the bits of the lane mask `load_wr_mask_o` in the load port, between +11.7 ps and +18.0 ps for the worst five.

The intake, the rate-matching stage and the writer were laid out one after the other on tree 2144b43 beside the other layouts and builds of the shared machine. At the other corners the intake had +1,021.8 ps for setup at BC and +34.9 ps for hold at WC, the rate-matching stage +689.1 ps and +40.3 ps, and the writer +1,751.6 ps and +43.0 ps. The worst setup endpoints at WC are outputs in both, `done_blk_o` in the intake and `slot_done_o` in the rate-matching stage, whose next endpoints (`pos_q`) have +349.3 ps. The read tag that the intake issues with each burst was added after tree 2144b43 and is not in its layout. The rate-matching stage and the writer have not changed since that tree.

The first run of `dlp_enc_cwbuf` stopped in the hold repair at CTS. It found 1,226 endpoints failing hold at BC, the worst at -93.8 ps on a write-data pin of a register file, inserted 2,414 hold buffers and then stopped at the resizer's limit on inserted buffers (RSZ-0060) with -76.7 ps left. The write data of its register files comes from the unit's inputs through one select and no flop, so the hold check there depends on the minimum input delay and on how late the register-file clock pins arrive. `dlp_llrmem_app` and `dlp_llrmem_rec_LANES96` also write data from their inputs into register files without a flop.

That run was repeated up to CTS on tree 2144b43, which has the same RTL and flow settings, without the repair (`SKIP_CTS_REPAIR_TIMING=1`), and timed at BC with the placement parasitics. The port delays already count from the reference flop (`copy_data_buffer_q[0]`, clock at 143.7 ps), so the worst path starts at `fill_wr_data_i[581]` at 163.7 ps and reaches `wdata_in[5]` of a register file of buffer 2 at 226.5 ps through the input buffer, an AND3 and an OA31. The clock of that register file arrives at 250.3 ps, and its 50 ps hold time and the 20 ps uncertainty need the data held until 320.3 ps. The flow builds one clock tree for the 36 clock pins of the register files and one for the flops, and balances the two by its own estimate. The register-file tree ends in long wires into clock pins of 25 fF each, and at BC these pins saw the edge between 169 ps and 250 ps, up to 108 ps after the flops. The skew lies inside the unit, so the port delays of `pnr.sdc` were left as they are.

A register stage on the rising edge between the ports and the register files (tree c3d3c01) moved the failures onto its own flops. Timed the same way, 1,041 endpoints failed hold at BC, the worst at -92.8 ps and the total at -38.0 ns, with the flops at 190 ps and the register-file clocks up to 305 ps. The repair at CTS inserted 3,096 hold buffers and stopped at RSZ-0060 again, with -70.6 ps left. Other CTS options (macro clustering size and diameter, buffer distance, static H-tree levels, level balancing and the delay-buffer derate) were tried on the same placement and left between 99 ps and 300 ps of skew, so `config.mk` keeps the flow's defaults. The stage therefore captures the writes on the falling edge (tree e4ae7bb). The write data then changes half a cycle away from the edge that the register files sample, and each write lands on the same rising edge as without the stage, so the encoder runs cycle for cycle as before.

The run on tree e4ae7bb met every check. It ran with the default cores and time limit beside one other layout chain. The repair at CTS found 21 hold endpoints, led by read addresses launched on the rising edge, and inserted 33 hold buffers, and the repair after global routing fixed one endpoint with 2 buffers. The router's passes ended with 5,097, 686, 470, 12, 1, 1 and 0 violations, and detailed routing took 40 min of the run. At the other corners the run had +345.9 ps for setup at BC and +50.0 ps for hold at WC. The worst setup endpoints at WC are the data flops of the stage (`fill_wr_data_q`, from +200.9 ps), whose inputs have half a cycle less the 937.5 ps input delay. The worst hold endpoint at BC is the read enable of a register file of buffer 0, at +11.9 ps, and every write pin has more than +1,540 ps. After extraction the register-file clocks arrived between 111 ps and 170 ps at BC and the rising-edge flops at about 131 ps. The stage adds 1,182 flops, and synthesis gave 11,340 standard cells against 8,690 without it.

`dlp_cnu_LANES32` met every check on tree eccd95d, on its 20 % core with the default cores and time limit. Its worst setup endpoints at WC are the outputs `rd_v2c_s3_o`, from +3.5 ps. These paths run from the input `rd_pos_s3_i` through the broadcast logic and the combinational V2C result of a lane to the output, so the two port delays leave them 1,250 ps. On the global route they were estimated at -54.7 ps, with 170 endpoints and -4.2 ns TNS left after the repair, and they met only after extraction. The repair at CTS found 11 hold endpoints and inserted 15 hold buffers, and the 27,322 cells of synthesis grew to 33,319. The router's passes ended with 7,061, 751, 430, 8, 1, 1 and 0 violations in 30 min. At the other corners the run had +590.0 ps for setup at BC and +56.5 ps for hold at WC. Its peak memory of 13.2 GiB is above the 11 GB estimated for it.

### Parts of the units changed by packed decode

After packed decode `dlp_jobq` (97,948 cells), `dlp_out` with its shifter (57,201), `dlp_axi` (54,566) and `dlp_sched` (43,080) are above the split limit of 40,000 cells (see Units changed by packed decode), and `dlp_term` (38,882) did not finish its layout. The cells of their sub-modules come from unit runs in which the sub-modules keep their hierarchy, as for the encoder stages, on tree d439f73, whose RTL and flow files are those of 5addd6a:

```
DLP_KEEP_UNITS="dlp_jobq dlp_jobq_ring dlp_jobq_check dlp_jobq_disp dlp_jobq_setup dlp_jobq_abort dlp_jobq_log" make synth-unit UNIT=dlp_jobq
DLP_KEEP_UNITS="dlp_sched dlp_sched_fetch dlp_sched_seg" make synth-unit UNIT=dlp_sched
DLP_KEEP_UNITS="dlp_out dlp_out_place dlp_out_crc dlp_out_queue dlp_shift" make synth-unit UNIT=dlp_out
DLP_KEEP_UNITS="dlp_axi dlp_axi_rd dlp_axi_wr dlp_axi_resp" make synth-unit UNIT=dlp_axi
```

Each module is counted without the kept modules below it, and a register file counts as one cell. Where `dlp_jobq` has two figures, the first is that of the normal ring and the second that of the high ring.

| Unit | Module | Cells |
|---|---|---|
| `dlp_jobq` | `dlp_jobq` | 3,435 |
| | `dlp_jobq_ring` | 29,659 with 12 `fakeregfile_32x46`, and 31,469 |
| | `dlp_jobq_disp` | 6,381 and 6,388 |
| | `dlp_jobq_setup` | 10,639 and 10,426 |
| | `dlp_jobq_abort` | 7,747 and 2,275 |
| | `dlp_jobq_check` | 3,216 and 3,128 |
| | `dlp_jobq_log` | 3,165 |
| | Total | 117,928 |
| `dlp_sched` | `dlp_sched` | 13,790 |
| | `dlp_sched_fetch`, one per context | 13,869 and 14,223 |
| | `dlp_sched_seg`, one per context | 801 and 801 |
| | Total | 43,484 |
| `dlp_out` | `dlp_out` | 808 |
| | `dlp_out_place` | 18,471 |
| | `dlp_shift`, 1 bit | 16,167 |
| | `dlp_out_crc` | 11,510 |
| | `dlp_out_queue` | 10,090 with 26 `fakeregfile_32x46` |
| | Total | 57,046 |
| `dlp_axi` | `dlp_axi` | 0 |
| | `dlp_axi_rd` | 43,415 with 19 `fakeregfile_128x64` |
| | `dlp_axi_wr` | 8,986 |
| | `dlp_axi_resp` | 2,310 |
| | Total | 54,711 |

The totals of `dlp_sched`, `dlp_out` and `dlp_axi` lie within 1 % of their unit runs. `dlp_jobq` with its sub-modules kept has 20.4 % more cells than its unit run, and its descriptor RAM takes 12 register files against 10. The cause was not looked into. A ring with its sub-modules holds 57,642 cells (normal) or 53,686 (high), and the job table, fetch and record logic of `dlp_jobq_ring` itself has no sub-module to split along. `dlp_axi_rd` is above the split limit as well, and its only sub-modules are its two arbiters.

The parts below are planned in `PNR_PARTS` and have not been laid out. Each takes the parameters that its parent passes it in the 384-lane instance, which in the job queue are those of the normal ring. The cells are those of `make synth-unit UNIT=<module> UNIT_PARAMS="<parameters>"` on tree d439f73, with the register files counted apart. Ports are counted in bits, clock and reset included. A 40 % core sized on the synthesized area offers these parts between about 650 and 4,070 pin positions, so none needs a larger core. The largest share is that of `dlp_out_queue`, whose 2,262 ports take 61 % of about 3,720 positions.

| Run | Module and parameters | Part of | Cells | Register files | Ports | RTL changed by packed decode |
|---|---|---|---|---|---|---|
| `dlp_sched_seg` | `dlp_sched_seg` | `dlp_sched`, segment state of one context | 791 | none | 123 | new module |
| `dlp_jobq_check` | `dlp_jobq_check`, `JOB_W` 5, `DELAY` 29 | `dlp_jobq`, field check of the normal ring | 3,224 | none | 527 | new module |
| `dlp_jobq_log` | `dlp_jobq_log`, `SOURCES` 12 | `dlp_jobq`, error-event mailboxes | 3,249 | none | 692 | no |
| `dlp_jobq_abort` | `dlp_jobq_abort`, `POS_W` 16, `JOBS` 32 | `dlp_jobq`, abort search of the normal ring | 8,189 | none | 388 | yes |
| `dlp_out_queue` | `dlp_out_queue` | `dlp_out`, bursts, code-block records and ring queues | 9,832 | 26 `fakeregfile_32x46` | 2,262 | yes |
| `dlp_out_crc` | `dlp_out_crc` | `dlp_out`, code-block and transport-block CRC | 11,504 | none | 976 | no |
| `dlp_sched_fetch` | `dlp_sched_fetch` | `dlp_sched`, schedule fetch of one context | 14,188 | none | 59 | no |
| `dlp_jobq_disp` | `dlp_jobq_disp`, `RING_HI` 0 | `dlp_jobq`, dispatcher of the normal ring with its `dlp_jobq_setup` | 15,421 | none | 1,650 | yes |
| `dlp_term_LANES192` | `dlp_term`, `LANES` 192 | `dlp_term` at half its lanes | 19,463 | none | 626 | yes |
| `dlp_out_place` | `dlp_out_place`, `LANES` 384 | `dlp_out`, readout, inverse rotation and placement, with the 1-bit `dlp_shift` | 34,669 (18,471 and 16,198) | none | 1,398 | yes |

Every one of these unit runs met the clock except that of `dlp_jobq_abort`, whose outputs `drop_valid_o` and `drop_tag_o` miss it by up to 61.0 ps at 9 endpoints. The path runs from `head_i` through the search for the oldest claimable job from the head of the table, and the two port delays of `unit.sdc` leave it 1,250 ps. In the ring `head_i` is taken from the done position (`done_pos_q`), and the drop is an event for `dlp_jobq_log`. In the kept run of `dlp_jobq` the paths from `done_pos_q` into the mailboxes of the log have at least +947.0 ps. The layout of the part is therefore expected to fail setup at WC at these two outputs under `pnr.sdc`, and its other endpoints are checked as usual.

`dlp_term` has no sub-modules. Its cells grow with its lanes, because each lane holds a segment index and a used flag per context and every segment mask compares all lanes. At 192 lanes, a lifting size, it maps to 19,463 cells, half of the 38,882 at 384.

### Parts cut at their sub-modules

The logic of `dlp_jobq_ring` and of `dlp_jobq` itself has no sub-module of its own to split along, so their runs cut out the sub-modules that are laid out on their own. `<run>_SETTINGS` names these in `DLP_CUT_UNITS`. `config.mk` hands them to the front end as black boxes, and `keep.tcl` removes their instances with `expose -evert`, so that every pin of a removed instance becomes a port of the part, named after the instance and the pin (`u_disp_task_o`, `g_ring_0_u_ring_rec_req_o`). The clock and reset pins of the removed instances are dropped. `pnr.sdc` constrains the new ports like any other, so a path through a cut sub-module becomes two paths, each with 937.5 ps outside the part. A connection from a port of the module straight to a removed instance, or from one removed instance to another, becomes a feedthrough from an input to an output of the part, which synthesis buffers.

A feedthrough is a wire of the parent and no logic of the part, but under `pnr.sdc` it must delay its bit by at least 20 ps at BC, and by 35 ps with the repair margin. When `DLP_DROP_FEEDTHROUGHS` is 1, `keep.tcl` therefore splits the ports of the part into single bits, drops every output bit that an input bit drives without a gate, and drops the input bit as well when nothing else reads it. Outputs driven by a constant stay. The ports of such a part keep their bit index in their name (`jobq_axi_wr_beat_o[261]`). `dlp_jobq_logic` drops its feedthroughs, and `dlp_jobq_ring` keeps them. On tree 40e8b28 the logic of `dlp_jobq` maps to 8,559 cells on 1,025 um2 with its feedthroughs and to 5,329 cells on 789 um2 without them, and of its 7,883 port bits 3,229 outputs and 2,647 inputs are dropped.

```
DLP_CUT_UNITS="dlp_jobq_check dlp_jobq_disp dlp_jobq_abort" make synth-unit UNIT=dlp_jobq_ring UNIT_PARAMS="RING_HI 0 JOBS 32 FETCH_BURSTS 2"
DLP_CUT_UNITS="dlp_jobq_ring dlp_jobq_log" DLP_DROP_FEEDTHROUGHS=1 make synth-unit UNIT=dlp_jobq UNIT_BUILD=build/synth-unit/dlp_jobq_logic
make pnr UNIT=dlp_jobq_ring PNR_CORES=4
```

The figures below are those of the unit runs, on tree 3b5d3d2 for the ring, whose RTL is that of eb69a5a, and on tree 40e8b28 for the logic of `dlp_jobq`. Ports are counted in bits, clock and reset included.

| Run | Module and parameters | Cut out | Cells | Register files | Flip-flops | Ports | Core | Worst slack of the unit run |
|---|---|---|---|---|---|---|---|---|
| `dlp_jobq_ring` | `dlp_jobq_ring`, `RING_HI` 0, `JOBS` 32, `FETCH_BURSTS` 2 | `dlp_jobq_check`, `dlp_jobq_disp`, `dlp_jobq_abort` | 31,596 | 12 `fakeregfile_32x46` | 3,532 | 4,734 | 25 % | +142.1 ps from port to port, +1,767.0 ps from flop to flop |
| `dlp_jobq_logic` | `dlp_jobq` | both rings and `dlp_jobq_log`, and the feedthroughs between them and the ports | 5,329 | none | 1,180 | 2,007 | 15 % | +1,021.0 ps from port to port, +2,738.0 ps from flop to flop |

The worst path of the ring runs from the cut output `u_check_verdict_job_o` of the field check to the log output `log_desc_o`. Both ends are ports of the part, so the path gets the 1,250 ps that the two port budgets leave, whatever lies on either side in the assembled ring. Both parts have more ports than a 40 % core offers pin positions, hence the larger cores.

The first layout of `dlp_jobq_logic`, on tree 3b5d3d2 with its feedthroughs kept and a 1.5 % core, stopped in the hold repair at CTS. The repair found 1,979 endpoints failing hold at BC with its 15 ps margin, the worst at -90.5 ps and the total at -21.9 ns, inserted 2,153 hold buffers and reached the resizer's limit (RSZ-0060) with -66.8 ps left at `jobq_axi_wr_beat_o[261]`. That run was taken through CTS again without the repair and timed at BC with the placement parasitics. Of the 1,339 endpoints below zero, 836 were feedthroughs, none worse than -14.0 ps, 497 were outputs driven by a flop, down to -90.5 ps, and 6 were flops fed by other flops, down to -62.2 ps. The feedthroughs' 7,883 ports had spread the clock tree over the 221 um core with an average sink wire of 307 um, and the reference flop (`fetch_cmd_addr_q[0]`) was among its latest sinks. Its clock arrived at 357 ps, and that of the flop driving `jobq_axi_wr_beat_o[261]` at 240 ps, so the output changed 90 ps before the hold check allowed. Each such output needed hold buffers of its own, on top of those of the feedthroughs, which exhausted the repair. The RTL of `dlp_jobq` changed after tree 3b5d3d2 with the job-record command of each ring (9e71bef), which doubles the record registers, and `dlp_jobq_ring` did not change.

The second layout of `dlp_jobq_logic` ran on tree 40e8b28, with the feedthroughs dropped and a 15 % core of 72 um a side, and met every check.

| Run | Tree | Cells | Setup at WC, WNS and TNS | Hold at BC, WNS and TNS | Failing endpoints | DRC and antenna violations | Die and core | Utilization | Macros | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_jobq_logic`, feedthroughs dropped, 15 % core | 40e8b28 | 7,509 | +879.6 ps, 0 | +15.6 ps, 0 | none of 1,893 | 0 and 0 | 5,859 um2 and 5,244 um2 | 19.0 % | none | 32 min | 4.4 GiB |

Its clock tree reached the 1,240 sinks with an average sink wire of 113 um. The repair at CTS found 390 endpoints below the margin, the worst at -5.7 ps, and inserted 414 hold buffers up to +15.0 ps, and the repair after global routing found none. The router's passes ended with 1,103, 52, 24 and 0 violations. At the other corners the run had +1,052.1 ps for setup at BC and +36.3 ps for hold at WC. The worst setup endpoints at WC are bits of the write-error entry into the log (`u_log_event_i[584]` first), on paths from `axi_jobq_wr_err_client_i` that the two port budgets leave 1,250 ps. The worst hold endpoint at BC is the fetch command register `fetch_cmd_addr_q[46]`, loaded from the cut output `g_ring_1_u_ring_fetch_addr_o[14]`, at +15.6 ps, with the clock at 86.1 ps at the reference flop and at 88.5 ps at the captured flop. The 5,329 cells of synthesis grew by the hold buffers and by the port and placement buffers of the flow.

`dlp_jobq_ring` ran on tree 3b5d3d2 with four threads to the end of global routing. Its repair at CTS found 595 endpoints failing hold, the worst at -25.3 ps on the write data of a register file, and inserted 1,122 hold buffers up to a worst of +15.0 ps. One setup endpoint (`rd_err_tag_o[6]`) was repaired by resizing. After CTS the standard cells and register files took 5,398 um2 at 27 % of the core, and global routing gave 433,747 um of wire. That run was stopped in detailed routing, after passes with 9,896, 1,246 and 1,060 violations, when the machine was needed for other runs. Detailed routing and the final reports were then run again from its global route on tree 1d1877b, whose ring RTL and flow settings are those of 3b5d3d2 (`dlp_ram_1r1w` differs only in the type of a function argument that picks the tiling), and met every check. The router's passes ended with 9,896, 1,246, 1,060, 56, 1, 1 and 0 violations at a peak of 14.7 GiB, in 1 h 30 min.

| Run | Tree | Cells | Setup at WC, WNS and TNS | Hold at BC, WNS and TNS | Failing endpoints | DRC and antenna violations | Die and core | Utilization | Macros | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_jobq_ring`, normal ring, 25 % core | 3b5d3d2 to global routing, 1d1877b after | 35,150 | +10.8 ps, 0 | +1.5 ps, 0 | none of 10,556 | 0 and 0 | 21,480 um2 and 20,277 um2 | 26.7 % | 12 `fakeregfile_32x46` | 2 h 37 min of flow steps | 14.7 GiB |

At the other corners the ring had +615.0 ps for setup at BC and +24.6 ps for hold at WC. The worst setup endpoint at WC is `log_desc_o[12]`, on the port-to-port path from `u_check_verdict_job_o[1]` that the two port budgets leave 1,250 ps, and the worst hold endpoint at BC is the write data of a descriptor register file (`wdata_in[37]`).

The ring RTL that compares the budget clock of the B handshake has one register more, and it synthesizes to 31,645 cells against 31,608 for tree 1d1877b. On the same flow it ended global routing with congestion in three runs: on the 25 % core at the default placement density of 0.6 (3,331 overflowing gcells, 3,136 of them horizontal on M6) and at 0.45 (3,527), and on a 20 % core (1,329). The overflow lay within 10 um of the left edge of the core, among the nets of the ring's ports. The RTL of tree 1d1877b, taken to global routing on the same flow and core (`PNR_STOP=grt`), routed without overflow. The ring therefore runs with `syn/pnr_fastroute_ring.tcl`, which holds back 0.20 of each routing layer for detailed routing instead of the platform's 0.25, after the global router had suggested 0.22 (GRT-0704). On tree 09ef49e its global route had no overflow, and the layout met every check.

| Run | Tree | Cells | Setup at WC, WNS and TNS | Hold at BC, WNS and TNS | Failing endpoints | DRC and antenna violations | Die and core | Utilization | Macros | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_jobq_ring`, normal ring, 25 % core, layer adjustment 0.20 | 09ef49e | 36,424 | +29.0 ps, 0 | +8.7 ps, 0 | none of 10,558 | 0 and 0 | 21,505 um2 and 20,285 um2 | 27.1 % | 12 `fakeregfile_32x46` | 59 min | 14.5 GiB |

At the other corners the ring had +605.8 ps for setup at BC and +32.0 ps for hold at WC. The worst setup endpoint at WC is `rd_err_tag_o[7]`, on the port-to-port path from `rd_err_slot_i[0]` through the search of the job table that the two port budgets leave 1,250 ps, and the worst hold endpoint at BC is the feedthrough from `regs_oms_offset_i[2]` to the cut dispatcher's `u_disp_regs_oms_offset_i[2]`. The repair at CTS inserted 2,574 hold buffers and the repair after global routing 42. The router's passes ended with 10,461, 1,471, 936, 13, 1 and 0 violations at a peak of 14.5 GiB, in 38 min.

### Results

| Run | Tree | Cells | Setup at WC, WNS and TNS | Hold at BC, WNS and TNS | Failing endpoints | DRC and antenna violations | Die and core | Utilization | Macros | Run time | Peak memory |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `dlp_regs` | 44a88a5 | 7,993 | +570.6 ps, 0 | +17.1 ps, 0 | none of 1,418 | 0 and 0 | 2,753 um2 and 2,325 um2 | 44.5 % | none | 1 h 38 min | 3.5 GiB |
| `dlp_cnu_lane` | 897beba | 1,130 | +252.1 ps, 0 | +0.2 ps, 0 | none of 120 | 0 and 0 | 416 um2 and 264 um2 | 49.8 % | none | 24 min | 1.6 GiB |
| `dlp_regs` | e4a0c40 | 7,307 | +511.3 ps, 0 | +1.5 ps, 0 | none of 1,418 | 0 and 0 | 2,753 um2 and 2,325 um2 | 42.3 % | none | 1 h 36 min | 3.2 GiB |
| `dlp_term` | f853a27 | 11,025 | +958.6 ps, 0 | +2.3 ps, 0 | none of 2,329 | 0 and 0 | 3,926 um2 and 3,417 um2 | 44.2 % | none | 51 min | 4.4 GiB |
| `dlp_cnu_lane` | e4a0c40 | 1,053 | +251.9 ps, 0 | +15.4 ps, 0 | none of 120 | 0 and 0 | 416 um2 and 264 um2 | 47.7 % | none | 34 min | 1.4 GiB |
| `dlp_harq` | f853a27 | 17,811 | +834.7 ps, 0 | -8.3 ps, -12.2 ps | 6 of 5,810 | 0 and 0 | 11,563 um2 and 10,671 um2 | 44.5 % | 24 `fakeregfile_32x46` | 2 h 48 min | 6.7 GiB |
| `dlp_harq` | e485ae2 | 18,566 | +831.5 ps, 0 | +11.8 ps, 0 | none of 5,810 | 0 and 0 | 11,563 um2 and 10,671 um2 | 45.1 % | 24 `fakeregfile_32x46` | 2 h 27 min | 7.7 GiB |
| `dlp_shift_WIDTH1` | f58c136 | 15,623 | +1,040.8 ps, 0 | +17.9 ps, 0 | none of 1,564 | 0 and 0 | 8,297 um2 and 7,540 um2 | 25.7 % | none | 2 h 49 min | 6.8 GiB |

The runs on tree e4a0c40 and later take their port delays from the reference flop, and the earlier ones from the ideal clock edge. The hold repair margin was added after the first run of `dlp_harq`, and only the runs on trees e485ae2 and f58c136 had it. Setup at BC and hold at WC were positive in every finished run of the table, at least +757.9 ps and +3.1 ps (both in the lane on tree 897beba). The 1-bit shifter on tree f58c136 ran on the 25 % core of `pnr_runs.mk`, and at the other corners it had +1,594.6 ps for setup at BC and +53.9 ps for hold at WC. Its worst setup endpoints at WC are the data flops of its second stage (`up_data_s2`). Its first run on tree 4e76e41, on a 40 % core, passed CTS and global routing without a setup or hold violation, with 16,374 instances at 40.7 % of a 4,718 um2 core, and its detailed routing ran past the 3 h limit with 1,539 violations after the router's third pass and 1,198 at 30 % of its fourth. Its peak memory is that of the router, from its own log, because the router was stopped before `time -v` could count it. On the 25 % core the router's passes ended with 7,700, 1,532, 1,299, 33 and 0 violations.

The `dlp_regs` layout was started by hand on tree 44a88a5, with the flow command that `make pnr UNIT=dlp_regs` issues, before the target and its hooks existed. Its constraints timed the reset from the start rather than from CTS, which is stricter before CTS and the same after it. `pnr_report.tcl` was then run on its final database and parasitics and `layout.py` on its reports, and their figures agree with the flow's own final metrics. At the other corners its worst slack was +1,430.6 ps for setup at BC and +62.1 ps for hold at WC. The 213 reset pins are timed with recovery and removal checks, and the worst setup endpoints are the data bits of the error log. The 7,189 cells of synthesis grew by the 693 hold buffers that the repair at CTS inserted for 1,133 endpoints. Detailed routing took 1 h 15 min of the run, on a machine shared with other builds. On tree e4a0c40 no repair found a hold violation, so the unit kept 7,307 cells, and its worst hold endpoint at BC is the removal check of `rst_ni` at the flop `ring_prod_q[3]`, at +1.5 ps. The reference flop sees 66.6 ps of insertion delay there and the checked flop 72.0 ps. That run had +1,408.0 ps for setup at BC and +3.9 ps for hold at WC. Its tree file reads "with local changes", which were edits of this file only.

The check-node lane was laid out by `make pnr UNIT=dlp_cnu_lane` as it stands. Its worst setup endpoints at WC are the bits of the `rd_v2c_s3_o` output, and its worst hold endpoint at BC has +0.2 ps after the 77 hold buffers inserted at CTS. At the other corners its worst slack was +757.9 ps for setup at BC and +3.1 ps for hold at WC. The lane has no reset. Its 849 cells of synthesis grew to 1,130 with the hold buffers, the port buffers and the repairs of the flow. On tree e4a0c40 the repair at CTS found no hold violation, and the lane came out at 1,053 cells with +15.4 ps of hold at BC. At the other corners that run had +758.5 ps for setup at BC and +31.8 ps for hold at WC.

`dlp_harq` is the first laid-out unit with macros. The flow placed its 24 register files with their halo, and the unit was routed with the macro grid of the power network and without a DRC or antenna violation. The repair at CTS found 833 hold endpoints at BC and inserted 1,481 hold buffers, and the repair after global routing fixed one more endpoint with one buffer. After detailed routing and extraction, 6 endpoints failed hold at BC. Five are write pins of columns 2 and 6 of the register files in the priority-0 queue (`g_prio[0].u_fifo`), and one is a flop of the priority-0 read generator. At the other corners the run had +1,024.5 ps for setup at BC and +15.2 ps for hold at WC. The worst setup endpoints at WC are the `harq_rrec_wr_idle_o` outputs.

The register file needs 50 ps of hold at every input against its clock (`wclk` or `rclk`), independent of slew. The flow reads the same macro library at both corners, so the 50 ps also holds at BC, where the flop in the last row of the table needs 12.4 ps. The clock arrivals below are those after extraction. A path that starts at a port is launched at the clock pin of the reference flop (`g_prio[0].cmd_addr_q[0]`), plus the 20 ps minimum input delay.

| Endpoint at BC | Start | Launch clock | Capture clock | Slack, global-route estimate | Slack, extracted |
|---|---|---|---|---|---|
| `waddr_in[1]` of column 2 | `write_ptr_q[1]` | 137.9 ps | 151.3 ps | +0.1 ps | -8.3 ps |
| `wdata_in[39]` of column 6 | `rrec_harq_wr_data_i[315]` | 144.2 ps | 148.3 ps | +6.4 ps | -2.0 ps |
| `waddr_in[0]` of column 2 | `write_ptr_q[0]` | 138.5 ps | 151.3 ps | +7.4 ps | -0.9 ps |
| `wdata_in[34]` of column 6 | `rrec_harq_wr_data_i[310]` | 144.2 ps | 148.3 ps | +7.9 ps | -0.6 ps |
| `wdata_in[17]` of column 6 | `rrec_harq_wr_data_i[293]` | 144.2 ps | 148.3 ps | +8.4 ps | -0.3 ps |
| `next_addr_o[13]` of the read generator | `rrec_harq_rd_addr_i[13]` | 144.2 ps | 159.7 ps | +6.3 ps | -0.1 ps |

The wire capacitance extracted after detailed routing is lower than the estimate of the global route, so every path at BC came out faster. The clock arrived 28 ps earlier at the register files of column 2, 24 ps earlier at those of column 6 and 27 ps to 31 ps earlier at the flops. On the two write-pointer paths the launch and capture clocks moved together, and the data path got 8.2 ps and 9.1 ps faster, 5 ps to 6 ps of it in the inverter that drives the write address into six register files (24 fF of load estimated, 17.5 fF and 18.1 fF extracted). On the three write-data paths the clock of the reference flop moved 6.6 ps more than that of the register file, and the data path got another 1.9 ps to 2.1 ps faster. The read-generator flop lost 3.9 ps of slack to the clocks and 2.7 ps to the data path. Its launch and capture clocks share the trunk down to `clkbuf_3_7_0_clk_i_regs`, where the early and late pin capacitance of the clock buffers already puts the capture 5.0 ps after the launch. The report removes none of this as reconvergence pessimism, so the slack of this endpoint is pessimistic by up to 5.0 ps.

The six paths lost 6.5 ps to 8.7 ps between the estimate and the extraction, so a repair to the 15 ps margin would have left each of them at +6.3 ps or more. Of the 713 endpoints with less than 30 ps at the estimate, 15 lost more than 10 ps and 2 more than 15 ps. The largest loss was 16.7 ps, at `wdata_in[30]` of column 9 in the priority-1 queue (+23.6 ps estimated, +7.0 ps extracted). The margin therefore covers the failures of the first run, but a write pin that the repair leaves at exactly 15 ps would still fail by 1.7 ps if it lost as much as the worst one here. The figures of this paragraph come from timing the run's databases at BC in OpenROAD, the global-route database (`5_1_grt.odb`) with the flow's estimate of `estimate_parasitics -global_routing` and the final database with `6_final.spef`. They reproduce the +0.07 ps of the flow's global-route report and the -8.3 ps of its final report.

A second layout on tree e485ae2 used the 15 ps margin and was otherwise the same flow. Its databases are identical to those of the first run up to detailed placement, so both repairs at CTS started from the same violations, with a worst hold slack of -59.7 ps. It met hold at every endpoint:

| Step | First run, no margin | Second run, 15 ps margin |
|---|---|---|
| Repair at CTS | 833 endpoints, 1,481 hold buffers, worst +0.01 ps | 1,034 endpoints, 2,236 hold buffers, worst +15.02 ps |
| Repair after global routing | 1 endpoint, 1 hold buffer, worst +0.07 ps | 1 endpoint, 1 hold buffer, worst +15.84 ps |
| Hold at BC after extraction | -8.3 ps and -12.2 ps TNS, 6 of 5,810 failing | +11.8 ps, none of 5,810 failing |
| Hold at WC | +15.2 ps | +39.3 ps |
| Setup at WC and at BC | +834.7 ps and +1,024.5 ps | +831.5 ps and +1,027.1 ps |
| Cells and utilization | 17,811 and 44.5 % | 18,566 and 45.1 % |
| Run time and peak memory | 2 h 48 min and 6.7 GiB | 2 h 27 min and 7.7 GiB |

The figures after extraction are those of `make pnr UNIT=dlp_harq`, and those of the repairs are from the flow's logs and its reports at CTS and global routing. In the second run the six endpoints that failed before ended between +13.8 ps (`next_addr_o[13]`) and +40.0 ps (`waddr_in[1]`). The worst hold endpoint is `raddr_in[4]` of column 2 in the priority-0 queue, launched by `read_ptr_q[4]` at 138.4 ps and captured at `rclk` at 152.2 ps, with +11.8 ps. It had +23.5 ps at the global-route estimate, timed in the same way as above, and its loss of 11.7 ps is the largest among the 318 endpoints with less than 30 ps there. Five endpoints are left below 15 ps. The loss stayed below the margin in this run, but it came to 16.7 ps at one write pin in the first run, so the margin would have to grow to about 20 ps if a later layout of the unit fails hold again.

The steps of the first run up to global routing ran on tree f853a27. Its detailed routing was killed once when the machine ran out of memory, and was then resumed from the global route on tree 4e76e41, which has the RTL and flow files of f853a27, so its summary names that tree. The run time is the sum of the flow steps (14 min up to global routing, 2 h 32 min of detailed routing and 2 min for the rest) without the killed attempt, and the peak memory is that of the router. Its last launch took 2 h 34 min.

`make pnr-reset` runs the routed netlist of `dlp_regs` (`6_final.v`) in Icarus with the platform's RVT cell models. The flops start unknown, the inputs are idle from the first cycle and the reset is held for four cycles. Every output of the unit was known on each of the 16 cycles after reset in the netlists of both `dlp_regs` runs above.

```
make pnr-reset                                       # build/pnr/dlp_regs/.../6_final.v
make pnr-reset PNR_RESET_NETLIST=<netlist of dlp_regs>
```

### Parts not laid out

The cells of the units changed by packed decode (`dlp_axi`, `dlp_jobq`, `dlp_sched`, `dlp_term`, `dlp_out` and `dlp_llrmem`) are those of `make synth-unit UNIT=<unit>` on tree 5addd6a under Units changed by packed decode, and those of their sub-modules come from the kept runs under Parts of the units changed by packed decode. The others are those of the `make synth` unit runs on tree e9de66e for `dlp_rrec_ctb` and `dlp_cnu`, and of the results of `make synth` on tree 7aaf786 for `dlp_enc`, `dlp_shift_WIDTH10`, `dlp_rrec` and the lane.

| Part | Cells | Reason |
|---|---|---|
| `dlp_axi` | 54,566 with 19 `fakeregfile_128x64` | above the split limit and below one run. Its read side (`dlp_axi_rd`, 43,415 cells with the register files) is above the split limit as well, so the unit has no parts. An earlier layout stopped in global routing (see Runs stopped after global routing), and the unit was not run again in the time available |
| `dlp_jobq` | 97,948 with 10 `fakeregfile_32x46` | above one run, and laid out by sub-module. The dispatcher of the normal ring and the field check meet every check on their own. The abort search of the normal ring misses setup at WC on 13 outputs, by up to 242.9 ps, on paths from `head_i` through the search to `drop_tag_o`, `drop_valid_o` and `job_hit_o`, which the two port budgets of a part leave 1,250 ps; in the unit run these paths start at the ring's head register and have at least +947 ps. The error log was not run in the time available. The normal ring without these three (`dlp_jobq_ring`, 31,596 cells with 12 register files) meets every check, and the logic of `dlp_jobq` without its rings, log and feedthroughs (`dlp_jobq_logic`, 5,329 cells) meets every check after a first run stopped in the hold repair at CTS (see Parts cut at their sub-modules). The high ring and its dispatcher, abort search and field check have no run |
| `dlp_sched` | 43,080 | above the split limit, and laid out by sub-module. The segment state (`dlp_sched_seg`) meets every check, the fetch is unchanged by packed decode and was not run in the time available, and the logic of `dlp_sched` itself (13,790 cells) has no run |
| `dlp_term` | 38,882 | not laid out at 384 lanes. Two layouts with the per-segment reduction did not finish. The first, on tree 081f711, was killed in detailed routing when the shared machine ran out of memory, and the second was still in detailed routing at 14 GB when it had to be stopped. The unit at 192 lanes (`dlp_term_LANES192`, 20,959 cells after layout) meets every check |
| `dlp_out` with its 1-bit shifter | 57,201 (41,016 and 16,185) and 26 `fakeregfile_32x46` | above the split limit, and laid out by sub-module. The placement with its shifter, the CRC and the queues are planned, and the logic of `dlp_out` itself (808 cells) has no run |
| `dlp_rrec_ctb` | 49,708 | fits one run, not run in the time available |
| `dlp_enc` | 501,392 | above one run, and laid out by stage (see Sub-blocks and reduced sizes). The intake, the parity stage, the codeword buffers, the copy stage, the rate-matching stage and the writer meet every check |
| `dlp_llrmem` | 121,110 and 827 register files, with its function modules kept | above one run, and laid out by function. The load port and the pack formation (`dlp_llrmem_pack`) meet every check after packed decode. The APP banks grew to 42,257 cells with packed decode, above the split limit, and have no sub-module besides their RAM wrappers, so `dlp_llrmem_app` was not run. Forwarding and the record module at 96 lanes were not run in the time available, and the logic of `dlp_llrmem` itself has no run |
| `dlp_cnu` | 326,192 (384 lanes of 849 and 176 of its own) | above one run, and laid out as its lane (`dlp_cnu_lane`) and as the array of lanes with its broadcast logic at 32 lanes (`dlp_cnu_LANES32`), both of which meet every check |
| `dlp_shift_WIDTH10` | 149,404 | above one run, and one module without sub-blocks to split along. Its ten bit planes share one control path, and each has the structure of `dlp_shift_WIDTH1`. The run at 64 lanes (`dlp_shift_WIDTH10_LANES64`) was not run in the time available |
| `dlp_rrec` | 123,671 without `dlp_rrec_ctb` | above one run, and laid out by sub-module. The context and the segmentation meet every check, the fetch and the finish were not run in the time available, and the accumulation (54,244 cells) has no run |
| `dlp_top` | its own logic and the assembly of the units | not part of `make pnr` |

## Netlist tests

Three targets check `dlp_top` at `NETLIST_LANES` lanes (24 by default), synthesized by the `make synth` flow into `build/netlist-lanes24/synth/` and linked but not timed. None is part of CI. The netlist simulations use the platform's RVT cell models with `empty.v` from `$FLOW_HOME/platforms/asap7/verilog/stdcell` and the register-file models in `sim/`.

| Target | Design | Simulator | Check |
|---|---|---|---|
| `make netlist-rtl` | the RTL, with the testbench's `dlp_top` instance given `LANES` | Verilator | The top-level tests of `NETLIST_TESTS` (`harq_sat4_bg1` and `enc_example`) in the testbench of `make test`, against the vectors of the model |
| `make netlist-reset` | the netlist | Icarus | The flops start unknown, the bus is idle with every AXI ready high, and the reset is held for four cycles. `pready_o`, `pslverr_o`, the valid and ready outputs of the five AXI channels and the three interrupts must be known on each of the 16 cycles after reset. Payload outputs still unknown at the last cycle are listed and do not fail the check. |
| `make netlist-test` | the netlist | Verilator | The tests of `make netlist-rtl` |

```
make netlist-rtl                             # 24 lanes, build/netlist-lanes24/rtl
make netlist-reset                           # synthesizes build/netlist-lanes24/synth first
make netlist-test
make netlist-reset NETLIST_LANES=384         # the netlist of make synth
```

A lane count below 384 is legal for the core and `dlp_out`, which take `LANES` from `dlp_top`, and limits decodes to Z up to that count. The encoder and the front end take the lane count of `dlp_pkg` and stay at their full size, so `enc_example` still encodes at Z = 384. The lane count is the smallest that holds every decode of one top-level case. The case with the smallest largest Z is `abort_past_p` (Z = 16), an abort scenario of about 95,000 cycles. The next is `harq_sat4_bg1`, whose eight BG1 decodes of 504-bit transport blocks have Z = 24, so the netlist checks run at 24 lanes. 16 lanes would save about 12,000 cells, 2 % of the netlist.

`make netlist-test` builds the testbench without its cover module, because that module reads signals inside `dlp_top` that the netlist does not keep. It splits the netlist into one file per module and verilates every unit below `dlp_top` into a library of its own (`--lib-create`), nested units included, one unit at a time while the libraries of the others compile. The testbench is then built over `dlp_top` and the reset synchronizer with the wrappers of these libraries. The C++ is compiled with `-O0`. One Verilator run over the whole netlist does not fit in 8 GiB. Over the 96-lane netlist of tree 444c2c6 it held 6.2 GiB for 10 min without leaving its front end and was stopped. A run over `dlp_axi` of that netlist alone (49,012 cells) grew from 0.5 GiB to 1.2 GiB between module inlining and scope creation, so the whole netlist would need well over 8 GiB. Verilator's hierarchical mode held 5.7 GiB in its first run over the 24-lane netlist while it started the block runs, each of which reads the whole netlist again, so it was stopped as well.

Verilator 5.052 reads the UDP tables of the platform's sequential cell models without an error but does not simulate them as written. With those models the `dlp_jobq` netlist of tree dfdc32b left its RTL at cycle 61 of the `make netlist-jobq` bench, and both netlist tests failed (see Results). `make netlist-test` therefore takes the behavioural models of `sim/asap7_seq.v` for the sequential cells, and `make netlist-cells` compares them with the tables in Icarus and Verilator. That bench does not reproduce the fault of Verilator, which shows only on whole netlists. Releasing the set and reset of `DFFASRHQNx1_ASAP7_75t_R` in the same step is a race in the table itself and is left out of the bench, and every such flop of the netlist has its set tied high. `make netlist-reset` keeps the platform's models in Icarus, because it checks their unknown states. `make netlist-jobq` runs the 24-lane `dlp_jobq` netlist beside its RTL on the descriptors of both netlist tests. Both copies start with every flop at zero, and the outputs are compared on every cycle, payload outputs while their valid is high.

### Results

The runs below are from tree dfdc32b, made on the shared machine with the address space of every process limited to 8,000,000 KiB (`ulimit -v 8000000`). `make netlist-synth NETLIST_LANES=24` took 1 h 3 min with two unit runs at a time (`SYNTH_JOBS=2`), the longest being `dlp_enc` (28 min) and `dlp_rrec` (24 min), and its largest process took 1.7 GiB.

| Target | Design | Result |
|---|---|---|
| `make netlist-rtl` | RTL at 24 lanes | `harq_sat4_bg1` passed at cycle 10,526 and `enc_example` at cycle 2,340. The build took 11 min with 1.1 GiB. |
| `make netlist-reset` | 24 lanes, 562,602 cells with 144 `fakeregfile_128x64` and 109 `fakeregfile_32x46`, 81 MB of Verilog | every control output known on each of the 16 cycles after reset. The AW, W and AR payloads (`awid`, `awaddr`, `awlen`, `wdata`, `wstrb`, `wlast`, `arid`, `araddr`, `arlen`) were still unknown at cycle 16 with their valids low. The compile took 2 min 50 s with 5.7 GiB and the run 2 min 54 s with 2.1 GiB. |
| `make netlist-test` | the same netlist | both tests fail with the platform's cell models. `enc_example` stopped at cycle 731 after 47 s with 17 errors, and `harq_sat4_bg1` was stopped past cycle 17,600 after 23 min, at 6 to 13 cycles per second. The twelve unit libraries took 47 min with three jobs (`NETLIST_JOBS=3`), the longest verilations being `dlp_rrec` with `dlp_rrec_ctb` (19 min, 4.1 GiB) and `dlp_enc` (9 min, 3.3 GiB), and the testbench over them took 49 s with 0.3 GiB. |

The 96-lane netlist of tree 444c2c6 (672,983 cells) passed `make netlist-reset` as well (compile 3 min 5 s with 6.8 GiB, run 1 min 50 s with 2.5 GiB). The compile of the 384-lane netlist of `make synth` at that tree (1,143,744 cells, 133 MB of Verilog) ran out of memory after 10 min under an 11 GiB limit, in its code generation.

The runs on tree 61845e4, whose RTL is that of e485ae2, followed the change of cell models.

| Target | Result |
|---|---|
| `make netlist-reset` | 562,170 cells. Every control output known on each of the 16 cycles after reset, and nine AXI payload outputs of the AW, W and AR channels still unknown with their valids low. The compile took 1 min 56 s with 5.7 GiB and the run 1 min 37 s with 2.0 GiB. |
| `make netlist-test` | `harq_sat4_bg1` (eight decodes) passed at cycle 10,526 and `enc_example` (73 output beats, no mismatching byte) at cycle 2,340, with every pass line, record cycle and budget figure of `make netlist-rtl`. 28 min 46 s in all, of which 25 min 13 s for the unit libraries, and 3.0 GiB peak. |
| `make netlist-cells` | 79,952 samples of the 33 sequential cells equal in Icarus and Verilator to the UDP tables in Icarus, in 33 s. |
| `make netlist-jobq` | 64,000 cycles equal, with 1,766 descriptor fetches, 1,005 code-block tasks, 81 encode jobs and 1,047 error entries. The build took 2 min 6 s, the run 18 s, with 0.9 GiB. |

## RAM macros

Every array that sits behind `dlp_ram_1r1w` or `dlp_ram_1rw` and holds more than 4,096 bits is built from platform macros when `DLP_RAM_MACROS` is defined. Smaller arrays stay in flops. The wrapper tiles the array in width and depth and picks the macro shape with the smallest total area. Depth tiles share the address bits below the tile depth, the upper bits select the tile, and a registered tile select picks the read data, so a read still returns its word one cycle after the request.

| Wrapper | Macros | Ports |
|---|---|---|
| `dlp_ram_1r1w` | `fakeregfile_128x64`, `fakeregfile_64x64`, `fakeregfile_32x46` | one read and one write port, both clocks on `clk_i`, write mask taken bit by bit from `wr_mask_i` (all ones when not connected) |
| `dlp_ram_1rw` | `fakeram7_256x256`, `fakeram7_64x256`, `fakeram7_128x64`, `fakeram7_256x32`, `fakeram7_2048x39` | one port, `ce_in` per depth tile, and a write cycle returns the word it replaces |

The platform libraries carry timing only. The mapping assumes that a macro output holds while its read enable is low and that a read of the word written in the same cycle returns the old word, which is what the behavioural models in the wrappers do. Without `DLP_RAM_MACROS` (every test, and the shipped build of `make lint` and `make elab`) the wrappers use their behavioural models. `make lint` also checks the macro build with the register-file models of `sim/`, and `make elab` elaborates it with every macro a black box, declared by the same models.

The register-file models in `sim/` follow the same assumptions, so the top-level testbench can be run over the macro mapping:

```
make BUILD=build/synth/macro VECTOR_DIR=build/synth/macro/vectors TB_LIST=syn/sim/macro_top.f tb-test-example_hi
```
