module dlp_llrmem_rec_chk #(
    parameter int unsigned SLOTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                     sched_llrmem_rec_wr_en_s5_i,
    input logic [$clog2(SLOTS)-1:0] sched_llrmem_rec_wr_slot_s5_i,
    input logic                     sched_llrmem_rec_rd_en_s4_i,
    input logic                     reread_q,
    input logic [$clog2(SLOTS)-1:0] phase_slot_q,
    input logic                     take_last
);

  // the second read of a slot comes after the write of its record
  a_reread_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reread_q && !sched_llrmem_rec_rd_en_s4_i |->
      !(sched_llrmem_rec_wr_en_s5_i && sched_llrmem_rec_wr_slot_s5_i == phase_slot_q));

  // the last-record register is used only in the cycle after its record
  a_last_record_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_last |-> $past(
      sched_llrmem_rec_wr_en_s5_i
  ));

  // every write after the first of a reread phase reads the queue
  a_queue_after_reread :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reread_q && !sched_llrmem_rec_rd_en_s4_i |=> !take_last);

endmodule

bind dlp_llrmem_rec dlp_llrmem_rec_chk #(
    .SLOTS(SLOTS)
) u_rec_chk (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .sched_llrmem_rec_wr_en_s5_i  (sched_llrmem_rec_wr_en_s5_i),
    .sched_llrmem_rec_wr_slot_s5_i(sched_llrmem_rec_wr_slot_s5_i),
    .sched_llrmem_rec_rd_en_s4_i  (sched_llrmem_rec_rd_en_s4_i),
    .reread_q                     (reread_q),
    .phase_slot_q                 (phase_slot_q),
    .take_last                    (take_last)
);
