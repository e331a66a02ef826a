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
    input logic                       wr_ctx_s6,
    input logic [                1:0] sched_llrmem_start_o,
    input logic [                1:0] sched_llrmem_done_o,
    input logic                       issue_go,
    input logic                       issue_ctx,
    input logic                       in_layer_q,
    input logic                       issue_ctx_q,
    input logic [$clog2(SLOTS+1)-1:0] slot_count_q,

    // ports the formal proofs look at
    input logic [1:0] llrmem_sched_runnable_i,
    input logic [1:0][BANK_W-1:0] llrmem_sched_bank_i,
    input dlp_cb_task_t [1:0] llrmem_sched_task_i,
    input logic [1:0][SEGMENTS_W-1:0] llrmem_sched_segments_i,
    input logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] llrmem_sched_caps_i,
    input dlp_pack_res_t [1:0] sched_llrmem_res_o,
    input logic [1:0] sched_term_start_o,
    input logic [1:0][SEGMENTS_W-1:0] sched_term_segments_o,
    input logic [SEGMENTS_MAX-1:0] sched_llrmem_app_wr_frozen_s6_o,
    input logic term_sched_decide_valid_i,
    input logic term_sched_decide_ctx_i,
    input logic [SEGMENTS_MAX-1:0] term_sched_decide_stop_i,
    input logic sched_shift_valid_s1_o,
    input logic [Z_W-1:0] sched_shift_z_s1_o,
    input logic [SEGMENTS_W-1:0] sched_shift_segments_s1_o,
    input logic sched_llrmem_msg_rd_en_s2_o,
    input logic sched_llrmem_msg_rd_ctx_s2_o,
    input logic [LAYER_W-1:0] sched_llrmem_msg_rd_layer_s2_o,
    input logic sched_cnu_rd_valid_s3_o,
    input logic sched_cnu_rd_first_s3_o,
    input logic sched_cnu_rd_last_s3_o,
    input logic [DEG_W-1:0] sched_cnu_rd_pos_s3_o,
    input logic sched_cnu_rd_msg_zero_s3_o,
    input logic [OFFSET_W-1:0] sched_cnu_rd_offset_s3_o,
    input logic sched_term_rd_ctx_s3_o,
    input logic sched_term_rd_parity_s3_o,
    input logic sched_llrmem_rec_wr_en_s5_o,
    input logic sched_llrmem_rec_wr_ctx_s5_o,
    input logic [LAYER_W-1:0] sched_llrmem_rec_wr_layer_s5_o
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

  // A loaded high-ring block starts in the same cycle, so the count above runs from the last
  // LLR written into bank H. Twin of sched_start in formal/dlp_sched_fv.sv.
  a_high_start_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llrmem_sched_runnable_i[PRIO_HI] |-> sched_llrmem_start_o[PRIO_HI]);

  // sched_resume, the reads of each context follow its own schedule walk
  logic [1:0] ref_active_q;
  logic [1:0] ref_bg_q;
  logic [1:0][Z_W-1:0] ref_z_q;
  logic [1:0][ITER_W-1:0] ref_cap_q;
  logic [1:0][OFFSET_W-1:0] ref_offset_q;
  logic [1:0][BANK_W-1:0] ref_bank_q;
  logic [1:0][LAYER_W-1:0] ref_layer_q;
  logic [1:0][DEG_W-1:0] ref_pos_q;
  logic [1:0][ITER_W-1:0] ref_iter_q;
  logic [1:0] ref_stop_q;
  logic [1:0][SEGMENTS_W-1:0] ref_segments_q;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] ref_seg_cap_q;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] ref_iterations_q;
  logic [1:0][SEGMENTS_MAX-1:0] ref_early_q;
  logic [1:0][SEGMENTS_MAX-1:0] ref_frozen_q;
  logic [1:0][ITER_W-1:0] start_cap;
  logic [1:0][SEGMENTS_W-1:0] start_segments;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] start_seg_cap;
  logic [1:0] ref_decide;
  logic [1:0][SEGMENTS_MAX-1:0] ref_freeze;
  logic [1:0][SEGMENTS_MAX-1:0] ref_frozen_now;
  logic rd_ctx;
  logic [dlp_sched_lookup_pkg::ENTRY_W-1:0] rd_slot;
  logic [COL_W-1:0] rd_col;
  logic rd_first;
  logic rd_last;
  logic rd_iter_last;

  assign rd_ctx = sched_llrmem_app_rd_bank_s0_o == BANK_H;
  assign rd_slot = dlp_sched_lookup_pkg::lstart(
      ref_bg_q[rd_ctx], {1'b0, ref_layer_q[rd_ctx]}
  ) + dlp_sched_lookup_pkg::ENTRY_W'(ref_pos_q[rd_ctx]);
  assign rd_col = dlp_sched_lookup_pkg::entry_col(
      ref_bg_q[rd_ctx], dlp_sched_lookup_pkg::rd_entry(ref_bg_q[rd_ctx], rd_slot)
  );
  assign rd_first = ref_pos_q[rd_ctx] == '0;
  assign rd_last = rd_slot + dlp_sched_lookup_pkg::ENTRY_W'(1) == dlp_sched_lookup_pkg::lstart(
      ref_bg_q[rd_ctx], {1'b0, ref_layer_q[rd_ctx]} + (LAYER_W + 1)'(1)
  );
  assign rd_iter_last = ref_layer_q[rd_ctx] == bg_rows(ref_bg_q[rd_ctx]) - LAYER_W'(1);

  // member caps, none above the pass cap, 0 past the member count; bank H holds one member
  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      start_cap[ctx] = llrmem_sched_task_i[ctx].cap < llrmem_sched_task_i[ctx].max_it
          ? llrmem_sched_task_i[ctx].cap : llrmem_sched_task_i[ctx].max_it;
      start_segments[ctx] = ctx == int'(PRIO_HI) ? SEGMENTS_W'(1) : llrmem_sched_segments_i[ctx];
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        start_seg_cap[ctx][seg] = SEGMENTS_W'(seg) >= start_segments[ctx] ? '0
            : llrmem_sched_caps_i[ctx][seg] < start_cap[ctx] ? llrmem_sched_caps_i[ctx][seg]
            : start_cap[ctx];
      end
      ref_decide[ctx] = term_sched_decide_valid_i && term_sched_decide_ctx_i == 1'(ctx)
          && !ref_stop_q[ctx];
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        ref_freeze[ctx][seg] = ref_decide[ctx] && !ref_frozen_q[ctx][seg]
            && (term_sched_decide_stop_i[seg]
            || ref_iterations_q[ctx][seg] + ITER_W'(1) == ref_seg_cap_q[ctx][seg]);
      end
      ref_frozen_now[ctx] = ref_frozen_q[ctx] | ref_freeze[ctx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_active_q <= '0;
      ref_bg_q <= '0;
      ref_z_q <= '0;
      ref_cap_q <= '0;
      ref_offset_q <= '0;
      ref_bank_q <= '0;
      ref_layer_q <= '0;
      ref_pos_q <= '0;
      ref_iter_q <= '0;
      ref_stop_q <= '0;
      ref_segments_q <= '0;
      ref_seg_cap_q <= '0;
      ref_iterations_q <= '0;
      ref_early_q <= '0;
      ref_frozen_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (sched_llrmem_start_o[ctx]) begin
          ref_active_q[ctx] <= 1'b1;
          ref_bg_q[ctx] <= llrmem_sched_task_i[ctx].bg;
          ref_z_q[ctx] <= llrmem_sched_task_i[ctx].z;
          ref_cap_q[ctx] <= start_cap[ctx];
          ref_offset_q[ctx] <= llrmem_sched_task_i[ctx].offset;
          ref_bank_q[ctx] <= llrmem_sched_bank_i[ctx];
          ref_layer_q[ctx] <= '0;
          ref_pos_q[ctx] <= '0;
          ref_iter_q[ctx] <= '0;
          ref_segments_q[ctx] <= start_segments[ctx];
          ref_seg_cap_q[ctx] <= start_seg_cap[ctx];
          ref_iterations_q[ctx] <= '0;
          ref_early_q[ctx] <= '0;
          for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
            ref_frozen_q[ctx][seg] <= start_seg_cap[ctx][seg] == '0;
          end
          ref_stop_q[ctx] <= 1'b1;
          for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
            if (start_seg_cap[ctx][seg] != '0) begin
              ref_stop_q[ctx] <= 1'b0;
            end
          end
        end else begin
          if (sched_llrmem_done_o[ctx]) begin
            ref_active_q[ctx] <= 1'b0;
          end
          if (sched_llrmem_app_rd_en_s0_o && rd_ctx == 1'(ctx)) begin
            if (!rd_last) begin
              ref_pos_q[ctx] <= ref_pos_q[ctx] + DEG_W'(1);
            end else begin
              ref_pos_q[ctx] <= '0;
              if (rd_iter_last) begin
                ref_layer_q[ctx] <= '0;
                ref_iter_q[ctx]  <= ref_iter_q[ctx] + ITER_W'(1);
              end else begin
                ref_layer_q[ctx] <= ref_layer_q[ctx] + LAYER_W'(1);
              end
            end
          end
          if (ref_decide[ctx]) begin
            for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
              if (!ref_frozen_q[ctx][seg]) begin
                ref_iterations_q[ctx][seg] <= ref_iterations_q[ctx][seg] + ITER_W'(1);
                ref_early_q[ctx][seg] <= term_sched_decide_stop_i[seg];
              end
            end
            ref_frozen_q[ctx] <= ref_frozen_now[ctx];
            ref_stop_q[ctx]   <= &ref_frozen_now[ctx];
          end
        end
      end
    end
  end

  typedef struct packed {
    logic                  valid;
    logic                  ctx;
    logic [Z_W-1:0]        z;
    logic [SEGMENTS_W-1:0] segments;
    logic [LAYER_W-1:0]    layer;
    logic [ITER_W-1:0]     iter;
    logic [DEG_W-1:0]      pos;
    logic                  first;
    logic                  last;
    logic [OFFSET_W-1:0]   offset;
  } ref_tag_t;

  ref_tag_t ref_tag_s0;
  ref_tag_t [5:1] ref_tag_q;

  always_comb begin
    ref_tag_s0.valid = sched_llrmem_app_rd_en_s0_o;
    ref_tag_s0.ctx = rd_ctx;
    ref_tag_s0.z = ref_z_q[rd_ctx];
    ref_tag_s0.segments = ref_segments_q[rd_ctx];
    ref_tag_s0.layer = ref_layer_q[rd_ctx];
    ref_tag_s0.iter = ref_iter_q[rd_ctx];
    ref_tag_s0.pos = ref_pos_q[rd_ctx];
    ref_tag_s0.first = rd_first;
    ref_tag_s0.last = rd_last;
    ref_tag_s0.offset = ref_offset_q[rd_ctx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_tag_q <= '0;
    end else begin
      ref_tag_q <= {ref_tag_q[4:1], ref_tag_s0};
    end
  end

  a_resume_read_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_app_rd_en_s0_o |-> ref_active_q[rd_ctx]
      && ref_iter_q[rd_ctx] < ref_cap_q[rd_ctx]);
  a_resume_read_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_app_rd_en_s0_o |-> sched_llrmem_app_rd_bank_s0_o == ref_bank_q[rd_ctx]);
  a_resume_read_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_app_rd_en_s0_o |-> sched_llrmem_app_rd_col_s0_o == rd_col);
  a_resume_no_layer_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_app_rd_en_s0_o && rd_first |-> !ref_stop_q[rd_ctx]);
  a_resume_lifting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_shift_valid_s1_o == ref_tag_q[1].valid);
  a_resume_lifting_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_shift_valid_s1_o |-> sched_shift_z_s1_o == ref_tag_q[1].z
      && sched_shift_segments_s1_o == ref_tag_q[1].segments);
  a_resume_messages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_msg_rd_en_s2_o == (ref_tag_q[2].valid && ref_tag_q[2].first
      && ref_tag_q[2].iter != '0));
  a_resume_messages_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_msg_rd_en_s2_o |-> sched_llrmem_msg_rd_ctx_s2_o == ref_tag_q[2].ctx
      && sched_llrmem_msg_rd_layer_s2_o == ref_tag_q[2].layer);
  a_resume_cnu :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_cnu_rd_valid_s3_o == ref_tag_q[3].valid);
  a_resume_cnu_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_cnu_rd_valid_s3_o |-> sched_cnu_rd_first_s3_o == ref_tag_q[3].first && sched_cnu_rd_last_s3_o == ref_tag_q[3].last
      && sched_cnu_rd_pos_s3_o == ref_tag_q[3].pos
      && sched_cnu_rd_msg_zero_s3_o == (ref_tag_q[3].iter == '0)
      && sched_cnu_rd_offset_s3_o == ref_tag_q[3].offset
      && sched_term_rd_ctx_s3_o == ref_tag_q[3].ctx
      && sched_term_rd_parity_s3_o == ref_tag_q[3].iter[0]);
  a_resume_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_rec_wr_en_s5_o == (ref_tag_q[5].valid && ref_tag_q[5].last));
  a_resume_records_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_rec_wr_en_s5_o |-> sched_llrmem_rec_wr_ctx_s5_o == ref_tag_q[5].ctx
      && sched_llrmem_rec_wr_layer_s5_o == ref_tag_q[5].layer);
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_result
    for (genvar seg = 0; seg < SEGMENTS_MAX; seg++) begin : g_seg
      a_resume_result :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          sched_llrmem_done_o[ctx] |-> ref_active_q[ctx]
          && sched_llrmem_res_o[ctx].bank == ref_bank_q[ctx]
          && sched_llrmem_res_o[ctx].seg[seg].iterations == ref_iterations_q[ctx][seg]
          && sched_llrmem_res_o[ctx].seg[seg].early_term == ref_early_q[ctx][seg]);
    end

    a_term_segments :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sched_term_start_o[ctx] |-> sched_term_segments_o[ctx] == start_segments[ctx]);
  end

  a_segments_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llrmem_sched_runnable_i[PRIO_LO] |-> llrmem_sched_segments_i[PRIO_LO] != '0
      && int'(llrmem_sched_segments_i[PRIO_LO]) <= SEGMENTS_MAX);

  // every write after a segment's freezing decision leaves its lanes alone, and a write is
  // dropped only once every segment is frozen
  a_frozen_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_llrmem_app_wr_en_s6_o |-> sched_llrmem_app_wr_frozen_s6_o == ref_frozen_now[wr_ctx_s6]);
  a_frozen_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_s6 && !sched_llrmem_app_wr_en_s6_o |-> &ref_frozen_now[wr_ctx_s6]);
  a_resume_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sched_llrmem_start_o & ref_active_q) == '0);

  // bank assumptions of the formal harness
  logic hi_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_busy_q <= 1'b0;
    end else if (sched_llrmem_start_o[PRIO_HI]) begin
      hi_busy_q <= 1'b1;
    end else if (sched_llrmem_done_o[PRIO_HI]) begin
      hi_busy_q <= 1'b0;
    end
  end

  a_high_load_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llrmem_sched_runnable_i[PRIO_HI] |-> !hi_busy_q);
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_caps
    a_caps_task :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        llrmem_sched_runnable_i[ctx] |-> llrmem_sched_caps_i[ctx][0] == llrmem_sched_task_i[ctx].cap);
  end

  a_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      llrmem_sched_bank_i[PRIO_HI] == BANK_H && llrmem_sched_bank_i[PRIO_LO] != BANK_H);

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
    .clk_i                          (clk_i),
    .rst_ni                         (rst_ni),
    .sched_llrmem_app_rd_en_s0_o    (sched_llrmem_app_rd_en_s0_o),
    .sched_llrmem_app_rd_bank_s0_o  (sched_llrmem_app_rd_bank_s0_o),
    .sched_llrmem_app_rd_col_s0_o   (sched_llrmem_app_rd_col_s0_o),
    .sched_llrmem_app_wr_en_s6_o    (sched_llrmem_app_wr_en_s6_o),
    .sched_llrmem_v2c_wr_en_s3_o    (sched_llrmem_v2c_wr_en_s3_o),
    .sched_llrmem_rec_hold_s5_o     (sched_llrmem_rec_hold_s5_o),
    .sched_llrmem_rec_hold_acc_s5_o (sched_llrmem_rec_hold_acc_s5_o),
    .sched_cnu_wr_valid_s5_o        (sched_cnu_wr_valid_s5_o),
    .wr_valid_s5                    (wr_valid_s5),
    .wr_bank_s5                     (wr_bank_s5),
    .wr_col_s5                      (wr_col_s5),
    .wr_valid_s6                    (wr_valid_s6),
    .wr_ctx_s6                      (wr_ctx_s6),
    .sched_llrmem_start_o           (sched_llrmem_start_o),
    .sched_llrmem_done_o            (sched_llrmem_done_o),
    .issue_go                       (issue_go),
    .issue_ctx                      (issue_ctx),
    .in_layer_q                     (in_layer_q),
    .issue_ctx_q                    (issue_ctx_q),
    .slot_count_q                   (slot_count_q),
    .llrmem_sched_runnable_i        (llrmem_sched_runnable_i),
    .llrmem_sched_bank_i            (llrmem_sched_bank_i),
    .llrmem_sched_task_i            (llrmem_sched_task_i),
    .llrmem_sched_segments_i        (llrmem_sched_segments_i),
    .llrmem_sched_caps_i            (llrmem_sched_caps_i),
    .sched_llrmem_res_o             (sched_llrmem_res_o),
    .sched_term_start_o             (sched_term_start_o),
    .sched_term_segments_o          (sched_term_segments_o),
    .sched_llrmem_app_wr_frozen_s6_o(sched_llrmem_app_wr_frozen_s6_o),
    .term_sched_decide_valid_i      (term_sched_decide_valid_i),
    .term_sched_decide_ctx_i        (term_sched_decide_ctx_i),
    .term_sched_decide_stop_i       (term_sched_decide_stop_i),
    .sched_shift_valid_s1_o         (sched_shift_valid_s1_o),
    .sched_shift_z_s1_o             (sched_shift_z_s1_o),
    .sched_shift_segments_s1_o      (sched_shift_segments_s1_o),
    .sched_llrmem_msg_rd_en_s2_o    (sched_llrmem_msg_rd_en_s2_o),
    .sched_llrmem_msg_rd_ctx_s2_o   (sched_llrmem_msg_rd_ctx_s2_o),
    .sched_llrmem_msg_rd_layer_s2_o (sched_llrmem_msg_rd_layer_s2_o),
    .sched_cnu_rd_valid_s3_o        (sched_cnu_rd_valid_s3_o),
    .sched_cnu_rd_first_s3_o        (sched_cnu_rd_first_s3_o),
    .sched_cnu_rd_last_s3_o         (sched_cnu_rd_last_s3_o),
    .sched_cnu_rd_pos_s3_o          (sched_cnu_rd_pos_s3_o),
    .sched_cnu_rd_msg_zero_s3_o     (sched_cnu_rd_msg_zero_s3_o),
    .sched_cnu_rd_offset_s3_o       (sched_cnu_rd_offset_s3_o),
    .sched_term_rd_ctx_s3_o         (sched_term_rd_ctx_s3_o),
    .sched_term_rd_parity_s3_o      (sched_term_rd_parity_s3_o),
    .sched_llrmem_rec_wr_en_s5_o    (sched_llrmem_rec_wr_en_s5_o),
    .sched_llrmem_rec_wr_ctx_s5_o   (sched_llrmem_rec_wr_ctx_s5_o),
    .sched_llrmem_rec_wr_layer_s5_o (sched_llrmem_rec_wr_layer_s5_o)
);
