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

    // banks handed to the sequencer, index = prio
    output logic                  [1:0]                      llrmem_sched_runnable_o,
    output logic                  [1:0][dlp_pkg::BANK_W-1:0] llrmem_sched_bank_o,
    output dlp_pkg::dlp_cb_task_t [1:0]                      llrmem_sched_task_o,
    input  logic                  [1:0]                      sched_llrmem_start_i,
    input  logic                  [1:0]                      sched_llrmem_done_i,
    input  dlp_pkg::dlp_dec_res_t [1:0]                      sched_llrmem_res_i,

    // decode results, index = prio
    output logic                   [1:0] core_out_done_valid_o,
    input  logic                   [1:0] core_out_done_ready_i,
    output dlp_pkg::dlp_dec_done_t [1:0] core_out_done_o,

    // readout
    input  logic                       out_core_rd_valid_i,
    input  logic [dlp_pkg::BANK_W-1:0] out_core_rd_bank_i,
    input  logic [ dlp_pkg::COL_W-1:0] out_core_rd_col_i,
    output logic                       core_out_rd_valid_o,
    output logic [          LANES-1:0] core_out_rd_data_o,
    input  logic                       out_core_release_valid_i,
    input  logic [dlp_pkg::BANK_W-1:0] out_core_release_bank_i,

    // APP read, stage 0, and forwarded word into the rotator, stage 1
    input  logic                                           sched_llrmem_app_rd_en_s0_i,
    input  logic [dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_rd_bank_s0_i,
    input  logic [ dlp_pkg::COL_W-1:0]                     sched_llrmem_app_rd_col_s0_i,
    output logic [          LANES-1:0][dlp_pkg::APP_W-1:0] llrmem_shift_app_s1_o,

    // APP write, stage 6
    input logic                                           sched_llrmem_app_wr_en_s6_i,
    input logic [dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_wr_bank_s6_i,
    input logic [ dlp_pkg::COL_W-1:0]                     sched_llrmem_app_wr_col_s6_i,
    input logic [          LANES-1:0][dlp_pkg::APP_W-1:0] cnu_llrmem_app_s6_i,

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
  localparam int unsigned BEAT_OFFSET_W = $clog2(FE_LANES);
  localparam int unsigned TAKE_W = BEAT_OFFSET_W + 1;

  // record sources of the write phase
  localparam logic [1:0] REC_SEL_ACC = 2'd0;
  localparam logic [1:0] REC_SEL_QUEUE = 2'd2;

  typedef logic [LANES-1:0][APP_W-1:0] word_t;

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_LOADED,
    BANK_DECODING,
    BANK_DONE,
    BANK_READOUT
  } bank_state_e;

  typedef struct packed {
    logic              busy;
    logic [BANK_W-1:0] bank;
    logic [Z_W-1:0]    z;
    logic [COL_W-1:0]  cols;
    logic [COL_W-1:0]  col;
    logic [Z_W-1:0]    fill;
  } load_state_t;

  // bank states and tasks
  bank_state_e                                  bank_state_q     [BANKS];
  dlp_cb_task_t                                 bank_task_q      [BANKS];
  dlp_dec_res_t                                 bank_res_q       [BANKS];
  logic         [       BANK_W-1:0]             lo_load_bank_q;
  logic         [       BANK_W-1:0]             lo_decode_bank_q;
  logic         [       BANK_W-1:0]             lo_report_bank_q;

  load_state_t                                  load_q           [    2];
  word_t        [              1:0]             load_word_q;
  logic         [BEAT_OFFSET_W-1:0]             beat_offset_q;

  // bank state decode
  logic         [        BANKS-1:0]             bank_free;
  logic         [        BANKS-1:0]             bank_loaded;
  logic         [        BANKS-1:0]             bank_decoding;
  logic         [        BANKS-1:0]             bank_done;
  logic         [        BANKS-1:0]             bank_readout;
  logic         [              1:0][BANK_W-1:0] load_bank;
  logic         [              1:0]             load_busy;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_free[bank] = bank_state_q[bank] == BANK_FREE;
      bank_loaded[bank] = bank_state_q[bank] == BANK_LOADED;
      bank_decoding[bank] = bank_state_q[bank] == BANK_DECODING;
      bank_done[bank] = bank_state_q[bank] == BANK_DONE;
      bank_readout[bank] = bank_state_q[bank] == BANK_READOUT;
    end
    for (int prio = 0; prio < 2; prio++) begin
      load_bank[prio] = load_q[prio].bank;
      load_busy[prio] = load_q[prio].busy;
    end
  end

  // task acceptance, closed while in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // each ring takes its own offer once its load bank is free
  logic [1:0][BANK_W-1:0] task_bank;
  logic [1:0]             task_take;

  assign task_bank[PRIO_LO] = lo_load_bank_q;
  assign task_bank[PRIO_HI] = BANK_H;

  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      rrec_core_task_ready_o[prio] = live_q && !load_busy[prio] && bank_free[task_bank[prio]];
    end
  end

  assign task_take = rrec_core_task_valid_i & rrec_core_task_ready_o;

  // beat packing
  logic                                       beat_prio;
  load_state_t                                beat_state;
  logic                                       beat_active;
  logic        [       TAKE_W-1:0]            beat_left;
  logic        [          Z_W-1:0]            word_left;
  logic        [       TAKE_W-1:0]            beat_take;
  logic                                       word_full;
  logic                                       word_last;
  logic                                       beat_consumed;
  logic                                       beat_accept;
  logic        [     FE_LANES-1:0][APP_W-1:0] beat_conv;
  logic        [     FE_LANES-1:0][APP_W-1:0] beat_rotated;
  logic        [     FE_LANES-1:0][APP_W-1:0] beat_step;
  logic        [BEAT_OFFSET_W-1:0]            beat_rotate;
  logic        [        LANES-1:0]            beat_mask;
  word_t                                      beat_kept;
  word_t                                      beat_word;

  assign beat_prio = rrec_core_beat_i.prio;
  assign beat_state = load_q[beat_prio];
  assign beat_active = rrec_core_beat_valid_i && beat_state.busy && beat_state.col >= COL_W'(2) &&
      beat_state.col < beat_state.cols;

  always_comb begin
    beat_left = TAKE_W'(FE_LANES) - TAKE_W'(beat_offset_q);
    word_left = beat_state.z - beat_state.fill;
    word_full = word_left <= Z_W'(beat_left);
    beat_take = word_full ? TAKE_W'(word_left) : beat_left;
    word_last = beat_state.col == beat_state.cols - COL_W'(1);
    beat_consumed = Z_W'(beat_left) <= word_left || (word_full && word_last);
  end

  assign rrec_core_beat_ready_o = beat_active && beat_consumed;
  assign beat_accept = rrec_core_beat_valid_i && rrec_core_beat_ready_o;

  // fillers load as the most positive APP value
  always_comb begin
    for (int k = 0; k < FE_LANES; k++) begin
      beat_conv[k] = rrec_core_beat_i.filler[k] ? APP_MAX :
          {{(APP_W - LLR_W) {rrec_core_beat_i.data[k][LLR_W-1]}}, rrec_core_beat_i.data[k]};
    end
  end

  // Lane L of the word takes beat entry L - fill + offset, which stays inside the beat for every
  // lane that takes an entry. One rotation of the beat by fill - offset within its 64 lanes
  // therefore places every entry at lane L mod 64, and no shift spans the whole word.
  logic [Z_W:0] beat_end;

  assign beat_rotate = BEAT_OFFSET_W'(beat_state.fill) - beat_offset_q;

  always_comb begin
    beat_rotated = beat_conv;
    for (int level = 0; level < BEAT_OFFSET_W; level++) begin
      beat_step = beat_rotated;
      for (int lane = 0; lane < FE_LANES; lane++) begin
        beat_rotated[lane] = beat_rotate[level] ?
            beat_step[(lane + FE_LANES - (1 << level)) % FE_LANES] : beat_step[lane];
      end
    end
  end

  assign beat_kept = (beat_state.fill == '0) ? '0 : load_word_q[beat_prio];

  always_comb begin
    beat_end = {1'b0, beat_state.fill} + (Z_W + 1)'(beat_take);
    for (int lane = 0; lane < LANES; lane++) begin
      beat_mask[lane] = lane >= int'(beat_state.fill) && lane < int'(beat_end);
      beat_word[lane] = beat_mask[lane] ? beat_rotated[lane%FE_LANES] : beat_kept[lane];
    end
  end

  // loader writes, columns 0 and 1 are punctured and load as zero
  logic [1:0] load_wr_en;
  logic [1:0] load_zero;
  word_t load_wr_data[2];

  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      load_zero[prio] = load_q[prio].busy && load_q[prio].col < COL_W'(2);
      load_wr_en[prio] = load_zero[prio] || (beat_active && beat_prio == 1'(prio) && word_full);
      load_wr_data[prio] = load_zero[prio] ? '0 : beat_word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_offset_q <= '0;
    end else if (beat_accept) begin
      beat_offset_q <= '0;
    end else if (beat_active) begin
      beat_offset_q <= beat_offset_q + BEAT_OFFSET_W'(beat_take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int prio = 0; prio < 2; prio++) begin
        load_q[prio] <= '0;
      end
    end else begin
      for (int prio = 0; prio < 2; prio++) begin
        if (task_take[prio]) begin
          load_q[prio].busy <= 1'b1;
          load_q[prio].bank <= task_bank[prio];
          load_q[prio].z <= rrec_core_task_i[prio].z;
          load_q[prio].cols <= bg_cols(rrec_core_task_i[prio].bg);
          load_q[prio].col <= '0;
          load_q[prio].fill <= '0;
        end else if (load_zero[prio]) begin
          load_q[prio].col <= load_q[prio].col + COL_W'(1);
        end else if (beat_active && beat_prio == 1'(prio)) begin
          if (word_full) begin
            load_q[prio].col  <= load_q[prio].col + COL_W'(1);
            load_q[prio].fill <= '0;
          end else begin
            load_q[prio].fill <= load_q[prio].fill + Z_W'(beat_take);
          end
          if (beat_accept && rrec_core_beat_i.last) begin
            load_q[prio].busy <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int prio = 0; prio < 2; prio++) begin
      if (beat_active && beat_prio == 1'(prio)) begin
        load_word_q[prio] <= beat_word;
      end
    end
  end

  // bank states
  logic [BANKS-1:0] load_start;
  logic [BANKS-1:0] load_done;
  logic [BANKS-1:0] decode_start;
  logic [BANKS-1:0] decode_done;
  logic [BANKS-1:0] report_take;
  logic [BANKS-1:0] release_take;
  logic [1:0] report_take_prio;

  assign report_take_prio = core_out_done_valid_o & core_out_done_ready_i;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      load_start[bank] = (task_take[PRIO_LO] && task_bank[PRIO_LO] == BANK_W'(bank)) ||
          (task_take[PRIO_HI] && task_bank[PRIO_HI] == BANK_W'(bank));
      load_done[bank] = beat_accept && rrec_core_beat_i.last && beat_state.bank == BANK_W'(bank);
      decode_start[bank] = (sched_llrmem_start_i[PRIO_LO] && lo_decode_bank_q == BANK_W'(bank)) ||
          (sched_llrmem_start_i[PRIO_HI] && BANK_H == BANK_W'(bank));
      decode_done[bank] = (sched_llrmem_done_i[PRIO_LO] &&
                           sched_llrmem_res_i[PRIO_LO].bank == BANK_W'(bank)) ||
          (sched_llrmem_done_i[PRIO_HI] && sched_llrmem_res_i[PRIO_HI].bank == BANK_W'(bank));
      report_take[bank] = (report_take_prio[PRIO_LO] && lo_report_bank_q == BANK_W'(bank)) ||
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
      if (load_start[bank]) begin
        bank_task_q[bank] <= (BANK_H == BANK_W'(bank)) ? rrec_core_task_i[PRIO_HI] :
            rrec_core_task_i[PRIO_LO];
      end
      if (decode_done[bank]) begin
        bank_res_q[bank] <= (sched_llrmem_done_i[PRIO_HI] && BANK_H == BANK_W'(bank)) ?
            sched_llrmem_res_i[PRIO_HI] : sched_llrmem_res_i[PRIO_LO];
      end
    end
  end

  // normal-ring banks take turns in load, decode and report order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lo_load_bank_q   <= BANK_A;
      lo_decode_bank_q <= BANK_A;
      lo_report_bank_q <= BANK_A;
    end else begin
      if (task_take[PRIO_LO]) begin
        lo_load_bank_q <= lo_load_bank_q ^ BANK_B;
      end
      if (sched_llrmem_start_i[PRIO_LO]) begin
        lo_decode_bank_q <= lo_decode_bank_q ^ BANK_B;
      end
      if (report_take_prio[PRIO_LO]) begin
        lo_report_bank_q <= lo_report_bank_q ^ BANK_B;
      end
    end
  end

  always_comb begin
    llrmem_sched_bank_o[PRIO_LO] = lo_decode_bank_q;
    llrmem_sched_bank_o[PRIO_HI] = BANK_H;
    for (int prio = 0; prio < 2; prio++) begin
      llrmem_sched_runnable_o[prio] = bank_loaded[llrmem_sched_bank_o[prio]];
      llrmem_sched_task_o[prio] = bank_task_q[llrmem_sched_bank_o[prio]];
    end
  end

  always_comb begin
    core_out_done_valid_o[PRIO_LO] = bank_done[lo_report_bank_q];
    core_out_done_o[PRIO_LO].task_info = bank_task_q[lo_report_bank_q];
    core_out_done_o[PRIO_LO].res = bank_res_q[lo_report_bank_q];
    core_out_done_valid_o[PRIO_HI] = bank_done[BANK_H];
    core_out_done_o[PRIO_HI].task_info = bank_task_q[BANK_H];
    core_out_done_o[PRIO_HI].res = bank_res_q[BANK_H];
  end

  // APP banks
  logic  [BANKS-1:0]            bank_rd_en;
  logic  [BANKS-1:0][COL_W-1:0] bank_rd_addr;
  logic  [BANKS-1:0]            bank_wr_en;
  logic  [BANKS-1:0][COL_W-1:0] bank_wr_addr;
  word_t                        bank_wr_data [BANKS];
  word_t                        bank_rd_data [BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_rd_en[bank]   = 1'b0;
      bank_rd_addr[bank] = sched_llrmem_app_rd_col_s0_i;
      if (out_core_rd_valid_i && out_core_rd_bank_i == BANK_W'(bank)) begin
        bank_rd_en[bank]   = 1'b1;
        bank_rd_addr[bank] = out_core_rd_col_i;
      end else if (sched_llrmem_app_rd_en_s0_i && sched_llrmem_app_rd_bank_s0_i == BANK_W'(bank)) begin
        bank_rd_en[bank] = 1'b1;
      end

      bank_wr_en[bank]   = 1'b0;
      bank_wr_addr[bank] = sched_llrmem_app_wr_col_s6_i;
      bank_wr_data[bank] = cnu_llrmem_app_s6_i;
      for (int prio = 0; prio < 2; prio++) begin
        if (load_wr_en[prio] && load_bank[prio] == BANK_W'(bank)) begin
          bank_wr_en[bank]   = 1'b1;
          bank_wr_addr[bank] = load_q[prio].col;
          bank_wr_data[bank] = load_wr_data[prio];
        end
      end
      if (sched_llrmem_app_wr_en_s6_i && sched_llrmem_app_wr_bank_s6_i == BANK_W'(bank)) begin
        bank_wr_en[bank] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    dlp_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(COLS_MAX)
    ) u_app (
        .clk_i    (clk_i),
        .wr_en_i  (bank_wr_en[bank]),
        .wr_addr_i(bank_wr_addr[bank]),
        .wr_data_i(bank_wr_data[bank]),
        .rd_en_i  (bank_rd_en[bank]),
        .rd_addr_i(bank_rd_addr[bank]),
        .rd_data_o(bank_rd_data[bank])
    );
  end

  // decode read with forwarding of the two most recent writes
  logic  [BANK_W-1:0] app_rd_bank_s1;
  logic  [ COL_W-1:0] app_rd_col_s1;
  logic               app_wr_valid_s7;
  logic  [BANK_W-1:0] app_wr_bank_s7;
  logic  [ COL_W-1:0] app_wr_col_s7;
  word_t              app_wr_data_s7;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_rd_bank_s1  <= '0;
      app_rd_col_s1   <= '0;
      app_wr_valid_s7 <= 1'b0;
      app_wr_bank_s7  <= '0;
      app_wr_col_s7   <= '0;
    end else begin
      if (sched_llrmem_app_rd_en_s0_i) begin
        app_rd_bank_s1 <= sched_llrmem_app_rd_bank_s0_i;
        app_rd_col_s1  <= sched_llrmem_app_rd_col_s0_i;
      end
      app_wr_valid_s7 <= sched_llrmem_app_wr_en_s6_i;
      if (sched_llrmem_app_wr_en_s6_i) begin
        app_wr_bank_s7 <= sched_llrmem_app_wr_bank_s6_i;
        app_wr_col_s7  <= sched_llrmem_app_wr_col_s6_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_llrmem_app_wr_en_s6_i) begin
      app_wr_data_s7 <= cnu_llrmem_app_s6_i;
    end
  end

  always_comb begin
    if (sched_llrmem_app_wr_en_s6_i && sched_llrmem_app_wr_bank_s6_i == app_rd_bank_s1 &&
        sched_llrmem_app_wr_col_s6_i == app_rd_col_s1) begin
      llrmem_shift_app_s1_o = cnu_llrmem_app_s6_i;
    end else if (app_wr_valid_s7 && app_wr_bank_s7 == app_rd_bank_s1 &&
                 app_wr_col_s7 == app_rd_col_s1) begin
      llrmem_shift_app_s1_o = app_wr_data_s7;
    end else begin
      llrmem_shift_app_s1_o = bank_rd_data[app_rd_bank_s1];
    end
  end

  // readout, hard decisions two cycles after the request
  logic              ro_valid_s1;
  logic [BANK_W-1:0] ro_bank_s1;
  logic              ro_valid_s2;
  logic [ LANES-1:0] ro_hard_s2;
  logic [ LANES-1:0] ro_hard_s1;
  logic [   Z_W-1:0] ro_z_s1;

  assign ro_z_s1 = bank_task_q[ro_bank_s1].z;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ro_hard_s1[lane] = bank_rd_data[ro_bank_s1][lane][APP_W-1] && lane < int'(ro_z_s1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_valid_s1 <= 1'b0;
      ro_bank_s1  <= '0;
      ro_valid_s2 <= 1'b0;
    end else begin
      ro_valid_s1 <= out_core_rd_valid_i;
      ro_valid_s2 <= ro_valid_s1;
      if (out_core_rd_valid_i) begin
        ro_bank_s1 <= out_core_rd_bank_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ro_valid_s1) begin
      ro_hard_s2 <= ro_hard_s1;
    end
  end

  assign core_out_rd_valid_o = ro_valid_s2;
  assign core_out_rd_data_o  = ro_hard_s2;

  // message stores, one per context
  dlp_c2v_rec_t [LANES-1:0] msg_rd_data[2];
  logic msg_ctx_s3;

  for (genvar ctx = 0; ctx < 2; ctx++) begin : gen_msg
    dlp_ram_1r1w #(
        .WIDTH(REC_W),
        .DEPTH(LAYERS_MAX)
    ) u_msg (
        .clk_i    (clk_i),
        .wr_en_i  (sched_llrmem_rec_wr_en_s5_i && sched_llrmem_rec_wr_ctx_s5_i == 1'(ctx)),
        .wr_addr_i(sched_llrmem_rec_wr_layer_s5_i),
        .wr_data_i(cnu_llrmem_rec_s5_i),
        .rd_en_i  (sched_llrmem_msg_rd_en_s2_i && sched_llrmem_msg_rd_ctx_s2_i == 1'(ctx)),
        .rd_addr_i(sched_llrmem_msg_rd_layer_s2_i),
        .rd_data_o(msg_rd_data[ctx])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_ctx_s3 <= 1'b0;
    end else if (sched_llrmem_msg_rd_en_s2_i) begin
      msg_ctx_s3 <= sched_llrmem_msg_rd_ctx_s2_i;
    end
  end

  assign llrmem_cnu_rec_s3_o = msg_rd_data[msg_ctx_s3];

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

  // record queue of layers waiting for their write phase
  dlp_c2v_rec_t [LANES-1:0] rec_queue_data;
  dlp_c2v_rec_t [LANES-1:0] rec_held_q;

  dlp_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(SLOTS)
  ) u_rec_queue (
      .clk_i    (clk_i),
      .wr_en_i  (sched_llrmem_rec_wr_en_s5_i),
      .wr_addr_i(sched_llrmem_rec_wr_slot_s5_i),
      .wr_data_i(cnu_llrmem_rec_s5_i),
      .rd_en_i  (sched_llrmem_rec_rd_en_s4_i),
      .rd_addr_i(sched_llrmem_rec_rd_slot_s4_i),
      .rd_data_o(rec_queue_data)
  );

  always_comb begin
    if (sched_llrmem_rec_sel_s5_i == REC_SEL_ACC) begin
      llrmem_cnu_rec_s5_o = cnu_llrmem_rec_s5_i;
    end else if (sched_llrmem_rec_sel_s5_i == REC_SEL_QUEUE) begin
      llrmem_cnu_rec_s5_o = rec_queue_data;
    end else begin
      llrmem_cnu_rec_s5_o = rec_held_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_llrmem_rec_hold_acc_s5_i) begin
      rec_held_q <= cnu_llrmem_rec_s5_i;
    end else if (sched_llrmem_rec_hold_s5_i) begin
      rec_held_q <= llrmem_cnu_rec_s5_o;
    end
  end

endmodule
