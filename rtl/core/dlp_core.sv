module dlp_core #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned V2C_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // PACK_CTRL.PACK_EN
    input logic regs_core_pack_en_i,

    // load port, one task offer per priority
    input  logic                   [1:0] rrec_core_task_valid_i,
    output logic                   [1:0] rrec_core_task_ready_o,
    input  dlp_pkg::dlp_cb_task_t  [1:0] rrec_core_task_i,
    input  logic                         rrec_core_beat_valid_i,
    output logic                         rrec_core_beat_ready_o,
    input  dlp_pkg::dlp_fin_beat_t       rrec_core_beat_i,

    // decode results, index = prio
    output logic                   [1:0] core_out_done_valid_o,
    input  logic                   [1:0] core_out_done_ready_i,
    output dlp_pkg::dlp_dec_done_t [1:0] core_out_done_o,

    // readout
    input  logic                          out_core_rd_valid_i,
    input  logic [   dlp_pkg::BANK_W-1:0] out_core_rd_bank_i,
    input  logic [    dlp_pkg::COL_W-1:0] out_core_rd_col_i,
    input  logic [dlp_pkg::SEG_IDX_W-1:0] out_core_rd_segment_i,
    output logic                          core_out_rd_valid_o,
    output logic [             LANES-1:0] core_out_rd_data_o,
    input  logic                          out_core_release_valid_i,
    input  logic [   dlp_pkg::BANK_W-1:0] out_core_release_bank_i
);

  import dlp_pkg::*;

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned IDX_W = $clog2(V2C_DEPTH);

  typedef logic [LANES-1:0][APP_W-1:0] word_t;

  // bank hand-over
  logic         [         1:0]             llrmem_sched_runnable;
  logic         [         1:0][BANK_W-1:0] llrmem_sched_bank;
  dlp_cb_task_t [         1:0]             llrmem_sched_task;
  logic         [         1:0]             sched_llrmem_start;
  logic         [         1:0]             sched_llrmem_done;

  // termination
  logic         [         1:0]             sched_term_start;
  logic         [         1:0][   Z_W-1:0] sched_term_z;
  logic                                    sched_term_rd_valid_s3;
  logic                                    sched_term_rd_first_s3;
  logic                                    sched_term_rd_last_s3;
  logic                                    sched_term_rd_ctx_s3;
  logic                                    sched_term_rd_parity_s3;
  logic                                    sched_term_wr_valid_s5;
  logic                                    sched_term_wr_valid_s6;
  logic                                    sched_term_wr_ctx_s6;
  logic                                    sched_term_wr_parity_s6;
  logic                                    sched_term_wr_iter_end_s6;
  logic                                    term_sched_decide_valid;
  logic                                    term_sched_decide_ctx;

  // APP path
  logic                                    sched_llrmem_app_rd_en_s0;
  logic         [  BANK_W-1:0]             sched_llrmem_app_rd_bank_s0;
  logic         [   COL_W-1:0]             sched_llrmem_app_rd_col_s0;
  logic                                    sched_llrmem_app_wr_en_s6;
  logic         [  BANK_W-1:0]             sched_llrmem_app_wr_bank_s6;
  logic         [   COL_W-1:0]             sched_llrmem_app_wr_col_s6;
  word_t                                   llrmem_shift_app_s1;
  logic                                    sched_shift_valid_s1;
  logic         [     Z_W-1:0]             sched_shift_z_s1;
  logic         [     Z_W-1:0]             sched_shift_amount_s1;
  logic                                    shift_cnu_valid_s3;
  word_t                                   shift_cnu_app_s3;
  logic         [   LANES-1:0]             shift_sign_s3;

  // message store and check-node reads
  logic                                    sched_llrmem_msg_rd_en_s2;
  logic                                    sched_llrmem_msg_rd_ctx_s2;
  logic         [ LAYER_W-1:0]             sched_llrmem_msg_rd_layer_s2;
  dlp_c2v_rec_t [   LANES-1:0]             llrmem_cnu_rec_s3;
  logic                                    sched_cnu_rd_valid_s3;
  logic                                    sched_cnu_rd_first_s3;
  logic                                    sched_cnu_rd_last_s3;
  logic         [   DEG_W-1:0]             sched_cnu_rd_pos_s3;
  logic                                    sched_cnu_rd_msg_zero_s3;
  logic         [OFFSET_W-1:0]             sched_cnu_rd_offset_s3;
  word_t                                   cnu_llrmem_v2c_s3;

  // V2C buffer
  logic                                    sched_llrmem_v2c_wr_en_s3;
  logic         [   IDX_W-1:0]             sched_llrmem_v2c_wr_idx_s3;
  logic                                    sched_llrmem_v2c_rd_en_s4;
  logic         [   IDX_W-1:0]             sched_llrmem_v2c_rd_idx_s4;
  word_t                                   llrmem_cnu_v2c_s5;
  logic         [   LANES-1:0]             llrmem_term_sign_s5;

  // records and check-node writes
  logic                                    cnu_rec_valid_s5;
  dlp_c2v_rec_t [   LANES-1:0]             cnu_llrmem_rec_s5;
  logic                                    sched_llrmem_rec_wr_en_s5;
  logic                                    sched_llrmem_rec_wr_ctx_s5;
  logic         [ LAYER_W-1:0]             sched_llrmem_rec_wr_layer_s5;
  logic         [  SLOT_W-1:0]             sched_llrmem_rec_wr_slot_s5;
  logic                                    sched_llrmem_rec_rd_en_s4;
  logic         [  SLOT_W-1:0]             sched_llrmem_rec_rd_slot_s4;
  logic         [         1:0]             sched_llrmem_rec_sel_s5;
  logic                                    sched_llrmem_rec_hold_s5;
  logic                                    sched_llrmem_rec_hold_acc_s5;
  dlp_c2v_rec_t [   LANES-1:0]             llrmem_cnu_rec_s5;
  logic                                    sched_cnu_wr_valid_s5;
  logic         [   DEG_W-1:0]             sched_cnu_wr_pos_s5;
  logic         [OFFSET_W-1:0]             sched_cnu_wr_offset_s5;
  logic                                    cnu_wr_valid_s6;
  word_t                                   cnu_llrmem_app_s6;
  logic         [   LANES-1:0]             cnu_term_sign_s6;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      shift_sign_s3[lane] = shift_cnu_app_s3[lane][APP_W-1];
      cnu_term_sign_s6[lane] = cnu_llrmem_app_s6[lane][APP_W-1];
    end
  end

  // pack hand-over and per-segment termination
  logic          [             1:0][  SEGMENTS_W-1:0]             llrmem_sched_segments;
  logic          [             1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] llrmem_sched_caps;
  dlp_pack_res_t [             1:0]                               sched_llrmem_res;
  logic          [             1:0][  SEGMENTS_W-1:0]             sched_term_segments;
  logic          [SEGMENTS_MAX-1:0]                               term_sched_decide_stop;
  logic          [SEGMENTS_MAX-1:0]                               sched_llrmem_app_wr_frozen_s6;
  logic          [  SEGMENTS_W-1:0]                               sched_shift_segments_s1;

  dlp_llrmem #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .V2C_DEPTH(V2C_DEPTH)
  ) u_llrmem (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .rrec_core_task_valid_i         (rrec_core_task_valid_i),
      .rrec_core_task_ready_o         (rrec_core_task_ready_o),
      .rrec_core_task_i               (rrec_core_task_i),
      .rrec_core_beat_valid_i         (rrec_core_beat_valid_i),
      .rrec_core_beat_ready_o         (rrec_core_beat_ready_o),
      .rrec_core_beat_i               (rrec_core_beat_i),
      .regs_core_pack_en_i            (regs_core_pack_en_i),
      .llrmem_sched_runnable_o        (llrmem_sched_runnable),
      .llrmem_sched_bank_o            (llrmem_sched_bank),
      .llrmem_sched_task_o            (llrmem_sched_task),
      .llrmem_sched_segments_o        (llrmem_sched_segments),
      .llrmem_sched_caps_o            (llrmem_sched_caps),
      .sched_llrmem_start_i           (sched_llrmem_start),
      .sched_llrmem_done_i            (sched_llrmem_done),
      .sched_llrmem_res_i             (sched_llrmem_res),
      .core_out_done_valid_o          (core_out_done_valid_o),
      .core_out_done_ready_i          (core_out_done_ready_i),
      .core_out_done_o                (core_out_done_o),
      .out_core_rd_valid_i            (out_core_rd_valid_i),
      .out_core_rd_bank_i             (out_core_rd_bank_i),
      .out_core_rd_col_i              (out_core_rd_col_i),
      .out_core_rd_segment_i          (out_core_rd_segment_i),
      .core_out_rd_valid_o            (core_out_rd_valid_o),
      .core_out_rd_data_o             (core_out_rd_data_o),
      .out_core_release_valid_i       (out_core_release_valid_i),
      .out_core_release_bank_i        (out_core_release_bank_i),
      .sched_llrmem_app_rd_en_s0_i    (sched_llrmem_app_rd_en_s0),
      .sched_llrmem_app_rd_bank_s0_i  (sched_llrmem_app_rd_bank_s0),
      .sched_llrmem_app_rd_col_s0_i   (sched_llrmem_app_rd_col_s0),
      .llrmem_shift_app_s1_o          (llrmem_shift_app_s1),
      .sched_llrmem_app_wr_en_s6_i    (sched_llrmem_app_wr_en_s6),
      .sched_llrmem_app_wr_bank_s6_i  (sched_llrmem_app_wr_bank_s6),
      .sched_llrmem_app_wr_col_s6_i   (sched_llrmem_app_wr_col_s6),
      .sched_llrmem_app_wr_frozen_s6_i(sched_llrmem_app_wr_frozen_s6),
      .cnu_llrmem_app_s6_i            (cnu_llrmem_app_s6),
      .sched_llrmem_msg_rd_en_s2_i    (sched_llrmem_msg_rd_en_s2),
      .sched_llrmem_msg_rd_ctx_s2_i   (sched_llrmem_msg_rd_ctx_s2),
      .sched_llrmem_msg_rd_layer_s2_i (sched_llrmem_msg_rd_layer_s2),
      .llrmem_cnu_rec_s3_o            (llrmem_cnu_rec_s3),
      .sched_llrmem_v2c_wr_en_s3_i    (sched_llrmem_v2c_wr_en_s3),
      .sched_llrmem_v2c_wr_idx_s3_i   (sched_llrmem_v2c_wr_idx_s3),
      .cnu_llrmem_v2c_s3_i            (cnu_llrmem_v2c_s3),
      .shift_llrmem_sign_s3_i         (shift_sign_s3),
      .sched_llrmem_v2c_rd_en_s4_i    (sched_llrmem_v2c_rd_en_s4),
      .sched_llrmem_v2c_rd_idx_s4_i   (sched_llrmem_v2c_rd_idx_s4),
      .llrmem_cnu_v2c_s5_o            (llrmem_cnu_v2c_s5),
      .llrmem_term_sign_s5_o          (llrmem_term_sign_s5),
      .sched_llrmem_rec_wr_en_s5_i    (sched_llrmem_rec_wr_en_s5),
      .sched_llrmem_rec_wr_ctx_s5_i   (sched_llrmem_rec_wr_ctx_s5),
      .sched_llrmem_rec_wr_layer_s5_i (sched_llrmem_rec_wr_layer_s5),
      .sched_llrmem_rec_wr_slot_s5_i  (sched_llrmem_rec_wr_slot_s5),
      .cnu_llrmem_rec_s5_i            (cnu_llrmem_rec_s5),
      .sched_llrmem_rec_rd_en_s4_i    (sched_llrmem_rec_rd_en_s4),
      .sched_llrmem_rec_rd_slot_s4_i  (sched_llrmem_rec_rd_slot_s4),
      .sched_llrmem_rec_sel_s5_i      (sched_llrmem_rec_sel_s5),
      .sched_llrmem_rec_hold_s5_i     (sched_llrmem_rec_hold_s5),
      .sched_llrmem_rec_hold_acc_s5_i (sched_llrmem_rec_hold_acc_s5),
      .llrmem_cnu_rec_s5_o            (llrmem_cnu_rec_s5)
  );

  dlp_sched #(
      .SLOTS    (SLOTS),
      .V2C_DEPTH(V2C_DEPTH)
  ) u_sched (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .llrmem_sched_runnable_i        (llrmem_sched_runnable),
      .llrmem_sched_bank_i            (llrmem_sched_bank),
      .llrmem_sched_task_i            (llrmem_sched_task),
      .llrmem_sched_segments_i        (llrmem_sched_segments),
      .llrmem_sched_caps_i            (llrmem_sched_caps),
      .sched_llrmem_start_o           (sched_llrmem_start),
      .sched_llrmem_done_o            (sched_llrmem_done),
      .sched_llrmem_res_o             (sched_llrmem_res),
      .sched_term_start_o             (sched_term_start),
      .sched_term_z_o                 (sched_term_z),
      .sched_term_segments_o          (sched_term_segments),
      .sched_term_rd_valid_s3_o       (sched_term_rd_valid_s3),
      .sched_term_rd_first_s3_o       (sched_term_rd_first_s3),
      .sched_term_rd_last_s3_o        (sched_term_rd_last_s3),
      .sched_term_rd_ctx_s3_o         (sched_term_rd_ctx_s3),
      .sched_term_rd_parity_s3_o      (sched_term_rd_parity_s3),
      .sched_term_wr_valid_s5_o       (sched_term_wr_valid_s5),
      .sched_term_wr_valid_s6_o       (sched_term_wr_valid_s6),
      .sched_term_wr_ctx_s6_o         (sched_term_wr_ctx_s6),
      .sched_term_wr_parity_s6_o      (sched_term_wr_parity_s6),
      .sched_term_wr_iter_end_s6_o    (sched_term_wr_iter_end_s6),
      .term_sched_decide_valid_i      (term_sched_decide_valid),
      .term_sched_decide_ctx_i        (term_sched_decide_ctx),
      .term_sched_decide_stop_i       (term_sched_decide_stop),
      .sched_llrmem_app_rd_en_s0_o    (sched_llrmem_app_rd_en_s0),
      .sched_llrmem_app_rd_bank_s0_o  (sched_llrmem_app_rd_bank_s0),
      .sched_llrmem_app_rd_col_s0_o   (sched_llrmem_app_rd_col_s0),
      .sched_llrmem_app_wr_en_s6_o    (sched_llrmem_app_wr_en_s6),
      .sched_llrmem_app_wr_bank_s6_o  (sched_llrmem_app_wr_bank_s6),
      .sched_llrmem_app_wr_col_s6_o   (sched_llrmem_app_wr_col_s6),
      .sched_llrmem_app_wr_frozen_s6_o(sched_llrmem_app_wr_frozen_s6),
      .sched_shift_valid_s1_o         (sched_shift_valid_s1),
      .sched_shift_z_s1_o             (sched_shift_z_s1),
      .sched_shift_segments_s1_o      (sched_shift_segments_s1),
      .sched_shift_amount_s1_o        (sched_shift_amount_s1),
      .sched_llrmem_msg_rd_en_s2_o    (sched_llrmem_msg_rd_en_s2),
      .sched_llrmem_msg_rd_ctx_s2_o   (sched_llrmem_msg_rd_ctx_s2),
      .sched_llrmem_msg_rd_layer_s2_o (sched_llrmem_msg_rd_layer_s2),
      .sched_cnu_rd_valid_s3_o        (sched_cnu_rd_valid_s3),
      .sched_cnu_rd_first_s3_o        (sched_cnu_rd_first_s3),
      .sched_cnu_rd_last_s3_o         (sched_cnu_rd_last_s3),
      .sched_cnu_rd_pos_s3_o          (sched_cnu_rd_pos_s3),
      .sched_cnu_rd_msg_zero_s3_o     (sched_cnu_rd_msg_zero_s3),
      .sched_cnu_rd_offset_s3_o       (sched_cnu_rd_offset_s3),
      .sched_llrmem_v2c_wr_en_s3_o    (sched_llrmem_v2c_wr_en_s3),
      .sched_llrmem_v2c_wr_idx_s3_o   (sched_llrmem_v2c_wr_idx_s3),
      .sched_llrmem_v2c_rd_en_s4_o    (sched_llrmem_v2c_rd_en_s4),
      .sched_llrmem_v2c_rd_idx_s4_o   (sched_llrmem_v2c_rd_idx_s4),
      .sched_llrmem_rec_wr_en_s5_o    (sched_llrmem_rec_wr_en_s5),
      .sched_llrmem_rec_wr_ctx_s5_o   (sched_llrmem_rec_wr_ctx_s5),
      .sched_llrmem_rec_wr_layer_s5_o (sched_llrmem_rec_wr_layer_s5),
      .sched_llrmem_rec_wr_slot_s5_o  (sched_llrmem_rec_wr_slot_s5),
      .sched_llrmem_rec_rd_en_s4_o    (sched_llrmem_rec_rd_en_s4),
      .sched_llrmem_rec_rd_slot_s4_o  (sched_llrmem_rec_rd_slot_s4),
      .sched_llrmem_rec_sel_s5_o      (sched_llrmem_rec_sel_s5),
      .sched_llrmem_rec_hold_s5_o     (sched_llrmem_rec_hold_s5),
      .sched_llrmem_rec_hold_acc_s5_o (sched_llrmem_rec_hold_acc_s5),
      .sched_cnu_wr_valid_s5_o        (sched_cnu_wr_valid_s5),
      .sched_cnu_wr_pos_s5_o          (sched_cnu_wr_pos_s5),
      .sched_cnu_wr_offset_s5_o       (sched_cnu_wr_offset_s5)
  );

  dlp_shift #(
      .LANES(LANES),
      .WIDTH(APP_W),
      .SEGMENTS_MAX(dlp_pkg::SEGMENTS_MAX)
  ) u_shift (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (sched_shift_valid_s1),
      .in_z_i       (sched_shift_z_s1),
      .in_segments_i(sched_shift_segments_s1),
      .in_amount_i  (sched_shift_amount_s1),
      .in_inverse_i (1'b0),
      .in_data_i    (llrmem_shift_app_s1),
      .out_valid_o  (shift_cnu_valid_s3),
      .out_data_o   (shift_cnu_app_s3)
  );

  dlp_cnu #(
      .LANES(LANES)
  ) u_cnu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_valid_s3_i     (sched_cnu_rd_valid_s3),
      .rd_first_s3_i     (sched_cnu_rd_first_s3),
      .rd_last_s3_i      (sched_cnu_rd_last_s3),
      .rd_pos_s3_i       (sched_cnu_rd_pos_s3),
      .rd_msg_zero_s3_i  (sched_cnu_rd_msg_zero_s3),
      .rd_offset_s3_i    (sched_cnu_rd_offset_s3),
      .rd_rec_s3_i       (llrmem_cnu_rec_s3),
      .rd_app_s3_i       (shift_cnu_app_s3),
      .rd_v2c_s3_o       (cnu_llrmem_v2c_s3),
      .acc_rec_valid_s5_o(cnu_rec_valid_s5),
      .acc_rec_s5_o      (cnu_llrmem_rec_s5),
      .wr_valid_s5_i     (sched_cnu_wr_valid_s5),
      .wr_pos_s5_i       (sched_cnu_wr_pos_s5),
      .wr_offset_s5_i    (sched_cnu_wr_offset_s5),
      .wr_rec_s5_i       (llrmem_cnu_rec_s5),
      .wr_v2c_s5_i       (llrmem_cnu_v2c_s5),
      .wr_valid_s6_o     (cnu_wr_valid_s6),
      .wr_app_s6_o       (cnu_llrmem_app_s6)
  );

  dlp_term #(
      .LANES(LANES)
  ) u_term (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .sched_term_start_i         (sched_term_start),
      .sched_term_z_i             (sched_term_z),
      .sched_term_segments_i      (sched_term_segments),
      .sched_term_rd_valid_s3_i   (sched_term_rd_valid_s3),
      .sched_term_rd_first_s3_i   (sched_term_rd_first_s3),
      .sched_term_rd_last_s3_i    (sched_term_rd_last_s3),
      .sched_term_rd_ctx_s3_i     (sched_term_rd_ctx_s3),
      .sched_term_rd_parity_s3_i  (sched_term_rd_parity_s3),
      .shift_term_sign_s3_i       (shift_sign_s3),
      .sched_term_wr_valid_s5_i   (sched_term_wr_valid_s5),
      .sched_term_wr_valid_s6_i   (sched_term_wr_valid_s6),
      .sched_term_wr_ctx_s6_i     (sched_term_wr_ctx_s6),
      .sched_term_wr_parity_s6_i  (sched_term_wr_parity_s6),
      .sched_term_wr_iter_end_s6_i(sched_term_wr_iter_end_s6),
      .cnu_term_sign_s6_i         (cnu_term_sign_s6),
      .llrmem_term_sign_s5_i      (llrmem_term_sign_s5),
      .term_sched_decide_valid_o  (term_sched_decide_valid),
      .term_sched_decide_ctx_o    (term_sched_decide_ctx),
      .term_sched_decide_stop_o   (term_sched_decide_stop)
  );

endmodule
