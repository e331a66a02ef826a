UNIT_TESTS += unit-dlp_enc

ENC_BUILD := $(BUILD)/enc/unit/dlp_enc
ENC_SEED ?= $(or $(SEED),1)
ENC_SOURCES := $(shell cat rtl/enc/dlp_enc.f) dv/unit/dlp_enc/dlp_enc_tb.sv
ENC_VFLAGS := --binary --timing --assert -j $(or $(TB_JOBS),2) -Wno-fatal \
	--x-assign unique --x-initial unique --top-module dlp_enc_tb

$(ENC_BUILD)/obj/Vdlp_enc_tb: $(ENC_SOURCES) rtl/enc/dlp_enc.f
	mkdir -p $(@D)
	verilator $(ENC_VFLAGS) -Mdir $(@D) -f rtl/enc/dlp_enc.f dv/unit/dlp_enc/dlp_enc_tb.sv

$(ENC_BUILD)/seed$(ENC_SEED)/jobs.txt: dv/unit/dlp_enc/gen_vectors.py $(wildcard dv/model/dlp_model/*.py)
	$(PYTHON) dv/unit/dlp_enc/gen_vectors.py --seed $(ENC_SEED) --out $(@D)

.PHONY: unit-dlp_enc
unit-dlp_enc: $(ENC_BUILD)/obj/Vdlp_enc_tb $(ENC_BUILD)/seed$(ENC_SEED)/jobs.txt
	$(ENC_BUILD)/obj/Vdlp_enc_tb +vectors=$(ENC_BUILD)/seed$(ENC_SEED) \
		+verilator+rand+reset+2 +verilator+seed+$(ENC_SEED)
