# flow settings of single layout runs, added to those of config.mk

# the 1-bit shifter's nine mux levels cross up to 256 lanes, and at 40 % its detailed routing
# still had 1,539 violations after three passes, so it gets a larger core
dlp_shift_WIDTH1_SETTINGS := CORE_UTILIZATION=25 PLACE_DENSITY=0.50

# parts of the units above one run, each a run of its own beside those of the plan; a sub-module
# gets the parameters its parent passes it in the 384-lane instance, and a reduced size says so
# in its name
PNR_PARTS := dlp_llrmem_load dlp_llrmem_pack dlp_llrmem_app dlp_llrmem_fwd dlp_llrmem_rec_LANES96 \
	dlp_enc_intake dlp_enc_parity dlp_enc_cwbuf dlp_enc_copy dlp_enc_rm dlp_enc_wr \
	dlp_rrec_ctx dlp_rrec_fetch dlp_rrec_seg dlp_rrec_fin \
	dlp_jobq_disp dlp_jobq_abort dlp_jobq_check dlp_jobq_log dlp_jobq_ring dlp_jobq_logic \
	dlp_sched_fetch dlp_sched_seg \
	dlp_out_place dlp_out_crc dlp_out_queue \
	dlp_cnu_LANES32 dlp_shift_WIDTH10_LANES64 dlp_term_LANES192

# decoder memories by function
dlp_llrmem_load_MODULE := dlp_llrmem_load
dlp_llrmem_load_PARAMS := LANES 384
dlp_llrmem_pack_MODULE := dlp_llrmem_pack
dlp_llrmem_pack_PARAMS := LANES 384
dlp_llrmem_app_MODULE := dlp_llrmem_app
dlp_llrmem_app_PARAMS := LANES 384
dlp_llrmem_fwd_MODULE := dlp_llrmem_fwd
dlp_llrmem_fwd_PARAMS := LANES 384

# encoder stages, the parity stage with its 1-bit shifter
dlp_enc_intake_MODULE := dlp_enc_intake
dlp_enc_parity_MODULE := dlp_enc_parity
dlp_enc_cwbuf_MODULE := dlp_enc_cwbuf
dlp_enc_copy_MODULE := dlp_enc_copy
dlp_enc_rm_MODULE := dlp_enc_rm
dlp_enc_wr_MODULE := dlp_enc_wr
dlp_enc_wr_PARAMS := BEAT_DEPTH 16

# rate recovery, one context and fetch per priority
dlp_rrec_ctx_MODULE := dlp_rrec_ctx
dlp_rrec_ctx_PARAMS := QM_MAX 8 ROWS_W 9
dlp_rrec_fetch_MODULE := dlp_rrec_fetch
dlp_rrec_seg_MODULE := dlp_rrec_seg
dlp_rrec_seg_PARAMS := QM_MAX 8
dlp_rrec_fin_MODULE := dlp_rrec_fin
dlp_rrec_fin_PARAMS := ROWS_W 9 OUT_DEPTH 4

# job queue, the dispatcher, abort search and field check of the normal ring, and the error log
dlp_jobq_disp_MODULE := dlp_jobq_disp
dlp_jobq_disp_PARAMS := RING_HI 0
# head_i reaches drop_valid_o and drop_tag_o without a flop, which misses the clock by up to 61 ps
# between the two port delays but starts at a flop inside the ring
dlp_jobq_abort_MODULE := dlp_jobq_abort
dlp_jobq_abort_PARAMS := POS_W 16 JOBS 32
dlp_jobq_check_MODULE := dlp_jobq_check
dlp_jobq_check_PARAMS := JOB_W 5 DELAY 29
dlp_jobq_log_MODULE := dlp_jobq_log
dlp_jobq_log_PARAMS := SOURCES 12
# the normal ring and dlp_jobq itself, each without the sub-modules above, which are cut out and
# leave their pins as ports
dlp_jobq_ring_MODULE := dlp_jobq_ring
dlp_jobq_ring_PARAMS := RING_HI 0 JOBS 32 FETCH_BURSTS 2
dlp_jobq_ring_SETTINGS := DLP_CUT_UNITS="dlp_jobq_check dlp_jobq_disp dlp_jobq_abort"
dlp_jobq_logic_MODULE := dlp_jobq
# the logic of dlp_jobq leaves out the wires that pass from one cut sub-module to another or to a
# port without a gate, because they belong to the assembly
dlp_jobq_logic_SETTINGS := DLP_CUT_UNITS="dlp_jobq_ring dlp_jobq_log" DLP_DROP_FEEDTHROUGHS=1

# sequencer, the fetch and the segment state of one context
dlp_sched_fetch_MODULE := dlp_sched_fetch
dlp_sched_seg_MODULE := dlp_sched_seg

# output, the placement with its 1-bit shifter
dlp_out_place_MODULE := dlp_out_place
dlp_out_place_PARAMS := LANES 384
dlp_out_crc_MODULE := dlp_out_crc
dlp_out_queue_MODULE := dlp_out_queue

# reduced lane counts, the record module among them because it maps to 133,472 cells at 384
# lanes
dlp_llrmem_rec_LANES96_MODULE := dlp_llrmem_rec
dlp_llrmem_rec_LANES96_PARAMS := LANES 96 SLOTS 8
dlp_cnu_LANES32_MODULE := dlp_cnu
dlp_cnu_LANES32_PARAMS := LANES 32
dlp_shift_WIDTH10_LANES64_MODULE := dlp_shift
dlp_shift_WIDTH10_LANES64_PARAMS := LANES 64 WIDTH 10 SEGMENTS_MAX 8
# the per-segment reduction of dlp_term at 384 lanes did not finish detailed routing within 14 GB
dlp_term_LANES192_MODULE := dlp_term
dlp_term_LANES192_PARAMS := LANES 192

# A part cut at a wide interface has more ports than a 40 % core has pin positions on its edge
# (about ten per micrometre), so these runs get a larger core.
dlp_llrmem_load_SETTINGS := CORE_UTILIZATION=20
dlp_llrmem_fwd_SETTINGS := CORE_UTILIZATION=4
dlp_llrmem_rec_LANES96_SETTINGS := CORE_UTILIZATION=25
dlp_cnu_LANES32_SETTINGS := CORE_UTILIZATION=20
dlp_jobq_ring_SETTINGS += CORE_UTILIZATION=25 FASTROUTE_TCL=$(abspath syn/pnr_fastroute_ring.tcl)
# the 2,007 ports of dlp_jobq without its rings, log and feedthroughs face 789 um2 of cells
dlp_jobq_logic_SETTINGS += CORE_UTILIZATION=15

# the queues' 26 register files left global routing congested at 40 %
dlp_out_queue_SETTINGS := CORE_UTILIZATION=20 PLACE_DENSITY=0.50
