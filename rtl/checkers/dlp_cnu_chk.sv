module dlp_cnu_chk #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic                                                              clk_i,
    input logic                                                              rst_ni,
    input logic                                                              rd_valid_s3_i,
    input logic                                                              rd_first_s3_i,
    input logic                                                              rd_last_s3_i,
    input logic                  [   dlp_pkg::DEG_W-1:0]                     rd_pos_s3_i,
    input logic                                                              rd_msg_zero_s3_i,
    input logic                  [dlp_pkg::OFFSET_W-1:0]                     rd_offset_s3_i,
    input dlp_pkg::dlp_c2v_rec_t [            LANES-1:0]                     rd_rec_s3_i,
    input logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] rd_app_s3_i,
    input logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] rd_v2c_s3_o,
    input logic                                                              acc_rec_valid_s5_o,
    input dlp_pkg::dlp_c2v_rec_t [            LANES-1:0]                     acc_rec_s5_o,
    input logic                                                              wr_valid_s5_i,
    input logic                  [   dlp_pkg::DEG_W-1:0]                     wr_pos_s5_i,
    input logic                  [dlp_pkg::OFFSET_W-1:0]                     wr_offset_s5_i,
    input dlp_pkg::dlp_c2v_rec_t [            LANES-1:0]                     wr_rec_s5_i,
    input logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] wr_v2c_s5_i,
    input logic                                                              wr_valid_s6_o,
    input logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] wr_app_s6_o
);

  localparam int unsigned DEG_W = dlp_pkg::DEG_W;

  // layer framing state
  logic             in_layer_q;
  logic [DEG_W-1:0] last_pos_q;
  logic [      1:0] last_edge_history_q;
  logic             wr_valid_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_layer_q <= 1'b0;
      last_pos_q <= '0;
      last_edge_history_q <= '0;
      wr_valid_history_q <= 1'b0;
    end else begin
      if (rd_valid_s3_i) begin
        in_layer_q <= !rd_last_s3_i;
        last_pos_q <= rd_pos_s3_i;
      end
      last_edge_history_q <= {last_edge_history_q[0], rd_valid_s3_i && rd_last_s3_i};
      wr_valid_history_q  <= wr_valid_s5_i;
    end
  end

  // read framing
  a_rd_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_valid_s3_i, wr_valid_s5_i}
  ));

  a_rd_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_s3_i |-> !$isunknown(
      {rd_first_s3_i, rd_last_s3_i, rd_pos_s3_i, rd_msg_zero_s3_i, rd_offset_s3_i}
  ));

  // a first edge may cut an open layer short, because reads already issued for a squashed
  // iteration end without their last edge
  a_rd_edge_inside_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_s3_i && !rd_first_s3_i |-> in_layer_q);

  a_rd_first_pos_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_s3_i && rd_first_s3_i |-> rd_pos_s3_i == '0);

  a_rd_pos_increments :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_s3_i && !rd_first_s3_i |-> rd_pos_s3_i == last_pos_q + 1'b1);

  a_rd_pos_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid_s3_i |-> rd_pos_s3_i < DEG_W'(dlp_pkg::DEG_MAX));

  // record timing
  a_acc_valid_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acc_rec_valid_s5_o == last_edge_history_q[1]);

  // write side
  a_wr_fields_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_s5_i |-> !$isunknown(
      {wr_pos_s5_i, wr_offset_s5_i}
  ));

  a_wr_pos_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid_s5_i |-> wr_pos_s5_i < DEG_W'(dlp_pkg::DEG_MAX));

  a_wr_valid_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_s6_o == wr_valid_history_q);

  a_wr_app_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_s6_o |-> !$isunknown(
      wr_app_s6_o
  ));

  // unused in the checks
  logic unused_data;
  assign unused_data = ^{rd_rec_s3_i, rd_app_s3_i, rd_v2c_s3_o, acc_rec_s5_o, wr_rec_s5_i, wr_v2c_s5_i};

endmodule
