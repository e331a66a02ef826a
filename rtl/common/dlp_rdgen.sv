module dlp_rdgen
  import dlp_pkg::*;
#(
    parameter int unsigned BEATS_W = 19
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                  start_i,
    input  logic [AXI_ADDR_W-1:0] start_addr_i,
    input  logic [   BEATS_W-1:0] start_beats_i,
    input  dlp_rd_tag_t           tag_i,
    input  logic                  issue_en_i,
    output logic                  busy_o,
    output logic                  load_o,
    output logic [AXI_ADDR_W-1:0] next_addr_o,

    output logic        cmd_valid_o,
    input  logic        cmd_ready_i,
    output dlp_rd_cmd_t cmd_o
);

  localparam int unsigned BURST_W = $clog2(BURST_BEATS_MAX) + 1;
  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_STRB_W);

  logic [AXI_ADDR_W-1:0] next_addr_q;
  logic [BEATS_W-1:0] beats_left_q;

  logic [BURST_W-1:0] burst_room;
  logic [BURST_W-1:0] burst_beats;
  logic cmd_load;
  logic queue_full;
  dlp_rd_cmd_t cmd_new;

  // bursts stop at the next 512-byte boundary
  assign burst_room = BURST_W'(BURST_BEATS_MAX) - BURST_W'(next_addr_q[BEAT_BYTES_W+:BEAT_LEN_W]);
  assign burst_beats = (beats_left_q < BEATS_W'(burst_room)) ? BURST_W'(beats_left_q) : burst_room;

  // commands wait in a two-entry queue that the AR ready never reaches past
  assign cmd_load = issue_en_i && (beats_left_q != '0) && !queue_full;
  assign cmd_new.tag = tag_i;
  assign cmd_new.addr = next_addr_q;
  assign cmd_new.len = BEAT_LEN_W'(burst_beats - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_addr_q <= '0;
      beats_left_q <= '0;
    end else if (start_i) begin
      next_addr_q  <= {start_addr_i[AXI_ADDR_W-1:BEAT_BYTES_W], {BEAT_BYTES_W{1'b0}}};
      beats_left_q <= start_beats_i;
    end else if (cmd_load) begin
      next_addr_q  <= next_addr_q + (AXI_ADDR_W'(burst_beats) << BEAT_BYTES_W);
      beats_left_q <= beats_left_q - BEATS_W'(burst_beats);
    end
  end

  dlp_cmd_queue #(
      .cmd_t(dlp_rd_cmd_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (cmd_load),
      .cmd_i  (cmd_new),
      .full_o (queue_full),
      .valid_o(cmd_valid_o),
      .ready_i(cmd_ready_i),
      .cmd_o  (cmd_o)
  );

  assign busy_o = (beats_left_q != '0) || cmd_valid_o;
  assign load_o = cmd_load;
  assign next_addr_o = next_addr_q;

  logic unused_addr;
  assign unused_addr = ^start_addr_i[BEAT_BYTES_W-1:0];

endmodule
