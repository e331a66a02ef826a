module dlp_enc_code_chk
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [          1:0] job_valid_i,
    input logic         [          1:0] job_ready_o,
    input dlp_enc_job_t [          1:0] job_i,
    input logic         [          1:0] enc_axi_rd_cmd_valid_o,
    input logic         [          1:0] axi_enc_rd_cmd_ready_i,
    input dlp_rd_cmd_t  [          1:0] enc_axi_rd_cmd_o,
    input logic         [          1:0] axi_enc_rd_beat_valid_i,
    input logic         [          1:0] enc_axi_rd_beat_ready_o,
    input dlp_rd_beat_t [          1:0] axi_enc_rd_beat_i,
    input logic         [          1:0] code_rate_cb_valid_o,
    input logic         [          1:0] code_rate_cb_ready_i,
    input dlp_enc_cb_t  [          1:0] code_rate_cb_o,
    input logic                         rate_code_rd_valid_i,
    input logic         [ENC_BUF_W-1:0] rate_code_rd_buffer_i,
    input logic                         rate_code_free_valid_i,
    input logic         [ENC_BUF_W-1:0] rate_code_free_buffer_i,

    input logic         [          1:0]                job_active_q,
    input logic         [          1:0]                block_start,
    input logic         [          1:0][ENC_BUF_W-1:0] next_buffer,
    input logic         [          1:0]                fill_wr_valid,
    input logic         [          1:0][ENC_BUF_W-1:0] fill_wr_buffer,
    input logic         [          1:0]                filled_valid,
    input dlp_enc_blk_t [          1:0]                filled_blk,
    input logic         [          1:0]                pend_valid_q,
    input logic         [          1:0]                par_load,
    input logic         [          1:0]                par_done,
    input dlp_enc_blk_t [          1:0]                par_done_blk,
    input logic         [          1:0]                stop_valid,
    input logic         [          1:0]                out_push,
    input logic         [          1:0]                out_pop,
    input logic                                        par_rd_valid,
    input logic         [ENC_BUF_W-1:0]                par_rd_buffer,
    input logic                                        par_wr_valid,
    input logic         [ENC_BUF_W-1:0]                par_wr_buffer,
    input logic         [          1:0]                par_can_issue,
    input logic         [          1:0]                par_issue,
    input logic         [          1:0]                intake_launch,
    input logic         [          1:0]                intake_tb_valid,
    input logic         [          1:0]                intake_b_valid,
    input logic         [          1:0]                intake_cb_valid
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned SLOT_CNT_W = $clog2(ENC_READ_SLOTS + 1) + 1;

  // buffer life: filled by intake, parity, handed over, read by the copy stage, freed
  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_PARITY,
    BUF_OFFERED,
    BUF_RATE
  } buf_state_e;

  buf_state_e [ENC_BUFS-1:0] buf_state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int buffer = 0; buffer < ENC_BUFS; buffer++) begin
        buf_state_q[buffer] <= BUF_FREE;
      end
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (block_start[ring]) begin
          buf_state_q[next_buffer[ring]] <= BUF_FILL;
        end
        if (filled_valid[ring]) begin
          buf_state_q[filled_blk[ring].buffer] <= BUF_PARITY;
        end
        if (par_done[ring]) begin
          buf_state_q[par_done_blk[ring].buffer] <= BUF_OFFERED;
        end
        if (out_pop[ring] && !code_rate_cb_o[ring].no_cb) begin
          buf_state_q[code_rate_cb_o[ring].buffer] <= BUF_RATE;
        end
      end
      if (rate_code_free_valid_i) begin
        buf_state_q[rate_code_free_buffer_i] <= BUF_FREE;
      end
    end
  end

  // code blocks of the current job handed over per ring
  logic [1:0][CB_W-1:0] cb_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_next_q <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (job_valid_i[ring] && job_ready_o[ring]) begin
          cb_next_q[ring] <= '0;
        end else if (out_pop[ring] && !code_rate_cb_o[ring].no_cb) begin
          cb_next_q[ring] <= cb_next_q[ring] + 1'b1;
        end
      end
    end
  end

  // reads open per ring, from the command to its last beat
  logic [1:0][SLOT_CNT_W-1:0] bursts_q;
  logic [1:0][           2:0] out_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
      out_count_q <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        bursts_q[ring] <= bursts_q[ring]
            + SLOT_CNT_W'(enc_axi_rd_cmd_valid_o[ring] && axi_enc_rd_cmd_ready_i[ring])
            - SLOT_CNT_W'(axi_enc_rd_beat_valid_i[ring] && enc_axi_rd_beat_ready_o[ring]
                          && axi_enc_rd_beat_i[ring].last);
        out_count_q[ring] <= out_count_q[ring] + 3'(out_push[ring]) - 3'(out_pop[ring]);
      end
    end
  end

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    // read client
    a_rd_cmd_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_rd_cmd_valid_o[ring] && !axi_enc_rd_cmd_ready_i[ring]
        |=> enc_axi_rd_cmd_valid_o[ring] && $stable(
        enc_axi_rd_cmd_o[ring]
    ));

    a_rd_cmd_shape :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_rd_cmd_valid_o[ring]
        |-> enc_axi_rd_cmd_o[ring].addr[5:0] == '0
            && {1'b0, enc_axi_rd_cmd_o[ring].addr[8:6]}
               + {1'b0, enc_axi_rd_cmd_o[ring].len} <= 4'd7);

    a_rd_bursts_capped :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bursts_q[ring] <= SLOT_CNT_W'(ENC_READ_SLOTS));

    a_rd_beat_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        axi_enc_rd_beat_valid_i[ring] && enc_axi_rd_beat_ready_o[ring] |-> bursts_q[ring] != '0);

    a_rd_cmd_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_axi_rd_cmd_valid_o[ring] |-> job_active_q[ring]);

    // jobs and records
    a_job_one_at_a_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        job_active_q[ring] |-> !job_ready_o[ring]);

    a_cb_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_o[ring] && !code_rate_cb_ready_i[ring]
        |=> code_rate_cb_valid_o[ring] && $stable(
        code_rate_cb_o[ring]
    ));

    a_cb_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_o[ring] |-> job_active_q[ring] && code_rate_cb_o[ring].prio == ring[0]);

    a_cb_buffer_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_o[ring] && !code_rate_cb_o[ring].no_cb
        |-> (ring == PRIO_HI) == (code_rate_cb_o[ring].buffer == ENC_BUF_HI)
            && code_rate_cb_o[ring].buffer < ENC_BUF_W'(ENC_BUFS));

    a_cb_buffer_final :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_o[ring] && !code_rate_cb_o[ring].no_cb
        |-> buf_state_q[code_rate_cb_o[ring].buffer] == BUF_OFFERED);

    a_cb_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_o[ring] && !code_rate_cb_o[ring].no_cb
        |-> code_rate_cb_o[ring].cb_index == cb_next_q[ring]);

    a_job_end_frees_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_pop[ring] && code_rate_cb_o[ring].job_end |=> !job_active_q[ring]);

    a_early_end_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stop_valid[ring] |-> bursts_q[ring] == '0 && !enc_axi_rd_cmd_valid_o[ring]);

    a_early_end_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        code_rate_cb_valid_o[ring] && code_rate_cb_o[ring].no_cb |-> code_rate_cb_o[ring].job_end);

    // record queue and the block waiting for parity
    a_out_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_push[ring] |-> out_count_q[ring] < 3'(OUT_DEPTH));

    a_out_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(par_done[ring] && stop_valid[ring]));

    a_pend_no_overwrite :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        filled_valid[ring] |-> !pend_valid_q[ring] || par_load[ring]);

    // intake streams restart empty
    a_launch_streams_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        intake_launch[ring]
        |-> !intake_tb_valid[ring] && !intake_b_valid[ring] && !intake_cb_valid[ring]);

    a_block_start_stream_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        block_start[ring] |-> !intake_cb_valid[ring]);

    // buffers
    a_start_free_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        block_start[ring] |-> buf_state_q[next_buffer[ring]] == BUF_FREE);

    a_fill_own_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_wr_valid[ring] |-> buf_state_q[fill_wr_buffer[ring]] == BUF_FILL);
  end

  a_parity_read_own_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      par_rd_valid |-> buf_state_q[par_rd_buffer] == BUF_PARITY);

  a_parity_write_own_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      par_wr_valid |-> buf_state_q[par_wr_buffer] == BUF_PARITY);

  a_copy_read_handed_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_code_rd_valid_i |-> buf_state_q[rate_code_rd_buffer_i] == BUF_RATE);

  a_free_handed_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_code_free_valid_i |-> buf_state_q[rate_code_free_buffer_i] == BUF_RATE);

  // the high ring takes the parity stage at the next circulant
  a_parity_high_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      par_can_issue[PRIO_HI] |-> par_issue[PRIO_HI] && !par_issue[PRIO_LO]);

  a_parity_high_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      par_load[PRIO_HI] |-> ##2 par_issue[PRIO_HI]);

  a_parity_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(par_issue[PRIO_HI] && par_issue[PRIO_LO]));

  a_parity_no_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |par_can_issue |-> |par_issue);

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_wr_valid[PRIO_LO] && fill_wr_valid[PRIO_HI]
      |-> fill_wr_buffer[PRIO_LO] != fill_wr_buffer[PRIO_HI]);

  logic unused_inputs;
  assign unused_inputs = ^{job_i, axi_enc_rd_beat_i[0].data, axi_enc_rd_beat_i[1].data,
                           axi_enc_rd_beat_i[0].err, axi_enc_rd_beat_i[1].err};

endmodule

bind dlp_enc_code dlp_enc_code_chk u_enc_code_chk (
    .par_can_issue  (u_parity.can_issue),
    .par_issue      (u_parity.issue),
    .intake_launch  ({g_intake[1].u_intake.launch, g_intake[0].u_intake.launch}),
    .intake_tb_valid({g_intake[1].u_intake.tb_valid, g_intake[0].u_intake.tb_valid}),
    .intake_b_valid ({g_intake[1].u_intake.b_valid, g_intake[0].u_intake.b_valid}),
    .intake_cb_valid({g_intake[1].u_intake.cb_valid, g_intake[0].u_intake.cb_valid}),
    .*
);
