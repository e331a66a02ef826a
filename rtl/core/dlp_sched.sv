module dlp_sched
  import dlp_pkg::*;
  import dlp_bg_pkg::*;
  import dlp_sched_pkg::*;
  import dlp_sched_lookup_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    parameter int unsigned V2C_DEPTH = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // banks, index = prio
    input  logic          [1:0]                               llrmem_sched_runnable_i,
    input  logic          [1:0][      BANK_W-1:0]             llrmem_sched_bank_i,
    input  dlp_cb_task_t  [1:0]                               llrmem_sched_task_i,
    input  logic          [1:0][  SEGMENTS_W-1:0]             llrmem_sched_segments_i,
    input  logic          [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] llrmem_sched_caps_i,
    output logic          [1:0]                               sched_llrmem_start_o,
    output logic          [1:0]                               sched_llrmem_done_o,
    output dlp_pack_res_t [1:0]                               sched_llrmem_res_o,

    // termination
    output logic [             1:0]                 sched_term_start_o,
    output logic [             1:0][       Z_W-1:0] sched_term_z_o,
    output logic [             1:0][SEGMENTS_W-1:0] sched_term_segments_o,
    output logic                                    sched_term_rd_valid_s3_o,
    output logic                                    sched_term_rd_first_s3_o,
    output logic                                    sched_term_rd_last_s3_o,
    output logic                                    sched_term_rd_ctx_s3_o,
    output logic                                    sched_term_rd_parity_s3_o,
    output logic                                    sched_term_wr_valid_s5_o,
    output logic                                    sched_term_wr_valid_s6_o,
    output logic                                    sched_term_wr_ctx_s6_o,
    output logic                                    sched_term_wr_parity_s6_o,
    output logic                                    sched_term_wr_iter_end_s6_o,
    input  logic                                    term_sched_decide_valid_i,
    input  logic                                    term_sched_decide_ctx_i,
    input  logic [SEGMENTS_MAX-1:0]                 term_sched_decide_stop_i,

    // APP read and write
    output logic                    sched_llrmem_app_rd_en_s0_o,
    output logic [      BANK_W-1:0] sched_llrmem_app_rd_bank_s0_o,
    output logic [       COL_W-1:0] sched_llrmem_app_rd_col_s0_o,
    output logic                    sched_llrmem_app_wr_en_s6_o,
    output logic [      BANK_W-1:0] sched_llrmem_app_wr_bank_s6_o,
    output logic [       COL_W-1:0] sched_llrmem_app_wr_col_s6_o,
    output logic [SEGMENTS_MAX-1:0] sched_llrmem_app_wr_frozen_s6_o,

    // rotation
    output logic                  sched_shift_valid_s1_o,
    output logic [       Z_W-1:0] sched_shift_z_s1_o,
    output logic [SEGMENTS_W-1:0] sched_shift_segments_s1_o,
    output logic [       Z_W-1:0] sched_shift_amount_s1_o,

    // message store
    output logic               sched_llrmem_msg_rd_en_s2_o,
    output logic               sched_llrmem_msg_rd_ctx_s2_o,
    output logic [LAYER_W-1:0] sched_llrmem_msg_rd_layer_s2_o,

    // check-node reads
    output logic                sched_cnu_rd_valid_s3_o,
    output logic                sched_cnu_rd_first_s3_o,
    output logic                sched_cnu_rd_last_s3_o,
    output logic [   DEG_W-1:0] sched_cnu_rd_pos_s3_o,
    output logic                sched_cnu_rd_msg_zero_s3_o,
    output logic [OFFSET_W-1:0] sched_cnu_rd_offset_s3_o,

    // V2C buffer
    output logic                         sched_llrmem_v2c_wr_en_s3_o,
    output logic [$clog2(V2C_DEPTH)-1:0] sched_llrmem_v2c_wr_idx_s3_o,
    output logic                         sched_llrmem_v2c_rd_en_s4_o,
    output logic [$clog2(V2C_DEPTH)-1:0] sched_llrmem_v2c_rd_idx_s4_o,

    // records
    output logic                     sched_llrmem_rec_wr_en_s5_o,
    output logic                     sched_llrmem_rec_wr_ctx_s5_o,
    output logic [      LAYER_W-1:0] sched_llrmem_rec_wr_layer_s5_o,
    output logic [$clog2(SLOTS)-1:0] sched_llrmem_rec_wr_slot_s5_o,
    output logic                     sched_llrmem_rec_rd_en_s4_o,
    output logic [$clog2(SLOTS)-1:0] sched_llrmem_rec_rd_slot_s4_o,
    output logic [              1:0] sched_llrmem_rec_sel_s5_o,
    output logic                     sched_llrmem_rec_hold_s5_o,
    output logic                     sched_llrmem_rec_hold_acc_s5_o,

    // check-node writes
    output logic                sched_cnu_wr_valid_s5_o,
    output logic [   DEG_W-1:0] sched_cnu_wr_pos_s5_o,
    output logic [OFFSET_W-1:0] sched_cnu_wr_offset_s5_o
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam int unsigned IDX_W = $clog2(V2C_DEPTH);
  localparam int unsigned HELD_W = $clog2(V2C_DEPTH + 1);

  localparam logic [1:0] REC_SEL_ACC = 2'd0;
  localparam logic [1:0] REC_SEL_HELD = 2'd1;
  localparam logic [1:0] REC_SEL_QUEUE = 2'd2;

  typedef struct packed {
    logic                  active;
    logic                  stop;
    logic                  finish;
    logic                  squash;
    logic [BANK_W-1:0]     bank;
    logic                  bg;
    logic [Z_W-1:0]        z;
    logic [OFFSET_W-1:0]   offset;
    logic [SLOT_CNT_W-1:0] layers;
  } ctx_t;

  typedef struct packed {
    logic                valid;
    logic                reads_done;
    logic                ctx;
    logic [BANK_W-1:0]   bank;
    logic                bg;
    logic [LAYER_W-1:0]  layer;
    logic [OFFSET_W-1:0] offset;
    logic [ITER_W-1:0]   iter;
    logic                iter_last;
    logic [DEG_W-1:0]    deg;
  } slot_t;

  typedef struct packed {
    logic                  ctx;
    logic [Z_W-1:0]        z;
    logic [SEGMENTS_W-1:0] segments;
    logic [Z_W-1:0]        delta;
    logic [DEG_W-1:0]      pos;
    logic [LAYER_W-1:0]    layer;
    logic [ITER_W-1:0]     iter;
    logic                  first;
    logic                  last;
    logic [SLOT_W-1:0]     slot;
    logic [OFFSET_W-1:0]   offset;
  } rd_tag_t;

  typedef struct packed {
    logic                ctx;
    logic [DEG_W-1:0]    pos;
    logic [LAYER_W-1:0]  layer;
    logic [ITER_W-1:0]   iter;
    logic                first;
    logic                last;
    logic [SLOT_W-1:0]   slot;
    logic [OFFSET_W-1:0] offset;
  } rd_mid_tag_t;

  typedef struct packed {
    logic               ctx;
    logic [LAYER_W-1:0] layer;
    logic               last;
    logic [SLOT_W-1:0]  slot;
  } rd_rec_tag_t;

  typedef struct packed {
    logic                ctx;
    logic [BANK_W-1:0]   bank;
    logic [OFFSET_W-1:0] offset;
    logic                parity;
    logic                iter_end;
    logic [SLOT_W-1:0]   slot;
    logic                first;
    logic                last;
    logic [COL_W-1:0]    col;
    logic [DEG_W-1:0]    pos;
  } wr_out_tag_t;

  typedef struct packed {
    logic                ctx;
    logic [BANK_W-1:0]   bank;
    logic                bg;
    logic [LAYER_W-1:0]  layer;
    logic [OFFSET_W-1:0] offset;
    logic                parity;
    logic                iter_end;
    logic [SLOT_W-1:0]   slot;
    logic [DEG_W-1:0]    k;
    logic                first;
    logic                last;
  } wr_tag_t;





  ctx_t                   ctx_q     [2];

  // iteration cap, never above max_it
  logic [1:0][ITER_W-1:0] start_cap;

  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      start_cap[ctx] = llrmem_sched_task_i[ctx].cap < llrmem_sched_task_i[ctx].max_it ?
          llrmem_sched_task_i[ctx].cap : llrmem_sched_task_i[ctx].max_it;
    end
  end

  // per-context read streams
  logic [1:0]              fetch_start;
  logic [1:0]              fetch_flush;
  logic [1:0]              fetch_pop;
  logic [1:0]              head_valid;
  logic [1:0][  COL_W-1:0] head_col;
  logic [1:0][    Z_W-1:0] head_delta;
  logic [1:0][  DEG_W-1:0] head_pos;
  logic [1:0][LAYER_W-1:0] head_layer;
  logic [1:0][ ITER_W-1:0] head_iter;
  logic [1:0]              head_first;
  logic [1:0]              head_last;
  logic [1:0]              head_iter_last;

  for (genvar ctx = 0; ctx < 2; ctx++) begin : gen_fetch
    dlp_sched_fetch u_fetch (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .start_i         (fetch_start[ctx]),
        .start_bg_i      (llrmem_sched_task_i[ctx].bg),
        .start_z_i       (llrmem_sched_task_i[ctx].z),
        .start_ils_i     (llrmem_sched_task_i[ctx].ils),
        .start_cap_i     (start_cap[ctx]),
        .flush_i         (fetch_flush[ctx]),
        .pop_i           (fetch_pop[ctx]),
        .head_valid_o    (head_valid[ctx]),
        .head_col_o      (head_col[ctx]),
        .head_delta_o    (head_delta[ctx]),
        .head_pos_o      (head_pos[ctx]),
        .head_layer_o    (head_layer[ctx]),
        .head_iter_o     (head_iter[ctx]),
        .head_first_o    (head_first[ctx]),
        .head_last_o     (head_last[ctx]),
        .head_iter_last_o(head_iter_last[ctx])
    );
  end

  // write stages, declared ahead of the issue check that looks at them
  logic                                        wr_valid_s3;
  logic                                        wr_valid_s4;
  logic                                        wr_valid_s5;
  logic                                        wr_valid_s6;
  wr_tag_t                                     wr_tag_s3;
  wr_out_tag_t                                 wr_tag_s4;
  wr_out_tag_t                                 wr_tag_s5;
  logic         [ IDX_W-1:0]                   wr_idx_s5;
  logic         [BANK_W-1:0]                   wr_bank_s5;
  logic         [ COL_W-1:0]                   wr_col_s5;
  logic                                        wr_ctx_s6;
  logic         [BANK_W-1:0]                   wr_bank_s6;
  logic         [ COL_W-1:0]                   wr_col_s6;
  logic                                        wr_parity_s6;
  logic                                        wr_iter_end_s6;
  logic                                        wr_last_s6;

  // segments of each context, bank H always holds one
  logic         [       1:0]                   seg_decide;
  logic         [       1:0][  SEGMENTS_W-1:0] seg_start_segments;
  logic         [       1:0][  SEGMENTS_W-1:0] seg_segments;
  logic         [       1:0]                   seg_start_frozen;
  logic         [       1:0][SEGMENTS_MAX-1:0] seg_frozen;
  logic         [       1:0]                   seg_frozen_all;
  dlp_seg_res_t [       1:0][SEGMENTS_MAX-1:0] seg_res;

  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      seg_decide[ctx] = term_sched_decide_valid_i && term_sched_decide_ctx_i == 1'(ctx) &&
          !ctx_q[ctx].finish;
      seg_start_segments[ctx] = ctx == int'(PRIO_HI) ? SEGMENTS_W'(1) :
          llrmem_sched_segments_i[ctx];
    end
  end

  for (genvar ctx = 0; ctx < 2; ctx++) begin : gen_seg
    dlp_sched_seg u_seg (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .ctx_start_i     (fetch_start[ctx]),
        .start_segments_i(seg_start_segments[ctx]),
        .start_caps_i    (llrmem_sched_caps_i[ctx]),
        .start_cap_i     (start_cap[ctx]),
        .decide_i        (seg_decide[ctx]),
        .decide_stop_i   (term_sched_decide_stop_i),
        .segments_o      (seg_segments[ctx]),
        .start_frozen_o  (seg_start_frozen[ctx]),
        .frozen_o        (seg_frozen[ctx]),
        .frozen_all_o    (seg_frozen_all[ctx]),
        .res_o           (seg_res[ctx])
    );
  end

  // context start and completion
  logic [1:0] ctx_done;
  logic [1:0] squash_now;

  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      fetch_start[ctx] = llrmem_sched_runnable_i[ctx] && !ctx_q[ctx].active;
      ctx_done[ctx] = ctx_q[ctx].active && ctx_q[ctx].finish && ctx_q[ctx].layers == '0;
      fetch_flush[ctx] = ctx_done[ctx];
      squash_now[ctx] = ctx_q[ctx].squash || (seg_decide[ctx] && seg_frozen_all[ctx]);
      sched_llrmem_start_o[ctx] = fetch_start[ctx];
      sched_llrmem_done_o[ctx] = ctx_done[ctx];
      sched_llrmem_res_o[ctx].bank = ctx_q[ctx].bank;
      sched_llrmem_res_o[ctx].seg = seg_res[ctx];
      sched_term_start_o[ctx] = fetch_start[ctx];
      sched_term_z_o[ctx] = llrmem_sched_task_i[ctx].z;
      sched_term_segments_o[ctx] = seg_start_segments[ctx];
    end
  end

  // issue: a layer runs its reads to the end, then the high ring goes first
  logic                                in_layer_q;
  logic                                issue_ctx_q;
  logic [    SLOT_W-1:0]               issue_slot_q;
  logic [           1:0]               ctx_can_start;
  logic                                issue_ctx;
  logic                                issue_valid;
  logic [    BANK_W-1:0]               issue_bank;
  logic [     COL_W-1:0]               issue_col;
  logic                                issue_hazard;
  logic                                issue_v2c_ok;
  logic                                issue_slot_ok;
  logic                                issue_go;
  logic [    SLOT_W-1:0]               issue_slot;
  logic [     BANKS-1:0][COLS_MAX-1:0] pending_q;
  logic [    HELD_W-1:0]               held_q;
  logic [    HELD_W-1:0]               held_soon;
  logic [SLOT_CNT_W-1:0]               slot_count_q;
  logic [    SLOT_W-1:0]               alloc_ptr_q;

  always_comb begin
    for (int ctx = 0; ctx < 2; ctx++) begin
      ctx_can_start[ctx] = ctx_q[ctx].active && !ctx_q[ctx].stop && head_valid[ctx];
    end
    if (in_layer_q) begin
      issue_ctx   = issue_ctx_q;
      issue_valid = head_valid[issue_ctx_q];
    end else begin
      issue_ctx   = ctx_can_start[PRIO_HI] ? 1'b1 : 1'b0;
      issue_valid = ctx_can_start[issue_ctx];
    end
    issue_bank = ctx_q[issue_ctx].bank;
    issue_col = head_col[issue_ctx];

    // a read may pass the write of its column in that write's stage 5, which is forwarded
    issue_hazard = pending_q[issue_bank][issue_col] &&
        !(wr_valid_s5 && wr_bank_s5 == issue_bank && wr_col_s5 == issue_col);

    // entries freed by the writes in stages 3 to 5 are free again by this read's stage 3
    held_soon = held_q - HELD_W'(wr_valid_s3) - HELD_W'(wr_valid_s4) - HELD_W'(wr_valid_s5);
    issue_v2c_ok = held_soon < HELD_W'(V2C_DEPTH);
    issue_slot_ok = !head_first[issue_ctx] || slot_count_q < SLOT_CNT_W'(SLOTS);
    issue_go = issue_valid && !issue_hazard && issue_v2c_ok && issue_slot_ok;
    issue_slot = head_first[issue_ctx] ? alloc_ptr_q : issue_slot_q;

    fetch_pop = '0;
    fetch_pop[issue_ctx] = issue_go;
  end

  assign sched_llrmem_app_rd_en_s0_o   = issue_go;
  assign sched_llrmem_app_rd_bank_s0_o = issue_bank;
  assign sched_llrmem_app_rd_col_s0_o  = issue_col;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_layer_q   <= 1'b0;
      issue_ctx_q  <= 1'b0;
      issue_slot_q <= '0;
    end else if (issue_go) begin
      in_layer_q   <= !head_last[issue_ctx];
      issue_ctx_q  <= issue_ctx;
      issue_slot_q <= issue_slot;
    end
  end

  // read pipeline
  logic    rd_valid_s1;
  logic    rd_valid_s2;
  logic    rd_valid_s3;
  logic    rd_valid_s4;
  logic    rd_valid_s5;
  rd_tag_t rd_tag_s0;
  rd_tag_t rd_tag_s1;
  rd_mid_tag_t rd_tag_s2;
  rd_mid_tag_t rd_tag_s3;
  rd_rec_tag_t rd_tag_s4;
  rd_rec_tag_t rd_tag_s5;

  always_comb begin
    rd_tag_s0.ctx = issue_ctx;
    rd_tag_s0.z = ctx_q[issue_ctx].z;
    rd_tag_s0.segments = seg_segments[issue_ctx];
    rd_tag_s0.delta = head_delta[issue_ctx];
    rd_tag_s0.pos = head_pos[issue_ctx];
    rd_tag_s0.layer = head_layer[issue_ctx];
    rd_tag_s0.iter = head_iter[issue_ctx];
    rd_tag_s0.first = head_first[issue_ctx];
    rd_tag_s0.last = head_last[issue_ctx];
    rd_tag_s0.slot = issue_slot;
    rd_tag_s0.offset = ctx_q[issue_ctx].offset;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_s1 <= 1'b0;
      rd_valid_s2 <= 1'b0;
      rd_valid_s3 <= 1'b0;
      rd_valid_s4 <= 1'b0;
      rd_valid_s5 <= 1'b0;
    end else begin
      rd_valid_s1 <= issue_go;
      rd_valid_s2 <= rd_valid_s1;
      rd_valid_s3 <= rd_valid_s2;
      rd_valid_s4 <= rd_valid_s3;
      rd_valid_s5 <= rd_valid_s4;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_go) begin
      rd_tag_s1 <= rd_tag_s0;
    end
    if (rd_valid_s1) begin
      rd_tag_s2.ctx    <= rd_tag_s1.ctx;
      rd_tag_s2.pos    <= rd_tag_s1.pos;
      rd_tag_s2.layer  <= rd_tag_s1.layer;
      rd_tag_s2.iter   <= rd_tag_s1.iter;
      rd_tag_s2.first  <= rd_tag_s1.first;
      rd_tag_s2.last   <= rd_tag_s1.last;
      rd_tag_s2.slot   <= rd_tag_s1.slot;
      rd_tag_s2.offset <= rd_tag_s1.offset;
    end
    if (rd_valid_s2) begin
      rd_tag_s3 <= rd_tag_s2;
    end
    if (rd_valid_s3) begin
      rd_tag_s4.ctx   <= rd_tag_s3.ctx;
      rd_tag_s4.layer <= rd_tag_s3.layer;
      rd_tag_s4.last  <= rd_tag_s3.last;
      rd_tag_s4.slot  <= rd_tag_s3.slot;
    end
    if (rd_valid_s4) begin
      rd_tag_s5 <= rd_tag_s4;
    end
  end

  assign sched_shift_valid_s1_o = rd_valid_s1;
  assign sched_shift_z_s1_o = rd_tag_s1.z;
  assign sched_shift_segments_s1_o = rd_tag_s1.segments;
  assign sched_shift_amount_s1_o = rd_tag_s1.delta;

  // the first iteration reads no stored messages
  assign sched_llrmem_msg_rd_en_s2_o = rd_valid_s2 && rd_tag_s2.first && rd_tag_s2.iter != '0;
  assign sched_llrmem_msg_rd_ctx_s2_o = rd_tag_s2.ctx;
  assign sched_llrmem_msg_rd_layer_s2_o = rd_tag_s2.layer;

  assign sched_cnu_rd_valid_s3_o = rd_valid_s3;
  assign sched_cnu_rd_first_s3_o = rd_tag_s3.first;
  assign sched_cnu_rd_last_s3_o = rd_tag_s3.last;
  assign sched_cnu_rd_pos_s3_o = rd_tag_s3.pos;
  assign sched_cnu_rd_msg_zero_s3_o = rd_tag_s3.iter == '0;
  assign sched_cnu_rd_offset_s3_o = rd_tag_s3.offset;

  assign sched_term_rd_valid_s3_o = rd_valid_s3;
  assign sched_term_rd_first_s3_o = rd_tag_s3.first;
  assign sched_term_rd_last_s3_o = rd_tag_s3.last;
  assign sched_term_rd_ctx_s3_o = rd_tag_s3.ctx;
  assign sched_term_rd_parity_s3_o = rd_tag_s3.iter[0];

  // V2C entries, free list
  logic [IDX_W-1:0] free_q[V2C_DEPTH];
  logic [IDX_W-1:0] free_head_q;
  logic [IDX_W-1:0] free_tail_q;
  logic [IDX_W-1:0] v2c_idx_q[SLOTS][DEG_MAX];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < V2C_DEPTH; entry++) begin
        free_q[entry] <= IDX_W'(entry);
      end
      free_head_q <= '0;
      free_tail_q <= '0;
    end else begin
      if (rd_valid_s3) begin
        free_head_q <= free_head_q == IDX_W'(V2C_DEPTH - 1) ? '0 : free_head_q + IDX_W'(1);
      end
      if (wr_valid_s5) begin
        free_q[free_tail_q] <= wr_idx_s5;
        free_tail_q <= free_tail_q == IDX_W'(V2C_DEPTH - 1) ? '0 : free_tail_q + IDX_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_s3) begin
      v2c_idx_q[rd_tag_s3.slot][rd_tag_s3.pos] <= free_q[free_head_q];
    end
  end

  assign sched_llrmem_v2c_wr_en_s3_o  = rd_valid_s3;
  assign sched_llrmem_v2c_wr_idx_s3_o = free_q[free_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (issue_go || wr_valid_s5) begin
      held_q <= held_q + HELD_W'(issue_go) - HELD_W'(wr_valid_s5);
    end
  end

  // scoreboard, set at issue and cleared at stage 5 of the write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      if (wr_valid_s5) begin
        pending_q[wr_bank_s5][wr_col_s5] <= 1'b0;
      end
      if (issue_go) begin
        pending_q[issue_bank][issue_col] <= 1'b1;
      end
    end
  end

  // layer slots, allocated at a layer's first read and released at its last write
  slot_t              slot_q     [SLOTS];
  logic  [SLOT_W-1:0] wr_ptr_q;
  logic  [ DEG_W-1:0] wr_k_q;
  logic               wr_go_s2;
  logic               wr_last_s2;
  slot_t              wr_slot_s2;

  assign wr_slot_s2 = slot_q[wr_ptr_q];
  assign wr_go_s2   = wr_slot_s2.valid && wr_slot_s2.reads_done;
  assign wr_last_s2 = wr_k_q + DEG_W'(1) == wr_slot_s2.deg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_q[slot] <= '0;
      end
      alloc_ptr_q  <= '0;
      slot_count_q <= '0;
    end else begin
      if (issue_go && head_first[issue_ctx]) begin
        slot_q[issue_slot].valid <= 1'b1;
        slot_q[issue_slot].reads_done <= 1'b0;
        slot_q[issue_slot].ctx <= issue_ctx;
        slot_q[issue_slot].bank <= issue_bank;
        slot_q[issue_slot].bg <= ctx_q[issue_ctx].bg;
        slot_q[issue_slot].layer <= head_layer[issue_ctx];
        slot_q[issue_slot].offset <= ctx_q[issue_ctx].offset;
        slot_q[issue_slot].iter <= head_iter[issue_ctx];
        slot_q[issue_slot].iter_last <= head_iter_last[issue_ctx];
        alloc_ptr_q <= alloc_ptr_q + SLOT_W'(1);
      end
      if (issue_go && head_last[issue_ctx]) begin
        slot_q[issue_slot].deg <= head_pos[issue_ctx] + DEG_W'(1);
      end
      if (rd_valid_s1 && rd_tag_s1.last) begin
        slot_q[rd_tag_s1.slot].reads_done <= 1'b1;
      end
      if (wr_go_s2 && wr_last_s2) begin
        slot_q[wr_ptr_q].reads_done <= 1'b0;
      end
      if (wr_valid_s5 && wr_tag_s5.last) begin
        slot_q[wr_tag_s5.slot].valid <= 1'b0;
      end
      slot_count_q <= slot_count_q + SLOT_CNT_W'(issue_go && head_first[issue_ctx]) -
          SLOT_CNT_W'(wr_valid_s5 && wr_tag_s5.last);
    end
  end

  // write sequencer, three cycles ahead of stage 5 so the read side sees the writes coming
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      wr_k_q   <= '0;
    end else if (wr_go_s2) begin
      if (wr_last_s2) begin
        wr_ptr_q <= wr_ptr_q + SLOT_W'(1);
        wr_k_q   <= '0;
      end else begin
        wr_k_q <= wr_k_q + DEG_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_s3 <= 1'b0;
      wr_valid_s4 <= 1'b0;
      wr_valid_s5 <= 1'b0;
      wr_valid_s6 <= 1'b0;
    end else begin
      wr_valid_s3 <= wr_go_s2;
      wr_valid_s4 <= wr_valid_s3;
      wr_valid_s5 <= wr_valid_s4;
      wr_valid_s6 <= wr_valid_s5;
    end
  end

  // stage 3 looks up the column and read position, stage 4 the V2C entry
  logic [ENTRY_W-1:0] wr_entry_s3;

  assign wr_entry_s3 = wr_entry(
      wr_tag_s3.bg, lstart(wr_tag_s3.bg, (LAYER_W + 1)'(wr_tag_s3.layer)) + ENTRY_W'(wr_tag_s3.k)
  );

  always_ff @(posedge clk_i) begin
    if (wr_go_s2) begin
      wr_tag_s3.ctx <= wr_slot_s2.ctx;
      wr_tag_s3.bank <= wr_slot_s2.bank;
      wr_tag_s3.bg <= wr_slot_s2.bg;
      wr_tag_s3.layer <= wr_slot_s2.layer;
      wr_tag_s3.offset <= wr_slot_s2.offset;
      wr_tag_s3.parity <= wr_slot_s2.iter[0];
      wr_tag_s3.iter_end <= wr_last_s2 && wr_slot_s2.iter_last;
      wr_tag_s3.slot <= wr_ptr_q;
      wr_tag_s3.k <= wr_k_q;
      wr_tag_s3.first <= wr_k_q == '0;
      wr_tag_s3.last <= wr_last_s2;
    end
    if (wr_valid_s3) begin
      wr_tag_s4.ctx      <= wr_tag_s3.ctx;
      wr_tag_s4.bank     <= wr_tag_s3.bank;
      wr_tag_s4.offset   <= wr_tag_s3.offset;
      wr_tag_s4.parity   <= wr_tag_s3.parity;
      wr_tag_s4.iter_end <= wr_tag_s3.iter_end;
      wr_tag_s4.slot     <= wr_tag_s3.slot;
      wr_tag_s4.first    <= wr_tag_s3.first;
      wr_tag_s4.last     <= wr_tag_s3.last;
      wr_tag_s4.col      <= entry_col(wr_tag_s3.bg, wr_entry_s3);
      wr_tag_s4.pos      <= entry_pos(wr_tag_s3.bg, wr_entry_s3);
    end
    if (wr_valid_s4) begin
      wr_tag_s5.ctx      <= wr_tag_s4.ctx;
      wr_tag_s5.bank     <= wr_tag_s4.bank;
      wr_tag_s5.offset   <= wr_tag_s4.offset;
      wr_tag_s5.parity   <= wr_tag_s4.parity;
      wr_tag_s5.iter_end <= wr_tag_s4.iter_end;
      wr_tag_s5.slot     <= wr_tag_s4.slot;
      wr_tag_s5.first    <= wr_tag_s4.first;
      wr_tag_s5.last     <= wr_tag_s4.last;
      wr_tag_s5.col      <= wr_tag_s4.col;
      wr_tag_s5.pos      <= wr_tag_s4.pos;
      wr_idx_s5          <= v2c_idx_q[wr_tag_s4.slot][wr_tag_s4.pos];
    end
    if (wr_valid_s5) begin
      wr_ctx_s6      <= wr_tag_s5.ctx;
      wr_bank_s6     <= wr_tag_s5.bank;
      wr_col_s6      <= wr_tag_s5.col;
      wr_parity_s6   <= wr_tag_s5.parity;
      wr_iter_end_s6 <= wr_tag_s5.iter_end;
      wr_last_s6     <= wr_tag_s5.last;
    end
  end

  assign wr_bank_s5 = wr_tag_s5.bank;
  assign wr_col_s5 = wr_tag_s5.col;

  assign sched_llrmem_v2c_rd_en_s4_o = wr_valid_s4;
  assign sched_llrmem_v2c_rd_idx_s4_o = v2c_idx_q[wr_tag_s4.slot][wr_tag_s4.pos];
  assign sched_llrmem_rec_rd_en_s4_o = wr_valid_s4 && wr_tag_s4.first;
  assign sched_llrmem_rec_rd_slot_s4_o = wr_tag_s4.slot;

  // Records come from the accumulator when the write phase starts in the record's own cycle,
  // from the hold register when it starts one cycle later, and from the queue otherwise,
  // because the queue RAM cannot return a word written in the cycle of the read.
  logic              rec_acc_s5;
  logic              rec_held_valid_q;
  logic [SLOT_W-1:0] rec_held_slot_q;
  logic              rec_hold_acc;

  assign rec_acc_s5 = rd_valid_s5 && rd_tag_s5.last;
  assign rec_hold_acc = rec_acc_s5 && wr_valid_s4 && wr_tag_s4.first &&
      wr_tag_s4.slot == rd_tag_s5.slot;

  always_comb begin
    sched_llrmem_rec_sel_s5_o = REC_SEL_HELD;
    if (wr_tag_s5.first) begin
      if (rec_acc_s5 && rd_tag_s5.slot == wr_tag_s5.slot) begin
        sched_llrmem_rec_sel_s5_o = REC_SEL_ACC;
      end else if (!(rec_held_valid_q && rec_held_slot_q == wr_tag_s5.slot)) begin
        sched_llrmem_rec_sel_s5_o = REC_SEL_QUEUE;
      end
    end
  end

  assign sched_llrmem_rec_hold_s5_o = wr_valid_s5 && sched_llrmem_rec_sel_s5_o != REC_SEL_HELD;
  assign sched_llrmem_rec_hold_acc_s5_o = rec_hold_acc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_held_valid_q <= 1'b0;
      rec_held_slot_q  <= '0;
    end else begin
      rec_held_valid_q <= rec_hold_acc;
      if (rec_hold_acc) begin
        rec_held_slot_q <= rd_tag_s5.slot;
      end
    end
  end

  assign sched_llrmem_rec_wr_en_s5_o = rec_acc_s5;
  assign sched_llrmem_rec_wr_ctx_s5_o = rd_tag_s5.ctx;
  assign sched_llrmem_rec_wr_layer_s5_o = rd_tag_s5.layer;
  assign sched_llrmem_rec_wr_slot_s5_o = rd_tag_s5.slot;

  assign sched_cnu_wr_valid_s5_o = wr_valid_s5;
  assign sched_cnu_wr_pos_s5_o = wr_tag_s5.pos;
  assign sched_cnu_wr_offset_s5_o = wr_tag_s5.offset;
  assign sched_term_wr_valid_s5_o = wr_valid_s5;

  // APP write, dropped once the context has decided to stop and masked per frozen segment
  assign sched_llrmem_app_wr_en_s6_o = wr_valid_s6 && !squash_now[wr_ctx_s6];
  assign sched_llrmem_app_wr_bank_s6_o = wr_bank_s6;
  assign sched_llrmem_app_wr_col_s6_o = wr_col_s6;
  assign sched_llrmem_app_wr_frozen_s6_o = seg_frozen[wr_ctx_s6];

  assign sched_term_wr_valid_s6_o = wr_valid_s6;
  assign sched_term_wr_ctx_s6_o = wr_ctx_s6;
  assign sched_term_wr_parity_s6_o = wr_parity_s6;
  assign sched_term_wr_iter_end_s6_o = wr_iter_end_s6;

  // context registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        ctx_q[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < 2; ctx++) begin
        if (fetch_start[ctx]) begin
          ctx_q[ctx].active <= 1'b1;
          ctx_q[ctx].stop <= seg_start_frozen[ctx];
          ctx_q[ctx].finish <= seg_start_frozen[ctx];
          ctx_q[ctx].squash <= 1'b0;
          ctx_q[ctx].bank <= llrmem_sched_bank_i[ctx];
          ctx_q[ctx].bg <= llrmem_sched_task_i[ctx].bg;
          ctx_q[ctx].z <= llrmem_sched_task_i[ctx].z;
          ctx_q[ctx].offset <= llrmem_sched_task_i[ctx].offset;
          ctx_q[ctx].layers <= '0;
        end else begin
          if (ctx_done[ctx]) begin
            ctx_q[ctx].active <= 1'b0;
          end
          if (seg_decide[ctx] && seg_frozen_all[ctx]) begin
            ctx_q[ctx].stop   <= 1'b1;
            ctx_q[ctx].finish <= 1'b1;
            ctx_q[ctx].squash <= 1'b1;
          end
          ctx_q[ctx].layers <= ctx_q[ctx].layers +
              SLOT_CNT_W'(issue_go && head_first[issue_ctx] && issue_ctx == 1'(ctx)) -
              SLOT_CNT_W'(wr_valid_s6 && wr_last_s6 && wr_ctx_s6 == 1'(ctx));
        end
      end
    end
  end

endmodule
