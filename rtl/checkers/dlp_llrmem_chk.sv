module dlp_llrmem_chk
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [1:0] rrec_core_task_valid_i,
    input dlp_cb_task_t [1:0] rrec_core_task_i,
    input logic               rrec_core_beat_valid_i,
    input logic               rrec_core_beat_prio_i,

    input logic              out_core_rd_valid_i,
    input logic [BANK_W-1:0] out_core_rd_bank_i,
    input logic              out_core_release_valid_i,
    input logic [BANK_W-1:0] out_core_release_bank_i,
    input logic              sched_llrmem_app_rd_en_s0_i,
    input logic [BANK_W-1:0] sched_llrmem_app_rd_bank_s0_i,
    input logic              sched_llrmem_app_wr_en_s6_i,
    input logic [BANK_W-1:0] sched_llrmem_app_wr_bank_s6_i,

    input logic [      1:0]             load_wr_en,
    input logic [BANKS-1:0]             load_done,
    input logic [BANKS-1:0]             decode_start,
    input logic [BANKS-1:0]             decode_done,
    input logic [BANKS-1:0]             report_take,
    input logic [BANKS-1:0]             release_take,
    input logic [BANKS-1:0]             bank_decoding,
    input logic [BANKS-1:0]             bank_done,
    input logic [BANKS-1:0]             bank_readout,
    input logic [      1:0][BANK_W-1:0] load_bank,
    input logic [      1:0]             load_busy
);


  // load port
  for (genvar prio = 0; prio < 2; prio++) begin : gen_task
    a_task_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rrec_core_task_valid_i[prio] |->
                     rrec_core_task_i[prio].prio == prio[0]);

    a_task_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rrec_core_task_valid_i[prio] |->
                     z_legal(
        rrec_core_task_i[prio].z
    ) && rrec_core_task_i[prio].ils == z_to_ils(
        rrec_core_task_i[prio].z
    ));
  end

  a_beat_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rrec_core_beat_valid_i |->
                   load_busy[rrec_core_beat_prio_i]);

  // bank ownership, one event per bank and cycle
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    logic [2:0] events;
    assign events = 3'(load_done[bank]) + 3'(decode_start[bank]) + 3'(decode_done[bank]) +
        3'(report_take[bank]) + 3'(release_take[bank]);

    a_one_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni) events <= 3'd1);

    a_release_after_report :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_take[bank] |-> bank_readout[bank]);

    a_readout_of_done_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_core_rd_valid_i && out_core_rd_bank_i == BANK_W'(bank) |->
                     bank_done[bank] || bank_readout[bank]);

    a_decode_read_of_decoding_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_rd_en_s0_i && sched_llrmem_app_rd_bank_s0_i == BANK_W'(bank)
                     |-> bank_decoding[bank]);

    a_decode_write_of_decoding_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_wr_en_s6_i && sched_llrmem_app_wr_bank_s6_i == BANK_W'(bank)
                     |-> bank_decoding[bank]);
  end

  a_loaders_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_wr_en == 2'b11 |-> load_bank[0] != load_bank[1]);

  a_release_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {out_core_rd_valid_i, out_core_release_valid_i, load_wr_en, sched_llrmem_app_wr_en_s6_i}
  ));

  logic unused_ports;
  assign unused_ports = ^{out_core_release_bank_i};

endmodule

bind dlp_llrmem dlp_llrmem_chk u_llrmem_chk (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_ni),
    .rrec_core_task_valid_i       (rrec_core_task_valid_i),
    .rrec_core_task_i             (rrec_core_task_i),
    .rrec_core_beat_valid_i       (rrec_core_beat_valid_i),
    .rrec_core_beat_prio_i        (rrec_core_beat_i.prio),
    .out_core_rd_valid_i          (out_core_rd_valid_i),
    .out_core_rd_bank_i           (out_core_rd_bank_i),
    .out_core_release_valid_i     (out_core_release_valid_i),
    .out_core_release_bank_i      (out_core_release_bank_i),
    .sched_llrmem_app_rd_en_s0_i  (sched_llrmem_app_rd_en_s0_i),
    .sched_llrmem_app_rd_bank_s0_i(sched_llrmem_app_rd_bank_s0_i),
    .sched_llrmem_app_wr_en_s6_i  (sched_llrmem_app_wr_en_s6_i),
    .sched_llrmem_app_wr_bank_s6_i(sched_llrmem_app_wr_bank_s6_i),
    .load_wr_en                   (load_wr_en),
    .load_done                    (load_done),
    .decode_start                 (decode_start),
    .decode_done                  (decode_done),
    .report_take                  (report_take),
    .release_take                 (release_take),
    .bank_decoding                (bank_decoding),
    .bank_done                    (bank_done),
    .bank_readout                 (bank_readout),
    .load_bank                    (load_bank),
    .load_busy                    (load_busy)
);

bind dlp_llrmem dlp_hs_chk #(
    .CHANNELS(2),
    .WIDTH   ($bits(dlp_pkg::dlp_dec_done_t))
) u_done_hs_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (core_out_done_valid_o),
    .ready_i  (core_out_done_ready_i),
    .payload_i(core_out_done_o)
);
