module dlp_out_place #(
    parameter  int unsigned LANES         = dlp_pkg::LANES,
    localparam int unsigned BEAT_BITS     = dlp_pkg::AXI_DATA_W,
    localparam int unsigned BEAT_BYTES    = dlp_pkg::AXI_STRB_W,
    localparam int unsigned BYTE_OFFSET_W = $clog2(BEAT_BYTES),
    localparam int unsigned BEAT_IDX_W    = dlp_pkg::KP_W - BYTE_OFFSET_W
) (
    input logic clk_i,
    input logic rst_ni,

    // code block and its phases
    input logic                   setup_i,
    input logic                   read_i,
    input logic                   flush_i,
    input dlp_pkg::dlp_dec_done_t cb_i,
    input logic                   beat_room_i,

    // readout and bank release
    output logic                          out_core_rd_valid_o,
    output logic [   dlp_pkg::BANK_W-1:0] out_core_rd_bank_o,
    output logic [    dlp_pkg::COL_W-1:0] out_core_rd_col_o,
    output logic [dlp_pkg::SEG_IDX_W-1:0] out_core_rd_segment_o,
    input  logic                          core_out_rd_valid_i,
    input  logic [             LANES-1:0] core_out_rd_data_i,
    output logic                          out_core_release_valid_o,
    output logic [   dlp_pkg::BANK_W-1:0] out_core_release_bank_o,

    // column and flush steps
    output logic                  seq_issue_o,
    output logic                  seq_claim_o,
    output logic                  seq_last_o,
    output logic                  drain_done_o,
    output logic                  flush_fire_o,
    output logic                  flush_claim_o,
    output logic [BEAT_IDX_W-1:0] last_wr_o,

    // assembled beats, stage 8
    output logic                  beat_valid_o,
    output logic                  beat_push_o,
    output logic                  beat_first_o,
    output logic [BEAT_IDX_W-1:0] beat_idx_o,
    output logic [ BEAT_BITS-1:0] beat_data_o,
    output logic [BEAT_BYTES-1:0] beat_strb_o,
    output logic [BEAT_BYTES-1:0] beat_crc_mask_o
);

  import dlp_pkg::*;

  localparam int unsigned FILL_W = $clog2(BEAT_BITS);
  localparam int unsigned BYTE_W = KP_W;
  localparam int unsigned POS_W = KP_W + 1;
  localparam int unsigned INFO_COLS_MAX = 22;
  localparam int unsigned BG2_INFO_COLS = 10;
  localparam int unsigned CB_CRC_BYTES = 3;

  typedef struct packed {
    logic last;
    logic emit;
    logic [BEAT_IDX_W-1:0] beat;
    logic [FILL_W-1:0] fill;
  } col_ctl_t;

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

  // byte span of the code block in its output beats
  logic [BYTE_OFFSET_W-1:0] cb_offset_q;
  logic [BYTE_W-1:0] cb_end_wr_q;
  logic [BYTE_W-1:0] cb_end_crc_q;
  logic [BEAT_IDX_W-1:0] cb_last_wr_q;
  logic [BEAT_IDX_W-1:0] cb_last_crc_q;

  logic [Z_W-1:0] cb_z;
  logic [KP_W-1:0] cb_kp;
  logic [BYTE_W-1:0] setup_bytes;
  logic [BYTE_W-1:0] setup_end_crc;
  logic [BYTE_W-1:0] setup_end_wr;

  assign cb_z = cb_i.task_info.z;
  assign cb_kp = cb_i.task_info.kp;
  assign setup_bytes = BYTE_W'(cb_kp >> 3);
  assign setup_end_crc = BYTE_W'(cb_i.task_info.out_addr[BYTE_OFFSET_W-1:0]) + setup_bytes;
  assign setup_end_wr = (cb_i.task_info.c > CB_W'(1)) ?
      setup_end_crc - BYTE_W'(CB_CRC_BYTES) : setup_end_crc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_offset_q   <= '0;
      cb_end_wr_q   <= '0;
      cb_end_crc_q  <= '0;
      cb_last_wr_q  <= '0;
      cb_last_crc_q <= '0;
    end else if (setup_i) begin
      cb_offset_q   <= cb_i.task_info.out_addr[BYTE_OFFSET_W-1:0];
      cb_end_wr_q   <= setup_end_wr;
      cb_end_crc_q  <= setup_end_crc;
      cb_last_wr_q  <= BEAT_IDX_W'((setup_end_wr - 1'b1) >> BYTE_OFFSET_W);
      cb_last_crc_q <= BEAT_IDX_W'((setup_end_crc - 1'b1) >> BYTE_OFFSET_W);
    end
  end

  assign last_wr_o = cb_last_wr_q;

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
  assign seq_issue_s0 = read_i && (!seq_claim_s0 || beat_room_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_col_q  <= '0;
      seq_pos_q  <= '0;
      seq_fill_q <= '0;
      seq_beat_q <= '0;
    end else if (setup_i) begin
      seq_col_q  <= '0;
      seq_pos_q  <= '0;
      seq_fill_q <= {cb_i.task_info.out_addr[BYTE_OFFSET_W-1:0], 3'd0};
      seq_beat_q <= '0;
    end else if (seq_issue_s0) begin
      seq_col_q  <= seq_col_q + 1'b1;
      seq_pos_q  <= seq_pos_q + POS_W'(cb_z);
      seq_fill_q <= seq_fill_sum_s0[FILL_W-1:0];
      seq_beat_q <= seq_beat_q + BEAT_IDX_W'(seq_emit_s0);
    end
  end

  assign seq_issue_o = seq_issue_s0;
  assign seq_claim_o = seq_claim_s0;
  assign seq_last_o  = seq_last_s0;

  // shift lookup
  logic valid_s1;
  logic [COL_W-1:0] col_s1;
  logic [Z_W-1:0] shift_s1;
  col_ctl_t ctl_s1;

  always_ff @(posedge clk_i) begin
    if (seq_issue_s0) begin
      col_s1 <= seq_col_q;
      if (cb_i.res.iterations == '0) begin
        shift_s1 <= '0;
      end else begin
        shift_s1 <= LAST_SHIFT[cb_i.task_info.bg][seq_col_q[4:0]][cb_i.task_info.ils];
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

  assign out_core_rd_valid_o   = rd_valid_s2;
  assign out_core_rd_bank_o    = cb_i.res.bank;
  assign out_core_rd_col_o     = rd_col_s2;
  assign out_core_rd_segment_o = cb_i.res.segment;
  assign drain_done_o          = valid_s7 && ctl_s7.last;

  // bank release once the last column of the last member is back
  logic release_s4;

  assign release_s4 = valid_s4 && ctl_s4.last && cb_i.res.pack_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_core_release_valid_o <= 1'b0;
    end else begin
      out_core_release_valid_o <= release_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (release_s4) begin
      out_core_release_bank_o <= cb_i.res.bank;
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
      .in_segments_i(SEGMENTS_W'(1)),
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
    if (setup_i) begin
      partial_q <= '0;
    end else if (valid_s7) begin
      partial_q <= ctl_s7.emit ? wrapped_s7 : merged_s7;
    end
  end

  logic flush_needed;
  logic flush_claim;
  logic flush_fire;

  assign flush_needed = seq_beat_q <= cb_last_crc_q;
  assign flush_claim = flush_needed && (seq_beat_q <= cb_last_wr_q);
  assign flush_fire = flush_i && (!flush_claim || beat_room_i);

  assign flush_fire_o = flush_fire;
  assign flush_claim_o = flush_claim;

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
  logic beat_first_s8;

  assign beat_first_s8 = beat_idx_s8 == '0;
  assign beat_start_s8 = {1'b0, beat_idx_s8, BYTE_OFFSET_W'(0)};
  assign beat_low_s8 = beat_first_s8 ? ~bytes_below((BYTE_W + 1)'(cb_offset_q)) : '1;

  assign beat_valid_o = beat_valid_s8;
  assign beat_push_o = beat_valid_s8 && (beat_idx_s8 <= cb_last_wr_q);
  assign beat_first_o = beat_first_s8;
  assign beat_idx_o = beat_idx_s8;
  assign beat_data_o = beat_data_s8;
  assign beat_strb_o = beat_low_s8 & bytes_below({1'b0, cb_end_wr_q} - beat_start_s8);
  assign beat_crc_mask_o = beat_low_s8 & bytes_below({1'b0, cb_end_crc_q} - beat_start_s8);

  logic unused_place;
  assign unused_place = ^{shift_valid_s6, seq_col_q[COL_W-1:5]};

endmodule
