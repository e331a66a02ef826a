UNIT_TESTS += unit-dlp_enc_code

ENC_CODE_BUILD := $(BUILD)/enc/unit/dlp_enc_code
ENC_CODE_SEED ?= $(or $(SEED),1)
ENC_CODE_RTL := rtl/pkg/dlp_pkg.sv rtl/pkg/dlp_bg_pkg.sv rtl/common/dlp_ram_1r1w.sv \
	rtl/core/dlp_shift.sv rtl/out/dlp_crc.sv rtl/enc/dlp_enc_intake_pkg.sv \
	rtl/enc/dlp_enc_parity_pkg.sv rtl/enc/dlp_enc_intake_crc.sv rtl/enc/dlp_enc_intake_app.sv \
	rtl/enc/dlp_enc_intake_beat.sv rtl/enc/dlp_enc_intake_seg.sv rtl/enc/dlp_enc_intake_col.sv \
	rtl/common/dlp_cmd_queue.sv rtl/common/dlp_rdgen.sv rtl/enc/dlp_enc_intake_rd.sv \
	rtl/enc/dlp_enc_intake.sv rtl/enc/dlp_enc_parity.sv rtl/enc/dlp_enc_cwbuf.sv rtl/enc/dlp_enc_code.sv
ENC_CODE_SOURCES := $(ENC_CODE_RTL) rtl/checkers/dlp_shift_chk.sv rtl/checkers/dlp_cmd_queue_chk.sv \
	rtl/checkers/dlp_enc_code_chk.sv \
	rtl/checkers/dlp_enc_parity_chk.sv dv/unit/dlp_enc_code/dlp_enc_code_tb.sv
ENC_CODE_VFLAGS := --binary --timing --assert -j $(or $(TB_JOBS),2) -Wno-fatal \
	--x-assign unique --x-initial unique --top-module dlp_enc_code_tb

$(ENC_CODE_BUILD)/obj/Vdlp_enc_code_tb: $(ENC_CODE_SOURCES)
	mkdir -p $(@D)
	verilator $(ENC_CODE_VFLAGS) -Mdir $(@D) $(ENC_CODE_SOURCES)

$(ENC_CODE_BUILD)/vectors_$(ENC_CODE_SEED).txt: dv/unit/dlp_enc_code/gen_vectors.py \
		$(wildcard dv/model/dlp_model/*.py)
	mkdir -p $(@D)
	$(PYTHON) dv/unit/dlp_enc_code/gen_vectors.py --seed $(ENC_CODE_SEED) --out $@

.PHONY: unit-dlp_enc_code
unit-dlp_enc_code: $(ENC_CODE_BUILD)/obj/Vdlp_enc_code_tb $(ENC_CODE_BUILD)/vectors_$(ENC_CODE_SEED).txt
	$(ENC_CODE_BUILD)/obj/Vdlp_enc_code_tb +vectors=$(ENC_CODE_BUILD)/vectors_$(ENC_CODE_SEED).txt \
		+verilator+rand+reset+2 +verilator+seed+$(ENC_CODE_SEED)
