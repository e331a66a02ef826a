UNIT_TESTS += unit-dlp_cnu

CNU_BUILD := $(BUILD)/core/unit/dlp_cnu
CNU_SEED ?= $(or $(SEED),1)
CNU_SOURCES := rtl/pkg/dlp_pkg.sv rtl/core/dlp_cnu_lane.sv rtl/core/dlp_cnu.sv \
	rtl/checkers/dlp_cnu_chk.sv dv/unit/dlp_cnu/dlp_cnu_tb.sv

$(CNU_BUILD)/obj/Vdlp_cnu_tb: $(CNU_SOURCES)
	mkdir -p $(@D)
	verilator --binary --timing --assert -j 4 -Wno-fatal --x-assign unique --x-initial unique \
		--top-module dlp_cnu_tb -f rtl/core/dlp_cnu.f dv/unit/dlp_cnu/dlp_cnu_tb.sv -Mdir $(@D)

$(CNU_BUILD)/seed$(CNU_SEED)/cycles.txt: dv/unit/dlp_cnu/gen_vectors.py $(wildcard dv/model/dlp_model/*.py)
	python3 dv/unit/dlp_cnu/gen_vectors.py --out $(@D) --seed $(CNU_SEED)

.PHONY: unit-dlp_cnu
unit-dlp_cnu: $(CNU_BUILD)/obj/Vdlp_cnu_tb $(CNU_BUILD)/seed$(CNU_SEED)/cycles.txt
	$(CNU_BUILD)/obj/Vdlp_cnu_tb +verilator+rand+reset+2 +verilator+seed+$(CNU_SEED) \
		+vectors=$(CNU_BUILD)/seed$(CNU_SEED)
