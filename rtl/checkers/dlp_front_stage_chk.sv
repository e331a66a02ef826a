module dlp_front_stage_chk
  import dlp_pkg::*;
#(
    parameter  int unsigned DEPTH     = FE_STAGE_BEATS,
    parameter  int unsigned REC_DEPTH = 32,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0] load_i,
    input logic [1:0] grant_i,
    input logic [1:0] grant_q,
    input logic [1:0] grant_staged_q,
    input logic [1:0][BEAT_LEN_W-1:0] grant_len_q,
    input logic [1:0] grant_id_q,
    input logic [1:0] run_id_q,
    input logic [1:0] in_valid_i,
    input logic [1:0] in_ready_o,
    input logic [1:0] rec_valid,
    input logic [1:0] rec_staged,
    input logic [1:0] rec_push,
    input logic [1:0][$clog2(REC_DEPTH + 1)-1:0] rec_count,
    input logic [1:0] stage_write,
    input logic [1:0] direct_ready,
    input logic [1:0] pop,
    input logic [1:0] use_stage,
    input logic [1:0][1:0] shadow_cnt_q,
    input logic [2:0] pending_q,
    input logic [COUNT_W-1:0] used_q,
    input logic [PTR_W-1:0] tail_q,
    input logic [PTR_W-1:0] head_q,
    input logic head_valid_q,
    input logic wr_en,
    input logic [PTR_W-1:0] wr_addr,
    input logic [DEPTH-1:0] entry_valid_q
);

  logic [COUNT_W-1:0] grant_beats;
  logic [PTR_W-1:0] wr_ahead;
  logic [COUNT_W-1:0] unread;
  logic [1:0] late_staged;

  assign grant_beats = (grant_staged_q[0] ? COUNT_W'(grant_len_q[0]) + 1'b1 : '0)
      + (grant_staged_q[1] ? COUNT_W'(grant_len_q[1]) + 1'b1 : '0);
  assign wr_ahead = wr_addr - (head_q - PTR_W'(head_valid_q));
  assign unread = used_q - COUNT_W'(head_valid_q);
  assign late_staged = grant_staged_q & {2{grant_id_q == run_id_q}};

  // the staging buffer never holds more than its depth, counting every reserved beat
  a_stage_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(used_q) + 32'(pending_q) * BURST_BEATS_MAX <= DEPTH);

  // a burst read ahead was loaded with room reserved, so its allocation after the grant fits
  a_grant_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |grant_staged_q |-> 32'(used_q) + 32'(grant_beats) <= DEPTH);

  a_grant_was_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |grant_staged_q |-> pending_q != '0);

  // the records and the allocation take one grant per cycle
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_i[0] && grant_i[1]));

  // every beat read ahead lands on an allocated entry that is still free
  a_write_allocated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_en |-> (32'(wr_ahead) < 32'(used_q)) && !entry_valid_q[wr_addr]);

  a_unread_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(unread) <= DEPTH && (tail_q - head_q) == PTR_W'(unread));

  // A beat read ahead leaves its read slot in the cycle the slot RAM hands it over. The LLR side
  // yields only to a staged HARQ beat of the same cycle, which dlp_axi never shows beside it
  // because it hands over one beat per cycle and never holds a staged one.
  for (genvar kind = 0; kind < 2; kind++) begin : g_kind
    a_beat_has_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i[kind] |-> rec_valid[kind]);

    a_staged_beat_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i[kind] && rec_valid[kind] && rec_staged[kind]
        |-> in_ready_o[kind] || ((kind == 1) && stage_write[0]));

    a_record_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rec_push[kind] |-> 32'(rec_count[kind]) < REC_DEPTH);

    // a burst holds its record place from its load, past its grant, to its last beat
    a_record_budget :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(rec_count[kind]) + 32'(shadow_cnt_q[kind]) + 32'(grant_q[kind]) <= REC_DEPTH);

    // A staged burst of the code block in the soft buffer is counted one cycle after its grant.
    // No direct beat of its kind or a later one may pass it in that cycle.
    a_direct_after_staged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_valid_i[kind] && direct_ready[kind]
        |-> !late_staged[0] && ((kind == 0) || !late_staged[1]));

    a_shadow_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) shadow_cnt_q[kind] <= 2'd2);

    a_grant_after_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        grant_i[kind] |-> shadow_cnt_q[kind] != '0);

    a_pop_from_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[kind] |-> use_stage[kind]);
  end

  a_one_stage_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stage_write[0] && stage_write[1]));

  a_one_consumer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(use_stage[0] && use_stage[1]));

  a_llr_after_harq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop[1] |-> !late_staged[0]);

  logic unused_chk;
  assign unused_chk = ^{load_i, REC_DEPTH};

endmodule

bind dlp_front_stage dlp_front_stage_chk #(
    .DEPTH    (DEPTH),
    .REC_DEPTH(REC_DEPTH)
) u_front_stage_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_i        (load_i),
    .grant_i       (grant_i),
    .grant_q       (grant_q),
    .grant_staged_q(grant_staged_q),
    .grant_len_q   (grant_len_q),
    .grant_id_q    (grant_id_q),
    .run_id_q      (run_id_q),
    .in_valid_i    (in_valid_i),
    .in_ready_o    (in_ready_o),
    .rec_valid     (rec_valid),
    .rec_staged    ({rec_head[1].staged, rec_head[0].staged}),
    .rec_push      (rec_push),
    .rec_count     ({g_rec[1].rec_cnt_q, g_rec[0].rec_cnt_q}),
    .stage_write   (stage_write),
    .direct_ready  (direct_ready),
    .pop           (pop),
    .use_stage     (use_stage),
    .shadow_cnt_q  (shadow_cnt_q),
    .pending_q     (pending_q),
    .used_q        (used_q),
    .tail_q        (tail_q),
    .head_q        (head_q),
    .head_valid_q  (head_valid_q),
    .wr_en         (wr_en),
    .wr_addr       (wr_addr),
    .entry_valid_q (entry_valid_q)
);
