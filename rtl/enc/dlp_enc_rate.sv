module dlp_enc_rate
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // encoded code blocks, in order per ring
    input  logic        [1:0] code_rate_cb_valid_i,
    output logic        [1:0] code_rate_cb_ready_o,
    input  dlp_enc_cb_t [1:0] code_rate_cb_i,

    // codeword buffer
    output logic                 rate_code_rd_valid_o,
    output logic [ENC_BUF_W-1:0] rate_code_rd_buffer_o,
    output logic [    COL_W-1:0] rate_code_rd_col_o,
    input  logic [    LANES-1:0] code_rate_rd_data_i,
    output logic                 rate_code_free_valid_o,
    output logic [ENC_BUF_W-1:0] rate_code_free_buffer_o,

    // job end
    output logic          [1:0] enc_jobq_done_valid_o,
    input  logic          [1:0] jobq_enc_done_ready_i,
    output dlp_enc_done_t [1:0] enc_jobq_done_o,
    output logic          [1:0] rate_write_error_o,

    // AXI write clients
    output logic         [1:0] enc_axi_wr_cmd_valid_o,
    input  logic         [1:0] axi_enc_wr_cmd_ready_i,
    output dlp_wr_cmd_t  [1:0] enc_axi_wr_cmd_o,
    output logic         [1:0] enc_axi_wr_beat_valid_o,
    input  logic         [1:0] axi_enc_wr_beat_ready_i,
    output dlp_wr_beat_t [1:0] enc_axi_wr_beat_o,
    input  logic         [1:0] axi_enc_wr_resp_valid_i,
    input  logic         [1:0] axi_enc_wr_resp_err_i
);

  localparam int unsigned COUNT_W = $clog2(BEAT_DEPTH + 2);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILL,
    SLOT_READY
  } slot_state_e;

  // two circular buffers for the normal ring, used in turn, and one for the high ring
  slot_state_e [CB_SLOTS-1:0] slot_state_q;
  logic [CB_SLOTS-1:0] slot_copied_q;
  logic [CB_SLOTS-1:0] slot_set_q;
  logic fill_lo_b_q;
  logic [1:0][CB_SLOT_W-1:0] fill_slot;
  logic [CB_SLOTS-1:0] copy_done;
  logic [CB_SLOTS-1:0] setup_done;
  logic [CB_SLOTS-1:0] slot_ready;
  logic [CB_SLOTS-1:0] slot_done;

  assign fill_slot[PRIO_LO] = fill_lo_b_q ? CB_SLOT_W'(1) : CB_SLOT_W'(0);
  assign fill_slot[PRIO_HI] = CB_SLOT_HI;

  // per-ring job state
  logic [1:0] job_open_q;
  logic [1:0] end_pending_q;
  logic [1:0] flush_sent_q;
  logic [1:0] read_error_q;
  logic [1:0][RING_IDX_W-1:0] job_slot_q;
  logic [1:0] copy_busy;
  logic [1:0] setup_busy;
  logic [1:0] cb_take;
  logic [1:0] start;
  logic [1:0] job_start;
  logic [1:0] ring_idle;
  logic [1:0] flush;
  logic [1:0] wr_done;
  logic [1:0] write_error;
  logic [1:0] done_fire;

  for (genvar ring = 0; ring < 2; ring++) begin : g_intake
    logic slot_free;

    assign slot_free = slot_state_q[fill_slot[ring]] == SLOT_FREE;
    assign code_rate_cb_ready_o[ring] = !end_pending_q[ring]
        && (code_rate_cb_i[ring].no_cb || (slot_free && !copy_busy[ring] && !setup_busy[ring]));
    assign cb_take[ring] = code_rate_cb_valid_i[ring] && code_rate_cb_ready_o[ring];
    assign start[ring] = cb_take[ring] && !code_rate_cb_i[ring].no_cb;
    assign job_start[ring] = cb_take[ring] && !job_open_q[ring];

    if (ring == PRIO_LO) begin : g_lo_ring
      assign ring_idle[ring] = (slot_state_q[0] == SLOT_FREE) && (slot_state_q[1] == SLOT_FREE)
          && !copy_busy[ring];
    end else begin : g_hi_ring
      assign ring_idle[ring] = (slot_state_q[CB_SLOT_HI] == SLOT_FREE) && !copy_busy[ring];
    end

    assign flush[ring] = end_pending_q[ring] && !flush_sent_q[ring] && ring_idle[ring];
    assign enc_jobq_done_valid_o[ring] = flush_sent_q[ring] && wr_done[ring];
    assign done_fire[ring] = enc_jobq_done_valid_o[ring] && jobq_enc_done_ready_i[ring];

    always_comb begin
      enc_jobq_done_o[ring] = '0;
      enc_jobq_done_o[ring].prio = 1'(ring);
      enc_jobq_done_o[ring].slot = job_slot_q[ring];
      enc_jobq_done_o[ring].read_error = read_error_q[ring];
      enc_jobq_done_o[ring].write_error = write_error[ring];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_open_q[ring] <= 1'b0;
        end_pending_q[ring] <= 1'b0;
        flush_sent_q[ring] <= 1'b0;
        read_error_q[ring] <= 1'b0;
        job_slot_q[ring] <= '0;
      end else begin
        if (done_fire[ring]) begin
          job_open_q[ring] <= 1'b0;
          end_pending_q[ring] <= 1'b0;
          flush_sent_q[ring] <= 1'b0;
          read_error_q[ring] <= 1'b0;
        end else begin
          if (cb_take[ring]) begin
            job_open_q[ring] <= 1'b1;
            if (code_rate_cb_i[ring].job_end) begin
              end_pending_q[ring] <= 1'b1;
            end
            if (code_rate_cb_i[ring].read_error) begin
              read_error_q[ring] <= 1'b1;
            end
          end
          if (job_start[ring]) begin
            job_slot_q[ring] <= code_rate_cb_i[ring].slot;
          end
          if (flush[ring]) begin
            flush_sent_q[ring] <= 1'b1;
          end
        end
      end
    end
  end

  // slot bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= {CB_SLOTS{SLOT_FREE}};
      slot_copied_q <= '0;
      slot_set_q <= '0;
      fill_lo_b_q <= 1'b0;
    end else begin
      if (start[PRIO_LO]) begin
        fill_lo_b_q <= !fill_lo_b_q;
      end
      for (int slot = 0; slot < CB_SLOTS; slot++) begin
        logic taken;
        taken = (start[PRIO_LO] && fill_slot[PRIO_LO] == CB_SLOT_W'(slot))
            || (start[PRIO_HI] && slot == int'(CB_SLOT_HI));
        unique case (slot_state_q[slot])
          SLOT_FREE: begin
            if (taken) begin
              slot_state_q[slot] <= SLOT_FILL;
              slot_copied_q[slot] <= 1'b0;
              slot_set_q[slot] <= 1'b0;
            end
          end
          SLOT_FILL: begin
            if (copy_done[slot]) begin
              slot_copied_q[slot] <= 1'b1;
            end
            if (setup_done[slot]) begin
              slot_set_q[slot] <= 1'b1;
            end
            if ((slot_copied_q[slot] || copy_done[slot]) && (slot_set_q[slot] || setup_done[slot]))
            begin
              slot_state_q[slot] <= SLOT_READY;
            end
          end
          SLOT_READY: begin
            if (slot_done[slot]) begin
              slot_state_q[slot] <= SLOT_FREE;
            end
          end
          default: begin
            slot_state_q[slot] <= SLOT_FREE;
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < CB_SLOTS; slot++) begin
      slot_ready[slot] = slot_state_q[slot] == SLOT_READY;
    end
  end

  // copy into the circular buffers
  logic copy_done_valid;
  logic [CB_SLOT_W-1:0] copy_done_slot;
  logic [CB_SLOT_W-1:0] cb_wr_slot;
  logic [CB_BANKS-1:0] cb_wr_en;
  logic [CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] cb_wr_addr;
  logic [CB_BANKS-1:0][CB_ROW_BITS-1:0] cb_wr_data;

  dlp_enc_copy u_copy (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .start_valid_i          (start),
      .start_cb_i             (code_rate_cb_i),
      .start_slot_i           (fill_slot),
      .busy_o                 (copy_busy),
      .done_valid_o           (copy_done_valid),
      .done_slot_o            (copy_done_slot),
      .rate_code_rd_valid_o   (rate_code_rd_valid_o),
      .rate_code_rd_buffer_o  (rate_code_rd_buffer_o),
      .rate_code_rd_col_o     (rate_code_rd_col_o),
      .code_rate_rd_data_i    (code_rate_rd_data_i),
      .rate_code_free_valid_o (rate_code_free_valid_o),
      .rate_code_free_buffer_o(rate_code_free_buffer_o),
      .cb_wr_slot_o           (cb_wr_slot),
      .cb_wr_en_o             (cb_wr_en),
      .cb_wr_addr_o           (cb_wr_addr),
      .cb_wr_data_o           (cb_wr_data)
  );

  always_comb begin
    copy_done = '0;
    copy_done[copy_done_slot] = copy_done_valid;
  end

  // span reads with rate matching
  logic [1:0][CT_BUFS-1:0] buf_busy;
  logic [1:0] claim_valid;
  dlp_enc_group_t [1:0] claim;
  logic [1:0] span_valid;
  dlp_enc_span_t span;

  dlp_enc_rm u_rm (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .setup_start_i(start),
      .setup_cb_i   (code_rate_cb_i),
      .setup_slot_i (fill_slot),
      .setup_busy_o (setup_busy),
      .setup_done_o (setup_done),
      .slot_ready_i (slot_ready),
      .slot_done_o  (slot_done),
      .cb_wr_slot_i (cb_wr_slot),
      .cb_wr_en_i   (cb_wr_en),
      .cb_wr_addr_i (cb_wr_addr),
      .cb_wr_data_i (cb_wr_data),
      .buf_busy_i   (buf_busy),
      .claim_valid_o(claim_valid),
      .claim_o      (claim),
      .span_valid_o (span_valid),
      .span_o       (span)
  );

  // interleaving and output writes, one writer per ring
  logic [1:0][COUNT_W-1:0] wr_reserved;
  logic [1:0][COUNT_W-1:0] wr_beat_count;
  logic [1:0][COUNT_W-1:0] wr_cmd_count;

  for (genvar ring = 0; ring < 2; ring++) begin : g_wr
    dlp_enc_wr #(
        .BEAT_DEPTH(BEAT_DEPTH)
    ) u_wr (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .job_start_i    (job_start[ring]),
        .job_dst_i      (code_rate_cb_i[ring].dst_addr),
        .flush_i        (flush[ring]),
        .done_o         (wr_done[ring]),
        .done_ack_i     (done_fire[ring]),
        .write_error_o  (write_error[ring]),
        .buf_busy_o     (buf_busy[ring]),
        .claim_valid_i  (claim_valid[ring]),
        .claim_i        (claim[ring]),
        .span_valid_i   (span_valid[ring]),
        .span_i         (span),
        .wr_cmd_valid_o (enc_axi_wr_cmd_valid_o[ring]),
        .wr_cmd_ready_i (axi_enc_wr_cmd_ready_i[ring]),
        .wr_cmd_o       (enc_axi_wr_cmd_o[ring]),
        .wr_beat_valid_o(enc_axi_wr_beat_valid_o[ring]),
        .wr_beat_ready_i(axi_enc_wr_beat_ready_i[ring]),
        .wr_beat_o      (enc_axi_wr_beat_o[ring]),
        .wr_resp_valid_i(axi_enc_wr_resp_valid_i[ring]),
        .wr_resp_err_i  (axi_enc_wr_resp_err_i[ring]),
        .reserved_o     (wr_reserved[ring]),
        .beat_count_o   (wr_beat_count[ring]),
        .cmd_count_o    (wr_cmd_count[ring])
    );
  end

  assign rate_write_error_o = write_error;

endmodule
