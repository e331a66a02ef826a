module dlp_rrec_fin
  import dlp_pkg::*;
#(
    parameter int unsigned ROWS_W = 9,
    parameter int unsigned OUT_DEPTH = 4,
    localparam int unsigned LANE_W = $clog2(FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // code parameters per priority
    input  logic [1:0]             fin_start_i,
    input  logic [1:0][ROWS_W-1:0] fin_rows_i,
    input  logic [1:0][ROWS_W-1:0] harq_rows_i,
    input  logic [1:0][ NCB_W-1:0] ncb_i,
    input  logic [1:0][ NCB_W-1:0] filler_start_i,
    input  logic [1:0][ NCB_W-1:0] fillers_i,
    input  logic [1:0]             writeback_i,
    output logic [1:0]             fin_done_o,

    // soft buffer reads
    output logic                           fin_rd_valid_o,
    output logic                           fin_rd_prio_o,
    output logic [  ROWS_W-1:0]            fin_rd_row_o,
    input  logic [FE_LANES-1:0][LLR_W-1:0] fin_rd_data_i,
    input  logic                           fin_rd_row_valid_i,

    // HARQ write-back beats
    input  logic [         1:0]            harq_space_i,
    output logic [         1:0]            harq_push_o,
    output logic [FE_LANES-1:0][LLR_W-1:0] harq_push_data_o,

    // load stream to the core
    output logic          beat_valid_o,
    input  logic          beat_ready_i,
    output dlp_fin_beat_t beat_o
);

  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned REL_W = LANE_W + 1;

  logic [1:0] active_q;
  logic [1:0][ROWS_W-1:0] row_q;

  logic [1:0] eligible;
  logic issue;
  logic issue_prio;
  logic [ROWS_W-1:0] issue_row;
  logic [COUNT_W-1:0] out_count;
  logic out_room;

  // s1: read data arrives
  logic s1_valid_q;
  logic s1_prio_q;
  logic s1_last_q;
  logic s1_harq_q;
  logic [REL_W-1:0] s1_ncb_rel_q;
  logic [REL_W-1:0] s1_fill_lo_q;
  logic [REL_W-1:0] s1_fill_hi_q;
  logic [FE_LANES-1:0][LLR_W-1:0] s1_data;
  logic [FE_LANES-1:0] s1_filler;

  // s2: pushes
  logic s2_valid_q;
  logic s2_harq_q;
  logic s2_prio_q;
  logic s2_last_q;
  logic [FE_LANES-1:0] s2_filler_q;
  logic [FE_LANES-1:0][LLR_W-1:0] s2_data_q;
  dlp_fin_beat_t s2_beat;
  logic [FE_LANES-1:0][LLR_W-1:0] s2_harq_data_q;

  function automatic logic [REL_W-1:0] rel_clip(input logic [NCB_W-1:0] bound,
                                                input logic [ROWS_W-1:0] row);
    logic signed [NCB_W+1:0] diff;
    diff = $signed({2'b00, bound}) - $signed((NCB_W + 2)'({row, {LANE_W{1'b0}}}));
    if (diff < 0) begin
      return '0;
    end else if (diff > $signed((NCB_W + 2)'(FE_LANES))) begin
      return REL_W'(FE_LANES);
    end
    return REL_W'(diff);
  endfunction

  // high ring first, one row per cycle
  assign out_room = (32'(out_count) + 32'(s1_valid_q) + 32'(s2_valid_q)) < OUT_DEPTH;

  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      eligible[prio] = active_q[prio] && out_room && (!writeback_i[prio] || harq_space_i[prio]);
    end
  end

  assign issue = |eligible;
  assign issue_prio = eligible[PRIO_HI];
  assign issue_row = row_q[issue_prio];

  assign fin_rd_valid_o = issue;
  assign fin_rd_prio_o = issue_prio;
  assign fin_rd_row_o = issue_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      row_q <= '0;
      s1_valid_q <= 1'b0;
      s1_prio_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_harq_q <= 1'b0;
      s1_ncb_rel_q <= '0;
      s1_fill_lo_q <= '0;
      s1_fill_hi_q <= '0;
    end else begin
      for (int prio = 0; prio < 2; prio++) begin
        if (fin_start_i[prio]) begin
          active_q[prio] <= 1'b1;
          row_q[prio] <= '0;
        end else if (issue && (issue_prio == prio[0])) begin
          row_q[prio] <= row_q[prio] + 1'b1;
          if (row_q[prio] == fin_rows_i[prio] - 1'b1) begin
            active_q[prio] <= 1'b0;
          end
        end
      end
      s1_valid_q <= issue;
      if (issue) begin
        s1_prio_q <= issue_prio;
        s1_last_q <= (issue_row == fin_rows_i[issue_prio] - 1'b1);
        s1_harq_q <= writeback_i[issue_prio] && (issue_row < harq_rows_i[issue_prio]);
        s1_ncb_rel_q <= rel_clip(ncb_i[issue_prio], issue_row);
        s1_fill_lo_q <= rel_clip(filler_start_i[issue_prio], issue_row);
        s1_fill_hi_q <= rel_clip(filler_start_i[issue_prio] + fillers_i[issue_prio], issue_row);
      end
    end
  end

  // entries at or above Ncb read as zero, rows not written in this code block too
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      s1_filler[lane] = (lane >= int'(s1_fill_lo_q)) && (lane < int'(s1_fill_hi_q));
      if ((lane < int'(s1_ncb_rel_q)) && fin_rd_row_valid_i) begin
        s1_data[lane] = fin_rd_data_i[lane];
      end else begin
        s1_data[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_harq_q   <= 1'b0;
      s2_prio_q   <= 1'b0;
      s2_last_q   <= 1'b0;
      s2_filler_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_harq_q  <= s1_valid_q && s1_harq_q;
      if (s1_valid_q) begin
        s2_prio_q   <= s1_prio_q;
        s2_last_q   <= s1_last_q;
        s2_filler_q <= s1_filler;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_data_q <= s1_data;
      for (int lane = 0; lane < FE_LANES; lane++) begin
        s2_harq_data_q[lane] <= s1_filler[lane] ? LLR_MAX : s1_data[lane];
      end
    end
  end

  always_comb begin
    harq_push_o = '0;
    harq_push_o[s2_prio_q] = s2_harq_q;
    fin_done_o = '0;
    fin_done_o[s2_prio_q] = s2_valid_q && s2_last_q;
  end
  assign harq_push_data_o = s2_harq_data_q;

  always_comb begin
    s2_beat.prio   = s2_prio_q;
    s2_beat.last   = s2_last_q;
    s2_beat.filler = s2_filler_q;
    s2_beat.data   = s2_data_q;
  end

  dlp_rrec_fifo #(
      .WIDTH($bits(dlp_fin_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (s2_valid_q),
      .push_data_i(s2_beat),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (out_count)
  );

endmodule
