module dlp_llrmem_rec #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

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

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned REC_W = LANES * $bits(dlp_c2v_rec_t);

  // record sources of the write phase
  localparam logic [1:0] REC_SEL_ACC = 2'd0;
  localparam logic [1:0] REC_SEL_QUEUE = 2'd2;

  // The queue read data holds while its read enable is low, so it serves every write of a phase.
  // Only the cycle after a record is finished needs another copy, because a queue read in the
  // cycle of its write returns the old word. The queue is read again in that cycle.
  logic                      reread_q;
  logic         [SLOT_W-1:0] phase_slot_q;
  logic                      queue_rd_en;
  logic         [SLOT_W-1:0] queue_rd_slot;
  dlp_c2v_rec_t [ LANES-1:0] queue_data;
  dlp_c2v_rec_t [ LANES-1:0] last_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reread_q     <= 1'b0;
      phase_slot_q <= '0;
    end else begin
      reread_q <= sched_llrmem_rec_hold_acc_s5_i ||
          (sched_llrmem_rec_hold_s5_i && sched_llrmem_rec_sel_s5_i == REC_SEL_ACC);
      if (sched_llrmem_rec_rd_en_s4_i) begin
        phase_slot_q <= sched_llrmem_rec_rd_slot_s4_i;
      end
    end
  end

  assign queue_rd_en = sched_llrmem_rec_rd_en_s4_i || reread_q;
  assign queue_rd_slot = sched_llrmem_rec_rd_en_s4_i ? sched_llrmem_rec_rd_slot_s4_i : phase_slot_q;

  dlp_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(SLOTS)
  ) u_queue (
      .clk_i    (clk_i),
      .wr_en_i  (sched_llrmem_rec_wr_en_s5_i),
      .wr_addr_i(sched_llrmem_rec_wr_slot_s5_i),
      .wr_data_i(cnu_llrmem_rec_s5_i),
      .rd_en_i  (queue_rd_en),
      .rd_addr_i(queue_rd_slot),
      .rd_data_o(queue_data)
  );

  // The last-record register loads every cycle and is read only in the cycle after a finished
  // record, so it needs no enable, which would cost a multiplexer on each of its 15,360 bits.
  always_ff @(posedge clk_i) begin
    last_rec_q <= cnu_llrmem_rec_s5_i;
  end

  // record select, one-hot
  logic take_acc;
  logic take_last;
  logic take_queue;

  always_comb begin
    take_acc = sched_llrmem_rec_sel_s5_i == REC_SEL_ACC;
    take_last = !take_acc && sched_llrmem_rec_sel_s5_i != REC_SEL_QUEUE && reread_q;
    take_queue = !take_acc && !take_last;
    llrmem_cnu_rec_s5_o = (cnu_llrmem_rec_s5_i & {REC_W{take_acc}}) |
        (last_rec_q & {REC_W{take_last}}) | (queue_data & {REC_W{take_queue}});
  end

endmodule
