module dlp_cnu_lane (
    input  logic                                          clk_i,
    input  logic                                          rd_valid_s3_i,
    input  logic                  [   dlp_pkg::DEG_W-1:0] rd_pos_s3_i,
    input  logic                  [ dlp_pkg::DEG_MAX-1:0] rd_pos_onehot_s3_i,
    input  logic                                          rd_msg_zero_s3_i,
    input  logic                  [dlp_pkg::OFFSET_W-1:0] rd_offset_s3_i,
    input  dlp_pkg::dlp_c2v_rec_t                         rd_rec_s3_i,
    input  logic                  [   dlp_pkg::APP_W-1:0] rd_app_s3_i,
    output logic                  [   dlp_pkg::APP_W-1:0] rd_v2c_s3_o,
    input  logic                                          acc_valid_s4_i,
    input  logic                                          acc_first_s4_i,
    input  logic                  [   dlp_pkg::DEG_W-1:0] acc_pos_s4_i,
    input  logic                  [ dlp_pkg::DEG_MAX-1:0] acc_pos_onehot_s4_i,
    output dlp_pkg::dlp_c2v_rec_t                         acc_rec_s5_o,
    input  logic                                          wr_valid_s5_i,
    input  logic                  [   dlp_pkg::DEG_W-1:0] wr_pos_s5_i,
    input  logic                  [ dlp_pkg::DEG_MAX-1:0] wr_pos_onehot_s5_i,
    input  logic                  [dlp_pkg::OFFSET_W-1:0] wr_offset_s5_i,
    input  dlp_pkg::dlp_c2v_rec_t                         wr_rec_s5_i,
    input  logic                  [   dlp_pkg::APP_W-1:0] wr_v2c_s5_i,
    output logic                  [   dlp_pkg::APP_W-1:0] wr_app_s6_o
);

  localparam int unsigned APP_W = dlp_pkg::APP_W;
  localparam int unsigned MAG_W = dlp_pkg::MAG_W;
  localparam int unsigned SUM_W = APP_W + 1;
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  typedef struct packed {
    logic sign;
    logic [MAG_W-1:0] mag;
  } c2v_t;

  // both minima are reduced by the offset before the index compare resolves, which takes the
  // two subtractions off the stage 3 path
  function automatic c2v_t expand(
      input dlp_pkg::dlp_c2v_rec_t rec, input logic [dlp_pkg::DEG_W-1:0] pos,
      input logic [dlp_pkg::DEG_MAX-1:0] pos_onehot, input logic [dlp_pkg::OFFSET_W-1:0] offset);
    logic [MAG_W:0] min1_reduced;
    logic [MAG_W:0] min2_reduced;
    logic [MAG_W:0] picked;
    c2v_t c2v;
    min1_reduced = {1'b0, rec.min1} - {{(MAG_W - dlp_pkg::OFFSET_W + 1) {1'b0}}, offset};
    min2_reduced = {1'b0, rec.min2} - {{(MAG_W - dlp_pkg::OFFSET_W + 1) {1'b0}}, offset};
    picked = (rec.idx == pos) ? min2_reduced : min1_reduced;
    c2v.mag = picked[MAG_W] ? '0 : picked[MAG_W-1:0];
    c2v.sign = (^rec.signs) ^ (|(rec.signs & pos_onehot));
    return c2v;
  endfunction

  // sat10(value - c2v) when subtract is set, else sat10(value + c2v)
  function automatic logic [APP_W-1:0] add_sat(input logic [APP_W-1:0] value, input c2v_t c2v,
                                               input logic subtract);
    logic signed [SUM_W-1:0] value_ext;
    logic signed [SUM_W-1:0] mag_ext;
    logic signed [SUM_W-1:0] sum;
    value_ext = $signed({value[APP_W-1], value});
    mag_ext   = $signed({{(SUM_W - MAG_W) {1'b0}}, c2v.mag});
    if (c2v.sign ^ subtract) begin
      sum = value_ext - mag_ext;
    end else begin
      sum = value_ext + mag_ext;
    end
    if (sum > $signed(SUM_W'(dlp_pkg::APP_MAX))) begin
      return dlp_pkg::APP_MAX;
    end else if (sum < -$signed(SUM_W'(dlp_pkg::APP_MAX))) begin
      return -dlp_pkg::APP_MAX;
    end else begin
      return sum[APP_W-1:0];
    end
  endfunction

  // stage 3 v2c
  c2v_t rd_c2v_s3;

  always_comb begin
    rd_c2v_s3 = expand(rd_rec_s3_i, rd_pos_s3_i, rd_pos_onehot_s3_i, rd_offset_s3_i);
    if (rd_msg_zero_s3_i) begin
      rd_c2v_s3.mag = '0;
    end
    rd_v2c_s3_o = add_sat(rd_app_s3_i, rd_c2v_s3, 1'b1);
  end

  logic [APP_W-1:0] v2c_s4;

  always_ff @(posedge clk_i) begin
    if (rd_valid_s3_i) begin
      v2c_s4 <= rd_v2c_s3_o;
    end
  end

  // stage 4 magnitude
  logic             v2c_sign_s4;
  logic [APP_W-1:0] v2c_abs_s4;
  logic [MAG_W-1:0] v2c_mag_s4;

  always_comb begin
    v2c_sign_s4 = v2c_s4[APP_W-1];
    v2c_abs_s4  = v2c_sign_s4 ? -v2c_s4 : v2c_s4;
    v2c_mag_s4  = (v2c_abs_s4 > APP_W'(MAG_MAX)) ? MAG_MAX : v2c_abs_s4[MAG_W-1:0];
  end

  // stage 4 accumulate
  dlp_pkg::dlp_c2v_rec_t acc_next_s4;
  dlp_pkg::dlp_c2v_rec_t acc_rec_s5;

  always_comb begin
    acc_next_s4 = acc_rec_s5;
    if (acc_first_s4_i) begin
      acc_next_s4.min1  = v2c_mag_s4;
      acc_next_s4.min2  = MAG_MAX;
      acc_next_s4.idx   = acc_pos_s4_i;
      acc_next_s4.signs = '0;
    end else if (v2c_mag_s4 < acc_rec_s5.min1) begin
      acc_next_s4.min1 = v2c_mag_s4;
      acc_next_s4.min2 = acc_rec_s5.min1;
      acc_next_s4.idx  = acc_pos_s4_i;
    end else if (v2c_mag_s4 < acc_rec_s5.min2) begin
      acc_next_s4.min2 = v2c_mag_s4;
    end
    if (v2c_sign_s4) begin
      acc_next_s4.signs = acc_next_s4.signs | acc_pos_onehot_s4_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_s4_i) begin
      acc_rec_s5 <= acc_next_s4;
    end
  end

  assign acc_rec_s5_o = acc_rec_s5;

  // stage 5 app update
  c2v_t wr_c2v_s5;

  assign wr_c2v_s5 = expand(wr_rec_s5_i, wr_pos_s5_i, wr_pos_onehot_s5_i, wr_offset_s5_i);

  always_ff @(posedge clk_i) begin
    if (wr_valid_s5_i) begin
      wr_app_s6_o <= add_sat(wr_v2c_s5_i, wr_c2v_s5, 1'b0);
    end
  end

endmodule
