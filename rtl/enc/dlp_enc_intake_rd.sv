module dlp_enc_intake_rd
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         start_i,
    input  logic        [AXI_ADDR_W-1:0] start_addr_i,
    input  logic        [ TB_BEAT_W-1:0] start_beats_i,
    input  dlp_rd_tag_t                  tag_i,
    input  logic                         issue_en_i,
    input  logic                         limit_en_i,
    input  logic        [AXI_ADDR_W-1:0] limit_addr_i,
    input  logic                         burst_end_i,
    output logic                         drained_o,

    output logic        cmd_valid_o,
    input  logic        cmd_ready_i,
    output dlp_rd_cmd_t cmd_o
);

  localparam int unsigned BURSTS_W = $clog2(ENC_READ_SLOTS + 1);

  logic [  BURSTS_W-1:0] bursts_q;
  logic                  cmd_load;
  logic                  unused_busy;
  logic [AXI_ADDR_W-1:0] next_addr;
  logic                  past_limit;

  // A stopping job reads no further than the end of its running code block. The burst that
  // holds that end is still read whole.
  assign past_limit = limit_en_i && (next_addr >= limit_addr_i);

  // Bursts stop at the next 512-byte boundary, and at most ENC_READ_SLOTS are open, counted
  // from the command's entry into the generator's two-entry queue until its last beat is taken.
  // The AR grant only moves queue entries, so it stays off the address adder and this count.
  dlp_rdgen #(
      .BEATS_W(TB_BEAT_W)
  ) u_rdgen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .start_addr_i (start_addr_i),
      .start_beats_i(start_beats_i),
      .tag_i        (tag_i),
      .issue_en_i   (issue_en_i && !past_limit && (bursts_q < BURSTS_W'(ENC_READ_SLOTS))),
      .busy_o       (unused_busy),
      .load_o       (cmd_load),
      .next_addr_o  (next_addr),
      .cmd_valid_o  (cmd_valid_o),
      .cmd_ready_i  (cmd_ready_i),
      .cmd_o        (cmd_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + BURSTS_W'(cmd_load) - BURSTS_W'(burst_end_i);
    end
  end

  // every queued command is counted, so no count means an empty queue as well
  assign drained_o = (bursts_q == '0);

endmodule
