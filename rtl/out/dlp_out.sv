module dlp_out #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   [1:0] core_out_done_valid_i,
    output logic                   [1:0] core_out_done_ready_o,
    input  dlp_pkg::dlp_dec_done_t [1:0] core_out_done_i,

    output logic                       out_core_rd_valid_o,
    output logic [dlp_pkg::BANK_W-1:0] out_core_rd_bank_o,
    output logic [ dlp_pkg::COL_W-1:0] out_core_rd_col_o,
    input  logic                       core_out_rd_valid_i,
    input  logic [          LANES-1:0] core_out_rd_data_i,

    output logic                       out_core_release_valid_o,
    output logic [dlp_pkg::BANK_W-1:0] out_core_release_bank_o,

    output logic                  [1:0] out_axi_wr_cmd_valid_o,
    input  logic                  [1:0] out_axi_wr_cmd_ready_i,
    output dlp_pkg::dlp_wr_cmd_t  [1:0] out_axi_wr_cmd_o,
    output logic                  [1:0] out_axi_wr_beat_valid_o,
    input  logic                  [1:0] out_axi_wr_beat_ready_i,
    output dlp_pkg::dlp_wr_beat_t [1:0] out_axi_wr_beat_o,
    input  logic                  [1:0] axi_out_wr_resp_valid_i,
    input  logic                  [1:0] axi_out_wr_resp_err_i,

    output logic                  [1:0] out_jobq_cb_done_valid_o,
    input  logic                  [1:0] out_jobq_cb_done_ready_i,
    output dlp_pkg::dlp_cb_done_t [1:0] out_jobq_cb_done_o
);

  import dlp_pkg::*;

  localparam int unsigned BEAT_BITS = AXI_DATA_W;
  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned FILL_W = $clog2(BEAT_BITS);
  localparam int unsigned BYTE_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned BYTE_W = KP_W;
  localparam int unsigned BEAT_IDX_W = BYTE_W - BYTE_OFFSET_W;
  localparam int unsigned POS_W = KP_W + 1;
  localparam int unsigned INFO_COLS_MAX = 22;
  localparam int unsigned BG2_INFO_COLS = 10;
  localparam int unsigned CB_CRC_BYTES = 3;
  localparam int unsigned CRC16_KP_MAX = 3840;

  localparam int unsigned BEAT_DEPTH = 16;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 2);
  localparam int unsigned DONE_DEPTH = 2;
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_DEPTH + 2);

  localparam logic [23:0] POLY_CRC24A = 24'h864CFB;
  localparam logic [23:0] POLY_CRC24B = 24'h800063;
  localparam logic [15:0] POLY_CRC16 = 16'h1021;

  typedef struct packed {
    logic record;
    dlp_wr_cmd_t cmd;
  } cmd_entry_t;

  typedef struct packed {
    logic last;
    logic emit;
    logic [BEAT_IDX_W-1:0] beat;
    logic [FILL_W-1:0] fill;
  } col_ctl_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_READ,
    ST_DRAIN,
    ST_FLUSH,
    ST_CHECK,
    ST_RECORD
  } state_e;

  // last-visit shift of every information column
  typedef logic [1:0][INFO_COLS_MAX-1:0][dlp_bg_pkg::LIFTING_SETS-1:0][Z_W-1:0] last_shift_t;

  function automatic last_shift_t last_shift_table();
    last_shift_t shifts;
    shifts = '0;
    for (int col = 0; col < INFO_COLS_MAX; col++) begin
      for (int set = 0; set < dlp_bg_pkg::LIFTING_SETS; set++) begin
        shifts[0][col][set] =
            Z_W'(dlp_bg_pkg::BG1_SHIFT[int'(dlp_sched_pkg::SCHED_BG1_LAST[col])][set]);
        if (col < BG2_INFO_COLS) begin
          shifts[1][col][set] =
              Z_W'(dlp_bg_pkg::BG2_SHIFT[int'(dlp_sched_pkg::SCHED_BG2_LAST[col])][set]);
        end
      end
    end
    return shifts;
  endfunction

  localparam last_shift_t LAST_SHIFT = last_shift_table();


  function automatic logic [BEAT_BITS-1:0] rotate_up(input logic [BEAT_BITS-1:0] value,
                                                     input logic [FILL_W-1:0] amount);
    logic [BEAT_BITS-1:0] rotated;
    rotated = value;
    for (int level = 0; level < FILL_W; level++) begin
      if (amount[level]) begin
        rotated = (rotated << (1 << level)) | (rotated >> (BEAT_BITS - (1 << level)));
      end
    end
    return rotated;
  endfunction

  function automatic logic [BEAT_BYTES-1:0] bytes_below(input logic [BYTE_W:0] limit);
    logic [BEAT_BYTES-1:0] mask;
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      mask[byte_index] = !limit[BYTE_W] && (limit > (BYTE_W + 1)'(byte_index));
    end
    return mask;
  endfunction

  // code-block registers
  state_e state_q;
  state_e state_d;
  logic [1:0] check_wait_q;

  dlp_dec_done_t cb_q;
  logic cb_prio_q;
  logic [BYTE_OFFSET_W-1:0] cb_offset_q;
  logic [BYTE_W-1:0] cb_end_wr_q;
  logic [BYTE_W-1:0] cb_end_crc_q;
  logic [BEAT_IDX_W-1:0] cb_last_wr_q;
  logic [BEAT_IDX_W-1:0] cb_last_crc_q;
  logic cb_multi_q;
  logic cb_tb16_q;
  logic [AXI_ADDR_W-1:0] cb_base_addr_q;

  logic [Z_W-1:0] cb_z;
  logic [KP_W-1:0] cb_kp;
  logic [BYTE_W-1:0] setup_bytes;
  logic [BYTE_W-1:0] setup_end_crc;
  logic [BYTE_W-1:0] setup_end_wr;

  assign cb_z = cb_q.task_info.z;
  assign cb_kp = cb_q.task_info.kp;
  assign setup_bytes = BYTE_W'(cb_kp >> 3);
  assign setup_end_crc = BYTE_W'(cb_q.task_info.out_addr[BYTE_OFFSET_W-1:0]) + setup_bytes;
  assign setup_end_wr = (cb_q.task_info.c > CB_W'(1)) ?
      setup_end_crc - BYTE_W'(CB_CRC_BYTES) : setup_end_crc;

  // free slots of the per-ring queues
  logic [1:0] beat_room;
  logic [1:0] done_room;

  // intake, high ring first
  logic take_hi;
  logic take_lo;

  assign take_hi = (state_q == ST_IDLE) && core_out_done_valid_i[PRIO_HI] && done_room[PRIO_HI];
  assign take_lo = (state_q == ST_IDLE) && !take_hi && core_out_done_valid_i[PRIO_LO]
      && done_room[PRIO_LO];

  always_comb begin
    core_out_done_ready_o = '0;
    core_out_done_ready_o[PRIO_HI] = (state_q == ST_IDLE) && done_room[PRIO_HI];
    core_out_done_ready_o[PRIO_LO] = (state_q == ST_IDLE) && done_room[PRIO_LO]
        && !(core_out_done_valid_i[PRIO_HI] && done_room[PRIO_HI]);
  end

  always_ff @(posedge clk_i) begin
    if (take_hi || take_lo) begin
      cb_q <= take_hi ? core_out_done_i[PRIO_HI] : core_out_done_i[PRIO_LO];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_prio_q <= 1'b0;
      cb_offset_q <= '0;
      cb_end_wr_q <= '0;
      cb_end_crc_q <= '0;
      cb_last_wr_q <= '0;
      cb_last_crc_q <= '0;
      cb_multi_q <= 1'b0;
      cb_tb16_q <= 1'b0;
      cb_base_addr_q <= '0;
    end else begin
      if (take_hi || take_lo) begin
        cb_prio_q <= take_hi;
      end
      if (state_q == ST_SETUP) begin
        cb_offset_q <= cb_q.task_info.out_addr[BYTE_OFFSET_W-1:0];
        cb_end_wr_q <= setup_end_wr;
        cb_end_crc_q <= setup_end_crc;
        cb_last_wr_q <= BEAT_IDX_W'((setup_end_wr - 1'b1) >> BYTE_OFFSET_W);
        cb_last_crc_q <= BEAT_IDX_W'((setup_end_crc - 1'b1) >> BYTE_OFFSET_W);
        cb_multi_q <= cb_q.task_info.c > CB_W'(1);
        cb_tb16_q <= (cb_q.task_info.c == CB_W'(1)) && (cb_kp <= KP_W'(CRC16_KP_MAX));
        cb_base_addr_q <= {cb_q.task_info.out_addr[AXI_ADDR_W-1:BYTE_OFFSET_W], BYTE_OFFSET_W'(0)};
      end
    end
  end

  // column sequencer
  logic [COL_W-1:0] seq_col_q;
  logic [POS_W-1:0] seq_pos_q;
  logic [FILL_W-1:0] seq_fill_q;
  logic [BEAT_IDX_W-1:0] seq_beat_q;
  logic [FILL_W:0] seq_fill_sum_s0;
  logic seq_emit_s0;
  logic seq_claim_s0;
  logic seq_last_s0;
  logic seq_issue_s0;

  assign seq_fill_sum_s0 = {1'b0, seq_fill_q} + (FILL_W + 1)'(cb_z);
  assign seq_emit_s0 = seq_fill_sum_s0[FILL_W];
  assign seq_claim_s0 = seq_emit_s0 && (seq_beat_q <= cb_last_wr_q);
  assign seq_last_s0 = (seq_pos_q + POS_W'(cb_z)) >= POS_W'(cb_kp);
  assign seq_issue_s0 = (state_q == ST_READ) && (!seq_claim_s0 || beat_room[cb_prio_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_col_q  <= '0;
      seq_pos_q  <= '0;
      seq_fill_q <= '0;
      seq_beat_q <= '0;
    end else if (state_q == ST_SETUP) begin
      seq_col_q  <= '0;
      seq_pos_q  <= '0;
      seq_fill_q <= {cb_q.task_info.out_addr[BYTE_OFFSET_W-1:0], 3'd0};
      seq_beat_q <= '0;
    end else if (seq_issue_s0) begin
      seq_col_q  <= seq_col_q + 1'b1;
      seq_pos_q  <= seq_pos_q + POS_W'(cb_z);
      seq_fill_q <= seq_fill_sum_s0[FILL_W-1:0];
      seq_beat_q <= seq_beat_q + BEAT_IDX_W'(seq_emit_s0);
    end
  end

  // shift lookup
  logic valid_s1;
  logic [COL_W-1:0] col_s1;
  logic [Z_W-1:0] shift_s1;
  col_ctl_t ctl_s1;

  always_ff @(posedge clk_i) begin
    if (seq_issue_s0) begin
      col_s1 <= seq_col_q;
      if (cb_q.res.iterations == '0) begin
        shift_s1 <= '0;
      end else begin
        shift_s1 <= LAST_SHIFT[cb_q.task_info.bg][seq_col_q[4:0]][cb_q.task_info.ils];
      end
      ctl_s1.last <= seq_last_s0;
      ctl_s1.emit <= seq_emit_s0;
      ctl_s1.beat <= seq_beat_q;
      ctl_s1.fill <= seq_fill_q;
    end
  end

  // readout request, the shift is reduced mod z while the core reads
  logic rd_valid_s2;
  logic [COL_W-1:0] rd_col_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic [Z_W-1:0] rest_s2;
  logic [Z_W-1:0] rest_s3;
  logic [Z_W-1:0] amount_s4;
  col_ctl_t ctl_s2;
  col_ctl_t ctl_s3;
  col_ctl_t ctl_s4;
  col_ctl_t ctl_s5;
  col_ctl_t ctl_s6;
  col_ctl_t ctl_s7;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
    end else begin
      valid_s1 <= seq_issue_s0;
      rd_valid_s2 <= valid_s1;
      valid_s3 <= rd_valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      rd_col_s2 <= col_s1;
      rest_s2 <= dlp_pkg::mod_z_steps(shift_s1, cb_z, 8, 6);
      ctl_s2 <= ctl_s1;
    end
    if (rd_valid_s2) begin
      rest_s3 <= dlp_pkg::mod_z_steps(rest_s2, cb_z, 5, 3);
      ctl_s3  <= ctl_s2;
    end
    if (valid_s3) begin
      amount_s4 <= dlp_pkg::mod_z_steps(rest_s3, cb_z, 2, 0);
      ctl_s4 <= ctl_s3;
    end
    if (valid_s4) begin
      ctl_s5 <= ctl_s4;
    end
    if (valid_s5) begin
      ctl_s6 <= ctl_s5;
    end
    if (valid_s6) begin
      ctl_s7 <= ctl_s6;
    end
  end

  assign out_core_rd_valid_o = rd_valid_s2;
  assign out_core_rd_bank_o  = cb_q.res.bank;
  assign out_core_rd_col_o   = rd_col_s2;

  // bank release once the last column is back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_core_release_valid_o <= 1'b0;
    end else begin
      out_core_release_valid_o <= valid_s4 && ctl_s4.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s4 && ctl_s4.last) begin
      out_core_release_bank_o <= cb_q.res.bank;
    end
  end

  // inverse rotation by the last-visit shift
  logic shift_valid_s6;
  logic [LANES-1:0] shift_data_s6;

  dlp_shift #(
      .LANES(LANES),
      .WIDTH(1)
  ) u_shift (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(core_out_rd_valid_i),
      .in_z_i(cb_z),
      .in_amount_i(amount_s4),
      .in_inverse_i(1'b1),
      .in_data_i(core_out_rd_data_i),
      .out_valid_o(shift_valid_s6),
      .out_data_o(shift_data_s6)
  );

  // placement of the column at its stream position within the beat
  logic [BEAT_BITS-1:0] rot_s7;

  always_ff @(posedge clk_i) begin
    if (valid_s6) begin
      rot_s7 <= rotate_up(BEAT_BITS'(shift_data_s6), ctl_s6.fill);
    end
  end

  // beat assembly
  logic [BEAT_BITS-1:0] partial_q;
  logic [BEAT_BITS-1:0] keep_s7;
  logic [BEAT_BITS-1:0] merged_s7;
  logic [BEAT_BITS-1:0] wrapped_s7;

  always_comb begin
    for (int position = 0; position < BEAT_BITS; position++) begin
      keep_s7[position] = position >= int'(ctl_s7.fill);
    end
  end

  assign merged_s7  = partial_q | (rot_s7 & keep_s7);
  assign wrapped_s7 = rot_s7 & ~keep_s7;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      partial_q <= '0;
    end else if (valid_s7) begin
      partial_q <= ctl_s7.emit ? wrapped_s7 : merged_s7;
    end
  end

  logic flush_needed;
  logic flush_claim;
  logic flush_fire;

  assign flush_needed = seq_beat_q <= cb_last_crc_q;
  assign flush_claim  = flush_needed && (seq_beat_q <= cb_last_wr_q);
  assign flush_fire   = (state_q == ST_FLUSH) && (!flush_claim || beat_room[cb_prio_q]);

  logic beat_valid_s8;
  logic [BEAT_BITS-1:0] beat_data_s8;
  logic [BEAT_IDX_W-1:0] beat_idx_s8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_s8 <= 1'b0;
    end else begin
      beat_valid_s8 <= (valid_s7 && ctl_s7.emit) || (flush_fire && flush_needed);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s7 && ctl_s7.emit) begin
      beat_data_s8 <= merged_s7;
      beat_idx_s8  <= ctl_s7.beat;
    end else if (flush_fire) begin
      beat_data_s8 <= partial_q;
      beat_idx_s8  <= seq_beat_q;
    end
  end

  // byte masks of the beat
  logic [BYTE_W:0] beat_start_s8;
  logic [BEAT_BYTES-1:0] beat_low_s8;
  logic [BEAT_BYTES-1:0] beat_strb_s8;
  logic [BEAT_BYTES-1:0] beat_crc_mask_s8;
  logic beat_first_s8;
  logic beat_push_s8;

  assign beat_first_s8 = beat_idx_s8 == '0;
  assign beat_start_s8 = {1'b0, beat_idx_s8, BYTE_OFFSET_W'(0)};
  assign beat_low_s8 = beat_first_s8 ? ~bytes_below((BYTE_W + 1)'(cb_offset_q)) : '1;
  assign beat_strb_s8 = beat_low_s8 & bytes_below({1'b0, cb_end_wr_q} - beat_start_s8);
  assign beat_crc_mask_s8 = beat_low_s8 & bytes_below({1'b0, cb_end_crc_q} - beat_start_s8);
  assign beat_push_s8 = beat_valid_s8 && (beat_idx_s8 <= cb_last_wr_q);

  // AXI byte lanes carry the first stream bit in their msb, the CRC chunk puts it on top
  logic [BEAT_BITS-1:0] beat_wdata_s8;
  logic [BEAT_BITS-1:0] crc_cb_chunk_s8;
  logic [BEAT_BITS-1:0] crc_tb_chunk_s8;

  always_comb begin
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        beat_wdata_s8[8*byte_index+7-bit_index] =
            beat_data_s8[8*byte_index+bit_index] && beat_strb_s8[byte_index];
        crc_cb_chunk_s8[BEAT_BITS-1-8*byte_index-bit_index] =
            beat_data_s8[8*byte_index+bit_index] && beat_crc_mask_s8[byte_index];
        crc_tb_chunk_s8[BEAT_BITS-1-8*byte_index-bit_index] =
            beat_data_s8[8*byte_index+bit_index] && beat_strb_s8[byte_index];
      end
    end
  end

  // bursts end at a 512-byte boundary or with the last written beat
  logic [AXI_ADDR_W-1:0] burst_addr_q;
  logic [BEAT_LEN_W-1:0] burst_beats_q;
  logic [AXI_ADDR_W-1:0] beat_addr_s8;
  logic [AXI_ADDR_W-1:0] burst_start_s8;
  logic burst_end_s8;

  assign beat_addr_s8   = cb_base_addr_q + AXI_ADDR_W'({beat_idx_s8, BYTE_OFFSET_W'(0)});
  assign burst_start_s8 = (burst_beats_q == '0) ? beat_addr_s8 : burst_addr_q;
  assign burst_end_s8   = (beat_addr_s8[8:BYTE_OFFSET_W] == '1) || (beat_idx_s8 == cb_last_wr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_beats_q <= '0;
    end else if (beat_push_s8) begin
      burst_beats_q <= burst_end_s8 ? '0 : burst_beats_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_push_s8) begin
      burst_addr_q <= burst_start_s8;
    end
  end

  // CRC24B of the code block, transport-block CRC carried across code blocks per ring
  logic [1:0][23:0] tb_state_q;
  logic [23:0] tb_seed_s8;
  logic tb_advance_s8;
  logic crc_cb_valid;
  logic [23:0] crc_cb_state;
  logic crc_tb24_valid;
  logic [23:0] crc_tb24_state;
  logic crc_tb16_valid;
  logic [15:0] crc_tb16_state;

  // A code block starts in the beat where the previous one of its transport block ended,
  // so a mid-beat start takes over the saved state without the beat advance.
  assign tb_seed_s8 = cb_q.task_info.first_cb ? '0 : tb_state_q[cb_prio_q];
  assign tb_advance_s8 = !beat_first_s8 || (cb_offset_q == '0);

  dlp_crc #(
      .DATA_W(BEAT_BITS),
      .DEGREE(24),
      .POLY  (POLY_CRC24B)
  ) u_crc_cb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_valid_s8),
      .in_first_i(beat_first_s8),
      .in_advance_i(1'b1),
      .in_seed_i('0),
      .in_data_i(crc_cb_chunk_s8),
      .out_valid_o(crc_cb_valid),
      .out_state_o(crc_cb_state)
  );

  dlp_crc #(
      .DATA_W(BEAT_BITS),
      .DEGREE(24),
      .POLY  (POLY_CRC24A)
  ) u_crc_tb24 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_push_s8),
      .in_first_i(beat_first_s8),
      .in_advance_i(tb_advance_s8),
      .in_seed_i(tb_seed_s8),
      .in_data_i(crc_tb_chunk_s8),
      .out_valid_o(crc_tb24_valid),
      .out_state_o(crc_tb24_state)
  );

  dlp_crc #(
      .DATA_W(BEAT_BITS),
      .DEGREE(16),
      .POLY  (POLY_CRC16)
  ) u_crc_tb16 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_push_s8),
      .in_first_i(beat_first_s8),
      .in_advance_i(tb_advance_s8),
      .in_seed_i(tb_seed_s8[15:0]),
      .in_data_i(crc_tb_chunk_s8),
      .out_valid_o(crc_tb16_valid),
      .out_state_o(crc_tb16_state)
  );

  // code-block record
  logic record_fire;
  logic [23:0] tb_state_end;
  dlp_cb_rec_t record;
  dlp_cb_done_t done_entry;

  assign record_fire  = (state_q == ST_RECORD) && beat_room[cb_prio_q];
  assign tb_state_end = cb_tb16_q ? {8'd0, crc_tb16_state} : crc_tb24_state;

  always_comb begin
    record = '0;
    record.crc_pass = cb_multi_q && (crc_cb_state == '0);
    record.crc_na = !cb_multi_q;
    record.early_term = cb_q.res.early_term;
    record.budget_hit = !cb_q.res.early_term && (cb_q.res.iterations == cb_q.task_info.cap)
        && (cb_q.task_info.cap < cb_q.task_info.max_it);
    record.read_error = cb_q.task_info.read_error;
    record.harq_suppressed = cb_q.task_info.harq_suppressed;
    record.done = 1'b1;
    record.iterations = cb_q.res.iterations;
    record.cap = cb_q.task_info.cap;
  end

  always_comb begin
    done_entry = '0;
    done_entry.prio = cb_prio_q;
    done_entry.seq = cb_q.task_info.seq;
    done_entry.last_cb = cb_q.task_info.last_cb;
    done_entry.tb_crc_pass = cb_q.task_info.last_cb && (tb_state_end == '0);
    // Write responses mostly return after the completion is offered, so their errors reach
    // the job queue through dlp_axi, tagged with the job, and write_error stays clear here.
    done_entry.write_error = 1'b0;
    done_entry.rec = record;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_state_q <= '0;
    end else if (record_fire) begin
      tb_state_q[cb_prio_q] <= tb_state_end;
    end
  end

  // state machine
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (take_hi || take_lo) begin
          state_d = ST_SETUP;
        end
      end
      ST_SETUP: begin
        state_d = ST_READ;
      end
      ST_READ: begin
        if (seq_issue_s0 && seq_last_s0) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (valid_s7 && ctl_s7.last) begin
          state_d = ST_FLUSH;
        end
      end
      ST_FLUSH: begin
        if (flush_fire) begin
          state_d = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (check_wait_q == '0) begin
          state_d = ST_RECORD;
        end
      end
      ST_RECORD: begin
        if (record_fire) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  // the last CRC update lands two cycles after its beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      check_wait_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == ST_FLUSH) begin
        check_wait_q <= 2'd1;
      end else if (check_wait_q != '0) begin
        check_wait_q <= check_wait_q - 1'b1;
      end
    end
  end

  // per-ring beat, command and completion queues
  for (genvar prio = 0; prio < 2; prio++) begin : g_ring
    logic ring_active;
    logic beat_in_valid;
    dlp_wr_beat_t beat_in;
    logic cmd_in_valid;
    cmd_entry_t cmd_in;
    cmd_entry_t cmd_head;
    logic [BEAT_COUNT_W-1:0] beat_count;
    logic [BEAT_COUNT_W-1:0] cmd_count;
    logic [BEAT_COUNT_W-1:0] reserved_q;
    logic [DONE_COUNT_W-1:0] done_count;
    logic [1:0] record_issued_q;
    logic beat_pop;
    logic cmd_pop;
    logic claim;
    logic done_valid;
    logic done_pop;
    logic record_taken;

    assign ring_active = cb_prio_q == prio[0];
    assign beat_room[prio] = reserved_q < BEAT_COUNT_W'(BEAT_DEPTH);
    assign done_room[prio] = done_count <= DONE_COUNT_W'(DONE_DEPTH);

    always_comb begin
      beat_in_valid = ring_active && (beat_push_s8 || record_fire);
      if (record_fire) begin
        beat_in.data = {(BEAT_BITS / 32) {record}};
        beat_in.strb = BEAT_BYTES'(4'hf) << {cb_q.task_info.status_addr[BYTE_OFFSET_W-1:2], 2'd0};
        beat_in.last = 1'b1;
      end else begin
        beat_in.data = beat_wdata_s8;
        beat_in.strb = beat_strb_s8;
        beat_in.last = burst_end_s8;
      end
    end

    always_comb begin
      cmd_in_valid = ring_active && ((beat_push_s8 && burst_end_s8) || record_fire);
      cmd_in = '0;
      cmd_in.cmd.seq = cb_q.task_info.seq;
      if (record_fire) begin
        cmd_in.record = 1'b1;
        cmd_in.cmd.addr = {
          cb_q.task_info.status_addr[AXI_ADDR_W-1:BYTE_OFFSET_W], BYTE_OFFSET_W'(0)
        };
        cmd_in.cmd.len = '0;
      end else begin
        cmd_in.record   = 1'b0;
        cmd_in.cmd.addr = burst_start_s8;
        cmd_in.cmd.len  = burst_beats_q;
      end
    end

    dlp_out_fifo #(
        .WIDTH($bits(dlp_wr_beat_t)),
        .DEPTH(BEAT_DEPTH)
    ) u_beat_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(beat_in_valid),
        .in_data_i(beat_in),
        .out_valid_o(out_axi_wr_beat_valid_o[prio]),
        .out_ready_i(out_axi_wr_beat_ready_i[prio]),
        .out_data_o(out_axi_wr_beat_o[prio]),
        .out_count_o(beat_count)
    );

    // A command is queued only after its last beat, and dlp_axi takes beats only after
    // their command, so the command queue never holds more entries than the beat queue.
    dlp_out_fifo #(
        .WIDTH($bits(cmd_entry_t)),
        .DEPTH(BEAT_DEPTH)
    ) u_cmd_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(cmd_in_valid),
        .in_data_i(cmd_in),
        .out_valid_o(out_axi_wr_cmd_valid_o[prio]),
        .out_ready_i(out_axi_wr_cmd_ready_i[prio]),
        .out_data_o(cmd_head),
        .out_count_o(cmd_count)
    );

    assign out_axi_wr_cmd_o[prio] = cmd_head.cmd;
    assign beat_pop = out_axi_wr_beat_valid_o[prio] && out_axi_wr_beat_ready_i[prio];
    assign cmd_pop = out_axi_wr_cmd_valid_o[prio] && out_axi_wr_cmd_ready_i[prio];

    // slots are claimed when the column that fills a beat is issued
    assign claim = ring_active && ((seq_issue_s0 && seq_claim_s0)
        || (flush_fire && flush_claim) || record_fire);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q <= '0;
      end else if (claim != beat_pop) begin
        reserved_q <= claim ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
    end

    // completion waits until the record command has been taken
    assign record_taken = cmd_pop && cmd_head.record;
    assign out_jobq_cb_done_valid_o[prio] = done_valid && (record_issued_q != '0);
    assign done_pop = out_jobq_cb_done_valid_o[prio] && out_jobq_cb_done_ready_i[prio];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_issued_q <= '0;
      end else if (record_taken != done_pop) begin
        record_issued_q <= record_taken ? record_issued_q + 1'b1 : record_issued_q - 1'b1;
      end
    end

    dlp_out_fifo #(
        .WIDTH($bits(dlp_cb_done_t)),
        .DEPTH(DONE_DEPTH)
    ) u_done_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(ring_active && record_fire),
        .in_data_i(done_entry),
        .out_valid_o(done_valid),
        .out_ready_i(out_jobq_cb_done_ready_i[prio] && (record_issued_q != '0)),
        .out_data_o(out_jobq_cb_done_o[prio]),
        .out_count_o(done_count)
    );

    logic unused_counts;
    assign unused_counts = ^{beat_count, cmd_count};
  end

  logic unused_signals;
  assign unused_signals = ^{
    axi_out_wr_resp_valid_i,
    axi_out_wr_resp_err_i,
    shift_valid_s6,
    crc_cb_valid,
    crc_tb24_valid,
    crc_tb16_valid,
    seq_col_q[COL_W-1:5]
  };

endmodule
