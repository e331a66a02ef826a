module dlp_rrec_fetch
  import dlp_pkg::*;
#(
    localparam int unsigned BEATS_W = E_W - 5,
    localparam int unsigned LEN_W   = $clog2(FE_LANES) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // code block
    input  logic                         start_i,
    input  logic        [AXI_ADDR_W-1:0] start_llr_addr_i,
    input  logic        [       E_W-1:0] start_e_i,
    input  logic                         issue_start_i,
    input  logic        [AXI_ADDR_W-1:0] issue_llr_addr_i,
    input  logic        [       E_W-1:0] issue_e_i,
    input  dlp_rd_tag_t                  tag_i,
    input  logic                         issue_en_i,
    output logic                         issue_busy_o,
    output logic                         issue_load_o,
    input  logic                         run_start_i,
    input  logic                         run_i,
    input  logic        [           3:0] qm_i,
    input  logic        [       E_W-1:0] columns_i,
    output logic                         read_error_o,

    // LLR reads
    output logic         llr_cmd_valid_o,
    input  logic         llr_cmd_ready_i,
    output dlp_rd_cmd_t  llr_cmd_o,
    input  logic         llr_beat_valid_i,
    output logic         llr_beat_ready_o,
    input  dlp_rd_beat_t llr_beat_i,

    // aligned beats with their corner-turn block
    output logic                           beat_valid_o,
    input  logic                           beat_ready_i,
    output logic [FE_LANES-1:0][LLR_W-1:0] beat_data_o,
    output logic                           beat_block_end_o,
    output logic [   LEN_W-1:0]            beat_columns_o,
    output logic                           beat_last_o
);

  localparam int unsigned BYTE_OFFSET_W = $clog2(FE_LANES);
  localparam logic [LLR_W-1:0] LLR_MIN_RAW = {1'b1, {(LLR_W - 1) {1'b0}}};

  logic [BYTE_OFFSET_W-1:0] offset_q;
  logic [BEATS_W-1:0] raw_left_q;
  logic [BEATS_W-1:0] out_left_q;
  logic have_prev_q;
  logic [FE_LANES-1:0][LLR_W-1:0] prev_q;
  logic [2:0] block_beat_q;
  logic [E_W-1:0] columns_left_q;

  logic raw_done;
  logic raw_fire;
  logic out_fire;
  logic [FE_LANES-1:0][LLR_W-1:0] next_data;
  logic [2*FE_LANES-1:0][LLR_W-1:0] joined;
  logic [FE_LANES-1:0][LLR_W-1:0] shifted;
  logic [E_W:0] raw_bytes;
  logic [E_W:0] issue_bytes;
  logic [AXI_ADDR_W-1:0] unused_rd_addr;

  // read the whole byte span, starting at the beat that holds the first LLR
  assign raw_bytes = (E_W + 1)'(start_llr_addr_i[BYTE_OFFSET_W-1:0]) + (E_W + 1)'(start_e_i)
      + (E_W + 1)'(FE_LANES - 1);
  assign issue_bytes = (E_W + 1)'(issue_llr_addr_i[BYTE_OFFSET_W-1:0]) + (E_W + 1)'(issue_e_i)
      + (E_W + 1)'(FE_LANES - 1);

  dlp_rdgen #(
      .BEATS_W(BEATS_W)
  ) u_rdgen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (issue_start_i),
      .start_addr_i (issue_llr_addr_i),
      .start_beats_i(BEATS_W'(issue_bytes >> BYTE_OFFSET_W)),
      .tag_i        (tag_i),
      .issue_en_i   (issue_en_i),
      .busy_o       (issue_busy_o),
      .load_o       (issue_load_o),
      .next_addr_o  (unused_rd_addr),
      .cmd_valid_o  (llr_cmd_valid_o),
      .cmd_ready_i  (llr_cmd_ready_i),
      .cmd_o        (llr_cmd_o)
  );

  // byte alignment
  assign raw_done = (raw_left_q == '0);
  assign beat_valid_o = run_i && (out_left_q != '0) && have_prev_q
      && ((offset_q == '0) || llr_beat_valid_i || raw_done);
  assign out_fire = beat_valid_o && beat_ready_i;
  assign llr_beat_ready_o = run_i && !raw_done && (!have_prev_q || out_fire);
  assign raw_fire = llr_beat_valid_i && llr_beat_ready_o;

  // The lanes past E of the last beat are zeroed once every beat is read, because the read bus
  // then carries the beats of other clients and a waiting offer has to hold.
  assign next_data = raw_done ? '0 : llr_beat_i.data;
  assign joined = {next_data, prev_q};
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      shifted[lane] = joined[lane+int'(offset_q)];
    end
  end

  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      beat_data_o[lane] = (shifted[lane] == LLR_MIN_RAW) ? LLR_MIN_RAW + 1'b1 : shifted[lane];
    end
  end

  // corner-turn block of each beat
  assign beat_last_o = (out_left_q == BEATS_W'(1));
  assign beat_block_end_o = beat_last_o || (block_beat_q == 3'(qm_i - 1'b1));
  assign beat_columns_o = (columns_left_q >= E_W'(FE_LANES)) ? LEN_W'(FE_LANES)
                                                             : LEN_W'(columns_left_q);

  always_ff @(posedge clk_i) begin
    if (raw_fire) begin
      prev_q <= llr_beat_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      raw_left_q <= '0;
      out_left_q <= '0;
      have_prev_q <= 1'b0;
      block_beat_q <= '0;
      columns_left_q <= '0;
      read_error_o <= 1'b0;
    end else begin
      if (start_i) begin
        offset_q <= start_llr_addr_i[BYTE_OFFSET_W-1:0];
        raw_left_q <= BEATS_W'(raw_bytes >> BYTE_OFFSET_W);
        out_left_q <= BEATS_W'(((E_W + 1)'(start_e_i) + (E_W + 1)'(FE_LANES - 1)) >> BYTE_OFFSET_W);
        have_prev_q <= 1'b0;
        read_error_o <= 1'b0;
      end else begin
        if (raw_fire) begin
          raw_left_q <= raw_left_q - 1'b1;
        end
        if (out_fire) begin
          out_left_q <= out_left_q - 1'b1;
        end
        if (out_fire) begin
          have_prev_q <= raw_fire;
        end else if (raw_fire) begin
          have_prev_q <= 1'b1;
        end
        if (raw_fire && llr_beat_i.err) begin
          read_error_o <= 1'b1;
        end
      end
      if (run_start_i) begin
        block_beat_q   <= '0;
        columns_left_q <= columns_i;
      end else if (out_fire) begin
        if (beat_block_end_o) begin
          block_beat_q   <= '0;
          columns_left_q <= columns_left_q - E_W'(beat_columns_o);
        end else begin
          block_beat_q <= block_beat_q + 1'b1;
        end
      end
    end
  end

  // burst ends are counted, not flagged
  logic unused_fetch;
  assign unused_fetch = llr_beat_i.last ^ (^start_llr_addr_i[AXI_ADDR_W-1:BYTE_OFFSET_W]);

endmodule
