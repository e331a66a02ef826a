module dlp_enc_chk
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH = 16,
    localparam int unsigned COUNT_W    = $clog2(BEAT_DEPTH + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [1:0] code_rate_cb_valid_i,
    input logic        [1:0] code_rate_cb_ready_o,
    input dlp_enc_cb_t [1:0] code_rate_cb_i,

    input logic                 rate_code_rd_valid_o,
    input logic [ENC_BUF_W-1:0] rate_code_rd_buffer_o,
    input logic [    COL_W-1:0] rate_code_rd_col_o,
    input logic                 rate_code_free_valid_o,
    input logic [ENC_BUF_W-1:0] rate_code_free_buffer_o,

    input logic          [1:0] enc_jobq_done_valid_o,
    input logic          [1:0] jobq_enc_done_ready_i,
    input dlp_enc_done_t [1:0] enc_jobq_done_o,

    input logic         [1:0] enc_axi_wr_cmd_valid_o,
    input logic         [1:0] axi_enc_wr_cmd_ready_i,
    input dlp_wr_cmd_t  [1:0] enc_axi_wr_cmd_o,
    input logic         [1:0] enc_axi_wr_beat_valid_o,
    input logic         [1:0] axi_enc_wr_beat_ready_i,
    input dlp_wr_beat_t [1:0] enc_axi_wr_beat_o,
    input logic         [1:0] axi_enc_wr_resp_valid_i,

    // internal state
    input logic [ CB_SLOTS-1:0][        1:0] slot_state_i,
    input logic [ CB_SLOTS-1:0]              slot_ready_i,
    input logic [ CB_SLOTS-1:0]              slot_done_i,
    input logic [ CB_SLOTS-1:0]              copy_done_i,
    input logic [CB_SLOT_W-1:0]              cb_wr_slot_i,
    input logic [ CB_BANKS-1:0]              cb_wr_en_i,
    input logic [CB_SLOT_W-1:0]              cb_rd_slot_i,
    input logic [ CB_BANKS-1:0]              cb_rd_en_i,
    input logic                              rm_issue_i,
    input logic                              rm_issue_ring_i,
    input logic [          1:0]              rm_can_issue_i,
    input logic [          1:0]              copy_ctx_ready_i,
    input logic                              copy_issue_i,
    input logic                              copy_issue_ring_i,
    input logic [          1:0]              end_pending_i,
    input logic [          1:0]              flush_sent_i,
    input logic [          1:0][COUNT_W-1:0] wr_reserved_i,
    input logic [          1:0][COUNT_W-1:0] wr_beat_count_i,
    input logic [          1:0][COUNT_W-1:0] wr_cmd_count_i,
    input logic [          1:0][        5:0] wr_claims_i,
    input logic [          1:0]              wr_done_i,
    input logic [          1:0]              wr_held_i,
    input logic [          1:0][        9:0] wr_pending_i
);

  localparam logic [1:0] SLOT_FILL = 2'd1;
  localparam logic [1:0] SLOT_READY = 2'd2;
  localparam int unsigned CLAIMS_MAX = CT_BUFS * QM_MAX;

  // codeword buffers handed over and not yet released
  logic [ENC_BUFS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int buffer = 0; buffer < ENC_BUFS; buffer++) begin
        logic take;
        logic free;
        take = 1'b0;
        for (int ring = 0; ring < 2; ring++) begin
          if (code_rate_cb_valid_i[ring] && code_rate_cb_ready_o[ring]
              && !code_rate_cb_i[ring].no_cb
              && code_rate_cb_i[ring].buffer == ENC_BUF_W'(buffer)) begin
            take = 1'b1;
          end
        end
        free = rate_code_free_valid_o && rate_code_free_buffer_o == ENC_BUF_W'(buffer);
        if (take) begin
          held_q[buffer] <= 1'b1;
        end else if (free) begin
          held_q[buffer] <= 1'b0;
        end
      end
    end
  end

  a_read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_code_rd_valid_o |-> held_q[rate_code_rd_buffer_o]
      && rate_code_rd_col_o >= COL_W'(2) && rate_code_rd_col_o < COL_W'(COLS_MAX));

  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_code_free_valid_o |-> held_q[rate_code_free_buffer_o]);

  // the last column read of a buffer comes before its release
  a_no_read_after_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_code_free_valid_o |-> !(rate_code_rd_valid_o
      && rate_code_rd_buffer_o == rate_code_free_buffer_o));

  // two adjacent rows per span read
  a_read_two_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|cb_rd_en_i) |-> $countones(
      cb_rd_en_i
  ) == 2);

  // the slots share their bank RAMs, so a write and a read in one cycle must use two slots
  a_read_write_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|cb_rd_en_i) && (|cb_wr_en_i) |-> cb_rd_slot_i != cb_wr_slot_i);

  // circular buffers are written only while filled and read only when ready
  for (genvar slot = 0; slot < CB_SLOTS; slot++) begin : g_slot
    a_write_filling :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|cb_wr_en_i) && cb_wr_slot_i == CB_SLOT_W'(slot) |-> slot_state_i[slot] == SLOT_FILL);

    a_read_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|cb_rd_en_i) && cb_rd_slot_i == CB_SLOT_W'(slot) |-> slot_state_i[slot] == SLOT_READY);

    a_ready_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_ready_i[slot] == (slot_state_i[slot] == SLOT_READY));

    a_copy_done_filling :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        copy_done_i[slot] |-> slot_state_i[slot] == SLOT_FILL);

    a_slot_done_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        slot_done_i[slot] |-> slot_state_i[slot] == SLOT_READY);

    a_state_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_state_i[slot] != 2'd3);
  end

  // high ring first in copy and output
  a_copy_hi_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_ctx_ready_i[PRIO_HI] |-> copy_issue_ring_i == 1'(PRIO_HI));

  a_copy_issue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_issue_i |-> |copy_ctx_ready_i);

  a_output_hi_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rm_can_issue_i[PRIO_HI] |-> rm_issue_i && rm_issue_ring_i == 1'(PRIO_HI));

  a_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        code_rate_cb_ready_o,
        rate_code_rd_valid_o,
        rate_code_free_valid_o,
        enc_jobq_done_valid_o,
        enc_axi_wr_cmd_valid_o,
        enc_axi_wr_beat_valid_o,
        cb_wr_en_i,
        cb_rd_en_i
      }
  ));

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    // code blocks from the code stage
    a_cb_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_i[ring] && !code_rate_cb_ready_o[ring]
        |=> code_rate_cb_valid_i[ring] && $stable(
        code_rate_cb_i[ring]
    ));

    a_cb_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_i[ring] |-> code_rate_cb_i[ring].prio == 1'(ring)
        && (!code_rate_cb_i[ring].no_cb || code_rate_cb_i[ring].job_end)
        && (code_rate_cb_i[ring].no_cb || ((code_rate_cb_i[ring].buffer == ENC_BUF_HI)
        == (ring == PRIO_HI))));

    a_cb_e :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_i[ring] && !code_rate_cb_i[ring].no_cb
        |-> code_rate_cb_i[ring].e != '0 && code_rate_cb_i[ring].ncb > NCB_W'(code_rate_cb_i[ring].fillers));

    // job end
    a_done_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_jobq_done_valid_o[ring] && !jobq_enc_done_ready_i[ring]
        |=> enc_jobq_done_valid_o[ring] && $stable(
        enc_jobq_done_o[ring]
    ));

    a_done_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_jobq_done_valid_o[ring] |-> enc_jobq_done_o[ring].prio == 1'(ring)
        && end_pending_i[ring] && flush_sent_i[ring] && wr_pending_i[ring] == '0);

    a_done_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_jobq_done_valid_o[ring] |-> wr_beat_count_i[ring] == '0 && wr_cmd_count_i[ring] == '0
        && wr_claims_i[ring] == '0);

    a_wr_done_after_flush :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_done_i[ring] |-> wr_pending_i[ring] == '0);

    // write client
    a_cmd_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_wr_cmd_valid_o[ring] && !axi_enc_wr_cmd_ready_i[ring]
        |=> enc_axi_wr_cmd_valid_o[ring] && $stable(
        enc_axi_wr_cmd_o[ring]
    ));

    a_beat_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_wr_beat_valid_o[ring] && !axi_enc_wr_beat_ready_i[ring]
        |=> enc_axi_wr_beat_valid_o[ring] && $stable(
        enc_axi_wr_beat_o[ring]
    ));

    a_cmd_in_block :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_wr_cmd_valid_o[ring] |-> enc_axi_wr_cmd_o[ring].addr[5:0] == '0
        && enc_axi_wr_cmd_o[ring].job == '0
        && ({1'b0, enc_axi_wr_cmd_o[ring].addr[8:6]} + {1'b0, enc_axi_wr_cmd_o[ring].len})
        < 4'd8);

    a_beat_strobe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_wr_beat_valid_o[ring] |-> enc_axi_wr_beat_o[ring].strb != '0);

    // a command is queued with the last beat of its burst, so commands never outnumber beats
    a_cmd_behind_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_cmd_count_i[ring] <= wr_beat_count_i[ring]);

    // the writer's command queue holds BEAT_DEPTH / 8 + 2
    a_cmd_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_cmd_count_i[ring] <= COUNT_W'(BEAT_DEPTH / 8 + 2));

    // the held beat's queue slot is free, because the reservation counts it
    a_held_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_beat_count_i[ring] + COUNT_W'(wr_held_i[ring]) <= wr_reserved_i[ring]);

    a_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wr_reserved_i[ring] <= COUNT_W'(BEAT_DEPTH) && wr_beat_count_i[ring] <= wr_reserved_i[ring]);

    a_claims :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_claims_i[ring] <= 6'(CLAIMS_MAX));

    c_cmd_stall :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_wr_cmd_valid_o[ring] && !axi_enc_wr_cmd_ready_i[ring]);

    c_full_burst :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_wr_cmd_valid_o[ring] && axi_enc_wr_cmd_ready_i[ring]
        && enc_axi_wr_cmd_o[ring].len == 3'd7);

    c_reservation_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        wr_reserved_i[ring] == COUNT_W'(BEAT_DEPTH));
  end

  // preemption points
  c_output_preempted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rm_can_issue_i[PRIO_LO] && rm_can_issue_i[PRIO_HI]);

  c_copy_preempted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      copy_ctx_ready_i[PRIO_LO] && copy_ctx_ready_i[PRIO_HI]);

  logic unused_chk;
  assign unused_chk = ^{axi_enc_wr_resp_valid_i, enc_axi_wr_beat_o[0].last};

endmodule

bind dlp_enc_rate dlp_enc_chk #(
    .BEAT_DEPTH(BEAT_DEPTH)
) u_enc_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .code_rate_cb_valid_i   (code_rate_cb_valid_i),
    .code_rate_cb_ready_o   (code_rate_cb_ready_o),
    .code_rate_cb_i         (code_rate_cb_i),
    .rate_code_rd_valid_o   (rate_code_rd_valid_o),
    .rate_code_rd_buffer_o  (rate_code_rd_buffer_o),
    .rate_code_rd_col_o     (rate_code_rd_col_o),
    .rate_code_free_valid_o (rate_code_free_valid_o),
    .rate_code_free_buffer_o(rate_code_free_buffer_o),
    .enc_jobq_done_valid_o  (enc_jobq_done_valid_o),
    .jobq_enc_done_ready_i  (jobq_enc_done_ready_i),
    .enc_jobq_done_o        (enc_jobq_done_o),
    .enc_axi_wr_cmd_valid_o (enc_axi_wr_cmd_valid_o),
    .axi_enc_wr_cmd_ready_i (axi_enc_wr_cmd_ready_i),
    .enc_axi_wr_cmd_o       (enc_axi_wr_cmd_o),
    .enc_axi_wr_beat_valid_o(enc_axi_wr_beat_valid_o),
    .axi_enc_wr_beat_ready_i(axi_enc_wr_beat_ready_i),
    .enc_axi_wr_beat_o      (enc_axi_wr_beat_o),
    .axi_enc_wr_resp_valid_i(axi_enc_wr_resp_valid_i),
    .slot_state_i           (slot_state_q),
    .slot_ready_i           (slot_ready),
    .slot_done_i            (slot_done),
    .copy_done_i            (copy_done),
    .cb_wr_slot_i           (cb_wr_slot),
    .cb_wr_en_i             (cb_wr_en),
    .cb_rd_slot_i           (u_rm.issue_slot),
    .cb_rd_en_i             (u_rm.rd_en),
    .rm_issue_i             (u_rm.issue),
    .rm_issue_ring_i        (u_rm.issue_ring),
    .rm_can_issue_i         (u_rm.can_issue),
    .copy_ctx_ready_i       (u_copy.ctx_ready),
    .copy_issue_i           (u_copy.issue),
    .copy_issue_ring_i      (u_copy.issue_ring),
    .end_pending_i          (end_pending_q),
    .flush_sent_i           (flush_sent_q),
    .wr_reserved_i          (wr_reserved),
    .wr_beat_count_i        (wr_beat_count),
    .wr_cmd_count_i         (wr_cmd_count),
    .wr_claims_i            ({g_wr[1].u_wr.claims, g_wr[0].u_wr.claims}),
    .wr_held_i              ({g_wr[1].u_wr.held_valid_q, g_wr[0].u_wr.held_valid_q}),
    .wr_done_i              (wr_done),
    .wr_pending_i           ({g_wr[1].u_wr.pending_q, g_wr[0].u_wr.pending_q})
);
