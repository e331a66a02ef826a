UNIT_TESTS += unit-dlp_rrec

RREC_BUILD := $(BUILD)/front/unit/dlp_rrec
RREC_SEED ?= $(or $(SEED),1)
RREC_SOURCES := $(shell cat rtl/front/dlp_front.f) dv/unit/dlp_rrec/dlp_rrec_tb.sv
RREC_VFLAGS := --binary --timing --assert -j 3 -Wno-fatal --x-assign unique --x-initial unique \
	--top-module dlp_rrec_tb -f rtl/front/dlp_front.f dv/unit/dlp_rrec/dlp_rrec_tb.sv

$(RREC_BUILD)/Vdlp_rrec_tb: $(RREC_SOURCES)
	mkdir -p $(@D)
	verilator $(RREC_VFLAGS) -Mdir $(RREC_BUILD)

$(RREC_BUILD)/cases_$(RREC_SEED).txt: dv/unit/dlp_rrec/gen_cases.py $(wildcard dv/model/dlp_model/*.py)
	mkdir -p $(@D)
	$(PYTHON) dv/unit/dlp_rrec/gen_cases.py --seed $(RREC_SEED) --out $@

.PHONY: unit-dlp_rrec
unit-dlp_rrec: $(RREC_BUILD)/Vdlp_rrec_tb $(RREC_BUILD)/cases_$(RREC_SEED).txt
	$(RREC_BUILD)/Vdlp_rrec_tb +cases=$(RREC_BUILD)/cases_$(RREC_SEED).txt +seed=$(RREC_SEED) \
		+verilator+rand+reset+2 +verilator+seed+$(RREC_SEED)
