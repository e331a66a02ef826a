module dlp_sched_fv
  import dlp_pkg::*;
  import dlp_sched_pkg::*;
  import dlp_sched_lookup_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic                      lo_runnable_i,
    input logic         [BANK_W-1:0] lo_bank_i,
    input logic                      hi_runnable_i,
    input dlp_cb_task_t [       1:0] task_i,
    input logic [1:0][SEGMENTS_W-1:0] segments_i,
    input logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] caps_i,
    input logic [SEGMENTS_MAX-1:0] decide_stop_i
);

// the reference walks serve the resume assertions and the invariants
`ifdef FV_SCHED_RESUME
`define FV_SCHED_REF
`endif
`ifdef FV_SCHED_INV
`define FV_SCHED_REF
`endif

`ifdef FV_SCHED_REDUCED
  localparam int unsigned SLOTS = 2;
  localparam int unsigned V2C_DEPTH = 8;
  localparam int unsigned FETCH_DEPTH = 4;
`else
  localparam int unsigned SLOTS = 8;
  localparam int unsigned V2C_DEPTH = 64;
  localparam int unsigned FETCH_DEPTH = 8;
`endif
  localparam int unsigned Z_MIN = 2;
  localparam int unsigned Z_MAX = 15;
  localparam int unsigned START_BOUND = SCHED_DEG_MAX + 40;

  // reset in the first cycle only
  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  assign rst_ni = !reset_q;

  // device under test
  logic         [         1:0]             runnable;
  logic         [         1:0][BANK_W-1:0] bank;
  logic         [         1:0]             start;
  logic         [         1:0]             done;
  dlp_pack_res_t [1:0] res;
  logic [SEGMENTS_MAX-1:0] app_wr_frozen_s6;
  logic [SEGMENTS_W-1:0] shift_segments_s1;
  logic [1:0] term_start;
  logic [1:0][SEGMENTS_W-1:0] term_segments;
  logic                                    wr_valid_s6;
  logic                                    wr_iter_end_s6;
  logic                                    wr_ctx_s6;
  logic                                    decide_valid_q;
  logic                                    decide_ctx_q;
  logic                                    rd_en_s0;
  logic         [  BANK_W-1:0]             rd_bank_s0;
  logic         [   COL_W-1:0]             rd_col_s0;
  logic                                    app_wr_en_s6;
  logic         [  BANK_W-1:0]             app_wr_bank_s6;
  logic                                    shift_valid_s1;
  logic         [     Z_W-1:0]             shift_z_s1;
  logic                                    msg_rd_en_s2;
  logic                                    msg_rd_ctx_s2;
  logic         [ LAYER_W-1:0]             msg_rd_layer_s2;
  logic                                    cnu_rd_valid_s3;
  logic                                    cnu_rd_first_s3;
  logic                                    cnu_rd_last_s3;
  logic         [   DEG_W-1:0]             cnu_rd_pos_s3;
  logic                                    cnu_rd_msg_zero_s3;
  logic         [OFFSET_W-1:0]             cnu_rd_offset_s3;
  logic                                    term_rd_ctx_s3;
  logic                                    term_rd_parity_s3;
  logic                                    rec_wr_en_s5;
  logic                                    rec_wr_ctx_s5;
  logic         [ LAYER_W-1:0]             rec_wr_layer_s5;

  assign runnable = {hi_runnable_i, lo_runnable_i};
  assign bank = {BANK_H, lo_bank_i};

  dlp_sched #(
      .SLOTS    (SLOTS),
      .V2C_DEPTH(V2C_DEPTH)
  ) u_sched (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .llrmem_sched_runnable_i       (runnable),
      .llrmem_sched_bank_i           (bank),
      .llrmem_sched_task_i           (task_i),
      .llrmem_sched_segments_i       (segments_i),
      .llrmem_sched_caps_i           (caps_i),
      .sched_llrmem_start_o          (start),
      .sched_llrmem_done_o           (done),
      .sched_llrmem_res_o            (res),
      .sched_term_start_o            (term_start),
      .sched_term_z_o                (),
      .sched_term_segments_o         (term_segments),
      .sched_term_rd_valid_s3_o      (),
      .sched_term_rd_first_s3_o      (),
      .sched_term_rd_last_s3_o       (),
      .sched_term_rd_ctx_s3_o        (term_rd_ctx_s3),
      .sched_term_rd_parity_s3_o     (term_rd_parity_s3),
      .sched_term_wr_valid_s5_o      (),
      .sched_term_wr_valid_s6_o      (wr_valid_s6),
      .sched_term_wr_ctx_s6_o        (wr_ctx_s6),
      .sched_term_wr_parity_s6_o     (),
      .sched_term_wr_iter_end_s6_o   (wr_iter_end_s6),
      .term_sched_decide_valid_i     (decide_valid_q),
      .term_sched_decide_ctx_i       (decide_ctx_q),
      .term_sched_decide_stop_i      (decide_stop_i),
      .sched_llrmem_app_rd_en_s0_o   (rd_en_s0),
      .sched_llrmem_app_rd_bank_s0_o (rd_bank_s0),
      .sched_llrmem_app_rd_col_s0_o  (rd_col_s0),
      .sched_llrmem_app_wr_en_s6_o   (app_wr_en_s6),
      .sched_llrmem_app_wr_bank_s6_o (app_wr_bank_s6),
      .sched_llrmem_app_wr_col_s6_o  (),
      .sched_llrmem_app_wr_frozen_s6_o(app_wr_frozen_s6),
      .sched_shift_valid_s1_o        (shift_valid_s1),
      .sched_shift_z_s1_o            (shift_z_s1),
      .sched_shift_segments_s1_o     (shift_segments_s1),
      .sched_shift_amount_s1_o       (),
      .sched_llrmem_msg_rd_en_s2_o   (msg_rd_en_s2),
      .sched_llrmem_msg_rd_ctx_s2_o  (msg_rd_ctx_s2),
      .sched_llrmem_msg_rd_layer_s2_o(msg_rd_layer_s2),
      .sched_cnu_rd_valid_s3_o       (cnu_rd_valid_s3),
      .sched_cnu_rd_first_s3_o       (cnu_rd_first_s3),
      .sched_cnu_rd_last_s3_o        (cnu_rd_last_s3),
      .sched_cnu_rd_pos_s3_o         (cnu_rd_pos_s3),
      .sched_cnu_rd_msg_zero_s3_o    (cnu_rd_msg_zero_s3),
      .sched_cnu_rd_offset_s3_o      (cnu_rd_offset_s3),
      .sched_llrmem_v2c_wr_en_s3_o   (),
      .sched_llrmem_v2c_wr_idx_s3_o  (),
      .sched_llrmem_v2c_rd_en_s4_o   (),
      .sched_llrmem_v2c_rd_idx_s4_o  (),
      .sched_llrmem_rec_wr_en_s5_o   (rec_wr_en_s5),
      .sched_llrmem_rec_wr_ctx_s5_o  (rec_wr_ctx_s5),
      .sched_llrmem_rec_wr_layer_s5_o(rec_wr_layer_s5),
      .sched_llrmem_rec_wr_slot_s5_o (),
      .sched_llrmem_rec_rd_en_s4_o   (),
      .sched_llrmem_rec_rd_slot_s4_o (),
      .sched_llrmem_rec_sel_s5_o     (),
      .sched_llrmem_rec_hold_s5_o    (),
      .sched_llrmem_rec_hold_acc_s5_o(),
      .sched_cnu_wr_valid_s5_o       (),
      .sched_cnu_wr_pos_s5_o         (),
      .sched_cnu_wr_offset_s5_o      ()
  );

  defparam u_sched.gen_fetch[0].u_fetch.DEPTH = FETCH_DEPTH;
      defparam u_sched.gen_fetch[1].u_fetch.DEPTH = FETCH_DEPTH;

  // termination decision one cycle after the last write of an iteration, stop chosen freely
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q <= 1'b0;
      decide_ctx_q   <= 1'b0;
    end else begin
      decide_valid_q <= wr_valid_s6 && wr_iter_end_s6;
      if (wr_valid_s6 && wr_iter_end_s6) begin
        decide_ctx_q <= wr_ctx_s6;
      end
    end
  end

  // bank H is loaded only while the high context is idle, and stays loaded until it starts
  logic hi_busy_q;
  logic hi_runnable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_busy_q     <= 1'b0;
      hi_runnable_q <= 1'b0;
    end else begin
      hi_runnable_q <= hi_runnable_i && !start[PRIO_HI];
      if (start[PRIO_HI]) begin
        hi_busy_q <= 1'b1;
      end else if (done[PRIO_HI]) begin
        hi_busy_q <= 1'b0;
      end
    end
  end

  m_hi_load_idle :
  assume property (@(posedge clk_i) !hi_runnable_i || !hi_busy_q);
  m_hi_load_held :
  assume property (@(posedge clk_i) !hi_runnable_q || hi_runnable_i);
  m_lo_bank :
  assume property (@(posedge clk_i) lo_bank_i == BANK_A || lo_bank_i == BANK_B);

  // the cap of segment 0 is that of the task
  for (genvar ctx = 0; ctx < 2; ctx++) begin : gen_task
    m_task_z :
    assume property (@(posedge clk_i) task_i[ctx].z >= Z_W'(Z_MIN) && task_i[ctx].z <= Z_W'(Z_MAX));
    m_task_cap :
    assume property (@(posedge clk_i) caps_i[ctx][0] == task_i[ctx].cap);
  end

`ifdef FV_SCHED_REF

  // reference walk of each context, advanced by its own reads only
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
  logic [1:0] ref_finish_q;
  logic [1:0][SEGMENTS_W-1:0] ref_segments_q;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] ref_seg_cap_q;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] ref_iterations_q;
  logic [1:0][SEGMENTS_MAX-1:0] ref_early_q;
  logic [1:0][SEGMENTS_MAX-1:0] ref_frozen_q;
  logic [1:0][SEGMENTS_W-1:0] start_segments;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] start_seg_cap;
  logic [1:0][SEGMENTS_MAX-1:0] start_frozen;
  logic [1:0] ref_decide;
  logic [1:0][SEGMENTS_MAX-1:0] ref_frozen_now;

  logic rd_ctx;
  logic [ENTRY_W-1:0] rd_slot;
  logic [ENTRY_W-1:0] rd_entry_idx;
  logic [COL_W-1:0] rd_col;
  logic rd_first;
  logic rd_last;
  logic rd_iter_last;
  logic [1:0][ITER_W-1:0] start_cap;

  assign rd_ctx = rd_bank_s0 == BANK_H;
  assign rd_slot = lstart(
      ref_bg_q[rd_ctx], {1'b0, ref_layer_q[rd_ctx]}
  ) + ENTRY_W'(ref_pos_q[rd_ctx]);
  assign rd_entry_idx = rd_entry(ref_bg_q[rd_ctx], rd_slot);
  assign rd_col = entry_col(ref_bg_q[rd_ctx], rd_entry_idx);
  assign rd_first = ref_pos_q[rd_ctx] == '0;
  assign rd_last = rd_slot + ENTRY_W'(1) == lstart(
      ref_bg_q[rd_ctx], {1'b0, ref_layer_q[rd_ctx]} + (LAYER_W + 1)'(1)
  );
  assign rd_iter_last = ref_layer_q[rd_ctx] == bg_rows(ref_bg_q[rd_ctx]) - LAYER_W'(1);

  // each member's cap, none above the pass cap, 0 past the member count; bank H holds one
  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      start_cap[ctx] = task_i[ctx].cap < task_i[ctx].max_it ? task_i[ctx].cap : task_i[ctx].max_it;
      start_segments[ctx] = ctx == int'(PRIO_HI) ? SEGMENTS_W'(1) : segments_i[ctx];
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        start_seg_cap[ctx][seg] = SEGMENTS_W'(seg) >= start_segments[ctx] ? '0
            : caps_i[ctx][seg] < start_cap[ctx] ? caps_i[ctx][seg] : start_cap[ctx];
        start_frozen[ctx][seg] = start_seg_cap[ctx][seg] == '0;
      end
      ref_decide[ctx] = decide_valid_q && decide_ctx_q == 1'(ctx) && !ref_finish_q[ctx];
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        ref_frozen_now[ctx][seg] = ref_frozen_q[ctx][seg] || (ref_decide[ctx]
            && (decide_stop_i[seg]
            || ref_iterations_q[ctx][seg] + ITER_W'(1) == ref_seg_cap_q[ctx][seg]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_active_q <= '0;
      ref_stop_q <= '0;
      ref_finish_q <= '0;
      ref_early_q <= '0;
      ref_segments_q <= '0;
      ref_seg_cap_q <= '0;
      ref_frozen_q <= '0;
      ref_bg_q <= '0;
      ref_z_q <= '0;
      ref_cap_q <= '0;
      ref_offset_q <= '0;
      ref_bank_q <= '0;
      ref_layer_q <= '0;
      ref_pos_q <= '0;
      ref_iter_q <= '0;
      ref_iterations_q <= '0;
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (start[ctx]) begin
          ref_active_q[ctx] <= 1'b1;
          ref_bg_q[ctx] <= task_i[ctx].bg;
          ref_z_q[ctx] <= task_i[ctx].z;
          ref_cap_q[ctx] <= start_cap[ctx];
          ref_offset_q[ctx] <= task_i[ctx].offset;
          ref_bank_q[ctx] <= bank[ctx];
          ref_layer_q[ctx] <= '0;
          ref_pos_q[ctx] <= '0;
          ref_iter_q[ctx] <= '0;
          ref_stop_q[ctx] <= &start_frozen[ctx];
          ref_finish_q[ctx] <= &start_frozen[ctx];
          ref_segments_q[ctx] <= start_segments[ctx];
          ref_seg_cap_q[ctx] <= start_seg_cap[ctx];
          ref_frozen_q[ctx] <= start_frozen[ctx];
          ref_iterations_q[ctx] <= '0;
          ref_early_q[ctx] <= '0;
        end else begin
          if (done[ctx]) begin
            ref_active_q[ctx] <= 1'b0;
          end
          if (rd_en_s0 && rd_ctx == 1'(ctx)) begin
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
                ref_early_q[ctx][seg] <= decide_stop_i[seg];
              end
            end
            ref_frozen_q[ctx] <= ref_frozen_now[ctx];
            ref_stop_q[ctx]   <= &ref_frozen_now[ctx];
            ref_finish_q[ctx] <= &ref_frozen_now[ctx];
          end
        end
      end
    end
  end

`endif

`ifdef FV_SCHED_RESUME

  // expected read tags down the read pipeline
  typedef struct packed {
    logic                valid;
    logic                ctx;
    logic [Z_W-1:0]      z;
    logic [SEGMENTS_W-1:0] segments;
    logic [LAYER_W-1:0]  layer;
    logic [ITER_W-1:0]   iter;
    logic [DEG_W-1:0]    pos;
    logic                first;
    logic                last;
    logic [OFFSET_W-1:0] offset;
  } ref_tag_t;

  ref_tag_t ref_tag_s0;
  ref_tag_t [5:1] ref_tag_q;

  always_comb begin
    ref_tag_s0.valid = rd_en_s0;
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

  // reads of each context follow its own schedule walk, preempted or not
  a_resume_read_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rd_en_s0 || (ref_active_q[rd_ctx] && ref_iter_q[rd_ctx] < ref_cap_q[rd_ctx]));
  a_resume_read_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rd_en_s0 || rd_bank_s0 == ref_bank_q[rd_ctx]);
  a_resume_read_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rd_en_s0 || rd_col_s0 == rd_col);
  a_resume_no_layer_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !rd_en_s0 || !rd_first || !ref_stop_q[rd_ctx]);
  a_resume_lifting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shift_valid_s1 == ref_tag_q[1].valid && (!shift_valid_s1
      || (shift_z_s1 == ref_tag_q[1].z && shift_segments_s1 == ref_tag_q[1].segments)));
  a_resume_messages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      msg_rd_en_s2 == (ref_tag_q[2].valid && ref_tag_q[2].first && ref_tag_q[2].iter != '0)
      && (!msg_rd_en_s2
      || (msg_rd_ctx_s2 == ref_tag_q[2].ctx && msg_rd_layer_s2 == ref_tag_q[2].layer)));
  a_resume_cnu :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnu_rd_valid_s3 == ref_tag_q[3].valid && (!cnu_rd_valid_s3
      || (cnu_rd_first_s3 == ref_tag_q[3].first && cnu_rd_last_s3 == ref_tag_q[3].last
      && cnu_rd_pos_s3 == ref_tag_q[3].pos && cnu_rd_msg_zero_s3 == (ref_tag_q[3].iter == '0)
      && cnu_rd_offset_s3 == ref_tag_q[3].offset && term_rd_ctx_s3 == ref_tag_q[3].ctx
      && term_rd_parity_s3 == ref_tag_q[3].iter[0])));
  a_resume_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_wr_en_s5 == (ref_tag_q[5].valid && ref_tag_q[5].last) && (!rec_wr_en_s5
      || (rec_wr_ctx_s5 == ref_tag_q[5].ctx && rec_wr_layer_s5 == ref_tag_q[5].layer)));
  logic [1:0] result_ok;

  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      result_ok[ctx] = ref_active_q[ctx] && res[ctx].bank == ref_bank_q[ctx];
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        result_ok[ctx] = result_ok[ctx] && res[ctx].seg[seg].iterations
            == ref_iterations_q[ctx][seg] && res[ctx].seg[seg].early_term
            == ref_early_q[ctx][seg];
      end
    end
  end

  a_resume_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done & ~result_ok) == '0);
  // the APP write of a preempted or resumed pack spares exactly the frozen segments
  a_resume_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wr_valid_s6 || (app_wr_en_s6 ? app_wr_frozen_s6 == ref_frozen_now[wr_ctx_s6]
      : &ref_frozen_now[wr_ctx_s6]));
  a_resume_term_segments :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !term_start[PRIO_LO] || term_segments[PRIO_LO] == segments_i[PRIO_LO]);
  a_resume_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start & ref_active_q) == '0);

`endif

`ifdef FV_SCHED_INV

  // induction invariants, each fetch stream holding the walk from the reference on
  typedef struct packed {
    logic [ITER_W-1:0]  iter;
    logic [LAYER_W-1:0] layer;
    logic [DEG_W-1:0]   pos;
  } walk_t;

  function automatic logic [ENTRY_W-1:0] walk_slot(input logic bg, input walk_t walk);
    return lstart(bg, {1'b0, walk.layer}) + ENTRY_W'(walk.pos);
  endfunction

  function automatic logic walk_last(input logic bg, input walk_t walk);
    return walk_slot(bg, walk) + ENTRY_W'(1) == lstart(bg, {1'b0, walk.layer} + (LAYER_W + 1)'(1));
  endfunction

  function automatic logic walk_iter_last(input logic bg, input walk_t walk);
    return walk.layer == bg_rows(bg) - LAYER_W'(1);
  endfunction

  function automatic logic [COL_W-1:0] walk_col(input logic bg, input walk_t walk);
    return entry_col(bg, rd_entry(bg, walk_slot(bg, walk)));
  endfunction

  function automatic walk_t walk_next(input logic bg, input walk_t walk);
    walk_t next;
    next = walk;
    if (!walk_last(bg, walk)) begin
      next.pos = walk.pos + DEG_W'(1);
    end else begin
      next.pos = '0;
      if (walk_iter_last(bg, walk)) begin
        next.layer = '0;
        next.iter  = walk.iter + ITER_W'(1);
      end else begin
        next.layer = walk.layer + LAYER_W'(1);
      end
    end
    return next;
  endfunction

  localparam int unsigned CHAIN = FETCH_DEPTH + 5;

  for (genvar ctx = 0; ctx < 2; ctx++) begin : gen_inv
    walk_t chain[CHAIN];
    logic [$clog2(CHAIN)-1:0] at_s4;
    logic [$clog2(CHAIN)-1:0] at_s3;
    logic [$clog2(CHAIN)-1:0] at_s2;
    logic [$clog2(CHAIN)-1:0] at_s1;
    logic [$clog2(CHAIN)-1:0] at_walk;
    logic bg;
    logic [$clog2(FETCH_DEPTH+1)-1:0] count;
    logic [$clog2(FETCH_DEPTH)-1:0] rd_ptr;
    logic [$clog2(FETCH_DEPTH)-1:0] entry;
    logic [FETCH_DEPTH-1:0] fifo_ok;
    logic s4_ok;
    logic s3_ok;
    logic s2_ok;
    logic s1_ok;
    logic walk_ok;
    walk_t here;
    logic [SEGMENTS_MAX-1:0] seg_ok;

    // a segment holds the reference's state, and an open one its iterations left
    always_comb begin
      for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
        seg_ok[seg] = u_sched.gen_seg[ctx].u_seg.seg_q[seg].frozen == ref_frozen_q[ctx][seg]
            && u_sched.gen_seg[ctx].u_seg.seg_q[seg].iterations == ref_iterations_q[ctx][seg]
            && u_sched.gen_seg[ctx].u_seg.seg_q[seg].early_term == ref_early_q[ctx][seg]
            && ref_seg_cap_q[ctx][seg] <= ref_cap_q[ctx]
            && (ref_frozen_q[ctx][seg] || (!ref_early_q[ctx][seg]
            && ref_iterations_q[ctx][seg] < ref_seg_cap_q[ctx][seg]
            && u_sched.gen_seg[ctx].u_seg.seg_q[seg].left
            == ref_seg_cap_q[ctx][seg] - ref_iterations_q[ctx][seg]));
      end
    end

    assign bg = ref_bg_q[ctx];
    assign count = u_sched.gen_fetch[ctx].u_fetch.fifo_count_q;
    assign rd_ptr = u_sched.gen_fetch[ctx].u_fetch.rd_ptr_q;

    always_comb begin
      chain[0] = '{iter: ref_iter_q[ctx], layer: ref_layer_q[ctx], pos: ref_pos_q[ctx]};
      for (int k = 1; k < CHAIN; k++) begin
        chain[k] = walk_next(bg, chain[k-1]);
      end
    end

    assign at_s4   = $bits(at_s4)'(count);
    assign at_s3   = at_s4 + $bits(at_s4)'(u_sched.gen_fetch[ctx].u_fetch.valid_s4);
    assign at_s2   = at_s3 + $bits(at_s4)'(u_sched.gen_fetch[ctx].u_fetch.valid_s3);
    assign at_s1   = at_s2 + $bits(at_s4)'(u_sched.gen_fetch[ctx].u_fetch.valid_s2);
    assign at_walk = at_s1 + $bits(at_s4)'(u_sched.gen_fetch[ctx].u_fetch.valid_s1);

    always_comb begin
      for (int k = 0; k < FETCH_DEPTH; k++) begin
        entry = rd_ptr + $bits(rd_ptr)'(k);
        here = chain[k];
        fifo_ok[k] = k >= int'(count) || (here.iter < ref_cap_q[ctx]
            && u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].pos == here.pos
            && u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].layer == here.layer
            && u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].iter == here.iter
            && u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].col == walk_col(bg, here) &&
            u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].first == (here.pos == '0) &&
            u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].last == walk_last(bg, here) &&
            u_sched.gen_fetch[ctx].u_fetch.fifo_q[entry].iter_last == walk_iter_last(bg, here));
      end
      here = chain[at_s4];
      s4_ok = !u_sched.gen_fetch[ctx].u_fetch.valid_s4 || (here.iter < ref_cap_q[ctx]
          && u_sched.gen_fetch[ctx].u_fetch.tag_s4.pos == here.pos
          && u_sched.gen_fetch[ctx].u_fetch.tag_s4.layer == here.layer
          && u_sched.gen_fetch[ctx].u_fetch.tag_s4.iter == here.iter
          && u_sched.gen_fetch[ctx].u_fetch.tag_s4.first == (here.pos == '0)
          && u_sched.gen_fetch[ctx].u_fetch.tag_s4.last == walk_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.tag_s4.iter_last == walk_iter_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.col_s4 == walk_col(bg, here));
      here = chain[at_s3];
      s3_ok = !u_sched.gen_fetch[ctx].u_fetch.valid_s3 || (here.iter < ref_cap_q[ctx]
          && u_sched.gen_fetch[ctx].u_fetch.tag_s3.pos == here.pos
          && u_sched.gen_fetch[ctx].u_fetch.tag_s3.layer == here.layer
          && u_sched.gen_fetch[ctx].u_fetch.tag_s3.iter == here.iter
          && u_sched.gen_fetch[ctx].u_fetch.tag_s3.first == (here.pos == '0)
          && u_sched.gen_fetch[ctx].u_fetch.tag_s3.last == walk_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.tag_s3.iter_last == walk_iter_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.col_s3 == walk_col(bg, here));
      here = chain[at_s2];
      s2_ok = !u_sched.gen_fetch[ctx].u_fetch.valid_s2 || (here.iter < ref_cap_q[ctx]
          && u_sched.gen_fetch[ctx].u_fetch.tag_s2.pos == here.pos
          && u_sched.gen_fetch[ctx].u_fetch.tag_s2.layer == here.layer
          && u_sched.gen_fetch[ctx].u_fetch.tag_s2.iter == here.iter
          && u_sched.gen_fetch[ctx].u_fetch.tag_s2.first == (here.pos == '0)
          && u_sched.gen_fetch[ctx].u_fetch.tag_s2.last == walk_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.tag_s2.iter_last == walk_iter_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.col_s2 == walk_col(bg, here));
      here = chain[at_s1];
      s1_ok = !u_sched.gen_fetch[ctx].u_fetch.valid_s1 || (here.iter < ref_cap_q[ctx]
          && u_sched.gen_fetch[ctx].u_fetch.tag_s1.pos == here.pos
          && u_sched.gen_fetch[ctx].u_fetch.tag_s1.layer == here.layer
          && u_sched.gen_fetch[ctx].u_fetch.tag_s1.iter == here.iter
          && u_sched.gen_fetch[ctx].u_fetch.tag_s1.first == (here.pos == '0)
          && u_sched.gen_fetch[ctx].u_fetch.tag_s1.last == walk_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.tag_s1.iter_last == walk_iter_last(bg, here) &&
          u_sched.gen_fetch[ctx].u_fetch.slot_s1 == walk_slot(bg, here));
      here = chain[at_walk];
      walk_ok = u_sched.gen_fetch[ctx].u_fetch.run_q ? (here.iter < ref_cap_q[ctx]
          && u_sched.gen_fetch[ctx].u_fetch.pos_q == here.pos
          && u_sched.gen_fetch[ctx].u_fetch.layer_q == here.layer
          && u_sched.gen_fetch[ctx].u_fetch.iter_q == here.iter
          && u_sched.gen_fetch[ctx].u_fetch.slot_q == walk_slot(bg, here) && u_sched.gen_fetch[
          ctx].u_fetch.layer_end_q == lstart(bg, {1'b0, here.layer} + (LAYER_W + 1)'(1))) :
          (!ref_active_q[ctx] || here.iter >= ref_cap_q[ctx]);
    end

    a_inv_fetch_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_sched.gen_fetch[ctx].u_fetch.bg_q == bg
        && u_sched.gen_fetch[ctx].u_fetch.cap_q == ref_cap_q[ctx]
        && 32'(count) + 32'(u_sched.gen_fetch[ctx].u_fetch.in_flight) <= FETCH_DEPTH
        && u_sched.gen_fetch[ctx].u_fetch.wr_ptr_q == rd_ptr + $bits(
        rd_ptr
    )'(count) && ref_iter_q[ctx] <= ref_cap_q[ctx] && ref_layer_q[ctx] < bg_rows(
        bg
    ) && ref_stop_q[ctx] == ref_finish_q[ctx] && walk_slot(
        bg, chain[0]
    ) < lstart(
        bg, {1'b0, ref_layer_q[ctx]} + (LAYER_W + 1)'(1)
    ) && (ref_active_q[ctx] ||
          (count == '0 && !u_sched.gen_fetch[ctx].u_fetch.run_q &&
           !u_sched.gen_fetch[ctx].u_fetch.valid_s1 && !u_sched.gen_fetch[ctx].u_fetch.valid_s2 &&
           !u_sched.gen_fetch[ctx].u_fetch.valid_s3 && !u_sched.gen_fetch[ctx].u_fetch.valid_s4)));
    a_inv_fetch_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !ref_active_q[ctx] || (fifo_ok == '1 && s4_ok && s3_ok && s2_ok && s1_ok && walk_ok));
    a_inv_layer_boundary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (ref_active_q[ctx] && ref_pos_q[ctx] != '0)
        == (u_sched.in_layer_q && u_sched.issue_ctx_q == 1'(ctx)));
    a_inv_context :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_sched.ctx_q[ctx].active == ref_active_q[ctx] && (!ref_active_q[ctx]
        || (ctx == PRIO_HI ? ref_bank_q[ctx] == BANK_H : ref_bank_q[ctx] != BANK_H))
        && (!ref_active_q[ctx]
        || (u_sched.ctx_q[ctx].stop == ref_stop_q[ctx]
        && u_sched.ctx_q[ctx].finish == ref_finish_q[ctx]
        && u_sched.ctx_q[ctx].bank == ref_bank_q[ctx] && u_sched.ctx_q[ctx].bg == ref_bg_q[ctx]
        && u_sched.ctx_q[ctx].z == ref_z_q[ctx] && u_sched.ctx_q[ctx].offset == ref_offset_q[ctx]
        && (!u_sched.ctx_q[ctx].squash || ref_stop_q[ctx]) && seg_ok == '1
        && u_sched.gen_seg[ctx].u_seg.segments_o == ref_segments_q[ctx]
        && ref_stop_q[ctx] == &ref_frozen_q[ctx])));
  end


  // The valid layer slots run from the oldest to the allocation pointer. The write pointer
  // stands behind them by the layers whose last write is in stages 3 to 5.
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  logic [SLOTS-1:0] slot_valid;
  logic [SLOT_W:0] slot_valid_count;
  logic [SLOT_W:0] slot_closing;
  logic [1:0][SLOT_W:0] slot_layers;
  logic [SLOTS-1:0] slot_ok;

  assign slot_closing = (SLOT_W + 1)'(u_sched.wr_valid_s3 && u_sched.wr_tag_s3.last)
      + (SLOT_W + 1)'(u_sched.wr_valid_s4 && u_sched.wr_tag_s4.last)
      + (SLOT_W + 1)'(u_sched.wr_valid_s5 && u_sched.wr_tag_s5.last);

  always_comb begin
    slot_valid_count = '0;
    slot_layers = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SLOT_W-1:0] age;
      age = SLOT_W'(u_sched.alloc_ptr_q - SLOT_W'(slot) - SLOT_W'(1));
      slot_valid[slot] = u_sched.slot_q[slot].valid;
      slot_valid_count = slot_valid_count + (SLOT_W + 1)'(slot_valid[slot]);
      if (slot_valid[slot]) begin
        slot_layers[u_sched.slot_q[slot].ctx] = slot_layers[u_sched.slot_q[slot].ctx]
            + (SLOT_W + 1)'(1);
      end
      slot_ok[slot] = slot_valid[slot] == ((SLOT_W + 1)'(age) < u_sched.slot_count_q)
          && (!slot_valid[slot] || (ref_active_q[u_sched.slot_q[slot].ctx]
          && u_sched.slot_q[slot].bank == ref_bank_q[u_sched.slot_q[slot].ctx]
          && ((SLOT_W + 1)'(age) >= u_sched.slot_count_q - slot_closing
          ? !u_sched.slot_q[slot].reads_done
          : (u_sched.slot_q[slot].reads_done
          || (u_sched.rd_valid_s1 && u_sched.rd_tag_s1.last
          && u_sched.rd_tag_s1.slot == SLOT_W'(slot))
          || (u_sched.in_layer_q && u_sched.issue_slot_q == SLOT_W'(slot))))
          && (!u_sched.slot_q[slot].reads_done || u_sched.slot_q[slot].deg != '0)
          && !(u_sched.slot_q[slot].reads_done && u_sched.in_layer_q
          && u_sched.issue_slot_q == SLOT_W'(slot))));
    end
  end

  a_inv_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_ok == '1 && slot_valid_count == u_sched.slot_count_q
      && u_sched.slot_count_q <= (SLOT_W + 1)'(SLOTS)
      && SLOT_W'(u_sched.alloc_ptr_q - u_sched.wr_ptr_q)
      == SLOT_W'(u_sched.slot_count_q - slot_closing)
      && slot_closing <= u_sched.slot_count_q
      && (u_sched.wr_k_q == '0 || (u_sched.slot_q[u_sched.wr_ptr_q].valid
      && u_sched.slot_q[u_sched.wr_ptr_q].reads_done
      && u_sched.wr_k_q < u_sched.slot_q[u_sched.wr_ptr_q].deg))
      && (!u_sched.rd_valid_s1 || !u_sched.rd_tag_s1.last
      || (u_sched.slot_q[u_sched.rd_tag_s1.slot].valid && !u_sched.in_layer_q
      && u_sched.rd_tag_s1.slot == u_sched.alloc_ptr_q - SLOT_W'(1)))
      && (!u_sched.in_layer_q || (u_sched.slot_count_q != '0
      && u_sched.issue_slot_q == u_sched.alloc_ptr_q - SLOT_W'(1)
      && u_sched.slot_q[u_sched.issue_slot_q].ctx == u_sched.issue_ctx_q)));
  a_inv_layers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (SLOT_W + 1)'(u_sched.ctx_q[0].layers) == slot_layers[0]
      + (SLOT_W + 1)'(u_sched.wr_valid_s6 && u_sched.wr_last_s6 && !u_sched.wr_ctx_s6)
      && (SLOT_W + 1)'(u_sched.ctx_q[1].layers) == slot_layers[1]
      + (SLOT_W + 1)'(u_sched.wr_valid_s6 && u_sched.wr_last_s6 && u_sched.wr_ctx_s6));
  a_inv_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!u_sched.wr_valid_s3 || (u_sched.slot_q[u_sched.wr_tag_s3.slot].valid
      && u_sched.wr_tag_s3.ctx == u_sched.slot_q[u_sched.wr_tag_s3.slot].ctx
      && u_sched.wr_tag_s3.bank == u_sched.slot_q[u_sched.wr_tag_s3.slot].bank))
      && (!u_sched.wr_valid_s4 || (u_sched.slot_q[u_sched.wr_tag_s4.slot].valid
      && u_sched.wr_tag_s4.ctx == u_sched.slot_q[u_sched.wr_tag_s4.slot].ctx
      && u_sched.wr_tag_s4.bank == u_sched.slot_q[u_sched.wr_tag_s4.slot].bank))
      && (!u_sched.wr_valid_s5 || (u_sched.slot_q[u_sched.wr_tag_s5.slot].valid
      && u_sched.wr_tag_s5.ctx == u_sched.slot_q[u_sched.wr_tag_s5.slot].ctx
      && u_sched.wr_tag_s5.bank == u_sched.slot_q[u_sched.wr_tag_s5.slot].bank))
      && (!u_sched.wr_valid_s6 || (ref_active_q[u_sched.wr_ctx_s6]
      && u_sched.wr_bank_s6 == ref_bank_q[u_sched.wr_ctx_s6])));

`endif

`ifdef FV_SCHED_START

  // first high-ring read within one layer and 40 cycles of the load
  logic hi_waiting_q;
  logic [6:0] hi_wait_q;
  logic hi_read;

  assign hi_read = rd_en_s0 && rd_bank_s0 == BANK_H;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_waiting_q <= 1'b0;
      hi_wait_q <= '0;
    end else if (start[PRIO_HI]) begin
      hi_waiting_q <= 1'b1;
      hi_wait_q <= '0;
    end else if (hi_waiting_q) begin
      if (hi_read || done[PRIO_HI]) begin
        hi_waiting_q <= 1'b0;
      end else if (hi_wait_q != '1) begin
        hi_wait_q <= hi_wait_q + 7'd1;
      end
    end
  end

  a_high_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hi_waiting_q || hi_wait_q <= 7'(START_BOUND));
  // a high-ring start behind a normal-ring layer, within the depth
  c_high_start_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      hi_read && hi_wait_q >= 7'd6 && u_sched.ctx_q[PRIO_LO].active);

  a_high_start_on_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !hi_runnable_i || start[PRIO_HI]);

`endif

`ifdef FV_SCHED_START
`ifdef FV_SCHED_INV

  // induction invariants of the start bound, with the layer slots and the column scoreboard
  // tied to the reference walks
  function automatic logic [DEG_W-1:0] layer_degree(input logic bg,
                                                     input logic [LAYER_W-1:0] layer);
    return DEG_W'(lstart(bg, {1'b0, layer} + (LAYER_W + 1)'(1)) - lstart(bg, {1'b0, layer}));
  endfunction

  function automatic logic [COL_W-1:0] read_col(input logic bg, input logic [LAYER_W-1:0] layer,
                                                input int unsigned k);
    return entry_col(bg, rd_entry(bg, lstart(bg, {1'b0, layer}) + ENTRY_W'(k)));
  endfunction

  function automatic logic [COL_W-1:0] write_col(input logic bg, input logic [LAYER_W-1:0] layer,
                                                 input int unsigned k);
    return entry_col(bg, wr_entry(bg, lstart(bg, {1'b0, layer}) + ENTRY_W'(k)));
  endfunction

  logic [SLOTS-1:0] slot_in_layer;
  logic [SLOTS-1:0] slot_closed;
  logic [SLOTS-1:0][DEG_W-1:0] slot_reads;
  logic [SLOTS-1:0][DEG_W-1:0] slot_writes;
  logic [SLOTS-1:0] slot_fields_ok;

  // the scoreboard is compared over the columns of the reduced graphs only, the others stay clear
  localparam int unsigned COLS = dlp_bg_pkg::BG1_COLS > dlp_bg_pkg::BG2_COLS
      ? dlp_bg_pkg::BG1_COLS : dlp_bg_pkg::BG2_COLS;

  logic [BANKS-1:0][COLS-1:0] outstanding;
  logic [BANKS-1:0][COLS-1:0] pending;
  logic pending_beyond;
  logic [SLOTS-1:0][COLS-1:0] slot_outstanding;
  logic slots_apart;
  logic [7:0] held_expected;

  always_comb begin
    outstanding = '0;
    slot_outstanding = '0;
    held_expected = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SLOT_W-1:0] age;
      logic ctx;
      logic bg;
      logic [LAYER_W-1:0] layer;
      logic [DEG_W-1:0] issued;
      logic [DEG_W-1:0] in_stages;

      age = SLOT_W'(u_sched.alloc_ptr_q - SLOT_W'(slot) - SLOT_W'(1));
      ctx = u_sched.slot_q[slot].ctx;
      bg = u_sched.slot_q[slot].bg;
      layer = u_sched.slot_q[slot].layer;
      slot_in_layer[slot] = u_sched.in_layer_q && u_sched.issue_slot_q == SLOT_W'(slot);
      slot_closed[slot] = (SLOT_W + 1)'(age) >= u_sched.slot_count_q - slot_closing;
      slot_reads[slot] = slot_in_layer[slot] ? ref_pos_q[ctx] : u_sched.slot_q[slot].deg;
      in_stages = DEG_W'(u_sched.wr_valid_s3 && u_sched.wr_tag_s3.slot == SLOT_W'(slot))
          + DEG_W'(u_sched.wr_valid_s4 && u_sched.wr_tag_s4.slot == SLOT_W'(slot))
          + DEG_W'(u_sched.wr_valid_s5 && u_sched.wr_tag_s5.slot == SLOT_W'(slot));
      issued = slot_closed[slot] ? u_sched.slot_q[slot].deg
          : (u_sched.wr_ptr_q == SLOT_W'(slot) ? u_sched.wr_k_q : '0);
      slot_writes[slot] = issued - in_stages;
      slot_fields_ok[slot] = !u_sched.slot_q[slot].valid || (bg == ref_bg_q[ctx]
          && layer < bg_rows(bg) && issued >= in_stages
          && (!slot_in_layer[slot] || (!slot_closed[slot] && issued == '0))
          && (!slot_closed[slot] || in_stages != '0)
          && (slot_in_layer[slot] ? layer == ref_layer_q[ctx]
          : u_sched.slot_q[slot].deg == layer_degree(bg, layer)));
      if (u_sched.slot_q[slot].valid) begin
        held_expected = held_expected + 8'(slot_reads[slot]) - 8'(slot_writes[slot]);
        for (int k = 0; k < SCHED_DEG_MAX; k++) begin
          if (slot_in_layer[slot] ? k < int'(slot_reads[slot])
              : (k >= int'(slot_writes[slot]) && k < int'(u_sched.slot_q[slot].deg))) begin
            slot_outstanding[slot][$clog2(COLS)'(slot_in_layer[slot] ? read_col(bg, layer, k)
                : write_col(bg, layer, k))] = 1'b1;
          end
        end
        outstanding[u_sched.slot_q[slot].bank] = outstanding[u_sched.slot_q[slot].bank]
            | slot_outstanding[slot];
      end
    end

    pending_beyond = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      pending[bank] = u_sched.pending_q[bank][COLS-1:0];
      pending_beyond = pending_beyond || u_sched.pending_q[bank][COLS_MAX-1:COLS] != '0;
    end

    // a column waits on one write at a time in each bank
    slots_apart = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int other = slot + 1; other < SLOTS; other++) begin
        if (u_sched.slot_q[slot].valid && u_sched.slot_q[other].valid
            && u_sched.slot_q[slot].bank == u_sched.slot_q[other].bank
            && (slot_outstanding[slot] & slot_outstanding[other]) != '0) begin
          slots_apart = 1'b0;
        end
      end
    end
  end

  // writes in stages 3 to 5 are the next ones of their slot in write order, the oldest in 5
  logic [DEG_W-1:0] at_s5;
  logic [DEG_W-1:0] at_s4;
  logic [DEG_W-1:0] at_s3;
  logic stages_ok;

  always_comb begin
    at_s5 = slot_writes[u_sched.wr_tag_s5.slot];
    at_s4 = slot_writes[u_sched.wr_tag_s4.slot] + DEG_W'(u_sched.wr_valid_s5
        && u_sched.wr_tag_s5.slot == u_sched.wr_tag_s4.slot);
    at_s3 = slot_writes[u_sched.wr_tag_s3.slot] + DEG_W'(u_sched.wr_valid_s5
        && u_sched.wr_tag_s5.slot == u_sched.wr_tag_s3.slot) + DEG_W'(u_sched.wr_valid_s4
        && u_sched.wr_tag_s4.slot == u_sched.wr_tag_s3.slot);
    stages_ok = (!u_sched.wr_valid_s5 || (u_sched.wr_tag_s5.col == write_col(
        u_sched.slot_q[u_sched.wr_tag_s5.slot].bg, u_sched.slot_q[u_sched.wr_tag_s5.slot].layer,
        int'(at_s5)) && u_sched.wr_tag_s5.last == (at_s5 + DEG_W'(1)
        == u_sched.slot_q[u_sched.wr_tag_s5.slot].deg)))
        && (!u_sched.wr_valid_s4 || (u_sched.wr_tag_s4.col == write_col(
        u_sched.slot_q[u_sched.wr_tag_s4.slot].bg, u_sched.slot_q[u_sched.wr_tag_s4.slot].layer,
        int'(at_s4)) && u_sched.wr_tag_s4.last == (at_s4 + DEG_W'(1)
        == u_sched.slot_q[u_sched.wr_tag_s4.slot].deg)))
        && (!u_sched.wr_valid_s3 || (u_sched.wr_tag_s3.k == at_s3
        && u_sched.wr_tag_s3.layer == u_sched.slot_q[u_sched.wr_tag_s3.slot].layer
        && u_sched.wr_tag_s3.bg == u_sched.slot_q[u_sched.wr_tag_s3.slot].bg
        && u_sched.wr_tag_s3.last == (at_s3 + DEG_W'(1)
        == u_sched.slot_q[u_sched.wr_tag_s3.slot].deg)));
  end

  a_inv_start_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_fields_ok == '1 && stages_ok && slots_apart && pending == outstanding && !pending_beyond
      && 8'(u_sched.held_q) == held_expected);
  a_inv_start_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ref_bank_q[PRIO_LO] == BANK_A || ref_bank_q[PRIO_LO] == BANK_B)
      && (ref_pos_q[PRIO_LO] == '0 || ref_iter_q[PRIO_LO] < ref_cap_q[PRIO_LO])
      && (ref_pos_q[PRIO_HI] == '0 || ref_iter_q[PRIO_HI] < ref_cap_q[PRIO_HI]));

  // the high context from its start to its first read
  logic [$clog2(FETCH_DEPTH+1)-1:0] hi_count;
  logic [3:0] hi_stages;

  assign hi_count = u_sched.gen_fetch[PRIO_HI].u_fetch.fifo_count_q;
  assign hi_stages = {
    u_sched.gen_fetch[PRIO_HI].u_fetch.valid_s4,
    u_sched.gen_fetch[PRIO_HI].u_fetch.valid_s3,
    u_sched.gen_fetch[PRIO_HI].u_fetch.valid_s2,
    u_sched.gen_fetch[PRIO_HI].u_fetch.valid_s1
  };

  a_inv_start_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hi_busy_q == ref_active_q[PRIO_HI] && !hi_runnable_q);
  a_inv_start_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hi_waiting_q || (ref_active_q[PRIO_HI] && ref_pos_q[PRIO_HI] == '0
      && ref_layer_q[PRIO_HI] == '0 && ref_iter_q[PRIO_HI] == '0
      && u_sched.ctx_q[PRIO_HI].layers == '0
      && !(u_sched.wr_valid_s6 && u_sched.wr_ctx_s6 == 1'(PRIO_HI))
      && !(decide_valid_q && decide_ctx_q == 1'(PRIO_HI))
      && ref_stop_q[PRIO_HI] == (ref_cap_q[PRIO_HI] == '0)
      && (ref_cap_q[PRIO_HI] != '0 || hi_wait_q == '0)));
  a_inv_start_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hi_waiting_q || ref_cap_q[PRIO_HI] == '0 || (hi_wait_q > 7'd4 ? hi_count != '0
      : (hi_count == '0 && u_sched.gen_fetch[PRIO_HI].u_fetch.run_q
      && hi_stages == 4'((5'd1 << hi_wait_q) - 5'd1))));

  // Cycles the high context can still wait once its first read is at the head of its queue:
  // the rest of a normal layer, each read weighted above the refill of the normal queue, and
  // the writes of the older slot, whose release the first read of a new layer waits for.
  localparam int unsigned READ_WEIGHT = 6;

  logic [SLOT_W-1:0] older;
  int unsigned older_left;
  int unsigned refill_left;
  int unsigned reads_left;
  int unsigned start_left;

  always_comb begin
    older = SLOT_W'(u_sched.alloc_ptr_q - SLOT_W'(2));
    older_left = 0;
    if (u_sched.slot_count_q == (SLOT_W + 1)'(SLOTS)) begin
      if (slot_closed[older]) begin
        older_left = (u_sched.wr_valid_s5 && u_sched.wr_tag_s5.last
            && u_sched.wr_tag_s5.slot == older) ? 1
            : (u_sched.wr_valid_s4 && u_sched.wr_tag_s4.last
            && u_sched.wr_tag_s4.slot == older) ? 2 : 3;
      end else begin
        older_left = (u_sched.slot_q[older].reads_done ? 0 : 1)
            + int'(u_sched.slot_q[older].deg) - int'(u_sched.wr_k_q) + 3;
      end
    end
    refill_left = u_sched.gen_fetch[PRIO_LO].u_fetch.fifo_count_q != '0 ? 0
        : u_sched.gen_fetch[PRIO_LO].u_fetch.valid_s4 ? 1
        : u_sched.gen_fetch[PRIO_LO].u_fetch.valid_s3 ? 2
        : u_sched.gen_fetch[PRIO_LO].u_fetch.valid_s2 ? 3
        : u_sched.gen_fetch[PRIO_LO].u_fetch.valid_s1 ? 4 : 5;
    reads_left = int'(layer_degree(ref_bg_q[PRIO_LO], ref_layer_q[PRIO_LO]))
        - int'(ref_pos_q[PRIO_LO]);
    start_left = (u_sched.in_layer_q && u_sched.issue_ctx_q == 1'(PRIO_LO))
        ? READ_WEIGHT * reads_left + refill_left + older_left : older_left;
  end

  a_inv_start_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hi_waiting_q || hi_count == '0 || 32'(hi_wait_q) + start_left <= START_BOUND);

`endif
`endif

endmodule
