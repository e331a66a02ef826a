UNIT_TESTS += unit-dlp_shift

SHIFT_BUILD := $(BUILD)/core/unit/dlp_shift
SHIFT_SEED ?= $(or $(SEED),1)
SHIFT_VFLAGS := --binary --timing --assert -j 4 -Wno-fatal --x-assign unique --x-initial unique \
	--top-module dlp_shift_tb -f rtl/core/dlp_shift.f dv/unit/dlp_shift/dlp_shift_tb.sv
SHIFT_SOURCES := rtl/pkg/dlp_pkg.sv rtl/core/dlp_shift.sv rtl/checkers/dlp_shift_chk.sv \
	dv/unit/dlp_shift/dlp_shift_tb.sv
SHIFT_RUN := +verilator+rand+reset+2 +verilator+seed+$(SHIFT_SEED)

# single-segment builds at both widths, and the segmented build of the core
$(SHIFT_BUILD)/w10/Vdlp_shift_tb: $(SHIFT_SOURCES)
	mkdir -p $(@D)
	verilator $(SHIFT_VFLAGS) -Mdir $(SHIFT_BUILD)/w10

$(SHIFT_BUILD)/w1/Vdlp_shift_tb: $(SHIFT_SOURCES)
	mkdir -p $(@D)
	verilator $(SHIFT_VFLAGS) -DSHIFT_WIDTH=1 -Mdir $(SHIFT_BUILD)/w1

$(SHIFT_BUILD)/w10_segmented/Vdlp_shift_tb: $(SHIFT_SOURCES)
	mkdir -p $(@D)
	verilator $(SHIFT_VFLAGS) -DSHIFT_SEGMENTED -Mdir $(SHIFT_BUILD)/w10_segmented

.PHONY: unit-dlp_shift
unit-dlp_shift: $(SHIFT_BUILD)/w10/Vdlp_shift_tb $(SHIFT_BUILD)/w1/Vdlp_shift_tb \
		$(SHIFT_BUILD)/w10_segmented/Vdlp_shift_tb
	$(SHIFT_BUILD)/w10/Vdlp_shift_tb $(SHIFT_RUN)
	$(SHIFT_BUILD)/w1/Vdlp_shift_tb $(SHIFT_RUN)
	$(SHIFT_BUILD)/w10_segmented/Vdlp_shift_tb $(SHIFT_RUN)
