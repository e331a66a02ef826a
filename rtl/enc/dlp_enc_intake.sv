module dlp_enc_intake
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // job, held by the caller until the job's last record
    input logic         start_i,
    input dlp_enc_job_t job_i,
    input logic         abort_i,

    // read client
    output logic         rd_cmd_valid_o,
    input  logic         rd_cmd_ready_i,
    output dlp_rd_cmd_t  rd_cmd_o,
    input  logic         rd_beat_valid_i,
    output logic         rd_beat_ready_o,
    input  dlp_rd_beat_t rd_beat_i,

    // codeword buffer of the next code block
    input  logic [ENC_BUF_W-1:0] buffer_i,
    input  logic                 buffer_free_i,
    output logic                 block_start_o,
    output logic                 wr_valid_o,
    output logic [ENC_BUF_W-1:0] wr_buffer_o,
    output logic [    COL_W-1:0] wr_col_o,
    output logic [    LANES-1:0] wr_data_o,

    // records: a code block filled, or the early end of the job
    output logic         done_valid_o,
    output dlp_enc_blk_t done_blk_o,
    input  logic         ring_quiet_i,
    output logic         end_valid_o,
    output dlp_enc_blk_t end_blk_o
);

  localparam int unsigned CB_CRC_W = 24;

  typedef enum logic [2:0] {
    IN_IDLE,
    IN_SETUP,
    IN_LAUNCH,
    IN_WAIT,
    IN_RUN,
    IN_STOP
  } intake_state_e;

  intake_state_e state_q;

  // job quantities
  logic [TB_BYTE_W-1:0] tb_bytes;
  logic [A_W+1:0] stream_bits;
  logic [KP_W-1:0] block_data_bits;
  logic [KP_W-1:0] sys_bits;
  logic [KP_W-1:0] z_bits;

  assign tb_bytes = TB_BYTE_W'(job_i.tbs >> 3);
  assign stream_bits = (job_i.c > CB_W'(1)) ? (A_W + 2)'(job_i.tbs) + (A_W + 2)'(CB_CRC_W)
                                             : (A_W + 2)'(job_i.kp);
  assign block_data_bits = (job_i.c > CB_W'(1)) ? job_i.kp - KP_W'(CB_CRC_W) : job_i.kp;
  assign z_bits = KP_W'(job_i.z);
  assign sys_bits = job_i.bg ? (z_bits << 3) + (z_bits << 1)
                             : (z_bits << 4) + (z_bits << 2) + (z_bits << 1);

  logic [TB_BYTE_W-1:0] span_bytes_q;
  logic [TB_CHUNK_W-1:0] tb_chunks_q;
  logic [CHUNK_BYTE_W-1:0] tb_last_bytes_q;
  logic [TB_CHUNK_W-1:0] stream_chunks_q;
  logic crc24a_q;
  logic [CB_BYTE_W-1:0] block_bytes_q;
  logic [CB_CHUNK_W-1:0] block_chunks_q;
  logic [COL_WORD_W-1:0] col_words_q;
  logic [CHUNK_POS_W:0] col_last_bits_q;

  always_ff @(posedge clk_i) begin
    if (state_q == IN_SETUP) begin
      span_bytes_q <= TB_BYTE_W'(job_i.src_addr[BEAT_POS_W-1:0]) + tb_bytes
          + TB_BYTE_W'(BEAT_BYTES - 1);
      tb_chunks_q <= TB_CHUNK_W'((tb_bytes + TB_BYTE_W'(CHUNK_BYTES - 1)) >> PAD_W);
      tb_last_bytes_q <= (tb_bytes[PAD_W-1:0] == '0) ? CHUNK_BYTE_W'(CHUNK_BYTES)
                                                      : CHUNK_BYTE_W'(tb_bytes[PAD_W-1:0]);
      stream_chunks_q <= TB_CHUNK_W'((stream_bits + (A_W + 2)'(CHUNK_W - 1)) >> CHUNK_POS_W);
      crc24a_q <= job_i.tbs > A_W'(CRC16_TBS_MAX);
      block_bytes_q <= CB_BYTE_W'(block_data_bits >> 3);
      block_chunks_q <= CB_CHUNK_W'((sys_bits + KP_W'(CHUNK_W - 1)) >> CHUNK_POS_W);
      col_words_q <= COL_WORD_W'((job_i.z + Z_W'(CHUNK_W - 1)) >> CHUNK_POS_W);
      col_last_bits_q <= {job_i.z[CHUNK_POS_W-1:0] == '0, job_i.z[CHUNK_POS_W-1:0]};
    end
  end

  // job progress
  logic [CB_W-1:0] cb_q;
  logic [E_W-1:0] e_q;
  logic [ENC_BIT_W-1:0] out_bit_q;
  logic [ENC_BUF_W-1:0] buffer_q;
  logic job_err_q;
  logic block_err_q;

  logic tb_valid;
  logic tb_idle;
  logic launch;
  logic block_start;
  logic block_done;
  logic stop;
  logic drain;
  logic drained;
  logic finish;
  logic beat_err;
  logic burst_end;
  logic last_cb;

  assign launch = state_q == IN_LAUNCH;
  assign block_start = (state_q == IN_WAIT) && !abort_i && !job_err_q && buffer_free_i;
  assign stop = (state_q == IN_WAIT) && (abort_i || job_err_q);
  assign drain = state_q == IN_STOP;
  assign finish = drain && drained && ring_quiet_i && !tb_valid && tb_idle;
  assign last_cb = cb_q == job_i.c - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IN_IDLE;
      cb_q <= '0;
      e_q <= '0;
      out_bit_q <= '0;
      buffer_q <= '0;
      job_err_q <= 1'b0;
      block_err_q <= 1'b0;
    end else begin
      if (beat_err) begin
        job_err_q <= 1'b1;
      end
      // a beat taken while a code block runs may carry its data
      if (block_start) begin
        block_err_q <= beat_err;
      end else if (beat_err && state_q == IN_RUN) begin
        block_err_q <= 1'b1;
      end
      case (state_q)
        IN_IDLE: begin
          if (start_i) begin
            state_q <= IN_SETUP;
          end
        end
        IN_SETUP: begin
          state_q <= IN_LAUNCH;
          cb_q <= '0;
          out_bit_q <= '0;
          job_err_q <= 1'b0;
        end
        IN_LAUNCH: begin
          state_q <= IN_WAIT;
        end
        IN_WAIT: begin
          if (stop) begin
            state_q <= IN_STOP;
          end else if (block_start) begin
            state_q <= IN_RUN;
            buffer_q <= buffer_i;
            e_q <= (cb_q < job_i.e0_count) ? job_i.e0 : job_i.e1;
          end
        end
        IN_RUN: begin
          if (block_done) begin
            cb_q <= cb_q + 1'b1;
            out_bit_q <= out_bit_q + ENC_BIT_W'(e_q);
            state_q <= last_cb ? IN_IDLE : IN_WAIT;
          end
        end
        IN_STOP: begin
          if (finish) begin
            state_q <= IN_IDLE;
          end
        end
        default: state_q <= IN_IDLE;
      endcase
    end
  end

  // reads: no new burst for a job that stops before its next code block, and none past the
  // running code block once the job is stopping
  logic issue_en;
  logic limit_en;
  logic [AXI_ADDR_W-1:0] read_limit_q;
  dlp_rd_tag_t rd_tag;

  assign issue_en = (state_q == IN_RUN) || ((state_q == IN_WAIT) && !abort_i && !job_err_q);
  assign limit_en = (state_q == IN_RUN) && (abort_i || job_err_q);

  // a burst read ahead is charged to the code block running at its command
  assign rd_tag.ring = job_i.prio;
  assign rd_tag.slot = job_i.slot;
  assign rd_tag.cb_index = cb_q;

  always_ff @(posedge clk_i) begin
    if (launch) begin
      read_limit_q <= job_i.src_addr;
    end else if (block_start) begin
      read_limit_q <= read_limit_q + AXI_ADDR_W'(block_bytes_q);
    end
  end

  dlp_enc_intake_rd u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (launch),
      .start_addr_i (job_i.src_addr),
      .start_beats_i(TB_BEAT_W'(span_bytes_q >> BEAT_POS_W)),
      .tag_i        (rd_tag),
      .issue_en_i   (issue_en),
      .limit_en_i   (limit_en),
      .limit_addr_i (read_limit_q),
      .burst_end_i  (burst_end),
      .drained_o    (drained),
      .cmd_valid_o  (rd_cmd_valid_o),
      .cmd_ready_i  (rd_cmd_ready_i),
      .cmd_o        (rd_cmd_o)
  );

  // transport block in chunks
  logic tb_ready;
  logic [CHUNK_W-1:0] tb_data;
  logic tb_last;
  logic [CHUNK_BYTE_W-1:0] tb_bytes_valid;

  dlp_enc_intake_beat u_beat (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (launch),
      .start_offset_i    (job_i.src_addr[BEAT_POS_W-1:0]),
      .start_chunks_i    (tb_chunks_q),
      .start_last_bytes_i(tb_last_bytes_q),
      .drain_i           (drain),
      .beat_valid_i      (rd_beat_valid_i),
      .beat_ready_o      (rd_beat_ready_o),
      .beat_i            (rd_beat_i),
      .beat_err_o        (beat_err),
      .burst_end_o       (burst_end),
      .chunk_valid_o     (tb_valid),
      .chunk_ready_i     (tb_ready),
      .chunk_data_o      (tb_data),
      .chunk_last_o      (tb_last),
      .chunk_bytes_o     (tb_bytes_valid)
  );

  // b: the transport block and its CRC
  logic b_valid;
  logic b_ready;
  logic [CHUNK_W-1:0] b_data;
  logic seg_valid;
  logic seg_ready;

  // a job that ends early takes and drops what is still on offer, because a new job restarts
  // these stages and an offer must never be withdrawn
  assign b_ready   = seg_ready || drain;
  assign seg_valid = b_valid && !drain;

  dlp_enc_intake_app #(
      .COUNT_W (TB_CHUNK_W),
      .DEGREE_A(16),
      .POLY_A  (CRC16_POLY),
      .HAS_B   (1'b1),
      .DEGREE_B(24),
      .POLY_B  (CRC24A_POLY)
  ) u_tb_crc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (launch),
      .start_crc_i   (1'b1),
      .start_sel_b_i (crc24a_q),
      .start_chunks_i(stream_chunks_q),
      .in_valid_i    (tb_valid),
      .in_ready_o    (tb_ready),
      .in_data_i     (tb_data),
      .in_last_i     (tb_last),
      .in_bytes_i    (tb_bytes_valid),
      .out_valid_o   (b_valid),
      .out_ready_i   (b_ready),
      .out_data_o    (b_data),
      .idle_o        (tb_idle)
  );

  // code block: its share of b, CRC24B and fillers
  logic cb_valid;
  logic cb_ready;
  logic [CHUNK_W-1:0] cb_data;

  dlp_enc_intake_seg u_seg (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (launch),
      .block_start_i (block_start),
      .block_bytes_i (block_bytes_q),
      .block_crc_i   (job_i.c > CB_W'(1)),
      .block_chunks_i(block_chunks_q),
      .in_valid_i    (seg_valid),
      .in_ready_o    (seg_ready),
      .in_data_i     (b_data),
      .out_valid_o   (cb_valid),
      .out_ready_i   (cb_ready),
      .out_data_o    (cb_data)
  );

  // columns
  dlp_enc_intake_col u_col (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .block_start_i    (block_start),
      .block_words_i    (col_words_q),
      .block_last_bits_i(col_last_bits_q),
      .block_cols_i     (bg_sys_cols(job_i.bg)),
      .in_valid_i       (cb_valid),
      .in_ready_o       (cb_ready),
      .in_data_i        (cb_data),
      .wr_valid_o       (wr_valid_o),
      .wr_col_o         (wr_col_o),
      .wr_data_o        (wr_data_o),
      .done_o           (block_done)
  );

  assign wr_buffer_o   = buffer_q;
  assign block_start_o = block_start;

  // records
  assign done_valid_o  = (state_q == IN_RUN) && block_done;

  always_comb begin
    done_blk_o = '0;
    done_blk_o.job_end = last_cb;
    done_blk_o.read_error = block_err_q;
    done_blk_o.buffer = buffer_q;
    done_blk_o.cb_index = cb_q;
    done_blk_o.e = e_q;
    done_blk_o.out_bit = out_bit_q;
  end

  assign end_valid_o = finish;

  always_comb begin
    end_blk_o = '0;
    end_blk_o.no_cb = 1'b1;
    end_blk_o.job_end = 1'b1;
    end_blk_o.read_error = job_err_q;
    end_blk_o.cb_index = cb_q;
    end_blk_o.out_bit = out_bit_q;
  end

  logic unused_job;
  assign unused_job = ^{job_i.tag, job_i.ils, job_i.rv, job_i.qm,
                        job_i.fillers, job_i.ncb, job_i.k0, job_i.dst_addr,
                        span_bytes_q[BEAT_POS_W-1:0]};

endmodule
