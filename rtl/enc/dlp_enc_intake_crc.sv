module dlp_enc_intake_crc
  import dlp_enc_intake_pkg::*;
#(
    parameter int unsigned DEGREE = 24,
    parameter logic [DEGREE-1:0] POLY = CRC24B_POLY
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    input  logic                 in_first_i,
    input  logic [  CHUNK_W-1:0] in_data_i,
    input  logic [    PAD_W-1:0] pad_i,
    output logic [CRC_MAX_W-1:0] crc_o
);

  // multiply by x^-1 modulo the generator, whose constant term is one
  function automatic logic [DEGREE-1:0] step_back(input logic [DEGREE-1:0] value);
    if (value[0]) begin
      return ((value ^ POLY) >> 1) | (DEGREE'(1) << (DEGREE - 1));
    end
    return value >> 1;
  endfunction

  // a message padded with zero bytes at its end leaves remainder * x^(8 pad), which these
  // matrices of x^(-8 pad) undo
  function automatic logic [CHUNK_BYTES-1:0][DEGREE-1:0][DEGREE-1:0] unpad_masks();
    logic [CHUNK_BYTES-1:0][DEGREE-1:0][DEGREE-1:0] masks;
    logic [DEGREE-1:0] column;
    for (int pad = 0; pad < CHUNK_BYTES; pad++) begin
      for (int source = 0; source < DEGREE; source++) begin
        column = DEGREE'(1) << source;
        for (int step = 0; step < 8 * pad; step++) begin
          column = step_back(column);
        end
        for (int target = 0; target < DEGREE; target++) begin
          masks[pad][target][source] = column[target];
        end
      end
    end
    return masks;
  endfunction

  localparam logic [CHUNK_BYTES-1:0][DEGREE-1:0][DEGREE-1:0] UNPAD = unpad_masks();

  // dlp_crc takes the first bit of a chunk in its top bit
  logic [CHUNK_W-1:0] in_msb_first;
  logic               state_valid;
  logic [ DEGREE-1:0] state;
  logic [ DEGREE-1:0] remainder;

  always_comb begin
    for (int position = 0; position < CHUNK_W; position++) begin
      in_msb_first[CHUNK_W-1-position] = in_data_i[position];
    end
  end

  dlp_crc #(
      .DATA_W(CHUNK_W),
      .DEGREE(DEGREE),
      .POLY  (POLY)
  ) u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_first_i  (in_first_i),
      .in_advance_i(1'b1),
      .in_seed_i   ('0),
      .in_data_i   (in_msb_first),
      .out_valid_o (state_valid),
      .out_state_o (state)
  );

  for (genvar target = 0; target < DEGREE; target++) begin : g_unpad
    assign remainder[target] = ^(state & UNPAD[pad_i][target]);
  end

  // the remainder's top bit is sent first
  always_comb begin
    crc_o = '0;
    for (int position = 0; position < DEGREE; position++) begin
      crc_o[position] = remainder[DEGREE-1-position];
    end
  end

  logic unused_valid;
  assign unused_valid = state_valid;

endmodule
