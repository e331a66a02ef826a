module dlp_enc_fv
  import dlp_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic         [1:0] job_valid_i,
    input dlp_enc_job_t [1:0] job_i,
    input logic         [1:0] abort_i,
    input logic         [1:0] rd_cmd_ready_i,
    input logic         [1:0] rd_beat_valid_i,
    input dlp_rd_beat_t [1:0] rd_beat_i,
    input logic         [1:0] wr_cmd_ready_i,
    input logic         [1:0] wr_beat_ready_i,
    input logic         [1:0] wr_resp_valid_i,
    input logic         [1:0] wr_resp_err_i
);

  // reset in the first cycle only
  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  assign rst_ni = !reset_q;

  // device under test, with the done ready of dlp_jobq. dlp_enc.sby cuts the intake's read,
  // beat, CRC, segment and column stages, the codeword buffer, rate matching and the stream
  // writers, so their outputs are free and only add behaviour.
  logic [1:0] job_ready;
  logic [1:0] done_valid;

  dlp_enc u_enc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .jobq_enc_job_valid_i   (job_valid_i),
      .enc_jobq_job_ready_o   (job_ready),
      .jobq_enc_job_i         (job_i),
      .jobq_enc_abort_i       (abort_i),
      .enc_jobq_done_valid_o  (done_valid),
      .jobq_enc_done_ready_i  (2'b11),
      .enc_jobq_done_o        (),
      .enc_axi_rd_cmd_valid_o (),
      .axi_enc_rd_cmd_ready_i (rd_cmd_ready_i),
      .enc_axi_rd_cmd_o       (),
      .axi_enc_rd_beat_valid_i(rd_beat_valid_i),
      .enc_axi_rd_beat_ready_o(),
      .axi_enc_rd_beat_i      (rd_beat_i),
      .enc_axi_wr_cmd_valid_o (),
      .axi_enc_wr_cmd_ready_i (wr_cmd_ready_i),
      .enc_axi_wr_cmd_o       (),
      .enc_axi_wr_beat_valid_o(),
      .axi_enc_wr_beat_ready_i(wr_beat_ready_i),
      .enc_axi_wr_beat_o      (),
      .axi_enc_wr_resp_valid_i(wr_resp_valid_i),
      .axi_enc_wr_resp_err_i  (wr_resp_err_i)
  );

  // a ring's job from its handshake to its done, as enc_in_q of the job queue harness
  logic [1:0] enc_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_in_q <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (job_valid_i[ring] && job_ready[ring]) begin
          enc_in_q[ring] <= 1'b1;
        end else if (done_valid[ring]) begin
          enc_in_q[ring] <= 1'b0;
        end
      end
    end
  end

  // A ring offers an encode only while none of its own is in the encoder. The job queue
  // proofs show this as a_inv_disp_offer for the normal ring, assuming the done rule that
  // a_done_held proves here, and RING_HI changes no logic of the offer. Each side constrains
  // only inputs of the current cycle against registered state, so together the two proofs
  // hold in every cycle.
  m_offer_idle :
  assume property (@(posedge clk_i) (job_valid_i & enc_in_q) == '0);

  a_offer_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (job_valid_i & ~job_ready) == '0);
  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_valid & ~enc_in_q) == '0);

`ifdef FV_ENC_INV

  // induction invariants, with one job_end record per job, always the newest one handed
  // over, and a codeword buffer of its own for every code block in flight
  localparam logic [2:0] IN_IDLE = 3'd0;
  localparam logic [2:0] IN_RUN = 3'd4;
  localparam logic [1:0] PH_COLS = 2'd1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned FREE_DELAY = 4;

  logic [1:0] job_active;
  logic [1:0] job_start;
  logic [1:0][2:0] intake_state;
  logic [1:0][ENC_BUF_W-1:0] intake_buffer;
  logic [1:0] pend_valid;
  dlp_enc_intake_pkg::dlp_enc_blk_t [1:0] pend;
  logic [1:0] par_active;
  dlp_enc_intake_pkg::dlp_enc_blk_t [1:0] par_blk;
  logic [1:0][2:0] out_count;
  dlp_enc_intake_pkg::dlp_enc_blk_t [1:0][OUT_DEPTH-1:0] out_entry;
  logic [1:0][OUT_DEPTH-1:0] out_held;
  logic [1:0] end_pending;
  logic [1:0] flush_sent;
  logic [1:0][1:0] copy_phase;
  logic [1:0][ENC_BUF_W-1:0] copy_buffer;
  logic [FREE_DELAY-1:0] free_valid;
  logic [FREE_DELAY-1:0][ENC_BUF_W-1:0] free_buffer;
  logic [ENC_BUFS-1:0] buf_busy;

  always_comb begin
    job_active = u_enc.u_code.job_active_q;
    job_start = u_enc.u_code.job_start_q;
    intake_state[0] = u_enc.u_code.g_intake[0].u_intake.state_q;
    intake_state[1] = u_enc.u_code.g_intake[1].u_intake.state_q;
    intake_buffer[0] = u_enc.u_code.g_intake[0].u_intake.buffer_q;
    intake_buffer[1] = u_enc.u_code.g_intake[1].u_intake.buffer_q;
    pend_valid = u_enc.u_code.pend_valid_q;
    pend = u_enc.u_code.pend_q;
    par_active = u_enc.u_code.u_parity.active_q;
    par_blk = u_enc.u_code.u_parity.blk_q;
    end_pending = u_enc.u_rate.end_pending_q;
    flush_sent = u_enc.u_rate.flush_sent_q;
    copy_phase = u_enc.u_rate.u_copy.phase_q;
    copy_buffer = u_enc.u_rate.u_copy.buffer_q;
    free_valid = u_enc.u_rate.u_copy.free_valid_q;
    free_buffer = u_enc.u_rate.u_copy.free_buffer_q;
    buf_busy = u_enc.u_code.buf_busy_q;
    for (int ring = 0; ring < 2; ring++) begin
      out_count[ring] = u_enc.u_code.out_wr_q[ring] - u_enc.u_code.out_rd_q[ring];
      for (int age = 0; age < OUT_DEPTH; age++) begin
        out_entry[ring][age] =
            u_enc.u_code.out_q[ring][2'(u_enc.u_code.out_rd_q[ring] + 3'(age))];
        out_held[ring][age]  = 3'(age) < out_count[ring];
      end
    end
  end

  // holders of each codeword buffer
  logic [ENC_BUFS-1:0][3:0] holders;

  always_comb begin
    for (int buffer = 0; buffer < ENC_BUFS; buffer++) begin
      holders[buffer] = '0;
      for (int ring = 0; ring < 2; ring++) begin
        holders[buffer] += 4'(intake_state[ring] == IN_RUN && intake_buffer[ring] == 2'(buffer));
        holders[buffer] += 4'(pend_valid[ring] && pend[ring].buffer == 2'(buffer));
        holders[buffer] += 4'(par_active[ring] && !par_blk[ring].no_cb
            && par_blk[ring].buffer == 2'(buffer));
        for (int age = 0; age < OUT_DEPTH; age++) begin
          holders[buffer] += 4'(out_held[ring][age] && !out_entry[ring][age].no_cb
              && out_entry[ring][age].buffer == 2'(buffer));
        end
        holders[buffer] += 4'(copy_phase[ring] == PH_COLS && copy_buffer[ring] == 2'(buffer));
      end
      for (int stage = 0; stage < FREE_DELAY; stage++) begin
        holders[buffer] += 4'(free_valid[stage] && free_buffer[stage] == 2'(buffer));
      end
    end
  end

  function automatic logic ring_buffer(input int ring, input logic [ENC_BUF_W-1:0] buffer);
    return (ring == PRIO_HI) ? buffer == ENC_BUF_HI : buffer < ENC_BUF_HI;
  endfunction

  for (genvar buffer = 0; buffer < ENC_BUFS; buffer++) begin : g_inv_buffer
    a_inv_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        holders[buffer] == 4'(buf_busy[buffer]));
  end

  for (genvar stage = 0; stage < FREE_DELAY; stage++) begin : g_inv_free
    a_inv_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !free_valid[stage] || free_buffer[stage] < ENC_BUF_W'(ENC_BUFS));
  end

  for (genvar ring = 0; ring < 2; ring++) begin : g_inv
    logic [OUT_DEPTH-1:0] own_buffer_out;
    logic [OUT_DEPTH-1:0] end_older;
    logic end_pend;
    logic end_par;
    logic end_out;
    logic pipe_empty;

    always_comb begin
      end_pend = pend_valid[ring] && pend[ring].job_end;
      end_par  = par_active[ring] && par_blk[ring].job_end;
      end_out  = 1'b0;
      for (int age = 0; age < OUT_DEPTH; age++) begin
        // an entry without a code block is the early end of its job
        own_buffer_out[age] = out_entry[ring][age].no_cb ? out_entry[ring][age].job_end
            : ring_buffer(ring, out_entry[ring][age].buffer);
        end_older[age] = out_held[ring][age] && out_entry[ring][age].job_end
            && 3'(age) + 3'd1 != out_count[ring];
        end_out = end_out || (out_held[ring][age] && out_entry[ring][age].job_end);
      end
      pipe_empty = intake_state[ring] == IN_IDLE && !pend_valid[ring] && !par_active[ring]
          && out_count[ring] == '0;
    end

    a_inv_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_enc.job_busy_q[ring] == enc_in_q[ring]
        && (!job_active[ring] || enc_in_q[ring])
        && (!end_pending[ring] || (enc_in_q[ring] && !job_active[ring]))
        && (!flush_sent[ring] || end_pending[ring])
        && (job_active[ring] || (pipe_empty && !job_start[ring]))
        && (!job_start[ring] || (pipe_empty && !end_pending[ring])));
    a_inv_stages :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        intake_state[ring] <= 3'd5
        && (intake_state[ring] != IN_RUN || ring_buffer(ring, intake_buffer[ring]))
        && (!pend_valid[ring] || (!pend[ring].no_cb && ring_buffer(ring, pend[ring].buffer)))
        && (!par_active[ring] || (!par_blk[ring].no_cb
        && ring_buffer(ring, par_blk[ring].buffer)))
        && (copy_phase[ring] != PH_COLS || ring_buffer(ring, copy_buffer[ring]))
        && out_count[ring] <= ((ring == PRIO_HI) ? 3'd2 : 3'd3)
        && (out_held[ring] & ~own_buffer_out) == '0);
    a_inv_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        end_older == '0
        && (intake_state[ring] == IN_IDLE || (!end_pend && !end_par && !end_out))
        && (!end_pend || (!end_par && !end_out))
        && (!end_par || (!pend_valid[ring] && !end_out))
        && (!end_out || (!pend_valid[ring] && !par_active[ring])));
  end

`endif

`ifdef FV_ENC_COVER

  // a second job of each ring taken after the done of its first
  logic [1:0] done_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_seen_q <= '0;
    end else begin
      done_seen_q <= done_seen_q | done_valid;
    end
  end

  c_second_lo :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_seen_q[PRIO_LO] && job_valid_i[PRIO_LO] && job_ready[PRIO_LO]);
  c_second_hi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_seen_q[PRIO_HI] && job_valid_i[PRIO_HI] && job_ready[PRIO_HI]);

`endif

endmodule
