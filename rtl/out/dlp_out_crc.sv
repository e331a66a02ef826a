module dlp_out_crc #(
    localparam int unsigned BEAT_BITS  = dlp_pkg::AXI_DATA_W,
    localparam int unsigned BEAT_BYTES = dlp_pkg::AXI_STRB_W
) (
    input logic clk_i,
    input logic rst_ni,

    // code block
    input logic                   setup_i,
    input dlp_pkg::dlp_dec_done_t cb_i,
    input logic                   prio_i,
    input logic                   record_i,

    // assembled beats, stage 8
    input logic                  beat_valid_i,
    input logic                  beat_push_i,
    input logic                  beat_first_i,
    input logic [ BEAT_BITS-1:0] beat_data_i,
    input logic [BEAT_BYTES-1:0] beat_strb_i,
    input logic [BEAT_BYTES-1:0] beat_crc_mask_i,

    // remainders, valid in the record step
    output logic cb_zero_o,
    output logic tb_zero_o
);

  import dlp_pkg::*;

  localparam int unsigned BYTE_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned CRC16_KP_MAX = 3840;

  localparam logic [23:0] POLY_CRC24A = 24'h864CFB;
  localparam logic [23:0] POLY_CRC24B = 24'h800063;
  localparam logic [15:0] POLY_CRC16 = 16'h1021;

  // CRC16 applies to a single code block of at most 3,840 bits
  logic cb_offset_zero_q;
  logic cb_tb16_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_offset_zero_q <= 1'b0;
      cb_tb16_q <= 1'b0;
    end else if (setup_i) begin
      cb_offset_zero_q <= cb_i.task_info.out_addr[BYTE_OFFSET_W-1:0] == '0;
      cb_tb16_q <= (cb_i.task_info.c == CB_W'(1)) && (cb_i.task_info.kp <= KP_W'(CRC16_KP_MAX));
    end
  end

  // the CRC chunk puts the first stream bit of the beat on top
  logic [BEAT_BITS-1:0] crc_cb_chunk_s8;
  logic [BEAT_BITS-1:0] crc_tb_chunk_s8;

  always_comb begin
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc_cb_chunk_s8[BEAT_BITS-1-8*byte_index-bit_index] =
            beat_data_i[8*byte_index+bit_index] && beat_crc_mask_i[byte_index];
        crc_tb_chunk_s8[BEAT_BITS-1-8*byte_index-bit_index] =
            beat_data_i[8*byte_index+bit_index] && beat_strb_i[byte_index];
      end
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
  logic [23:0] tb_state_end;

  // A code block starts in the beat where the previous one of its transport block ended,
  // so a mid-beat start takes over the saved state without the beat advance.
  assign tb_seed_s8 = cb_i.task_info.first_cb ? '0 : tb_state_q[prio_i];
  assign tb_advance_s8 = !beat_first_i || cb_offset_zero_q;

  dlp_crc #(
      .DATA_W(BEAT_BITS),
      .DEGREE(24),
      .POLY  (POLY_CRC24B)
  ) u_crc_cb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(beat_valid_i),
      .in_first_i(beat_first_i),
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
      .in_valid_i(beat_push_i),
      .in_first_i(beat_first_i),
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
      .in_valid_i(beat_push_i),
      .in_first_i(beat_first_i),
      .in_advance_i(tb_advance_s8),
      .in_seed_i(tb_seed_s8[15:0]),
      .in_data_i(crc_tb_chunk_s8),
      .out_valid_o(crc_tb16_valid),
      .out_state_o(crc_tb16_state)
  );

  assign tb_state_end = cb_tb16_q ? {8'd0, crc_tb16_state} : crc_tb24_state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_state_q <= '0;
    end else if (record_i) begin
      tb_state_q[prio_i] <= tb_state_end;
    end
  end

  assign cb_zero_o = crc_cb_state == '0;
  assign tb_zero_o = tb_state_end == '0;

  logic unused_crc;
  assign unused_crc = ^{crc_cb_valid, crc_tb24_valid, crc_tb16_valid, cb_i.res};

endmodule
