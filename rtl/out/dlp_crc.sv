module dlp_crc #(
    parameter int unsigned DATA_W = dlp_pkg::AXI_DATA_W,
    parameter int unsigned DEGREE = 24,
    parameter logic [DEGREE-1:0] POLY = 24'h800063
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    input  logic              in_first_i,
    input  logic              in_advance_i,
    input  logic [DEGREE-1:0] in_seed_i,
    input  logic [DATA_W-1:0] in_data_i,
    output logic              out_valid_o,
    output logic [DEGREE-1:0] out_state_o
);

  // multiply by x modulo the generator
  function automatic logic [DEGREE-1:0] step_x(input logic [DEGREE-1:0] value);
    return value[DEGREE-1] ? ((value << 1) ^ POLY) : (value << 1);
  endfunction

  // data bit i has degree i within the chunk, so in_data_i[DATA_W-1] is the first bit sent
  function automatic logic [DEGREE-1:0][DATA_W-1:0] data_masks();
    logic [DEGREE-1:0][DATA_W-1:0] masks;
    logic [DEGREE-1:0] power;
    power = POLY;
    for (int position = 0; position < DATA_W; position++) begin
      for (int bit_index = 0; bit_index < DEGREE; bit_index++) begin
        masks[bit_index][position] = power[bit_index];
      end
      power = step_x(power);
    end
    return masks;
  endfunction

  function automatic logic [DEGREE-1:0][DEGREE-1:0] state_masks();
    logic [DEGREE-1:0][DEGREE-1:0] masks;
    logic [DEGREE-1:0] power;
    power = DEGREE'(1);
    for (int position = 0; position < DATA_W; position++) begin
      power = step_x(power);
    end
    for (int position = 0; position < DEGREE; position++) begin
      for (int bit_index = 0; bit_index < DEGREE; bit_index++) begin
        masks[bit_index][position] = power[bit_index];
      end
      power = step_x(power);
    end
    return masks;
  endfunction

  localparam logic [DEGREE-1:0][DATA_W-1:0] DATA_MASKS = data_masks();
  localparam logic [DEGREE-1:0][DEGREE-1:0] STATE_MASKS = state_masks();

  // data term
  logic [DEGREE-1:0] in_term_s1;

  for (genvar bit_index = 0; bit_index < DEGREE; bit_index++) begin : g_data_term
    assign in_term_s1[bit_index] = ^(in_data_i & DATA_MASKS[bit_index]);
  end

  logic              valid_s2;
  logic              first_s2;
  logic              advance_s2;
  logic [DEGREE-1:0] seed_s2;
  logic [DEGREE-1:0] term_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      first_s2   <= in_first_i;
      advance_s2 <= in_advance_i;
      seed_s2    <= in_seed_i;
      term_s2    <= in_term_s1;
    end
  end

  // state update
  logic [DEGREE-1:0] base_s2;
  logic [DEGREE-1:0] advanced_s2;
  logic [DEGREE-1:0] state_next_s2;

  assign base_s2 = first_s2 ? seed_s2 : out_state_o;

  for (genvar bit_index = 0; bit_index < DEGREE; bit_index++) begin : g_state_term
    assign advanced_s2[bit_index] = ^(base_s2 & STATE_MASKS[bit_index]);
  end

  assign state_next_s2 = (advance_s2 ? advanced_s2 : base_s2) ^ term_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_state_o <= '0;
    end else begin
      out_valid_o <= valid_s2;
      if (valid_s2) begin
        out_state_o <= state_next_s2;
      end
    end
  end

endmodule
