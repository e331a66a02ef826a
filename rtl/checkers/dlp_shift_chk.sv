module dlp_shift_chk #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned WIDTH = dlp_pkg::APP_W,
    parameter int unsigned SEGMENTS_MAX = 1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      in_valid_i,
    input logic [       dlp_pkg::Z_W-1:0]            in_z_i,
    input logic [dlp_pkg::SEGMENTS_W-1:0]            in_segments_i,
    input logic [       dlp_pkg::Z_W-1:0]            in_amount_i,
    input logic                                      in_inverse_i,
    input logic [              LANES-1:0][WIDTH-1:0] in_data_i,
    input logic                                      out_valid_o,
    input logic [              LANES-1:0][WIDTH-1:0] out_data_o
);

  logic [1:0] valid_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_history_q <= '0;
    end else begin
      valid_history_q <= {valid_history_q[0], in_valid_i};
    end
  end

  // input legality
  a_z_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> dlp_pkg::z_legal(in_z_i));

  // segment count, exactly one in a single-segment build
  a_segments_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_segments_i >= 1
      && int'(in_segments_i) <= SEGMENTS_MAX);

  a_segments_fit_z :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> int'(in_segments_i) * int'(
      in_z_i) <= int'(LANES));

  a_amount_below_z :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_amount_i < in_z_i);

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_z_i, in_segments_i, in_amount_i, in_inverse_i}
  ));

  // latency
  a_out_valid_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == valid_history_q[1]);

  a_out_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o));

  // lanes at or above the segments
  int span_history_q[2];

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      span_history_q[0] <= int'(in_segments_i) * int'(in_z_i);
    end
    if (valid_history_q[0]) begin
      span_history_q[1] <= span_history_q[0];
    end
  end

  function automatic logic upper_lanes_zero(input logic [LANES-1:0][WIDTH-1:0] data,
                                            input int span);
    logic zero;
    zero = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane >= span && data[lane] != '0) begin
        zero = 1'b0;
      end
    end
    return zero;
  endfunction

  a_upper_lanes_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> upper_lanes_zero(
      out_data_o, span_history_q[1]
  ));

  // unused in the checks
  logic unused_data;
  assign unused_data = ^in_data_i;

endmodule
