module dlp_enc_intake_rd
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  start_i,
    input  logic [AXI_ADDR_W-1:0] start_addr_i,
    input  logic [ TB_BEAT_W-1:0] start_beats_i,
    input  logic                  issue_en_i,
    input  logic                  burst_end_i,
    output logic                  drained_o,

    output logic        cmd_valid_o,
    input  logic        cmd_ready_i,
    output dlp_rd_cmd_t cmd_o
);

  localparam int unsigned BURST_W = $clog2(BURST_BEATS_MAX) + 1;
  localparam int unsigned BEAT_ADDR_W = $clog2(AXI_STRB_W);
  localparam int unsigned BURSTS_W = $clog2(ENC_READ_SLOTS + 1);

  logic        [AXI_ADDR_W-1:0] next_addr_q;
  logic        [ TB_BEAT_W-1:0] beats_left_q;
  logic        [  BURSTS_W-1:0] bursts_q;
  logic                         cmd_valid_q;
  dlp_rd_cmd_t                  cmd_q;

  logic        [   BURST_W-1:0] burst_room;
  logic        [   BURST_W-1:0] burst_beats;
  logic                         cmd_load;

  // bursts stop at the next 512-byte boundary, and at most ENC_READ_SLOTS are open, counted
  // from the command until its last beat is taken
  assign burst_room = BURST_W'(BURST_BEATS_MAX) - BURST_W'(next_addr_q[BEAT_ADDR_W+:BEAT_LEN_W]);
  assign burst_beats = (beats_left_q < TB_BEAT_W'(burst_room)) ? BURST_W'(beats_left_q)
                                                               : burst_room;
  assign cmd_load = issue_en_i && (beats_left_q != '0) && (bursts_q < BURSTS_W'(ENC_READ_SLOTS))
      && (!cmd_valid_q || cmd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_addr_q <= '0;
      beats_left_q <= '0;
      bursts_q <= '0;
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      if (start_i) begin
        next_addr_q  <= {start_addr_i[AXI_ADDR_W-1:BEAT_ADDR_W], {BEAT_ADDR_W{1'b0}}};
        beats_left_q <= start_beats_i;
      end else if (cmd_load) begin
        next_addr_q  <= next_addr_q + (AXI_ADDR_W'(burst_beats) << BEAT_ADDR_W);
        beats_left_q <= beats_left_q - TB_BEAT_W'(burst_beats);
      end
      bursts_q <= bursts_q + BURSTS_W'(cmd_load) - BURSTS_W'(burst_end_i);
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
        cmd_q.addr  <= next_addr_q;
        cmd_q.len   <= BEAT_LEN_W'(burst_beats - 1'b1);
      end else if (cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
    end
  end

  assign drained_o = !cmd_valid_q && (bursts_q == '0);
  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  logic unused_addr;
  assign unused_addr = ^start_addr_i[BEAT_ADDR_W-1:0];

endmodule
