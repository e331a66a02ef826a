module dlp_llrmem_rec #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned SLOTS = 8
) (
    input logic clk_i,

    input  logic                                      sched_llrmem_rec_wr_en_s5_i,
    input  logic                  [$clog2(SLOTS)-1:0] sched_llrmem_rec_wr_slot_s5_i,
    input  dlp_pkg::dlp_c2v_rec_t [        LANES-1:0] cnu_llrmem_rec_s5_i,
    input  logic                                      sched_llrmem_rec_rd_en_s4_i,
    input  logic                  [$clog2(SLOTS)-1:0] sched_llrmem_rec_rd_slot_s4_i,
    input  logic                  [              1:0] sched_llrmem_rec_sel_s5_i,
    input  logic                                      sched_llrmem_rec_hold_s5_i,
    input  logic                                      sched_llrmem_rec_hold_acc_s5_i,
    output dlp_pkg::dlp_c2v_rec_t [        LANES-1:0] llrmem_cnu_rec_s5_o
);

  import dlp_pkg::*;

  localparam int unsigned REC_W = LANES * $bits(dlp_c2v_rec_t);

  // record sources of the write phase
  localparam logic [1:0] REC_SEL_ACC = 2'd0;
  localparam logic [1:0] REC_SEL_QUEUE = 2'd2;

  // record queue of layers waiting for their write phase
  dlp_c2v_rec_t [LANES-1:0] rec_queue_data;
  dlp_c2v_rec_t [LANES-1:0] rec_held_q;

  dlp_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(SLOTS)
  ) u_rec_queue (
      .clk_i    (clk_i),
      .wr_en_i  (sched_llrmem_rec_wr_en_s5_i),
      .wr_addr_i(sched_llrmem_rec_wr_slot_s5_i),
      .wr_data_i(cnu_llrmem_rec_s5_i),
      .rd_en_i  (sched_llrmem_rec_rd_en_s4_i),
      .rd_addr_i(sched_llrmem_rec_rd_slot_s4_i),
      .rd_data_o(rec_queue_data)
  );

  always_comb begin
    if (sched_llrmem_rec_sel_s5_i == REC_SEL_ACC) begin
      llrmem_cnu_rec_s5_o = cnu_llrmem_rec_s5_i;
    end else if (sched_llrmem_rec_sel_s5_i == REC_SEL_QUEUE) begin
      llrmem_cnu_rec_s5_o = rec_queue_data;
    end else begin
      llrmem_cnu_rec_s5_o = rec_held_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_llrmem_rec_hold_acc_s5_i) begin
      rec_held_q <= cnu_llrmem_rec_s5_i;
    end else if (sched_llrmem_rec_hold_s5_i) begin
      rec_held_q <= llrmem_cnu_rec_s5_o;
    end
  end

endmodule
