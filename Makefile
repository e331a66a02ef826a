SHELL := /bin/bash
PYTHON ?= python3
BUILD := build

TEST ?=
SEED ?= 1
UNIT ?=
IDS ?=

export PYTHONPATH := $(CURDIR)/dv/model

# registries filled by the included files
UNIT_TESTS :=
TB_TESTS :=
TB_SEEDS :=
EFFICIENCY_TARGETS :=
PACK_RATE_TARGETS :=

.PHONY: all lint test elab vectors efficiency pack-rate mutants mutants-ci sched bg-pkg clean synth

all: lint test elab

-include $(wildcard dv/unit/*/unit.mk) dv/tb/tb.mk dv/model/model.mk

lint:
	$(PYTHON) scripts/run_checks.py lint

elab:
	$(PYTHON) scripts/run_checks.py elab

test:
	$(PYTHON) scripts/run_checks.py test --units "$(UNIT_TESTS)" --tb-tests "$(TB_TESTS)" \
		--tb-seeds "$(TB_SEEDS)" --test "$(TEST)" --seed "$(SEED)"

# vectors of one scenario, or of every top-level test when TEST is not given
VECTOR_TESTS := $(or $(TEST),$(TB_TESTS))

vectors:
	@if [ -z "$(VECTOR_TESTS)" ]; then echo "vectors: no scenario registered"; exit 1; fi
	for test in $(VECTOR_TESTS); do \
		$(PYTHON) -m dlp_model.vectors --test $$test --seed $(SEED) \
			--out $(BUILD)/vectors/$${test}_s$(SEED) || exit 1; \
	done

efficiency: $(EFFICIENCY_TARGETS)
	@if [ -z "$(EFFICIENCY_TARGETS)" ]; then echo "efficiency: no measurement registered"; exit 1; fi

pack-rate: $(PACK_RATE_TARGETS)
	@if [ -z "$(PACK_RATE_TARGETS)" ]; then echo "pack-rate: no measurement registered"; exit 1; fi

mutants:
	$(PYTHON) scripts/mutants.py run --ids "$(IDS)" --test "$(TEST)" --unit-tests "$(UNIT_TESTS)" \
		--tb-tests "$(TB_TESTS)"

# every row of the mutant table against its named test
mutants-ci:
	BUILD=$(BUILD) $(PYTHON) scripts/mutants.py ci

# generated packages, committed; rerun only when the tables or the pipeline change
bg-pkg:
	$(PYTHON) scripts/gen_bg_pkg.py

sched:
	$(PYTHON) scripts/gen_sched.py

# synthesis of the full instance and its timing at the slow corner, not part of CI; make synth
# synthesizes the kept units in runs of their own and times the linked netlists, make synth-flat
# runs the whole instance in one flow
SYNTH_UNITS_BUILD ?= $(BUILD)/synth-units
SYNTH_JOBS ?= 4

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_UNITS_BUILD)
	/usr/bin/time -v -o $(SYNTH_UNITS_BUILD)/synth_time.txt $(MAKE) -f syn/stitch.mk \
		STITCH_BUILD=$(SYNTH_UNITS_BUILD) SYNTH_CONFIG=$(SYNTH_CONFIG) SYNTH_JOBS=$(SYNTH_JOBS) \
		PYTHON=$(PYTHON) all
	awk -F': ' '/Elapsed \(wall clock\)/ {time = $$2} /Maximum resident/ {peak = $$2} \
		END {printf "make synth wall time %s, largest process %.1f GiB\n", time, peak / 1048576}' \
		$(SYNTH_UNITS_BUILD)/synth_time.txt | tee -a $(SYNTH_UNITS_BUILD)/summary.txt

SYNTH_BUILD ?= $(BUILD)/synth
SYNTH_CONFIG ?= syn/config.mk
SYNTH_TOP ?= dlp_top
SYNTH_FLOW = env MAKEFLAGS= TMPDIR=/tmp make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(SYNTH_CONFIG) WORK_HOME=$(CURDIR)/$(SYNTH_BUILD)
SYNTH_RESULTS = $(SYNTH_BUILD)/results/asap7/$(SYNTH_TOP)/base

.PHONY: synth-flat
synth-flat:
	@test -n "$(FLOW_HOME)" || { echo "synth-flat: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_BUILD)
	/usr/bin/time -v -o $(SYNTH_BUILD)/synth_time.txt $(SYNTH_FLOW) synth
	DLP_STA_LIBS="$$($(SYNTH_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		DLP_STA_DB=$(SYNTH_RESULTS)/1_synth.odb DLP_STA_SDC=syn/constraints.sdc \
		DLP_STA_REPORTS=$(SYNTH_BUILD)/sta \
		openroad -no_splash -exit syn/sta.tcl > $(SYNTH_BUILD)/sta.log 2>&1 \
		|| { tail -20 $(SYNTH_BUILD)/sta.log; exit 1; }
	set -o pipefail; $(PYTHON) syn/report.py --top $(SYNTH_TOP) --sta $(SYNTH_BUILD)/sta \
		--stat $(SYNTH_BUILD)/reports/asap7/$(SYNTH_TOP)/base/synth_stat.txt \
		--memories $(SYNTH_RESULTS)/mem.json \
		| tee $(SYNTH_BUILD)/summary.txt

# one unit at 384 lanes with the same flow, its ports constrained by syn/unit.sdc, for example
# make synth-unit UNIT=dlp_enc; UNIT_PARAMS takes the unit's parameters as name value pairs
UNIT_PARAMS ?=
UNIT_MARGIN ?= 150
UNIT_BUILD ?= $(BUILD)/synth-unit/$(UNIT)
UNIT_FLOW = env MAKEFLAGS= TMPDIR=/tmp make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/$(SYNTH_CONFIG) WORK_HOME=$(CURDIR)/$(UNIT_BUILD) DESIGN_NAME=$(UNIT) \
	VERILOG_TOP_PARAMS="$(UNIT_PARAMS)" SDC_FILE=$(CURDIR)/syn/unit.sdc
UNIT_RESULTS = $(UNIT_BUILD)/results/asap7/$(UNIT)/base

.PHONY: synth-unit
synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "synth-unit: FLOW_HOME is not set"; exit 1; }
	@test -n "$(UNIT)" || { echo "synth-unit: UNIT is not set"; exit 1; }
	mkdir -p $(UNIT_BUILD)
	/usr/bin/time -v -o $(UNIT_BUILD)/flow_time.txt $(UNIT_FLOW) synth
	# a rerun that finds the netlist up to date keeps the time of the run that wrote it
	if [ ! -e $(UNIT_BUILD)/synth_time.txt ] || \
		[ $(UNIT_RESULTS)/1_synth.odb -nt $(UNIT_BUILD)/synth_time.txt ]; then \
		cp $(UNIT_BUILD)/flow_time.txt $(UNIT_BUILD)/synth_time.txt; fi
	DLP_STA_LIBS="$$($(UNIT_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
		DLP_STA_DB=$(UNIT_RESULTS)/1_synth.odb DLP_STA_SDC=syn/unit.sdc \
		DLP_STA_REPORTS=$(UNIT_BUILD)/sta DLP_STA_MARGIN=$(UNIT_MARGIN) \
		openroad -no_splash -exit syn/sta.tcl > $(UNIT_BUILD)/sta.log 2>&1 \
		|| { tail -20 $(UNIT_BUILD)/sta.log; exit 1; }
	set -o pipefail; $(PYTHON) syn/report.py --top $(UNIT) --sta $(UNIT_BUILD)/sta \
		--stat $(UNIT_BUILD)/reports/asap7/$(UNIT)/base/synth_stat.txt \
		--memories $(UNIT_RESULTS)/mem.json --margin $(UNIT_MARGIN) \
		--run-time $(UNIT_BUILD)/synth_time.txt \
		| tee $(UNIT_BUILD)/summary.txt

# layout of the kept units that fit one run and of the parts of the larger ones, one after another,
# or of one run with make pnr UNIT=<run>; not part of CI
include syn/pnr_runs.mk
PNR_BUILD ?= $(BUILD)/pnr
PNR_UNITS ?= dlp_regs dlp_axi dlp_harq dlp_cnu_lane dlp_shift_WIDTH1 dlp_rrec_ctb $(PNR_PARTS)
PNR_RUNS = $(or $(UNIT),$(PNR_UNITS))

.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -f syn/stitch.mk STITCH_BUILD=$(PNR_BUILD) PYTHON=$(PYTHON) plan
	$(MAKE) -f syn/stitch.mk STITCH_BUILD=$(PNR_BUILD) $(addprefix layout-,$(PNR_RUNS))
	set -o pipefail; $(PYTHON) syn/layout.py $(addprefix $(PNR_BUILD)/,$(PNR_RUNS)) \
		| tee $(PNR_BUILD)/summary$(if $(UNIT),_$(UNIT)).txt

# the laid-out register block in Icarus, its flops starting unknown, every output checked after
# reset
PNR_RESET_NETLIST ?= $(PNR_BUILD)/dlp_regs/results/asap7/dlp_regs/base/6_final.v
ASAP7_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr-reset
pnr-reset:
	@test -e $(PNR_RESET_NETLIST) || { echo "pnr-reset: no $(PNR_RESET_NETLIST), run make pnr UNIT=dlp_regs"; exit 1; }
	mkdir -p $(BUILD)/pnr-reset
	iverilog -g2012 -s dlp_regs_reset_tb -o $(BUILD)/pnr-reset/dlp_regs_reset rtl/pkg/dlp_pkg.sv \
		syn/sim/dlp_regs_reset_tb.sv $(PNR_RESET_NETLIST) $(ASAP7_MODELS)
	vvp -n $(BUILD)/pnr-reset/dlp_regs_reset

# netlist tests of the make synth flow at NETLIST_LANES lanes, not part of CI; make netlist-rtl
# runs the tests of make netlist-test on the RTL at that lane count, and NETLIST_LANES=384 takes
# the netlist of make synth
SIM_MACROS = syn/sim/fakeregfile_128x64.sv syn/sim/fakeregfile_64x64.sv syn/sim/fakeregfile_32x46.sv
NETLIST_LANES ?= 24
NETLIST_TESTS ?= harq_sat4_bg1 enc_example
NETLIST_JOBS ?= 2
NETLIST_BUILD ?= $(BUILD)/netlist-lanes$(NETLIST_LANES)
NETLIST_SYNTH ?= $(if $(filter 384,$(NETLIST_LANES)),$(SYNTH_UNITS_BUILD),$(NETLIST_BUILD)/synth)
NETLIST ?= $(NETLIST_SYNTH)/link/dlp_top.v
NETLIST_NEEDS = $(if $(filter 384,$(NETLIST_LANES)),,netlist-synth)
NETLIST_TB = $(NETLIST_BUILD)/tb/obj/Vtb_top
NETLIST_RTL_TB = $(NETLIST_BUILD)/rtl/tb/obj/Vtb_top
NETLIST_VECTORS = $(foreach test,$(NETLIST_TESTS),tb-vectors-$(test))

# Verilator reads the UDP tables of the platform's sequential cells without an error but does not
# simulate them as written, so the netlist runs in Verilator take behavioural models of these cells
ASAP7_SEQ_UDP = $(filter %_SEQ_RVT_TT_220101.v,$(ASAP7_MODELS))
NETLIST_MODELS = $(filter-out $(ASAP7_SEQ_UDP),$(ASAP7_MODELS)) syn/sim/asap7_seq.v
NETLIST_CELLS = $(NETLIST_BUILD)/cells
NETLIST_JOBQ = $(NETLIST_BUILD)/jobq
NETLIST_JOBQ_RTL = $(filter-out rtl/checkers/%,$(shell cat rtl/job/dlp_job.f))
NETLIST_SAMPLES = grep -E '^([0-9]+ |asap7_seq_tb:)'

.PHONY: netlist-synth netlist-reset netlist-test netlist-rtl netlist-cells netlist-jobq
netlist-synth:
	@test -n "$(FLOW_HOME)" || { echo "netlist-synth: FLOW_HOME is not set"; exit 1; }
	$(MAKE) -f syn/stitch.mk STITCH_BUILD=$(NETLIST_SYNTH) VERILOG_TOP_PARAMS="LANES $(NETLIST_LANES)" \
		PYTHON=$(PYTHON) plan
	$(MAKE) -f syn/stitch.mk STITCH_BUILD=$(NETLIST_SYNTH) VERILOG_TOP_PARAMS="LANES $(NETLIST_LANES)" \
		PYTHON=$(PYTHON) -j $(SYNTH_JOBS) link

# the reset check keeps the platform's UDP models, because it checks their unknown states
netlist-reset: $(NETLIST_NEEDS)
	@test -e $(NETLIST) || { echo "netlist-reset: no $(NETLIST)"; exit 1; }
	mkdir -p $(NETLIST_BUILD)/reset
	/usr/bin/time -v -o $(NETLIST_BUILD)/reset/build_time.txt iverilog -g2012 -s dlp_top_reset_tb \
		-o $(NETLIST_BUILD)/reset/dlp_top_reset syn/sim/dlp_top_reset_tb.sv $(NETLIST) $(SIM_MACROS) \
		$(ASAP7_MODELS)
	/usr/bin/time -v -o $(NETLIST_BUILD)/reset/run_time.txt vvp -n $(NETLIST_BUILD)/reset/dlp_top_reset

# the cover and pack monitors read signals inside the design, which the netlist does not keep
NETLIST_TB_SOURCES = $(filter-out dv/tb/dlp_tb_cover.sv dv/tb/dlp_tb_pack_mon.sv,$(TB_SOURCES))

NETLIST_TB_DIR = $(NETLIST_BUILD)/tb
NETLIST_CXX = -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Every unit below dlp_top is verilated into a library of its own, and the testbench is built
# over dlp_top with the wrappers of these libraries. One Verilator run over the whole netlist, or
# its hierarchical mode, needs more memory than one job may take. The lock lets one unit verilate
# at a time while the libraries of the others compile. The C++ is compiled without optimization
# to keep the compile short.
$(NETLIST_TB_DIR)/%.done: syn/sim/asap7_seq.v
	flock $(NETLIST_TB_DIR)/verilate.lock /usr/bin/time -v -o $(NETLIST_TB_DIR)/$*_verilate.txt \
		verilator --cc --timescale 1ns/1ps -Wno-fatal --x-assign unique --x-initial unique \
		--lib-create $* --top-module $* $(NETLIST_TB_DIR)/netlist/$*.v -y $(NETLIST_TB_DIR)/netlist \
		$(SIM_MACROS) $(NETLIST_MODELS) -Mdir $(NETLIST_TB_DIR)/$* > $(NETLIST_TB_DIR)/$*.log 2>&1 \
		|| { tail -20 $(NETLIST_TB_DIR)/$*.log; exit 1; }
	/usr/bin/time -v -o $(NETLIST_TB_DIR)/$*_compile.txt $(MAKE) -C $(NETLIST_TB_DIR)/$* -f V$*.mk \
		OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> $(NETLIST_TB_DIR)/$*.log 2>&1 \
		|| { tail -20 $(NETLIST_TB_DIR)/$*.log; exit 1; }
	touch $@

netlist-test: $(NETLIST_NEEDS) $(NETLIST_VECTORS) netlist-cells
	@test -e $(NETLIST) || { echo "netlist-test: no $(NETLIST)"; exit 1; }
	# the unit libraries are kept while the netlist is the same
	cmp -s $(NETLIST) $(NETLIST_TB_DIR)/dlp_top.v || { rm -rf $(NETLIST_TB_DIR) && \
		mkdir -p $(NETLIST_TB_DIR)/netlist && \
		awk '/^module / {name = $$2; sub(/\(.*/, "", name); file = dir "/" name ".v"} \
			file {print > file} /^endmodule/ {close(file); file = ""}' \
			dir=$(NETLIST_TB_DIR)/netlist $(NETLIST) && \
		sed -n 's/^  \(dlp_[A-Za-z0-9_]*\) .*($$/\1/p' $(NETLIST_TB_DIR)/netlist/dlp_top.v | sort -u \
			| grep -v -x dlp_rst_sync > $(NETLIST_TB_DIR)/units.txt && \
		cp $(NETLIST) $(NETLIST_TB_DIR)/dlp_top.v; }
	rm -rf $(NETLIST_TB_DIR)/obj
	/usr/bin/time -v -o $(NETLIST_TB_DIR)/units_time.txt $(MAKE) -j $(NETLIST_JOBS) \
		NETLIST_BUILD=$(NETLIST_BUILD) \
		$$(sed 's#.*#$(NETLIST_TB_DIR)/&.done#' $(NETLIST_TB_DIR)/units.txt)
	/usr/bin/time -v -o $(NETLIST_TB_DIR)/build_time.txt \
		verilator $(subst -j $(TB_JOBS),-j $(NETLIST_JOBS),$(TB_FLAGS)) $(NETLIST_CXX) \
		$(NETLIST_TB_DIR)/netlist/dlp_top.v $(NETLIST_TB_DIR)/netlist/dlp_rst_sync.v \
		$$(sed 's#.*#$(NETLIST_TB_DIR)/&/&.sv $(abspath $(NETLIST_TB_DIR))/&/lib&.a#' \
			$(NETLIST_TB_DIR)/units.txt) \
		$(NETLIST_MODELS) $(NETLIST_TB_SOURCES) \
		--top-module tb_top -Mdir $(NETLIST_TB_DIR)/obj -o Vtb_top > $(NETLIST_TB_DIR)/build.log 2>&1 \
		|| { tail -20 $(NETLIST_TB_DIR)/build.log; exit 1; }
	failed=0; for test in $(NETLIST_TESTS); do \
		/usr/bin/time -v -o $(NETLIST_TB_DIR)/$${test}_time.txt \
			dv/tb/run_test.sh $(NETLIST_TB) $$test $(SEED) $(VECTOR_DIR)/$${test}_s$(SEED) \
			$(TB_BUILD)/cases/$${test}_s$(SEED)/$$test.json || failed=1; \
	done; exit $$failed

# the cell bench on the UDP tables in Icarus and on the behavioural models in Icarus and Verilator,
# which must give the same trace
netlist-cells:
	@test -n "$(ASAP7_SEQ_UDP)" \
		|| { echo "netlist-cells: no sequential cell models in FLOW_HOME"; exit 1; }
	mkdir -p $(NETLIST_CELLS)
	iverilog -g2012 -s asap7_seq_tb -o $(NETLIST_CELLS)/udp syn/sim/asap7_seq_tb.sv \
		$(ASAP7_SEQ_UDP) 2> $(NETLIST_CELLS)/udp.log
	set -o pipefail; vvp -n $(NETLIST_CELLS)/udp | $(NETLIST_SAMPLES) > $(NETLIST_CELLS)/udp.txt
	iverilog -g2012 -s asap7_seq_tb -o $(NETLIST_CELLS)/model syn/sim/asap7_seq_tb.sv \
		syn/sim/asap7_seq.v
	set -o pipefail; vvp -n $(NETLIST_CELLS)/model | $(NETLIST_SAMPLES) > $(NETLIST_CELLS)/model.txt
	verilator --binary --timing --timescale 1ns/1ps -Wno-fatal --x-assign unique --x-initial unique \
		syn/sim/asap7_seq_tb.sv syn/sim/asap7_seq.v --top-module asap7_seq_tb \
		-Mdir $(NETLIST_CELLS)/obj -o Vasap7_seq_tb > $(NETLIST_CELLS)/build.log 2>&1 \
		|| { tail -20 $(NETLIST_CELLS)/build.log; exit 1; }
	set -o pipefail; $(NETLIST_CELLS)/obj/Vasap7_seq_tb +verilator+rand+reset+2 | $(NETLIST_SAMPLES) \
		> $(NETLIST_CELLS)/verilator.txt
	grep -q '^asap7_seq_tb: [1-9][0-9]* samples$$' $(NETLIST_CELLS)/udp.txt \
		|| { echo "netlist-cells: no samples of the UDP tables"; exit 1; }
	! grep -q '^[0-9]* .*[xz]' $(NETLIST_CELLS)/udp.txt \
		|| { echo "netlist-cells: unknown outputs of the UDP tables after the warm-up"; exit 1; }
	cmp $(NETLIST_CELLS)/udp.txt $(NETLIST_CELLS)/model.txt
	cmp $(NETLIST_CELLS)/udp.txt $(NETLIST_CELLS)/verilator.txt
	@echo "netlist-cells: $$(tail -1 $(NETLIST_CELLS)/udp.txt | cut -d' ' -f2) samples," \
		"models equal to the UDP tables"

# dlp_jobq of the netlist beside its RTL, on random traffic and the descriptors of the netlist
# tests; both start with every flop at zero, so that the flops without reset agree
netlist-jobq: $(NETLIST_NEEDS) $(NETLIST_VECTORS)
	@test -e $(NETLIST) || { echo "netlist-jobq: no $(NETLIST)"; exit 1; }
	mkdir -p $(NETLIST_JOBQ)
	awk '/^module dlp_jobq\(/ {sub(/^module dlp_jobq\(/, "module dlp_jobq_netlist("); keep = 1} \
		keep {print} keep && /^endmodule/ {exit}' $(NETLIST) > $(NETLIST_JOBQ)/dlp_jobq_netlist.v
	grep -q '^module dlp_jobq_netlist(' $(NETLIST_JOBQ)/dlp_jobq_netlist.v \
		|| { echo "netlist-jobq: no dlp_jobq in $(NETLIST)"; exit 1; }
	for test in $(NETLIST_TESTS); do \
		awk 'FNR == NR {slot[$$2] = 1; next} ($$1 in slot) {print $$2}' \
			$(VECTOR_DIR)/$${test}_s$(SEED)/jobs.txt $(VECTOR_DIR)/$${test}_s$(SEED)/mem.hex || exit 1; \
	done > $(NETLIST_JOBQ)/descriptors.hex
	/usr/bin/time -v -o $(NETLIST_JOBQ)/build_time.txt \
		verilator --binary --timing --timescale 1ns/1ps -Wno-fatal -j $(NETLIST_JOBS) $(NETLIST_CXX) \
		--x-assign 0 --x-initial 0 $(NETLIST_JOBQ_RTL) $(NETLIST_JOBQ)/dlp_jobq_netlist.v \
		$(NETLIST_MODELS) syn/sim/dlp_jobq_netlist_tb.sv --top-module dlp_jobq_netlist_tb \
		-Mdir $(NETLIST_JOBQ)/obj -o Vdlp_jobq_netlist_tb > $(NETLIST_JOBQ)/build.log 2>&1 \
		|| { tail -20 $(NETLIST_JOBQ)/build.log; exit 1; }
	/usr/bin/time -v -o $(NETLIST_JOBQ)/run_time.txt $(NETLIST_JOBQ)/obj/Vdlp_jobq_netlist_tb \
		+descriptors=$(abspath $(NETLIST_JOBQ))/descriptors.hex

netlist-rtl: $(NETLIST_VECTORS)
	mkdir -p $(NETLIST_BUILD)/rtl/tb/obj
	sed 's/^  dlp_top u_dut (/  dlp_top #(.LANES($(NETLIST_LANES))) u_dut (/' dv/tb/tb_top.sv \
		> $(NETLIST_BUILD)/rtl/tb_top.sv
	grep -q 'LANES($(NETLIST_LANES))' $(NETLIST_BUILD)/rtl/tb_top.sv \
		|| { echo "netlist-rtl: no dlp_top instance in dv/tb/tb_top.sv"; exit 1; }
	verilator $(subst -j $(TB_JOBS),-j $(NETLIST_JOBS),$(TB_FLAGS)) -f $(TB_LIST) \
		$(filter-out dv/tb/tb_top.sv,$(TB_SOURCES)) $(NETLIST_BUILD)/rtl/tb_top.sv \
		--top-module tb_top -Mdir $(NETLIST_BUILD)/rtl/tb/obj -o Vtb_top
	failed=0; for test in $(NETLIST_TESTS); do \
		dv/tb/run_test.sh $(NETLIST_RTL_TB) $$test $(SEED) $(VECTOR_DIR)/$${test}_s$(SEED) \
			$(TB_BUILD)/cases/$${test}_s$(SEED)/$$test.json || failed=1; \
	done; exit $$failed

# the checks of make test on builds with line and user coverage in $(BUILD)/coverage, and the
# coverage of the RTL and the cover points over them
.PHONY: coverage
coverage:
	$(PYTHON) scripts/coverage.py --units "$(UNIT_TESTS)" --tb-tests "$(TB_TESTS)" --tb-seeds "$(TB_SEEDS)" \
		--seed "$(SEED)"

# SymbiYosys proofs of the job queue and the sequencer at reduced sizes, one line per property
.PHONY: formal
formal:
	$(PYTHON) formal/run_formal.py --build $(BUILD)/formal

clean:
	rm -rf $(BUILD)
