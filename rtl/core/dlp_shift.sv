module dlp_shift #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned WIDTH = dlp_pkg::APP_W,
    parameter int unsigned SEGMENTS_MAX = 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      in_valid_i,
    input  logic [       dlp_pkg::Z_W-1:0]            in_z_i,
    input  logic [dlp_pkg::SEGMENTS_W-1:0]            in_segments_i,
    input  logic [       dlp_pkg::Z_W-1:0]            in_amount_i,
    input  logic                                      in_inverse_i,
    input  logic [              LANES-1:0][WIDTH-1:0] in_data_i,
    output logic                                      out_valid_o,
    output logic [              LANES-1:0][WIDTH-1:0] out_data_o
);

  // shift levels done in the first stage, the rest follow in the second
  localparam int unsigned SPLIT = 4;
  localparam int unsigned Z_W = dlp_pkg::Z_W;
  localparam int unsigned SEGMENTS_W = dlp_pkg::SEGMENTS_W;
  localparam int unsigned SPAN_W = Z_W + $clog2(SEGMENTS_MAX);

  typedef logic [LANES-1:0][WIDTH-1:0] word_t;

  if (SEGMENTS_MAX < 1 || SEGMENTS_MAX > dlp_pkg::SEGMENTS_MAX) begin : g_segments_check
    $error("dlp_shift: SEGMENTS_MAX must be 1 to dlp_pkg::SEGMENTS_MAX");
  end

  // lane i of the result takes input lane i + down while i + down < z and input lane i - up
  // otherwise, with down + up = z. an inverse rotation by s is a forward one by z - s.
  logic [Z_W-1:0] in_complement_s1;
  logic [Z_W-1:0] in_down_s1;
  logic [Z_W-1:0] in_up_s1;

  always_comb begin
    in_complement_s1 = in_z_i - in_amount_i;
    if (in_inverse_i) begin
      in_down_s1 = in_complement_s1;
      in_up_s1   = in_amount_i;
    end else begin
      in_down_s1 = in_amount_i;
      in_up_s1   = in_complement_s1;
    end
  end

  // low shift levels
  word_t in_down_data_s1;
  word_t in_up_data_s1;

  always_comb begin
    in_down_data_s1 = in_data_i;
    in_up_data_s1   = in_data_i;
    for (int level = 0; level < SPLIT; level++) begin
      if (in_down_s1[level]) begin
        in_down_data_s1 = in_down_data_s1 >> (WIDTH << level);
      end
      if (in_up_s1[level]) begin
        in_up_data_s1 = in_up_data_s1 << (WIDTH << level);
      end
    end
  end

  // lanes from the span up are zero
  logic  [SPAN_W-1:0] in_span_s1;

  // stage 1 registers
  logic               valid_s2;
  logic  [SPAN_W-1:0] span_s2;
  logic  [   Z_W-1:0] down_s2;
  logic  [   Z_W-1:0] up_s2;
  word_t              down_data_s2;
  word_t              up_data_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      span_s2      <= in_span_s1;
      down_s2      <= in_down_s1;
      up_s2        <= in_up_s1;
      down_data_s2 <= in_down_data_s1;
      up_data_s2   <= in_up_data_s1;
    end
  end

  // high shift levels
  word_t down_full_s2;
  word_t up_full_s2;

  always_comb begin
    down_full_s2 = down_data_s2;
    up_full_s2   = up_data_s2;
    for (int level = SPLIT; level < Z_W; level++) begin
      if (down_s2[level]) begin
        down_full_s2 = down_full_s2 >> (WIDTH << level);
      end
      if (up_s2[level]) begin
        up_full_s2 = up_full_s2 << (WIDTH << level);
      end
    end
  end

  // lane select, in a segmented build with the segment bounds of stage 1
  word_t shift_out_data_s2;

  if (SEGMENTS_MAX > 1) begin : g_segments
    // segment bounds
    // segment m holds lanes m z to (m + 1) z - 1. the two shifts move the whole word, so a lane
    // of segment m takes the down shift below m z + up and the up shift from there on.
    logic [  SEGMENTS_MAX:0][SPAN_W-1:0] in_start_s1;
    logic [SEGMENTS_MAX-1:0][SPAN_W-1:0] in_split_s1;

    always_comb begin
      for (int segment = 0; segment <= SEGMENTS_MAX; segment++) begin
        in_start_s1[segment] = SPAN_W'(segment) * SPAN_W'(in_z_i);
      end
      for (int segment = 0; segment < SEGMENTS_MAX; segment++) begin
        in_split_s1[segment] = in_start_s1[segment] + SPAN_W'(in_up_s1);
      end
    end

    // a count outside 2 to SEGMENTS_MAX is taken as one segment
    always_comb begin
      in_span_s1 = SPAN_W'(in_z_i);
      for (int segment = 2; segment <= SEGMENTS_MAX; segment++) begin
        if (in_segments_i == SEGMENTS_W'(segment)) begin
          in_span_s1 = in_start_s1[segment];
        end
      end
    end

    // lane select per segment
    // the count is left out here because lanes from the span up are zeroed in stage 2
    logic [LANES-1:0] in_lower_s1;
    logic [LANES-1:0] lower_s2;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        in_lower_s1[lane] = 1'b0;
        for (int segment = 0; segment < SEGMENTS_MAX; segment++) begin
          if (SPAN_W'(lane) >= in_start_s1[segment] && SPAN_W'(lane) < in_split_s1[segment]) begin
            in_lower_s1[lane] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid_i) begin
        lower_s2 <= in_lower_s1;
      end
    end

    // lane select and mask
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane >= int'(span_s2)) begin
          shift_out_data_s2[lane] = '0;
        end else if (lower_s2[lane]) begin
          shift_out_data_s2[lane] = down_full_s2[lane];
        end else begin
          shift_out_data_s2[lane] = up_full_s2[lane];
        end
      end
    end
  end else begin : g_single
    // one segment selects its lanes by up and z in stage 2 and has no use for the count
    logic [SEGMENTS_W-1:0] segments_unused;

    assign in_span_s1 = in_z_i;
    assign segments_unused = in_segments_i;

    // lane select and mask
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane < int'(up_s2)) begin
          shift_out_data_s2[lane] = down_full_s2[lane];
        end else if (lane < int'(span_s2)) begin
          shift_out_data_s2[lane] = up_full_s2[lane];
        end else begin
          shift_out_data_s2[lane] = '0;
        end
      end
    end
  end

  // stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s2) begin
      out_data_o <= shift_out_data_s2;
    end
  end

endmodule
