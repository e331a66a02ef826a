module dlp_term #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    // context start, index = prio
    input logic [1:0]                          sched_term_start_i,
    input logic [1:0][       dlp_pkg::Z_W-1:0] sched_term_z_i,
    input logic [1:0][dlp_pkg::SEGMENTS_W-1:0] sched_term_segments_i,

    // hard decisions read, stage 3
    input logic             sched_term_rd_valid_s3_i,
    input logic             sched_term_rd_first_s3_i,
    input logic             sched_term_rd_last_s3_i,
    input logic             sched_term_rd_ctx_s3_i,
    input logic             sched_term_rd_parity_s3_i,
    input logic [LANES-1:0] shift_term_sign_s3_i,

    // signs written against signs read, stage 6
    input logic             sched_term_wr_valid_s5_i,
    input logic             sched_term_wr_valid_s6_i,
    input logic             sched_term_wr_ctx_s6_i,
    input logic             sched_term_wr_parity_s6_i,
    input logic             sched_term_wr_iter_end_s6_i,
    input logic [LANES-1:0] cnu_term_sign_s6_i,
    input logic [LANES-1:0] llrmem_term_sign_s5_i,

    // decision on the iteration that just ended, the cycle after its last write, per segment
    output logic                             term_sched_decide_valid_o,
    output logic                             term_sched_decide_ctx_o,
    output logic [dlp_pkg::SEGMENTS_MAX-1:0] term_sched_decide_stop_o
);

  import dlp_pkg::*;

  localparam int unsigned SPAN_W = Z_W + $clog2(SEGMENTS_MAX);

  // Each context keeps a segment index and an in-use flag per lane, set at its start, rather
  // than one mask per segment, because that halves the flops for a small decode per lane.
  logic [1:0][LANES-1:0][SEG_IDX_W-1:0] lane_seg_q;
  logic [1:0][LANES-1:0] lane_used_q;
  logic [1:0][SEGMENTS_MAX-1:0] seg_used_q;
  logic [1:0][1:0][SEGMENTS_MAX-1:0] syn_fail_q;
  logic [1:0][1:0][SEGMENTS_MAX-1:0] flip_q;

  // segment bounds k z by shifts and adds, k = 1 to 8
  logic [1:0][SEGMENTS_MAX:1][SPAN_W-1:0] bound;
  logic [1:0][LANES-1:0][SEGMENTS_MAX:1] above;
  logic [1:0][LANES-1:0][SEG_IDX_W-1:0] start_lane_seg;
  logic [1:0][LANES-1:0] start_lane_used;

  // one block per context, to stay within the elaboration's unroll limit
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_start
    always_comb begin
      logic [SPAN_W-1:0] z;
      z = SPAN_W'(sched_term_z_i[ctx]);
      bound[ctx][1] = z;
      bound[ctx][2] = z << 1;
      bound[ctx][3] = (z << 1) + z;
      bound[ctx][4] = z << 2;
      bound[ctx][5] = (z << 2) + z;
      bound[ctx][6] = (z << 2) + (z << 1);
      bound[ctx][7] = (z << 3) - z;
      bound[ctx][8] = z << 3;

      // thermometer of the bounds at or below each lane, then its count
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 1; k <= SEGMENTS_MAX; k++) begin
          above[ctx][lane][k] = SPAN_W'(lane) >= bound[ctx][k];
        end
        start_lane_seg[ctx][lane][2] = above[ctx][lane][4];
        start_lane_seg[ctx][lane][1] = above[ctx][lane][2] && !above[ctx][lane][4] ||
            above[ctx][lane][6];
        start_lane_seg[ctx][lane][0] = above[ctx][lane][1] && !above[ctx][lane][2] ||
            above[ctx][lane][3] && !above[ctx][lane][4] ||
            above[ctx][lane][5] && !above[ctx][lane][6] || above[ctx][lane][7];
        start_lane_used[ctx][lane] = sched_term_segments_i[ctx] != '0 &&
            int'(sched_term_segments_i[ctx]) <= SEGMENTS_MAX &&
            !above[ctx][lane][sched_term_segments_i[ctx]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_seg_q  <= '0;
      lane_used_q <= '0;
      seg_used_q  <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (sched_term_start_i[ctx]) begin
          lane_seg_q[ctx]  <= start_lane_seg[ctx];
          lane_used_q[ctx] <= start_lane_used[ctx];
          for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
            seg_used_q[ctx][seg] <= SEGMENTS_W'(seg) < sched_term_segments_i[ctx];
          end
        end
      end
    end
  end

  // lanes of each segment, for the read and the write context
  logic [SEGMENTS_MAX-1:0][LANES-1:0] rd_seg_mask;
  logic [SEGMENTS_MAX-1:0][LANES-1:0] wr_seg_mask;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        rd_seg_mask[seg][lane] = lane_used_q[sched_term_rd_ctx_s3_i][lane] &&
            lane_seg_q[sched_term_rd_ctx_s3_i][lane] == SEG_IDX_W'(seg);
        wr_seg_mask[seg][lane] = lane_used_q[sched_term_wr_ctx_s6_i][lane] &&
            lane_seg_q[sched_term_wr_ctx_s6_i][lane] == SEG_IDX_W'(seg);
      end
    end
  end

  // layer parity
  logic [LANES-1:0] parity_q;
  logic [LANES-1:0] parity_next;
  logic [SEGMENTS_MAX-1:0] parity_fail_seg_s3;
  logic parity_fail_s3;

  always_comb begin
    parity_next = (sched_term_rd_first_s3_i ? '0 : parity_q) ^ shift_term_sign_s3_i;
    for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
      parity_fail_seg_s3[seg] = sched_term_rd_valid_s3_i && sched_term_rd_last_s3_i &&
          |(parity_next & rd_seg_mask[seg]);
    end
    parity_fail_s3 = |parity_fail_seg_s3;
  end

  always_ff @(posedge clk_i) begin
    if (sched_term_rd_valid_s3_i) begin
      parity_q <= parity_next;
    end
  end

  // sign flips
  logic [LANES-1:0] sign_read_s6;
  logic [SEGMENTS_MAX-1:0] flip_seg_s6;
  logic flip_s6;

  always_ff @(posedge clk_i) begin
    if (sched_term_wr_valid_s5_i) begin
      sign_read_s6 <= llrmem_term_sign_s5_i;
    end
  end

  always_comb begin
    for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
      flip_seg_s6[seg] = sched_term_wr_valid_s6_i &&
          |((cnu_term_sign_s6_i ^ sign_read_s6) & wr_seg_mask[seg]);
    end
  end

  assign flip_s6 = |flip_seg_s6;

  // per-context flags, one set per iteration parity because the next iteration reads
  // while the current one still writes
  logic decide_s6;
  logic [SEGMENTS_MAX-1:0] stop_s6;

  assign decide_s6 = sched_term_wr_valid_s6_i && sched_term_wr_iter_end_s6_i;
  assign stop_s6 = ~syn_fail_q[sched_term_wr_ctx_s6_i][sched_term_wr_parity_s6_i] &
      ~flip_q[sched_term_wr_ctx_s6_i][sched_term_wr_parity_s6_i] & ~flip_seg_s6 &
      seg_used_q[sched_term_wr_ctx_s6_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_fail_q <= '0;
      flip_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        for (int parity = 0; parity < 2; parity++) begin
          if (sched_term_start_i[ctx]) begin
            syn_fail_q[ctx][parity] <= '0;
            flip_q[ctx][parity] <= '0;
          end else if (decide_s6 && sched_term_wr_ctx_s6_i == 1'(ctx) &&
                       sched_term_wr_parity_s6_i == 1'(parity)) begin
            syn_fail_q[ctx][parity] <= '0;
            flip_q[ctx][parity] <= '0;
          end else begin
            if (parity_fail_s3 && sched_term_rd_ctx_s3_i == 1'(ctx) &&
                sched_term_rd_parity_s3_i == 1'(parity)) begin
              syn_fail_q[ctx][parity] <= syn_fail_q[ctx][parity] | parity_fail_seg_s3;
            end
            if (flip_s6 && sched_term_wr_ctx_s6_i == 1'(ctx) &&
                sched_term_wr_parity_s6_i == 1'(parity)) begin
              flip_q[ctx][parity] <= flip_q[ctx][parity] | flip_seg_s6;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_sched_decide_valid_o <= 1'b0;
      term_sched_decide_ctx_o   <= 1'b0;
      term_sched_decide_stop_o  <= '0;
    end else begin
      term_sched_decide_valid_o <= decide_s6;
      if (decide_s6) begin
        term_sched_decide_ctx_o  <= sched_term_wr_ctx_s6_i;
        term_sched_decide_stop_o <= stop_s6;
      end
    end
  end

endmodule
