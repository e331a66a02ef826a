TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb
TB_BIN := $(TB_BUILD)/obj/Vtb_top
TB_CASES := dv/tests/cases
TB_LIST := rtl/dlp_top.f
TB_JOBS ?= 4
VECTOR_DIR ?= $(BUILD)/vectors
TB_MODEL_SOURCES := $(wildcard dv/model/dlp_model/*.py)

# top-level tests in the order of bring-up
TOP_TESTS := \
	example_hi \
	z_sweep \
	harq_rv_sweep \
	qm_sweep \
	rep_e_gt_ncb \
	ncb_limited_rv3 \
	filler_span \
	c1_crc16 \
	c1_crc24a \
	multi_cb \
	back_to_back \
	random_latency \
	harq_sat4 \
	same_harq_raw \
	axi_error_harq \
	axi_error_write \
	desc_fetch_error \
	preempt_storm \
	preempt_sweep \
	example_hi_loaded \
	budget_edges \
	budget_slow_memory \
	desc_check \
	reset_mid_traffic \
	reset_mid_load \
	reset_early \
	abort_queued \
	abort_running \
	abort_stale \
	random_jobs \
	random_memory \
	regs_errors \
	budget_repetition \
	err_axi_read \
	err_axi_write \
	err_desc \
	err_apb \
	err_abort \
	err_late \
	err_overflow \
	err_merge \
	irq_lines \
	irq_set_wins \
	cov_lifting_sets \
	cov_regs \
	enc_example \
	enc_z_sweep \
	enc_rv_ncb \
	enc_qm_sweep \
	enc_loopback \
	enc_fence_raw \
	enc_dec_mixed \
	enc_preempt_storm \
	enc_abort \
	enc_axi_error \
	enc_budget_edges \
	enc_fe_rate \
	ring_wrap \
	err_log_burst \
	out_backpressure \
	enc_offer_wait \
	abort_at_record \
	ar_backpressure \
	err_abort_apb \
	out_record_wait \
	harq_sat4_bg1 \
	enc_rate_cross \
	preempt_last_layer \
	enc_copy_wait \
	abort_past_p \
	random_abort \
	random_abort_apart \
	enc_intake_sizes \
	enc_crc_span \
	enc_abort_sweep \
	enc_preempt_boundary \
	enc_desc_crc16_split \
	enc_desc_rules \
	harq_order_intake \
	read_error_charge_llr \
	read_error_charge_harq \
	harq_same_buffer_lat20 \
	harq_same_buffer_lat200 \
	harq_distinct_buffers \
	harq_table_full \
	desc_reject_burst \
	desc_fetch_burst_error \
	fe_read_ahead \
	abort_before_arrival \
	desc_check_qm6 \
	pending_intake \
	example_hi_small_z \
	pack_sizes \
	pack_early_term \
	pack_close \
	pack_preempt \
	pack_abort \
	pack_read_error \
	pack_ctrl_toggle \
	pack_reset \
	pack_off_same_image \
	random_small_z \
	random_small_z_memory \
	random_pack_mix \
	pack_mixed_caps \
	pack_harq_chain_lat20 \
	pack_harq_chain_lat200 \
	job_table_full \
	et_first_layer \
	record_clock_aw \
	hi_fetch_first \
	record_ring_priority \
	fe_read_ahead_tight \
	fe_read_ahead_ar_stall \
	late_at_budget

TB_TESTS += $(TOP_TESTS)

# further seeds that make test and make coverage run, as <test>:<seed>
TB_SEEDS += \
	random_abort:2 \
	random_abort:4 \
	random_small_z:2 \
	random_small_z:3 \
	random_small_z_memory:2 \
	random_small_z_memory:3 \
	random_pack_mix:2 \
	random_pack_mix:26 \
	random_pack_mix:48 \
	random_small_z_memory:29

TB_SOURCES := $(shell cat $(TB_DIR)/tb.f)
TB_RTL := $(shell grep -E '\.s?v$$' $(TB_LIST) 2>/dev/null)

TB_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(TB_JOBS) -Wno-fatal \
	--x-assign unique --x-initial unique


.PHONY: tb-build tb-vectors-% tb-test-%

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_LIST) $(TB_RTL) $(TB_SOURCES) $(TB_DIR)/tb.f
	@test -f $(TB_LIST) || { echo "tb: $(TB_LIST) is missing, the top level cannot be built"; exit 1; }
	mkdir -p $(TB_BUILD)/obj
	verilator $(TB_FLAGS) -f $(TB_LIST) -f $(TB_DIR)/tb.f --top-module tb_top \
		-Mdir $(TB_BUILD)/obj -o Vtb_top

# vectors of one scenario at the current SEED, remade when the scenario or the model changes;
# a random case first gets its jobs drawn from the seed
.PRECIOUS: $(VECTOR_DIR)/%_s$(SEED)/expect.hex
$(VECTOR_DIR)/%_s$(SEED)/expect.hex: $(TB_CASES)/%.json $(TB_MODEL_SOURCES) $(TB_DIR)/expand_case.py
	PYTHONPATH=dv/model $(PYTHON) $(TB_DIR)/expand_case.py $< $(SEED) $(TB_BUILD)/cases/$*_s$(SEED)
	PYTHONPATH=dv/model $(PYTHON) -m dlp_model.vectors --test $* --seed $(SEED) \
		--cases $(TB_BUILD)/cases/$*_s$(SEED) --out $(VECTOR_DIR)/$*_s$(SEED)

tb-vectors-%: $(VECTOR_DIR)/%_s$(SEED)/expect.hex
	@true

tb-test-%: $(TB_BIN) $(VECTOR_DIR)/%_s$(SEED)/expect.hex
	$(TB_DIR)/run_test.sh $(TB_BIN) $* $(SEED) $(VECTOR_DIR)/$*_s$(SEED) \
		$(TB_BUILD)/cases/$*_s$(SEED)/$*.json

# code blocks per cycle of normal-ring streams with packing on against the same streams with PACK_CTRL = 0,
# every run compared with the model as a top-level test
PACK_RATE_TARGETS += pack-rate-tb
PACK_RATE_CASES := pack_rate_bg2_z48 pack_rate_bg2_z48_off pack_rate_bg1_z96 pack_rate_bg1_z96_off
PACK_RATE_VECTORS := $(foreach case,$(PACK_RATE_CASES),$(VECTOR_DIR)/$(case)_s$(SEED)/expect.hex)

.PHONY: pack-rate-tb
pack-rate-tb: $(TB_BIN) $(PACK_RATE_VECTORS)
	failed=0; for case in $(PACK_RATE_CASES); do \
		$(TB_DIR)/run_test.sh $(TB_BIN) $$case $(SEED) $(VECTOR_DIR)/$${case}_s$(SEED) \
			$(TB_BUILD)/cases/$${case}_s$(SEED)/$$case.json > /dev/null || failed=1; \
	done; \
	$(PYTHON) scripts/pack_rate.py --logs $(TB_BUILD)/logs --vectors $(VECTOR_DIR) --seed $(SEED) \
		--pair pack_rate_bg2_z48 6 --pair pack_rate_bg1_z96 3.5 || failed=1; \
	exit $$failed
