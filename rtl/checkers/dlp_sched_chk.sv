module dlp_sched_chk
  import dlp_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned V2C_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                       sched_llrmem_app_rd_en_s0_o,
    input logic [         BANK_W-1:0] sched_llrmem_app_rd_bank_s0_o,
    input logic [          COL_W-1:0] sched_llrmem_app_rd_col_s0_o,
    input logic                       sched_llrmem_app_wr_en_s6_o,
    input logic                       sched_llrmem_v2c_wr_en_s3_o,
    input logic                       sched_llrmem_rec_hold_s5_o,
    input logic                       sched_llrmem_rec_hold_acc_s5_o,
    input logic                       sched_cnu_wr_valid_s5_o,
    input logic                       wr_valid_s5,
    input logic [         BANK_W-1:0] wr_bank_s5,
    input logic [          COL_W-1:0] wr_col_s5,
    input logic                       wr_valid_s6,
    input logic [                1:0] sched_llrmem_start_o,
    input logic [                1:0] sched_llrmem_done_o,
    input logic                       issue_go,
    input logic                       issue_ctx,
    input logic                       in_layer_q,
    input logic                       issue_ctx_q,
    input logic [$clog2(SLOTS+1)-1:0] slot_count_q
);


  localparam int unsigned COUNT_W = 4;

  // reads of a column still waiting for their write, counted per bank from the ports
  logic [COUNT_W-1:0] waiting_q[BANKS][COLS_MAX];
  logic write_here;

  assign write_here = wr_valid_s5 && wr_bank_s5 == sched_llrmem_app_rd_bank_s0_o &&
      wr_col_s5 == sched_llrmem_app_rd_col_s0_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int col = 0; col < COLS_MAX; col++) begin
          waiting_q[bank][col] <= '0;
        end
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int col = 0; col < COLS_MAX; col++) begin
          waiting_q[bank][col] <= waiting_q[bank][col] +
              COUNT_W'(sched_llrmem_app_rd_en_s0_o &&
                       sched_llrmem_app_rd_bank_s0_o == BANK_W'(bank) &&
                       sched_llrmem_app_rd_col_s0_o == COL_W'(col)) -
              COUNT_W'(wr_valid_s5 && wr_bank_s5 == BANK_W'(bank) && wr_col_s5 == COL_W'(col));
        end
      end
    end
  end

  // no read passes a pending write, except the one in stage 5 of this cycle, which is forwarded
  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_rd_en_s0_o |->
                   waiting_q[sched_llrmem_app_rd_bank_s0_o][sched_llrmem_app_rd_col_s0_o] ==
                   COUNT_W'(write_here));

  // V2C entries held from stage 3 of the read to stage 5 of the write
  logic [$clog2(V2C_DEPTH+2)-1:0] entries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else begin
      entries_q <= entries_q + $bits(entries_q)'(sched_llrmem_v2c_wr_en_s3_o) -
          $bits(entries_q)'(wr_valid_s5);
    end
  end

  a_v2c_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_q <= $bits(
      entries_q
  )'(V2C_DEPTH));

  a_layer_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_count_q <= $bits(
      slot_count_q
  )'(SLOTS));

  // a layer's reads come from one context
  a_layer_one_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_go && in_layer_q |-> issue_ctx == issue_ctx_q);

  // writes follow their stage-5 decisions
  a_cnu_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_cnu_wr_valid_s5_o == wr_valid_s5);

  a_app_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_wr_en_s6_o |-> wr_valid_s6);

  a_record_hold_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sched_llrmem_rec_hold_s5_o && sched_llrmem_rec_hold_acc_s5_o));

  a_start_done_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sched_llrmem_start_o & sched_llrmem_done_o) == '0);

  // a high-ring block starts within one layer and 40 cycles, at the product buffer sizes
  localparam int unsigned START_BOUND = DEG_MAX + 40;
  localparam logic FULL_SIZE = SLOTS >= 8 && V2C_DEPTH >= 64;

  logic hi_waiting_q;
  logic [6:0] hi_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_waiting_q <= 1'b0;
      hi_wait_q <= '0;
    end else if (sched_llrmem_start_o[PRIO_HI]) begin
      hi_waiting_q <= 1'b1;
      hi_wait_q <= '0;
    end else if (hi_waiting_q) begin
      if ((issue_go && issue_ctx) || sched_llrmem_done_o[PRIO_HI]) begin
        hi_waiting_q <= 1'b0;
      end else if (hi_wait_q != '1) begin
        hi_wait_q <= hi_wait_q + 7'd1;
      end
    end
  end

  a_high_ring_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   FULL_SIZE && hi_waiting_q |-> hi_wait_q <= 7'(START_BOUND));

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        sched_llrmem_app_rd_en_s0_o,
        sched_llrmem_app_wr_en_s6_o,
        sched_llrmem_v2c_wr_en_s3_o,
        wr_valid_s5
      }
  ));

endmodule

bind dlp_sched dlp_sched_chk #(
    .SLOTS    (SLOTS),
    .V2C_DEPTH(V2C_DEPTH)
) u_sched_chk (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .sched_llrmem_app_rd_en_s0_o   (sched_llrmem_app_rd_en_s0_o),
    .sched_llrmem_app_rd_bank_s0_o (sched_llrmem_app_rd_bank_s0_o),
    .sched_llrmem_app_rd_col_s0_o  (sched_llrmem_app_rd_col_s0_o),
    .sched_llrmem_app_wr_en_s6_o   (sched_llrmem_app_wr_en_s6_o),
    .sched_llrmem_v2c_wr_en_s3_o   (sched_llrmem_v2c_wr_en_s3_o),
    .sched_llrmem_rec_hold_s5_o    (sched_llrmem_rec_hold_s5_o),
    .sched_llrmem_rec_hold_acc_s5_o(sched_llrmem_rec_hold_acc_s5_o),
    .sched_cnu_wr_valid_s5_o       (sched_cnu_wr_valid_s5_o),
    .wr_valid_s5                   (wr_valid_s5),
    .wr_bank_s5                    (wr_bank_s5),
    .wr_col_s5                     (wr_col_s5),
    .wr_valid_s6                   (wr_valid_s6),
    .sched_llrmem_start_o          (sched_llrmem_start_o),
    .sched_llrmem_done_o           (sched_llrmem_done_o),
    .issue_go                      (issue_go),
    .issue_ctx                     (issue_ctx),
    .in_layer_q                    (in_layer_q),
    .issue_ctx_q                   (issue_ctx_q),
    .slot_count_q                  (slot_count_q)
);
