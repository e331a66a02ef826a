module dlp_core_chk (
    input logic clk_i,
    input logic rst_ni,

    input logic sched_cnu_rd_valid_s3,
    input logic shift_cnu_valid_s3,
    input logic sched_llrmem_rec_wr_en_s5,
    input logic cnu_rec_valid_s5,
    input logic sched_term_wr_valid_s6,
    input logic cnu_wr_valid_s6,
    input logic sched_llrmem_app_wr_en_s6,
    input logic [dlp_pkg::SEGMENTS_MAX-1:0] sched_llrmem_app_wr_frozen_s6
);


  // the rotator, check-node lanes and sequencer stay in step
  a_rotator_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_cnu_valid_s3 == sched_cnu_rd_valid_s3);

  a_record_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnu_rec_valid_s5 == sched_llrmem_rec_wr_en_s5);

  a_write_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cnu_wr_valid_s6 == sched_term_wr_valid_s6);

  // an APP write leaves at least one segment open
  a_write_segments :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_wr_en_s6 |-> !$isunknown(
      sched_llrmem_app_wr_frozen_s6
  ) && !(&sched_llrmem_app_wr_frozen_s6));

endmodule

bind dlp_core dlp_core_chk u_core_chk (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .sched_cnu_rd_valid_s3        (sched_cnu_rd_valid_s3),
    .shift_cnu_valid_s3           (shift_cnu_valid_s3),
    .sched_llrmem_rec_wr_en_s5    (sched_llrmem_rec_wr_en_s5),
    .cnu_rec_valid_s5             (cnu_rec_valid_s5),
    .sched_term_wr_valid_s6       (sched_term_wr_valid_s6),
    .cnu_wr_valid_s6              (cnu_wr_valid_s6),
    .sched_llrmem_app_wr_en_s6    (sched_llrmem_app_wr_en_s6),
    .sched_llrmem_app_wr_frozen_s6(sched_llrmem_app_wr_frozen_s6)
);
