UNIT_TESTS += unit-dlp_sched
EFFICIENCY_TARGETS += efficiency-dlp_sched

SCHED_BUILD := build/core/unit/dlp_sched
SCHED_SEED ?= $(or $(SEED),1)
SCHED_SOURCES := $(shell cat rtl/core/dlp_core.f) dv/unit/dlp_sched/dlp_sched_tb.sv
SCHED_VECTORS := $(SCHED_BUILD)/seed$(SCHED_SEED)

$(SCHED_BUILD)/obj/Vdlp_sched_tb: $(SCHED_SOURCES) rtl/core/dlp_core.f
	mkdir -p $(@D)
	verilator --binary --timing --assert -j 3 -Wno-fatal --x-assign unique --x-initial unique \
		--top-module dlp_sched_tb -f rtl/core/dlp_core.f dv/unit/dlp_sched/dlp_sched_tb.sv -Mdir $(@D)

.PHONY: unit-dlp_sched efficiency-dlp_sched
unit-dlp_sched: $(SCHED_BUILD)/obj/Vdlp_sched_tb
	python3 dv/unit/dlp_sched/gen_vectors.py --out $(SCHED_VECTORS) --seed $(SCHED_SEED)
	$(SCHED_BUILD)/obj/Vdlp_sched_tb +verilator+rand+reset+2 +verilator+seed+$(SCHED_SEED) \
		+vectors=$(SCHED_VECTORS)

efficiency-dlp_sched: $(SCHED_BUILD)/obj/Vdlp_sched_tb
	python3 dv/unit/dlp_sched/gen_vectors.py --out $(SCHED_BUILD)/efficiency --seed 1 --measure-only
	$(SCHED_BUILD)/obj/Vdlp_sched_tb +verilator+rand+reset+2 +verilator+seed+1 \
		+vectors=$(SCHED_BUILD)/efficiency +efficiency
