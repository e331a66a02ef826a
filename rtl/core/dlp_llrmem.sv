module dlp_llrmem #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned V2C_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // load port, one task offer per priority
    input  logic                   [1:0] rrec_core_task_valid_i,
    output logic                   [1:0] rrec_core_task_ready_o,
    input  dlp_pkg::dlp_cb_task_t  [1:0] rrec_core_task_i,
    input  logic                         rrec_core_beat_valid_i,
    output logic                         rrec_core_beat_ready_o,
    input  dlp_pkg::dlp_fin_beat_t       rrec_core_beat_i,
    input  logic                         regs_core_pack_en_i,

    // banks handed to the sequencer, index = prio
    output logic [1:0] llrmem_sched_runnable_o,
    output logic [1:0][dlp_pkg::BANK_W-1:0] llrmem_sched_bank_o,
    output dlp_pkg::dlp_cb_task_t [1:0] llrmem_sched_task_o,
    output logic [1:0][dlp_pkg::SEGMENTS_W-1:0] llrmem_sched_segments_o,
    output logic [1:0][dlp_pkg::SEGMENTS_MAX-1:0][dlp_pkg::ITER_W-1:0] llrmem_sched_caps_o,
    input logic [1:0] sched_llrmem_start_i,
    input logic [1:0] sched_llrmem_done_i,
    input dlp_pkg::dlp_pack_res_t [1:0] sched_llrmem_res_i,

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
    input  logic [   dlp_pkg::BANK_W-1:0] out_core_release_bank_i,

    // APP read, stage 0, and forwarded word into the rotator, stage 1
    input  logic                                           sched_llrmem_app_rd_en_s0_i,
    input  logic [dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_rd_bank_s0_i,
    input  logic [ dlp_pkg::COL_W-1:0]                     sched_llrmem_app_rd_col_s0_i,
    output logic [          LANES-1:0][dlp_pkg::APP_W-1:0] llrmem_shift_app_s1_o,

    // APP write, stage 6
    input logic                                                 sched_llrmem_app_wr_en_s6_i,
    input logic [      dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_wr_bank_s6_i,
    input logic [       dlp_pkg::COL_W-1:0]                     sched_llrmem_app_wr_col_s6_i,
    input logic [dlp_pkg::SEGMENTS_MAX-1:0]                     sched_llrmem_app_wr_frozen_s6_i,
    input logic [                LANES-1:0][dlp_pkg::APP_W-1:0] cnu_llrmem_app_s6_i,

    // message store read, stage 2, record out in stage 3
    input  logic                                         sched_llrmem_msg_rd_en_s2_i,
    input  logic                                         sched_llrmem_msg_rd_ctx_s2_i,
    input  logic                  [dlp_pkg::LAYER_W-1:0] sched_llrmem_msg_rd_layer_s2_i,
    output dlp_pkg::dlp_c2v_rec_t [           LANES-1:0] llrmem_cnu_rec_s3_o,

    // V2C buffer, written in stage 3, read for stage 5
    input  logic                                             sched_llrmem_v2c_wr_en_s3_i,
    input  logic [$clog2(V2C_DEPTH)-1:0]                     sched_llrmem_v2c_wr_idx_s3_i,
    input  logic [            LANES-1:0][dlp_pkg::APP_W-1:0] cnu_llrmem_v2c_s3_i,
    input  logic [            LANES-1:0]                     shift_llrmem_sign_s3_i,
    input  logic                                             sched_llrmem_v2c_rd_en_s4_i,
    input  logic [$clog2(V2C_DEPTH)-1:0]                     sched_llrmem_v2c_rd_idx_s4_i,
    output logic [            LANES-1:0][dlp_pkg::APP_W-1:0] llrmem_cnu_v2c_s5_o,
    output logic [            LANES-1:0]                     llrmem_term_sign_s5_o,

    // finished records into the message store and the record queue, stage 5
    input  logic                                         sched_llrmem_rec_wr_en_s5_i,
    input  logic                                         sched_llrmem_rec_wr_ctx_s5_i,
    input  logic                  [dlp_pkg::LAYER_W-1:0] sched_llrmem_rec_wr_layer_s5_i,
    input  logic                  [   $clog2(SLOTS)-1:0] sched_llrmem_rec_wr_slot_s5_i,
    input  dlp_pkg::dlp_c2v_rec_t [           LANES-1:0] cnu_llrmem_rec_s5_i,
    input  logic                                         sched_llrmem_rec_rd_en_s4_i,
    input  logic                  [   $clog2(SLOTS)-1:0] sched_llrmem_rec_rd_slot_s4_i,
    input  logic                  [                 1:0] sched_llrmem_rec_sel_s5_i,
    input  logic                                         sched_llrmem_rec_hold_s5_i,
    input  logic                                         sched_llrmem_rec_hold_acc_s5_i,
    output dlp_pkg::dlp_c2v_rec_t [           LANES-1:0] llrmem_cnu_rec_s5_o
);

  import dlp_pkg::*;

  localparam int unsigned WORD_W = LANES * APP_W;
  localparam int unsigned REC_W = LANES * $bits(dlp_c2v_rec_t);
  localparam int unsigned V2C_W = LANES * (APP_W + 1);
  localparam int unsigned MSG_ADDR_W = LAYER_W + 1;
  localparam int unsigned MEMBER_ADDR_W = 1 + SEG_IDX_W;

  typedef logic [LANES-1:0][APP_W-1:0] word_t;

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_LOADED,
    BANK_DECODING,
    BANK_DONE,
    BANK_READOUT
  } bank_state_e;

  // bank states, segment 0 tasks and results
  bank_state_e                            bank_state_q        [BANKS];
  dlp_cb_task_t                           bank_task_q         [BANKS];
  dlp_pack_res_t                          bank_res_q          [BANKS];
  logic          [   BANK_W-1:0]          lo_report_bank_q;
  logic          [SEG_IDX_W-1:0]          lo_report_segment_q;
  logic          [    BANKS-1:0][Z_W-1:0] bank_open_z;

  // bank state decode
  logic          [    BANKS-1:0]          bank_free;
  logic          [    BANKS-1:0]          bank_loaded;
  logic          [    BANKS-1:0]          bank_decoding;
  logic          [    BANKS-1:0]          bank_done;
  logic          [    BANKS-1:0]          bank_readout;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_free[bank] = bank_state_q[bank] == BANK_FREE;
      bank_loaded[bank] = bank_state_q[bank] == BANK_LOADED;
      bank_decoding[bank] = bank_state_q[bank] == BANK_DECODING;
      bank_done[bank] = bank_state_q[bank] == BANK_DONE;
      bank_readout[bank] = bank_state_q[bank] == BANK_READOUT;
    end
  end

  // pack formation in the normal-ring banks
  logic [          1:0]                               task_take;
  logic [          1:0]                               task_ok;
  logic [          1:0][      BANK_W-1:0]             task_bank;
  logic [          1:0][         Z_W-1:0]             task_base;
  logic [   BANK_W-1:0]                               form_bank;
  logic                                               lo_open;
  logic                                               lo_join;
  logic [SEG_IDX_W-1:0]                               lo_segment;
  logic [          1:0][  SEGMENTS_W-1:0]             lo_segments;
  logic [          1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] lo_caps;

  dlp_llrmem_pack #(
      .LANES(LANES)
  ) u_pack (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .regs_core_pack_en_i (regs_core_pack_en_i),
      .rrec_core_task_i    (rrec_core_task_i[PRIO_LO]),
      .task_take_i         (task_take[PRIO_LO]),
      .sched_llrmem_start_i(sched_llrmem_start_i[PRIO_LO]),
      .bank_free_i         (bank_free),
      .bank_loaded_i       (bank_loaded),
      .bank_decoding_i     (bank_decoding),
      .form_bank_o         (form_bank),
      .task_ok_o           (task_ok[PRIO_LO]),
      .task_open_o         (lo_open),
      .task_join_o         (lo_join),
      .task_segment_o      (lo_segment),
      .task_base_o         (task_base[PRIO_LO]),
      .bank_segments_o     (lo_segments),
      .bank_caps_o         (lo_caps)
  );

  assign task_ok[PRIO_HI]   = bank_free[BANK_H];
  assign task_bank[PRIO_LO] = form_bank;
  assign task_bank[PRIO_HI] = BANK_H;
  assign task_base[PRIO_HI] = '0;

  // load port
  logic                                       load_last;
  logic [BANK_W-1:0]                          load_last_bank;
  logic [       1:0]                          load_busy;
  logic [       1:0][  BANK_W-1:0]            load_bank;
  logic [       1:0]                          load_wr_en;
  logic [       1:0][   COL_W-1:0]            load_wr_col;
  logic [       1:0][FE_LANES-1:0][APP_W-1:0] load_wr_data;
  logic [       1:0][   LANES-1:0]            load_wr_mask;

  dlp_llrmem_load #(
      .LANES(LANES)
  ) u_load (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rrec_core_task_valid_i(rrec_core_task_valid_i),
      .rrec_core_task_ready_o(rrec_core_task_ready_o),
      .rrec_core_task_i      (rrec_core_task_i),
      .rrec_core_beat_valid_i(rrec_core_beat_valid_i),
      .rrec_core_beat_ready_o(rrec_core_beat_ready_o),
      .rrec_core_beat_i      (rrec_core_beat_i),
      .task_ok_i             (task_ok),
      .task_bank_i           (task_bank),
      .task_base_i           (task_base),
      .task_take_o           (task_take),
      .load_done_o           (load_last),
      .load_done_bank_o      (load_last_bank),
      .load_busy_o           (load_busy),
      .load_bank_o           (load_bank),
      .load_wr_en_o          (load_wr_en),
      .load_wr_col_o         (load_wr_col),
      .load_wr_data_o        (load_wr_data),
      .load_wr_mask_o        (load_wr_mask)
  );

  // bank states, a bank moves to readout with the item of its last member
  logic [BANKS-1:0] load_start;
  logic [BANKS-1:0] bank_open;
  logic [BANKS-1:0] load_done;
  logic [BANKS-1:0] decode_start;
  logic [BANKS-1:0] decode_done;
  logic [BANKS-1:0] report_take;
  logic [BANKS-1:0] release_take;
  logic [1:0] report_take_prio;
  logic [1:0] report_last;

  assign report_take_prio = core_out_done_valid_o & core_out_done_ready_i;

  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      report_last[prio] = core_out_done_o[prio].res.pack_last;
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      load_start[bank] = (task_take[PRIO_LO] && task_bank[PRIO_LO] == BANK_W'(bank)) ||
          (task_take[PRIO_HI] && task_bank[PRIO_HI] == BANK_W'(bank));
      bank_open[bank] = (task_take[PRIO_LO] && lo_open && task_bank[PRIO_LO] == BANK_W'(bank)) ||
          (task_take[PRIO_HI] && task_bank[PRIO_HI] == BANK_W'(bank));
      bank_open_z[bank] = (BANK_W'(bank) == BANK_H) ? rrec_core_task_i[PRIO_HI].z :
          rrec_core_task_i[PRIO_LO].z;
      load_done[bank] = load_last && load_last_bank == BANK_W'(bank);
      decode_start[bank] = (sched_llrmem_start_i[PRIO_LO] && form_bank == BANK_W'(bank)) ||
          (sched_llrmem_start_i[PRIO_HI] && BANK_H == BANK_W'(bank));
      decode_done[bank] = (sched_llrmem_done_i[PRIO_LO] &&
                           sched_llrmem_res_i[PRIO_LO].bank == BANK_W'(bank)) ||
          (sched_llrmem_done_i[PRIO_HI] && sched_llrmem_res_i[PRIO_HI].bank == BANK_W'(bank));
      report_take[bank] = (report_take_prio[PRIO_LO] && report_last[PRIO_LO] &&
                           lo_report_bank_q == BANK_W'(bank)) ||
          (report_take_prio[PRIO_HI] && BANK_H == BANK_W'(bank));
      release_take[bank] = out_core_release_valid_i && out_core_release_bank_i == BANK_W'(bank);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_state_q[bank] <= BANK_FREE;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (load_start[bank]) begin
          bank_state_q[bank] <= BANK_LOADING;
        end else if (load_done[bank]) begin
          bank_state_q[bank] <= BANK_LOADED;
        end else if (decode_start[bank]) begin
          bank_state_q[bank] <= BANK_DECODING;
        end else if (decode_done[bank]) begin
          bank_state_q[bank] <= BANK_DONE;
        end else if (report_take[bank]) begin
          bank_state_q[bank] <= BANK_READOUT;
        end else if (release_take[bank]) begin
          bank_state_q[bank] <= BANK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_open[bank]) begin
        bank_task_q[bank] <= (BANK_H == BANK_W'(bank)) ? rrec_core_task_i[PRIO_HI] :
            rrec_core_task_i[PRIO_LO];
      end
      if (decode_done[bank]) begin
        bank_res_q[bank] <= (sched_llrmem_done_i[PRIO_HI] && BANK_H == BANK_W'(bank)) ?
            sched_llrmem_res_i[PRIO_HI] : sched_llrmem_res_i[PRIO_LO];
      end
    end
  end

  // normal-ring packs are reported in decode order, member by member
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_report_bank_q    <= BANK_A;
      lo_report_segment_q <= '0;
    end else if (report_take_prio[PRIO_LO]) begin
      if (report_last[PRIO_LO]) begin
        lo_report_bank_q    <= lo_report_bank_q ^ BANK_B;
        lo_report_segment_q <= '0;
      end else begin
        lo_report_segment_q <= lo_report_segment_q + SEG_IDX_W'(1);
      end
    end
  end

  always_comb begin
    llrmem_sched_bank_o[PRIO_LO] = form_bank;
    llrmem_sched_bank_o[PRIO_HI] = BANK_H;
    llrmem_sched_segments_o[PRIO_LO] = lo_segments[form_bank[0]];
    llrmem_sched_segments_o[PRIO_HI] = SEGMENTS_W'(1);
    llrmem_sched_caps_o[PRIO_LO] = lo_caps[form_bank[0]];
    llrmem_sched_caps_o[PRIO_HI] = '0;
    llrmem_sched_caps_o[PRIO_HI][0] = bank_task_q[BANK_H].cap;
    for (int prio = 0; prio < 2; prio++) begin
      llrmem_sched_runnable_o[prio] = bank_loaded[llrmem_sched_bank_o[prio]];
      llrmem_sched_task_o[prio] = bank_task_q[llrmem_sched_bank_o[prio]];
    end
  end

  // Member tasks of banks A and B, addressed by bank and segment. The reported member is read
  // again after its address changes or is written, and its item waits one cycle for the data,
  // because a read in the cycle of a write to its address returns the old word.
  logic                             member_wr_en;
  logic         [MEMBER_ADDR_W-1:0] member_wr_addr;
  logic                             member_rd_en;
  logic         [MEMBER_ADDR_W-1:0] member_rd_addr;
  dlp_cb_task_t                     member_rd_task;
  logic                             member_fresh_q;

  assign member_wr_en   = task_take[PRIO_LO];
  assign member_wr_addr = {form_bank[0], lo_segment};
  assign member_rd_en   = !member_fresh_q;
  assign member_rd_addr = {lo_report_bank_q[0], lo_report_segment_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_fresh_q <= 1'b0;
    end else begin
      member_fresh_q <= !(member_wr_en && member_wr_addr == member_rd_addr) &&
          !report_take_prio[PRIO_LO];
    end
  end

  dlp_ram_1r1w #(
      .WIDTH($bits(dlp_cb_task_t)),
      .DEPTH(2 ** MEMBER_ADDR_W)
  ) u_member (
      .clk_i    (clk_i),
      .wr_en_i  (member_wr_en),
      .wr_addr_i(member_wr_addr),
      .wr_data_i(rrec_core_task_i[PRIO_LO]),
      .rd_en_i  (member_rd_en),
      .rd_addr_i(member_rd_addr),
      .rd_data_o(member_rd_task)
  );

  // one done item per member
  logic         [  SEGMENTS_W-1:0] lo_report_segments;
  dlp_seg_res_t [SEGMENTS_MAX-1:0] lo_report_seg;

  assign lo_report_segments = lo_segments[lo_report_bank_q[0]];
  assign lo_report_seg      = bank_res_q[lo_report_bank_q].seg;

  always_comb begin
    core_out_done_valid_o[PRIO_LO] = bank_done[lo_report_bank_q] && member_fresh_q;
    core_out_done_o[PRIO_LO].task_info = member_rd_task;
    core_out_done_o[PRIO_LO].res.bank = lo_report_bank_q;
    core_out_done_o[PRIO_LO].res.segment = lo_report_segment_q;
    core_out_done_o[PRIO_LO].res.pack_last =
        SEGMENTS_W'(lo_report_segment_q) + SEGMENTS_W'(1) >= lo_report_segments;
    core_out_done_o[PRIO_LO].res.iterations = lo_report_seg[lo_report_segment_q].iterations;
    core_out_done_o[PRIO_LO].res.early_term = lo_report_seg[lo_report_segment_q].early_term;
    core_out_done_valid_o[PRIO_HI] = bank_done[BANK_H];
    core_out_done_o[PRIO_HI].task_info = bank_task_q[BANK_H];
    core_out_done_o[PRIO_HI].res.bank = BANK_H;
    core_out_done_o[PRIO_HI].res.segment = '0;
    core_out_done_o[PRIO_HI].res.pack_last = 1'b1;
    core_out_done_o[PRIO_HI].res.iterations = bank_res_q[BANK_H].seg[0].iterations;
    core_out_done_o[PRIO_HI].res.early_term = bank_res_q[BANK_H].seg[0].early_term;
  end

  // APP banks and their port selects
  logic  [BANK_W-1:0] app_rd_bank_s1;
  logic  [ COL_W-1:0] app_rd_col_s1;
  word_t              app_rd_data_s1;

  dlp_llrmem_app #(
      .LANES(LANES)
  ) u_app (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .load_wr_en_i                   (load_wr_en),
      .load_bank_i                    (load_bank),
      .load_wr_col_i                  (load_wr_col),
      .load_wr_data_i                 (load_wr_data),
      .load_wr_mask_i                 (load_wr_mask),
      .bank_open_i                    (bank_open),
      .bank_open_z_i                  (bank_open_z),
      .sched_llrmem_app_rd_en_s0_i    (sched_llrmem_app_rd_en_s0_i),
      .sched_llrmem_app_rd_bank_s0_i  (sched_llrmem_app_rd_bank_s0_i),
      .sched_llrmem_app_rd_col_s0_i   (sched_llrmem_app_rd_col_s0_i),
      .app_rd_bank_s1_o               (app_rd_bank_s1),
      .app_rd_col_s1_o                (app_rd_col_s1),
      .app_rd_data_s1_o               (app_rd_data_s1),
      .sched_llrmem_app_wr_en_s6_i    (sched_llrmem_app_wr_en_s6_i),
      .sched_llrmem_app_wr_bank_s6_i  (sched_llrmem_app_wr_bank_s6_i),
      .sched_llrmem_app_wr_col_s6_i   (sched_llrmem_app_wr_col_s6_i),
      .sched_llrmem_app_wr_frozen_s6_i(sched_llrmem_app_wr_frozen_s6_i),
      .cnu_llrmem_app_s6_i            (cnu_llrmem_app_s6_i),
      .out_core_rd_valid_i            (out_core_rd_valid_i),
      .out_core_rd_bank_i             (out_core_rd_bank_i),
      .out_core_rd_col_i              (out_core_rd_col_i),
      .out_core_rd_segment_i          (out_core_rd_segment_i),
      .core_out_rd_valid_o            (core_out_rd_valid_o),
      .core_out_rd_data_o             (core_out_rd_data_o)
  );

  // forwarding into the rotator
  dlp_llrmem_fwd #(
      .LANES(LANES)
  ) u_fwd (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .sched_llrmem_app_wr_en_s6_i  (sched_llrmem_app_wr_en_s6_i),
      .sched_llrmem_app_wr_bank_s6_i(sched_llrmem_app_wr_bank_s6_i),
      .sched_llrmem_app_wr_col_s6_i (sched_llrmem_app_wr_col_s6_i),
      .cnu_llrmem_app_s6_i          (cnu_llrmem_app_s6_i),
      .app_rd_bank_s1_i             (app_rd_bank_s1),
      .app_rd_col_s1_i              (app_rd_col_s1),
      .app_rd_data_s1_i             (app_rd_data_s1),
      .llrmem_shift_app_s1_o        (llrmem_shift_app_s1_o)
  );

  // message store, both contexts in one RAM with the context as the upper address bit
  dlp_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(2 ** MSG_ADDR_W)
  ) u_msg (
      .clk_i    (clk_i),
      .wr_en_i  (sched_llrmem_rec_wr_en_s5_i),
      .wr_addr_i({sched_llrmem_rec_wr_ctx_s5_i, sched_llrmem_rec_wr_layer_s5_i}),
      .wr_data_i(cnu_llrmem_rec_s5_i),
      .rd_en_i  (sched_llrmem_msg_rd_en_s2_i),
      .rd_addr_i({sched_llrmem_msg_rd_ctx_s2_i, sched_llrmem_msg_rd_layer_s2_i}),
      .rd_data_o(llrmem_cnu_rec_s3_o)
  );

  // V2C buffer with the read sign of every lane for the flip check
  logic [V2C_W-1:0] v2c_rd_data;

  dlp_ram_1r1w #(
      .WIDTH(V2C_W),
      .DEPTH(V2C_DEPTH)
  ) u_v2c (
      .clk_i    (clk_i),
      .wr_en_i  (sched_llrmem_v2c_wr_en_s3_i),
      .wr_addr_i(sched_llrmem_v2c_wr_idx_s3_i),
      .wr_data_i({shift_llrmem_sign_s3_i, cnu_llrmem_v2c_s3_i}),
      .rd_en_i  (sched_llrmem_v2c_rd_en_s4_i),
      .rd_addr_i(sched_llrmem_v2c_rd_idx_s4_i),
      .rd_data_o(v2c_rd_data)
  );

  assign llrmem_cnu_v2c_s5_o   = v2c_rd_data[WORD_W-1:0];
  assign llrmem_term_sign_s5_o = v2c_rd_data[V2C_W-1:WORD_W];

  // records of the write phase
  dlp_llrmem_rec #(
      .LANES(LANES),
      .SLOTS(SLOTS)
  ) u_rec (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .sched_llrmem_rec_wr_en_s5_i   (sched_llrmem_rec_wr_en_s5_i),
      .sched_llrmem_rec_wr_slot_s5_i (sched_llrmem_rec_wr_slot_s5_i),
      .cnu_llrmem_rec_s5_i           (cnu_llrmem_rec_s5_i),
      .sched_llrmem_rec_rd_en_s4_i   (sched_llrmem_rec_rd_en_s4_i),
      .sched_llrmem_rec_rd_slot_s4_i (sched_llrmem_rec_rd_slot_s4_i),
      .sched_llrmem_rec_sel_s5_i     (sched_llrmem_rec_sel_s5_i),
      .sched_llrmem_rec_hold_s5_i    (sched_llrmem_rec_hold_s5_i),
      .sched_llrmem_rec_hold_acc_s5_i(sched_llrmem_rec_hold_acc_s5_i),
      .llrmem_cnu_rec_s5_o           (llrmem_cnu_rec_s5_o)
  );

endmodule
