localparam logic [2:0] IN_IDLE = 3'd0;
localparam logic [2:0] IN_SETUP = 3'd1;
localparam logic [2:0] IN_LAUNCH = 3'd2;
localparam logic [2:0] IN_WAIT = 3'd3;
localparam logic [2:0] IN_RUN = 3'd4;
localparam logic [2:0] IN_STOP = 3'd5;
localparam logic [2:0] APP_IDLE = 3'd0;
localparam logic [2:0] APP_DATA = 3'd1;
localparam logic [2:0] APP_WAIT = 3'd2;
localparam logic [2:0] APP_MERGE = 3'd3;
localparam logic [2:0] APP_SPILL = 3'd4;

// the checks of dlp_jobq_setup that bear on the intake
function automatic logic job_checked(input dlp_pkg::dlp_enc_job_t job);
  logic [15:0] full_k;
  logic [21:0] tb_plus_crc;
  logic [31:0] product;
  full_k = job.bg ? 16'(job.z) * 16'd10 : 16'(job.z) * 16'd22;
  tb_plus_crc = 22'(job.tbs) + ((job.tbs <= 21'd3824) ? 22'd16 : 22'd24);
  product = 32'(job.c) * (32'(job.kp) - 32'd24);
  return dlp_pkg::z_legal(job.z) && job.c != '0 && job.tbs != '0 && job.tbs[2:0] == '0
      && 16'(job.kp) <= full_k && job.kp > (14'(job.z) << 1)
      && ((job.c == 8'd1) ? 22'(job.kp) == tb_plus_crc
          : job.kp >= 14'd24 && job.kp[2:0] == '0 && job.tbs > 21'd3824
              && product == 32'(job.tbs) + 32'd24);
endfunction

// The job record has passed the descriptor check, and dlp_enc_code holds it from the start
// until the job's last record, which is after the intake has returned to idle.
dlp_pkg::dlp_enc_job_t job;
dlp_pkg::dlp_enc_job_t job_last_q;

assign job = job_i;

always_ff @(posedge clk_i) begin
  job_last_q <= job_i;
end

always_comb begin
  if (gold.state_q != IN_IDLE) begin
    assume (job_checked(job));
  end
  if (gold.state_q != IN_IDLE && gold.state_q != IN_SETUP) begin
    assume (job == job_last_q);
  end
end

// column pops since the code block started
logic [7:0] col_pops_q = '0;

always_ff @(posedge clk_i) begin
  if (gold.block_start) begin
    col_pops_q <= '0;
  end else if (gold.u_col.pop) begin
    col_pops_q <= col_pops_q + 8'd1;
  end
end

// job quantities
logic [15:0] sys_bits;
logic [15:0] block_bits;

assign sys_bits = job.bg ? 16'(job.z) * 16'd10 : 16'(job.z) * 16'd22;
assign block_bits = (job.c > 8'd1) ? 16'(job.kp) - 16'd24 : 16'(job.kp);

always_comb begin
  if (gold.state_q != IN_IDLE && gold.state_q != IN_SETUP) begin
    assert (16'(gold.block_bytes_q) == (block_bits >> 3));
    assert (16'(gold.block_chunks_q) == ((sys_bits + 16'd63) >> 6));
    assert (16'(gold.col_words_q) == ((16'(job.z) + 16'd63) >> 6));
    assert (gold.col_last_bits_q == {job.z[5:0] == '0, job.z[5:0]});
  end
end

// A code block leaves the run state only once the column writer has taken every chunk of the
// segmenter, so the segmenter has then sent all its bytes.
always_comb begin
  if (gold.state_q == IN_RUN) begin
    assert (gold.u_col.cols_q == dlp_pkg::bg_sys_cols(job.bg));
    assert (gold.u_col.words_q == gold.col_words_q);
    assert (gold.u_col.last_bits_q == gold.col_last_bits_q);
    assert (gold.u_col.col_q <= gold.u_col.cols_q);
    assert (gold.u_col.running_q == (gold.u_col.col_q != gold.u_col.cols_q));
    if (gold.u_col.running_q) begin
      assert (gold.u_col.word_q < gold.u_col.words_q);
    end else begin
      assert (gold.u_col.word_q == '0);
    end
    if (gold.u_col.wr_last_q) begin
      assert (gold.u_col.wr_valid_q && !gold.u_col.running_q);
    end
    if (gold.u_col.phase_q != '0) begin
      assert (gold.u_col.count_q != '0);
    end
    assert ((16'(col_pops_q) << 6) + 16'(gold.u_col.phase_q)
            == 16'(gold.u_col.col_q) * 16'(job.z) + (16'(gold.u_col.word_q) << 6));
    assert (16'(col_pops_q) + 16'(gold.u_col.count_q) + 16'(gold.u_seg.u_app.out_valid_q)
            + 16'(gold.u_seg.u_app.left_q) == 16'(gold.block_chunks_q));

    assert (gold.u_seg.u_app.crc_en_q == (job.c > 8'd1));
    case (gold.u_seg.u_app.state_q)
      APP_DATA: begin
        assert (gold.u_seg.rem_q != '0);
        assert ((16'(gold.u_seg.u_app.left_q) << 6)
                >= (16'(gold.u_seg.rem_q) << 3) + (gold.u_seg.u_app.crc_en_q ? 16'd24 : 16'd0));
      end
      APP_WAIT, APP_MERGE: begin
        assert (gold.u_seg.u_app.crc_en_q);
        assert (gold.u_seg.u_app.hold_bytes_q < 4'd8);
        assert ((16'(gold.u_seg.u_app.left_q) << 6)
                >= (16'(gold.u_seg.u_app.hold_bytes_q) << 3) + 16'd24);
      end
      APP_SPILL: begin
        assert (gold.u_seg.u_app.left_q != '0);
      end
      default: ;
    endcase
    if (gold.u_seg.u_app.state_q != APP_DATA) begin
      assert (gold.u_seg.rem_q == '0);
    end
  end else begin
    assert (!gold.u_col.running_q);
    assert (gold.u_seg.u_app.state_q != APP_DATA);
    assert (gold.u_seg.rem_q == '0);
  end
end
