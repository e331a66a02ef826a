module dlp_cnu #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              rd_valid_s3_i,
    input  logic                                                              rd_first_s3_i,
    input  logic                                                              rd_last_s3_i,
    input  logic                  [   dlp_pkg::DEG_W-1:0]                     rd_pos_s3_i,
    input  logic                                                              rd_msg_zero_s3_i,
    input  logic                  [dlp_pkg::OFFSET_W-1:0]                     rd_offset_s3_i,
    input  dlp_pkg::dlp_c2v_rec_t [            LANES-1:0]                     rd_rec_s3_i,
    input  logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] rd_app_s3_i,
    output logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] rd_v2c_s3_o,
    output logic                                                              acc_rec_valid_s5_o,
    output dlp_pkg::dlp_c2v_rec_t [            LANES-1:0]                     acc_rec_s5_o,
    input  logic                                                              wr_valid_s5_i,
    input  logic                  [   dlp_pkg::DEG_W-1:0]                     wr_pos_s5_i,
    input  logic                  [dlp_pkg::OFFSET_W-1:0]                     wr_offset_s5_i,
    input  dlp_pkg::dlp_c2v_rec_t [            LANES-1:0]                     wr_rec_s5_i,
    input  logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] wr_v2c_s5_i,
    output logic                                                              wr_valid_s6_o,
    output logic                  [            LANES-1:0][dlp_pkg::APP_W-1:0] wr_app_s6_o
);

  localparam int unsigned DEG_W = dlp_pkg::DEG_W;
  localparam int unsigned DEG_MAX = dlp_pkg::DEG_MAX;

  function automatic logic [DEG_MAX-1:0] onehot(input logic [DEG_W-1:0] pos);
    logic [DEG_MAX-1:0] bits;
    for (int bit_index = 0; bit_index < DEG_MAX; bit_index++) begin
      bits[bit_index] = (pos == DEG_W'(bit_index));
    end
    return bits;
  endfunction

  // position decode
  logic [DEG_MAX-1:0] rd_pos_onehot_s3;
  logic [DEG_MAX-1:0] wr_pos_onehot_s5;

  assign rd_pos_onehot_s3 = onehot(rd_pos_s3_i);
  assign wr_pos_onehot_s5 = onehot(wr_pos_s5_i);

  // stage 4 control
  logic               acc_valid_s4;
  logic               acc_first_s4;
  logic               acc_last_s4;
  logic [  DEG_W-1:0] acc_pos_s4;
  logic [DEG_MAX-1:0] acc_pos_onehot_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_s4 <= 1'b0;
      acc_first_s4 <= 1'b0;
      acc_last_s4 <= 1'b0;
      acc_pos_s4 <= '0;
      acc_pos_onehot_s4 <= '0;
    end else begin
      acc_valid_s4 <= rd_valid_s3_i;
      if (rd_valid_s3_i) begin
        acc_first_s4 <= rd_first_s3_i;
        acc_last_s4 <= rd_last_s3_i;
        acc_pos_s4 <= rd_pos_s3_i;
        acc_pos_onehot_s4 <= rd_pos_onehot_s3;
      end
    end
  end

  // stage 5 and 6 valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_rec_valid_s5_o <= 1'b0;
      wr_valid_s6_o <= 1'b0;
    end else begin
      acc_rec_valid_s5_o <= acc_valid_s4 && acc_last_s4;
      wr_valid_s6_o <= wr_valid_s5_i;
    end
  end

  // lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    dlp_cnu_lane u_lane (
        .clk_i(clk_i),
        .rd_valid_s3_i(rd_valid_s3_i),
        .rd_pos_s3_i(rd_pos_s3_i),
        .rd_pos_onehot_s3_i(rd_pos_onehot_s3),
        .rd_msg_zero_s3_i(rd_msg_zero_s3_i),
        .rd_offset_s3_i(rd_offset_s3_i),
        .rd_rec_s3_i(rd_rec_s3_i[lane]),
        .rd_app_s3_i(rd_app_s3_i[lane]),
        .rd_v2c_s3_o(rd_v2c_s3_o[lane]),
        .acc_valid_s4_i(acc_valid_s4),
        .acc_first_s4_i(acc_first_s4),
        .acc_pos_s4_i(acc_pos_s4),
        .acc_pos_onehot_s4_i(acc_pos_onehot_s4),
        .acc_rec_s5_o(acc_rec_s5_o[lane]),
        .wr_valid_s5_i(wr_valid_s5_i),
        .wr_pos_s5_i(wr_pos_s5_i),
        .wr_pos_onehot_s5_i(wr_pos_onehot_s5),
        .wr_offset_s5_i(wr_offset_s5_i),
        .wr_rec_s5_i(wr_rec_s5_i[lane]),
        .wr_v2c_s5_i(wr_v2c_s5_i[lane]),
        .wr_app_s6_o(wr_app_s6_o[lane])
    );
  end

endmodule
