module dlp_llrmem_chk
  import dlp_pkg::*;
#(
    parameter int unsigned LANE_COUNT = dlp_pkg::LANES
) (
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
    input logic [      1:0]             load_busy,

    // pack formation and results
    input logic                                                     regs_core_pack_en_i,
    input logic          [       1:0]                               task_take,
    input logic          [ BANKS-1:0]                               bank_free,
    input logic          [ BANKS-1:0]                               bank_loaded,
    input logic          [BANK_W-1:0]                               form_bank,
    input logic                                                     lo_join,
    input logic          [       1:0]                               sched_llrmem_start_i,
    input logic          [       1:0]                               sched_llrmem_done_i,
    input dlp_pack_res_t [       1:0]                               sched_llrmem_res_i,
    input logic          [       1:0]                               llrmem_sched_runnable_o,
    input logic          [       1:0][  SEGMENTS_W-1:0]             llrmem_sched_segments_o,
    input logic          [       1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] llrmem_sched_caps_o,
    input logic          [       1:0]                               core_out_done_valid_o,
    input logic          [       1:0]                               core_out_done_ready_i,
    input dlp_dec_done_t [       1:0]                               core_out_done_o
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

  // reference of the forming packs, banks A and B
  typedef struct packed {
    logic                                   pack_en;
    logic [CB_W-1:0]                        c;
    logic                                   bg;
    logic [Z_W-1:0]                         z;
    logic [OFFSET_W-1:0]                    offset;
    logic [SEGMENTS_W-1:0]                  members;
    logic [SEGMENTS_MAX-1:0][ITER_W-1:0]    caps;
    logic [SEGMENTS_MAX-1:0][JOB_IDX_W-1:0] jobs;
  } pack_ref_t;

  pack_ref_t [1:0] pack_q;
  dlp_pack_res_t [1:0] res_q;
  logic [SEG_IDX_W-1:0] next_item_q;
  dlp_cb_task_t lo_task;
  logic form_index;
  logic lo_open;
  logic [SEGMENTS_W-1:0] room;

  assign lo_task = rrec_core_task_i[PRIO_LO];
  assign form_index = form_bank[0];
  assign lo_open = task_take[PRIO_LO] && bank_free[form_bank];
  assign room = pack_q[form_index].z == '0 ? SEGMENTS_W'(1) :
      SEGMENTS_W'((LANE_COUNT / int'(pack_q[form_index].z)) < SEGMENTS_MAX ?
                  (LANE_COUNT / int'(pack_q[form_index].z)) : SEGMENTS_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_q <= '0;
      res_q <= '0;
      next_item_q <= '0;
    end else begin
      if (lo_open) begin
        pack_q[form_index] <= '0;
        pack_q[form_index].pack_en <= regs_core_pack_en_i;
        pack_q[form_index].c <= lo_task.c;
        pack_q[form_index].bg <= lo_task.bg;
        pack_q[form_index].z <= lo_task.z;
        pack_q[form_index].offset <= lo_task.offset;
        pack_q[form_index].members <= SEGMENTS_W'(1);
        pack_q[form_index].caps[0] <= lo_task.cap;
        pack_q[form_index].jobs[0] <= lo_task.job;
      end else if (task_take[PRIO_LO]) begin
        pack_q[form_index].members <= pack_q[form_index].members + SEGMENTS_W'(1);
        pack_q[form_index].caps[pack_q[form_index].members[SEG_IDX_W-1:0]] <= lo_task.cap;
        pack_q[form_index].jobs[pack_q[form_index].members[SEG_IDX_W-1:0]] <= lo_task.job;
      end
      for (int bank = 0; bank < 2; bank++) begin
        if (sched_llrmem_done_i[PRIO_LO] && sched_llrmem_res_i[PRIO_LO].bank == BANK_W'(bank)) begin
          res_q[bank] <= sched_llrmem_res_i[PRIO_LO];
        end
      end
      if (core_out_done_valid_o[PRIO_LO] && core_out_done_ready_i[PRIO_LO]) begin
        next_item_q <= core_out_done_o[PRIO_LO].res.pack_last ? '0 : next_item_q + SEG_IDX_W'(1);
      end
    end
  end

  // join rule
  a_join_same_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_take[PRIO_LO] && !lo_open |->
                   lo_task.bg == pack_q[form_index].bg && lo_task.z == pack_q[form_index].z &&
                   lo_task.offset == pack_q[form_index].offset && lo_task.c == CB_W'(1) &&
                   pack_q[form_index].c == CB_W'(1) && lo_task.z <= Z_W'(PACK_Z_MAX));

  a_join_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_take[PRIO_LO] && !lo_open |->
                   lo_task.cap <= pack_q[form_index].caps[0]);

  a_join_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_take[PRIO_LO] && !lo_open |->
                   pack_q[form_index].pack_en && pack_q[form_index].members < room);

  a_join_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_take[PRIO_LO] && !lo_open |->
                   bank_loaded[form_bank] && bank_decoding[form_bank^BANK_B] &&
                   !sched_llrmem_start_i[PRIO_LO]);

  a_join_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) task_take[PRIO_LO] |->
                   lo_join == !lo_open);

  a_start_after_finalize :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_start_i[PRIO_LO] |->
                   bank_loaded[form_bank] && !load_busy[PRIO_LO]);

  // offered members and caps
  for (genvar segment = 0; segment < SEGMENTS_MAX; segment++) begin : gen_caps
    a_caps_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) llrmem_sched_runnable_o[PRIO_LO] |->
                     llrmem_sched_caps_o[PRIO_LO][segment] == (SEGMENTS_W'(segment) <
                     pack_q[form_index].members ? pack_q[form_index].caps[segment] : '0) &&
                     llrmem_sched_caps_o[PRIO_LO][segment] <= llrmem_sched_caps_o[PRIO_LO][0]);
  end

  a_segments_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llrmem_sched_runnable_o[PRIO_LO] |->
                   llrmem_sched_segments_o[PRIO_LO] == pack_q[form_index].members &&
                   llrmem_sched_segments_o[PRIO_LO] >= SEGMENTS_W'(1) &&
                   llrmem_sched_segments_o[PRIO_LO] <= room);

  a_high_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) llrmem_sched_segments_o[PRIO_HI] ==
                   SEGMENTS_W'(1));

  // one done item per member, in segment order
  logic          report_index;
  dlp_dec_done_t lo_item;

  assign lo_item = core_out_done_o[PRIO_LO];
  assign report_index = lo_item.res.bank[0];

  a_item_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_out_done_valid_o[PRIO_LO] |->
                   lo_item.res.segment == next_item_q &&
                   lo_item.res.pack_last == (SEGMENTS_W'(next_item_q) + SEGMENTS_W'(1) ==
                                             pack_q[report_index].members) &&
                   lo_item.task_info.job == pack_q[report_index].jobs[next_item_q] &&
                   lo_item.res.bank != BANK_H);

  a_item_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_out_done_valid_o[PRIO_LO] |->
                   lo_item.res.iterations == res_q[report_index].seg[next_item_q].iterations &&
                   lo_item.res.early_term == res_q[report_index].seg[next_item_q].early_term);

  a_high_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_out_done_valid_o[PRIO_HI] |->
                   core_out_done_o[PRIO_HI].res.segment == '0 &&
                   core_out_done_o[PRIO_HI].res.pack_last && core_out_done_o[PRIO_HI].res.bank == BANK_H);

  logic unused_ports;
  assign unused_ports = ^{out_core_release_bank_i, lo_task};

endmodule

bind dlp_llrmem dlp_llrmem_chk #(
    .LANE_COUNT(LANES)
) u_llrmem_chk (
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
    .load_busy                    (load_busy),
    .regs_core_pack_en_i          (regs_core_pack_en_i),
    .task_take                    (task_take),
    .bank_free                    (bank_free),
    .bank_loaded                  (bank_loaded),
    .form_bank                    (form_bank),
    .lo_join                      (lo_join),
    .sched_llrmem_start_i         (sched_llrmem_start_i),
    .sched_llrmem_done_i          (sched_llrmem_done_i),
    .sched_llrmem_res_i           (sched_llrmem_res_i),
    .llrmem_sched_runnable_o      (llrmem_sched_runnable_o),
    .llrmem_sched_segments_o      (llrmem_sched_segments_o),
    .llrmem_sched_caps_o          (llrmem_sched_caps_o),
    .core_out_done_valid_o        (core_out_done_valid_o),
    .core_out_done_ready_i        (core_out_done_ready_i),
    .core_out_done_o              (core_out_done_o)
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
