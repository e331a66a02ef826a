# make synth: every kept unit synthesized once per parameter set, the top with the units as black
# boxes, then the netlists linked, timed and summarized as one design; make pnr: the layout of
# one run, its units included
SHELL := /bin/bash
PYTHON ?= python3
STITCH_BUILD ?= build/synth-units
SYNTH_CONFIG ?= syn/config.mk
SYNTH_JOBS ?= 4
STITCH_SDC ?= syn/constraints.sdc
PNR_CORES ?= 4
PNR_TIMEOUT ?= 3h
# empty for the whole flow, or grt to stop after global routing
PNR_STOP ?=

FLOW = env MAKEFLAGS= TMPDIR=/tmp make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath $(SYNTH_CONFIG))
FLOW_VARIABLES = DESIGN_NAME VERILOG_TOP_PARAMS DLP_KEEP_UNITS VERILOG_FILES VERILOG_DEFINES \
	ADDITIONAL_LIBS YOSYS_EXE LIB_FILES TECH_LEF SC_LEF ADDITIONAL_LEFS

OUT := $(abspath $(STITCH_BUILD))
-include $(OUT)/flow.mk $(OUT)/plan.mk
include syn/pnr_runs.mk

results = $(OUT)/$(1)/results/asap7/$($(1)_MODULE)/base
LINK = $(OUT)/link

.PHONY: all plan report sta link $(STITCH_RUNS) $(addprefix layout-,$(STITCH_RUNS) $(PNR_PARTS))

all:
	$(MAKE) -f syn/stitch.mk plan
	$(MAKE) -f syn/stitch.mk -j $(SYNTH_JOBS) report

# flow variables and the runs they imply
plan:
	mkdir -p $(OUT)
	set -o pipefail; $(FLOW) $(addprefix print-,$(FLOW_VARIABLES)) \
		| sed -n 's/^\([A-Z_]*\): */FLOW_\1 := /p' > $(OUT)/flow.mk
	$(PYTHON) syn/plan.py --flow $(OUT)/flow.mk --out $(OUT)

# one synthesis run per unit and parameter set, and one of the top
$(STITCH_RUNS):
	mkdir -p $(OUT)/$@
	/usr/bin/time -v -o $(OUT)/$@/flow_time.txt $(FLOW) \
		WORK_HOME=$(OUT)/$@ DESIGN_NAME=$($@_MODULE) \
		VERILOG_TOP_PARAMS="$($@_PARAMS)" SYNTH_BLACKBOXES="$($@_BLACKBOXES)" \
		SDC_FILE=$(abspath $(if $(filter $(STITCH_TOP),$@),$(STITCH_SDC),syn/unit.sdc)) \
		$(call results,$@)/1_2_yosys.v > $(OUT)/$@/flow.log 2>&1 \
		|| { tail -20 $(OUT)/$@/flow.log; exit 1; }
	# a rerun that finds the netlist up to date keeps the time of the run that wrote it
	if [ ! -e $(OUT)/$@/synth_time.txt ] || \
		[ $(call results,$@)/1_2_yosys.v -nt $(OUT)/$@/synth_time.txt ]; then \
		cp $(OUT)/$@/flow_time.txt $(OUT)/$@/synth_time.txt; fi

link: $(STITCH_RUNS)
	$(PYTHON) syn/link.py --plan $(OUT)/plan.json --build $(OUT) --out $(LINK)
	DLP_LINK_LEFS="$(FLOW_TECH_LEF) $(FLOW_SC_LEF) $(FLOW_ADDITIONAL_LEFS)" \
		DLP_LINK_LIBS="$(FLOW_LIB_FILES)" DLP_LINK_NETLIST=$(LINK)/$(STITCH_TOP).v \
		DLP_LINK_TOP=$(STITCH_TOP) DLP_LINK_CELLS=$(LINK)/cells.txt DLP_LINK_DB=$(LINK)/$(STITCH_TOP).odb \
		/usr/bin/time -v -o $(LINK)/link_time.txt openroad -no_splash -exit syn/link.tcl \
		> $(LINK)/link.log 2>&1 || { tail -20 $(LINK)/link.log; exit 1; }

sta: link
	DLP_STA_LIBS="$(FLOW_LIB_FILES)" DLP_STA_DB=$(LINK)/$(STITCH_TOP).odb DLP_STA_SDC=$(STITCH_SDC) \
		DLP_STA_REPORTS=$(OUT)/sta \
		/usr/bin/time -v -o $(OUT)/sta_time.txt openroad -no_splash -exit syn/sta.tcl \
		> $(OUT)/sta.log 2>&1 || { tail -20 $(OUT)/sta.log; exit 1; }

report: sta
	set -o pipefail; $(PYTHON) syn/report.py --top $(STITCH_TOP) --sta $(OUT)/sta \
		--link $(LINK)/link.json --linked-cells $(LINK)/cells.txt \
		--sta-time $(OUT)/sta_time.txt | tee $(OUT)/summary.txt

# the whole flow on one run of the plan or of pnr_runs.mk, or the flow up to global routing with
# PNR_STOP=grt; a failed or timed-out flow is left to syn/layout.py to report
$(if $(filter-out grt,$(PNR_STOP)),$(error PNR_STOP is $(PNR_STOP), expected grt or nothing))
PNR_LAST = $(if $(PNR_STOP),5_1_grt,6_final)
# a stopped run writes the reports of pnr_report.tcl on the global route, since it has no final
# report
PNR_STOP_ARGS = $(if $(PNR_STOP),POST_GLOBAL_ROUTE_TCL=$(abspath syn/pnr_report.tcl) $(PNR_STOP))

$(addprefix layout-,$(STITCH_RUNS) $(PNR_PARTS)): layout-%:
	mkdir -p $(OUT)/$*
	echo "$$(git rev-parse --short HEAD)$$(git status --porcelain -- rtl syn | grep -q . && \
		echo ' with local changes')" > $(OUT)/$*/flow_tree.txt
	/usr/bin/time -v -o $(OUT)/$*/flow_time.txt timeout $(PNR_TIMEOUT) $(FLOW) \
		WORK_HOME=$(OUT)/$* DESIGN_NAME=$($*_MODULE) VERILOG_TOP_PARAMS="$($*_PARAMS)" \
		SDC_FILE=$(abspath syn/pnr.sdc) NUM_CORES=$(PNR_CORES) $($*_SETTINGS) $(PNR_STOP_ARGS) \
		> $(OUT)/$*/flow.log 2>&1 || true
	# a rerun that finds the layout up to date keeps the time and tree of the run that made it
	final=$(OUT)/$*/results/asap7/$($*_MODULE)/base/$(PNR_LAST).odb; \
	if [ ! -e $$final ] || [ ! -e $(OUT)/$*/time.txt ] || [ $$final -nt $(OUT)/$*/time.txt ]; then \
		cp $(OUT)/$*/flow_time.txt $(OUT)/$*/time.txt; cp $(OUT)/$*/flow_tree.txt $(OUT)/$*/tree.txt; fi
