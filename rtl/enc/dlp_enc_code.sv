module dlp_enc_code
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [          1:0] job_valid_i,
    output logic         [          1:0] job_ready_o,
    input  dlp_enc_job_t [          1:0] job_i,
    input  logic         [          1:0] abort_i,
    output logic         [          1:0] enc_axi_rd_cmd_valid_o,
    input  logic         [          1:0] axi_enc_rd_cmd_ready_i,
    output dlp_rd_cmd_t  [          1:0] enc_axi_rd_cmd_o,
    input  logic         [          1:0] axi_enc_rd_beat_valid_i,
    output logic         [          1:0] enc_axi_rd_beat_ready_o,
    input  dlp_rd_beat_t [          1:0] axi_enc_rd_beat_i,
    // encoded code blocks, in order per ring
    output logic         [          1:0] code_rate_cb_valid_o,
    input  logic         [          1:0] code_rate_cb_ready_i,
    output dlp_enc_cb_t  [          1:0] code_rate_cb_o,
    // codeword buffer read by the copy stage: data CW_RD_LATENCY = 2 cycles after the request
    input  logic                         rate_code_rd_valid_i,
    input  logic         [ENC_BUF_W-1:0] rate_code_rd_buffer_i,
    input  logic         [    COL_W-1:0] rate_code_rd_col_i,
    output logic         [    LANES-1:0] code_rate_rd_data_o,
    // buffer released by the copy stage, one pulse per handed-over code block
    input  logic                         rate_code_free_valid_i,
    input  logic         [ENC_BUF_W-1:0] rate_code_free_buffer_i
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH) + 1;

  // jobs, one per ring until its last record has been taken
  logic [RINGS-1:0] job_active_q;
  logic [RINGS-1:0] job_start_q;
  dlp_enc_job_t [RINGS-1:0] job_q;
  logic [RINGS-1:0] job_accept;
  logic [RINGS-1:0] out_pop;
  logic [RINGS-1:0] out_pop_end;

  assign job_ready_o = ~job_active_q;
  assign job_accept  = job_valid_i & job_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_active_q <= '0;
      job_start_q  <= '0;
    end else begin
      job_start_q <= job_accept;
      for (int ring = 0; ring < RINGS; ring++) begin
        if (job_accept[ring]) begin
          job_active_q[ring] <= 1'b1;
        end else if (out_pop_end[ring]) begin
          job_active_q[ring] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      if (job_accept[ring]) begin
        job_q[ring] <= job_i[ring];
      end
    end
  end

  // codeword buffers: 0 and 1 in turn for the normal ring, 2 for the high ring
  logic [ENC_BUFS-1:0] buf_busy_q;
  logic lo_next_q;
  logic [RINGS-1:0][ENC_BUF_W-1:0] next_buffer;
  logic [RINGS-1:0] next_free;
  logic [RINGS-1:0] block_start;

  assign next_buffer[PRIO_LO] = {1'b0, lo_next_q};
  assign next_buffer[PRIO_HI] = ENC_BUF_HI;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      next_free[ring] = !buf_busy_q[next_buffer[ring]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_busy_q <= '0;
      lo_next_q  <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < ENC_BUFS; buffer++) begin
        if (rate_code_free_valid_i && rate_code_free_buffer_i == ENC_BUF_W'(buffer)) begin
          buf_busy_q[buffer] <= 1'b0;
        end
      end
      for (int ring = 0; ring < RINGS; ring++) begin
        if (block_start[ring]) begin
          buf_busy_q[next_buffer[ring]] <= 1'b1;
        end
      end
      if (block_start[PRIO_LO]) begin
        lo_next_q <= !lo_next_q;
      end
    end
  end

  // intake, one per ring
  logic [RINGS-1:0] fill_wr_valid;
  logic [RINGS-1:0][ENC_BUF_W-1:0] fill_wr_buffer;
  logic [RINGS-1:0][COL_W-1:0] fill_wr_col;
  logic [RINGS-1:0][LANES-1:0] fill_wr_data;
  logic [RINGS-1:0] filled_valid;
  dlp_enc_blk_t [RINGS-1:0] filled_blk;
  logic [RINGS-1:0] stop_valid;
  dlp_enc_blk_t [RINGS-1:0] stop_blk;
  logic [RINGS-1:0] ring_quiet;

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_intake
    dlp_enc_intake u_intake (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (job_start_q[ring]),
        .job_i          (job_q[ring]),
        .abort_i        (abort_i[ring]),
        .rd_cmd_valid_o (enc_axi_rd_cmd_valid_o[ring]),
        .rd_cmd_ready_i (axi_enc_rd_cmd_ready_i[ring]),
        .rd_cmd_o       (enc_axi_rd_cmd_o[ring]),
        .rd_beat_valid_i(axi_enc_rd_beat_valid_i[ring]),
        .rd_beat_ready_o(enc_axi_rd_beat_ready_o[ring]),
        .rd_beat_i      (axi_enc_rd_beat_i[ring]),
        .buffer_i       (next_buffer[ring]),
        .buffer_free_i  (next_free[ring]),
        .block_start_o  (block_start[ring]),
        .wr_valid_o     (fill_wr_valid[ring]),
        .wr_buffer_o    (fill_wr_buffer[ring]),
        .wr_col_o       (fill_wr_col[ring]),
        .wr_data_o      (fill_wr_data[ring]),
        .done_valid_o   (filled_valid[ring]),
        .done_blk_o     (filled_blk[ring]),
        .ring_quiet_i   (ring_quiet[ring]),
        .end_valid_o    (stop_valid[ring]),
        .end_blk_o      (stop_blk[ring])
    );
  end

  // filled code blocks waiting for the parity context of their ring
  logic [RINGS-1:0] pend_valid_q;
  dlp_enc_blk_t [RINGS-1:0] pend_q;
  logic [RINGS-1:0] par_load_ready;
  logic [RINGS-1:0] par_load;
  logic [RINGS-1:0] par_done;
  dlp_enc_blk_t [RINGS-1:0] par_done_blk;
  logic [RINGS-1:0] par_bg;
  logic [RINGS-1:0][Z_W-1:0] par_z;
  logic [RINGS-1:0][ILS_W-1:0] par_ils;

  assign par_load = pend_valid_q & par_load_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (filled_valid[ring]) begin
          pend_valid_q[ring] <= 1'b1;
        end else if (par_load[ring]) begin
          pend_valid_q[ring] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      if (filled_valid[ring]) begin
        pend_q[ring] <= filled_blk[ring];
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      par_bg[ring] = job_q[ring].bg;
      par_z[ring] = job_q[ring].z;
      par_ils[ring] = job_q[ring].ils;
      ring_quiet[ring] = !pend_valid_q[ring] && par_load_ready[ring];
    end
  end

  // parity
  logic par_rd_valid;
  logic [ENC_BUF_W-1:0] par_rd_buffer;
  logic [COL_W-1:0] par_rd_col;
  logic [LANES-1:0] par_rd_data;
  logic par_wr_valid;
  logic [ENC_BUF_W-1:0] par_wr_buffer;
  logic [COL_W-1:0] par_wr_col;
  logic [LANES-1:0] par_wr_data;

  dlp_enc_parity u_parity (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_valid_i(pend_valid_q),
      .load_ready_o(par_load_ready),
      .load_blk_i  (pend_q),
      .load_bg_i   (par_bg),
      .load_z_i    (par_z),
      .load_ils_i  (par_ils),
      .done_valid_o(par_done),
      .done_blk_o  (par_done_blk),
      .rd_valid_o  (par_rd_valid),
      .rd_buffer_o (par_rd_buffer),
      .rd_col_o    (par_rd_col),
      .rd_data_i   (par_rd_data),
      .wr_valid_o  (par_wr_valid),
      .wr_buffer_o (par_wr_buffer),
      .wr_col_o    (par_wr_col),
      .wr_data_o   (par_wr_data)
  );

  dlp_enc_cwbuf u_cwbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fill_wr_valid_i (fill_wr_valid),
      .fill_wr_buffer_i(fill_wr_buffer),
      .fill_wr_col_i   (fill_wr_col),
      .fill_wr_data_i  (fill_wr_data),
      .par_wr_valid_i  (par_wr_valid),
      .par_wr_buffer_i (par_wr_buffer),
      .par_wr_col_i    (par_wr_col),
      .par_wr_data_i   (par_wr_data),
      .par_rd_valid_i  (par_rd_valid),
      .par_rd_buffer_i (par_rd_buffer),
      .par_rd_col_i    (par_rd_col),
      .par_rd_data_o   (par_rd_data),
      .copy_rd_valid_i (rate_code_rd_valid_i),
      .copy_rd_buffer_i(rate_code_rd_buffer_i),
      .copy_rd_col_i   (rate_code_rd_col_i),
      .copy_rd_data_o  (code_rate_rd_data_o)
  );

  // handed-over records in ring order: code blocks from parity, the early end from intake
  dlp_enc_blk_t [RINGS-1:0][OUT_DEPTH-1:0] out_q;
  logic [RINGS-1:0][OUT_PTR_W-1:0] out_wr_q;
  logic [RINGS-1:0][OUT_PTR_W-1:0] out_rd_q;
  logic [RINGS-1:0] out_push;
  dlp_enc_blk_t [RINGS-1:0] out_push_blk;
  logic [RINGS-1:0] out_empty;
  dlp_enc_blk_t [RINGS-1:0] out_head;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      out_push[ring] = par_done[ring] || stop_valid[ring];
      out_push_blk[ring] = par_done[ring] ? par_done_blk[ring] : stop_blk[ring];
      out_empty[ring] = out_wr_q[ring] == out_rd_q[ring];
      out_head[ring] = out_q[ring][out_rd_q[ring][OUT_PTR_W-2:0]];
      out_pop[ring] = code_rate_cb_valid_o[ring] && code_rate_cb_ready_i[ring];
      out_pop_end[ring] = out_pop[ring] && out_head[ring].job_end;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wr_q <= '0;
      out_rd_q <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (out_push[ring]) begin
          out_wr_q[ring] <= out_wr_q[ring] + 1'b1;
        end
        if (out_pop[ring]) begin
          out_rd_q[ring] <= out_rd_q[ring] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      if (out_push[ring]) begin
        out_q[ring][out_wr_q[ring][OUT_PTR_W-2:0]] <= out_push_blk[ring];
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      code_rate_cb_valid_o[ring] = !out_empty[ring];
      code_rate_cb_o[ring].prio = ring[0];
      code_rate_cb_o[ring].slot = job_q[ring].slot;
      code_rate_cb_o[ring].no_cb = out_head[ring].no_cb;
      code_rate_cb_o[ring].job_end = out_head[ring].job_end;
      code_rate_cb_o[ring].read_error = out_head[ring].read_error;
      code_rate_cb_o[ring].buffer = out_head[ring].buffer;
      code_rate_cb_o[ring].cb_index = out_head[ring].cb_index;
      code_rate_cb_o[ring].bg = job_q[ring].bg;
      code_rate_cb_o[ring].z = job_q[ring].z;
      code_rate_cb_o[ring].qm = job_q[ring].qm;
      code_rate_cb_o[ring].kp = job_q[ring].kp;
      code_rate_cb_o[ring].fillers = job_q[ring].fillers;
      code_rate_cb_o[ring].ncb = job_q[ring].ncb;
      code_rate_cb_o[ring].k0 = job_q[ring].k0;
      code_rate_cb_o[ring].e = out_head[ring].e;
      code_rate_cb_o[ring].dst_addr = job_q[ring].dst_addr;
      code_rate_cb_o[ring].out_bit = out_head[ring].out_bit;
    end
  end

endmodule
