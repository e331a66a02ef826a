module dlp_term #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    // context start, index = prio
    input logic [1:0]                   sched_term_start_i,
    input logic [1:0][dlp_pkg::Z_W-1:0] sched_term_z_i,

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

    // decision on the iteration that just ended, the cycle after its last write
    output logic term_sched_decide_valid_o,
    output logic term_sched_decide_ctx_o,
    output logic term_sched_decide_stop_o
);

  import dlp_pkg::*;

  logic [1:0][LANES-1:0] lane_mask_q;
  logic [1:0][1:0] syn_fail_q;
  logic [1:0][1:0] flip_q;

  // lanes below z, per context
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_mask_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (sched_term_start_i[ctx]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            lane_mask_q[ctx][lane] <= lane < int'(sched_term_z_i[ctx]);
          end
        end
      end
    end
  end

  // layer parity
  logic [LANES-1:0] parity_q;
  logic [LANES-1:0] parity_next;
  logic parity_fail_s3;

  always_comb begin
    parity_next = (sched_term_rd_first_s3_i ? '0 : parity_q) ^ shift_term_sign_s3_i;
    parity_fail_s3 = sched_term_rd_valid_s3_i && sched_term_rd_last_s3_i &&
        |(parity_next & lane_mask_q[sched_term_rd_ctx_s3_i]);
  end

  always_ff @(posedge clk_i) begin
    if (sched_term_rd_valid_s3_i) begin
      parity_q <= parity_next;
    end
  end

  // sign flips
  logic [LANES-1:0] sign_read_s6;
  logic flip_s6;

  always_ff @(posedge clk_i) begin
    if (sched_term_wr_valid_s5_i) begin
      sign_read_s6 <= llrmem_term_sign_s5_i;
    end
  end

  assign flip_s6 = sched_term_wr_valid_s6_i &&
      |((cnu_term_sign_s6_i ^ sign_read_s6) & lane_mask_q[sched_term_wr_ctx_s6_i]);

  // per-context flags, one set per iteration parity because the next iteration reads
  // while the current one still writes
  logic decide_s6;
  logic stop_s6;

  assign decide_s6 = sched_term_wr_valid_s6_i && sched_term_wr_iter_end_s6_i;
  assign stop_s6 = !syn_fail_q[sched_term_wr_ctx_s6_i][sched_term_wr_parity_s6_i] &&
      !flip_q[sched_term_wr_ctx_s6_i][sched_term_wr_parity_s6_i] && !flip_s6;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_fail_q <= '0;
      flip_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        for (int parity = 0; parity < 2; parity++) begin
          if (sched_term_start_i[ctx]) begin
            syn_fail_q[ctx][parity] <= 1'b0;
            flip_q[ctx][parity] <= 1'b0;
          end else if (decide_s6 && sched_term_wr_ctx_s6_i == 1'(ctx) &&
                       sched_term_wr_parity_s6_i == 1'(parity)) begin
            syn_fail_q[ctx][parity] <= 1'b0;
            flip_q[ctx][parity] <= 1'b0;
          end else begin
            if (parity_fail_s3 && sched_term_rd_ctx_s3_i == 1'(ctx) &&
                sched_term_rd_parity_s3_i == 1'(parity)) begin
              syn_fail_q[ctx][parity] <= 1'b1;
            end
            if (flip_s6 && sched_term_wr_ctx_s6_i == 1'(ctx) &&
                sched_term_wr_parity_s6_i == 1'(parity)) begin
              flip_q[ctx][parity] <= 1'b1;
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
      term_sched_decide_stop_o  <= 1'b0;
    end else begin
      term_sched_decide_valid_o <= decide_s6;
      if (decide_s6) begin
        term_sched_decide_ctx_o  <= sched_term_wr_ctx_s6_i;
        term_sched_decide_stop_o <= stop_s6;
      end
    end
  end

endmodule
