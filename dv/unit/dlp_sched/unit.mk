UNIT_TESTS += unit-dlp_sched
EFFICIENCY_TARGETS += efficiency-dlp_sched

SCHED_BUILD := $(BUILD)/core/unit/dlp_sched
SCHED_SEED ?= $(or $(SEED),1)
SCHED_SOURCES := $(shell cat rtl/core/dlp_core.f) dv/unit/dlp_sched/dlp_sched_tb.sv
SCHED_VFLAGS := --binary --timing --assert -j 3 -Wno-fatal --x-assign unique --x-initial unique \
	--output-split-cfuncs 1000 \
	--top-module dlp_sched_tb -f rtl/core/dlp_core.f dv/unit/dlp_sched/dlp_sched_tb.sv
SCHED_RUN := +verilator+rand+reset+2 +verilator+seed+$(SCHED_SEED)

# the product build, and a small one whose V2C buffer and layer slots run full; the small one
# runs first because it takes seconds and stops most mutant rows that the product run stops
$(SCHED_BUILD)/obj/Vdlp_sched_tb: $(SCHED_SOURCES) rtl/core/dlp_core.f
	mkdir -p $(@D)
	verilator $(SCHED_VFLAGS) -Mdir $(@D)

$(SCHED_BUILD)/reduced/Vdlp_sched_tb: $(SCHED_SOURCES) rtl/core/dlp_core.f
	mkdir -p $(@D)
	verilator $(SCHED_VFLAGS) -GLANES=64 -GSLOTS=2 -GV2C_DEPTH=20 -Mdir $(@D)

SCHED_VECTORS := dv/unit/dlp_sched/gen_vectors.py $(wildcard dv/model/dlp_model/*.py)

$(SCHED_BUILD)/seed$(SCHED_SEED)/runs.txt: $(SCHED_VECTORS)
	python3 dv/unit/dlp_sched/gen_vectors.py --out $(@D) --seed $(SCHED_SEED)

$(SCHED_BUILD)/reduced_seed$(SCHED_SEED)/runs.txt: $(SCHED_VECTORS)
	python3 dv/unit/dlp_sched/gen_vectors.py --out $(@D) --seed $(SCHED_SEED) --lanes 64

.PHONY: unit-dlp_sched efficiency-dlp_sched
unit-dlp_sched: $(SCHED_BUILD)/obj/Vdlp_sched_tb $(SCHED_BUILD)/reduced/Vdlp_sched_tb \
		$(SCHED_BUILD)/seed$(SCHED_SEED)/runs.txt $(SCHED_BUILD)/reduced_seed$(SCHED_SEED)/runs.txt
	$(SCHED_BUILD)/reduced/Vdlp_sched_tb $(SCHED_RUN) \
		+vectors=$(SCHED_BUILD)/reduced_seed$(SCHED_SEED)
	$(SCHED_BUILD)/obj/Vdlp_sched_tb $(SCHED_RUN) +vectors=$(SCHED_BUILD)/seed$(SCHED_SEED)

# every lifting size of both base graphs
efficiency-dlp_sched: $(SCHED_BUILD)/obj/Vdlp_sched_tb
	$(PYTHON) scripts/efficiency.py --bench $(SCHED_BUILD)/obj/Vdlp_sched_tb \
		--out $(SCHED_BUILD)/efficiency
