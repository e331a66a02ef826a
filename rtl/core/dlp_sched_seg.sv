module dlp_sched_seg
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                ctx_start_i,
    input logic [  SEGMENTS_W-1:0]             start_segments_i,
    input logic [SEGMENTS_MAX-1:0][ITER_W-1:0] start_caps_i,
    input logic [      ITER_W-1:0]             start_cap_i,
    input logic                                decide_i,
    input logic [SEGMENTS_MAX-1:0]             decide_stop_i,

    output logic         [  SEGMENTS_W-1:0] segments_o,
    output logic                            start_frozen_o,
    output logic         [SEGMENTS_MAX-1:0] frozen_o,
    output logic                            frozen_all_o,
    output dlp_seg_res_t [SEGMENTS_MAX-1:0] res_o
);

  typedef struct packed {
    logic              frozen;
    logic              early_term;
    logic [ITER_W-1:0] iterations;
    logic [ITER_W-1:0] left;
  } seg_t;

  // caps of the members, none above the pass cap and 0 past the member count
  logic [SEGMENTS_MAX-1:0][ITER_W-1:0] start_seg_cap;
  logic [SEGMENTS_MAX-1:0]             start_frozen;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
      start_seg_cap[seg] = start_caps_i[seg] < start_cap_i ? start_caps_i[seg] : start_cap_i;
      if (SEGMENTS_W'(seg) >= start_segments_i) begin
        start_seg_cap[seg] = '0;
      end
      start_frozen[seg] = start_seg_cap[seg] == '0;
    end
  end

  assign start_frozen_o = &start_frozen;

  // a segment freezes on its own stop or in the decision of its last iteration
  seg_t [SEGMENTS_MAX-1:0] seg_q;
  logic [SEGMENTS_MAX-1:0] freeze;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
      freeze[seg] = decide_i && !seg_q[seg].frozen &&
          (decide_stop_i[seg] || seg_q[seg].left == ITER_W'(1));
      frozen_o[seg] = seg_q[seg].frozen || freeze[seg];
      res_o[seg].iterations = seg_q[seg].iterations;
      res_o[seg].early_term = seg_q[seg].early_term;
    end
    frozen_all_o = &frozen_o;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q      <= '0;
      segments_o <= '0;
    end else if (ctx_start_i) begin
      segments_o <= start_segments_i;
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        seg_q[seg].frozen <= start_frozen[seg];
        seg_q[seg].early_term <= 1'b0;
        seg_q[seg].iterations <= '0;
        seg_q[seg].left <= start_seg_cap[seg];
      end
    end else if (decide_i) begin
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        if (!seg_q[seg].frozen) begin
          seg_q[seg].iterations <= seg_q[seg].iterations + ITER_W'(1);
          seg_q[seg].left <= seg_q[seg].left - ITER_W'(1);
          if (freeze[seg]) begin
            seg_q[seg].frozen <= 1'b1;
            seg_q[seg].early_term <= decide_stop_i[seg];
          end
        end
      end
    end
  end

endmodule
