module dlp_tb_write_once
  import dlp_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 3:0] awid_i,
    input logic [31:0] awaddr_i,
    input logic [ 7:0] awlen_i,
    input logic        awvalid_i,
    input logic        awready_i,
    input logic [63:0] wstrb_i,
    input logic        wvalid_i,
    input logic        wready_i
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned REPEAT_PRINT = 8;
  localparam logic [3:0] ENC_ID[RINGS] = '{4'd5, 4'd6};
  localparam logic [7:0] OP_ENCODE = 8'h02;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int unsigned beats;
  } aw_cmd_t;

  aw_cmd_t                          aw_q     [    $];
  logic            [BEAT_BYTES-1:0] w_q      [    $];
  int unsigned                      beat;
  longint unsigned                  written  [RINGS] [int unsigned];
  longint unsigned                  checked  [RINGS];
  int unsigned                      repeats;
  int unsigned                      log_seen;

  initial begin
    beat     = 0;
    repeats  = 0;
    log_seen = 0;
    for (int ring = 0; ring < RINGS; ring++) begin
      checked[ring] = 0;
    end
  end

  function automatic int ring_of_id(input logic [3:0] id);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (id == ENC_ID[ring]) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic int ring_of_slot(input logic [31:0] slot);
    foreach (tb_top.u_sb.jobs[i]) begin
      if (tb_top.u_sb.jobs[i].slot == slot) begin
        return tb_top.u_sb.jobs[i].hi ? 1 : 0;
      end
    end
    return -1;
  endfunction

  function automatic void note_beat(input aw_cmd_t cmd, input int unsigned index,
                                    input logic [BEAT_BYTES-1:0] strb);
    int          ring;
    logic [31:0] addr;
    ring = ring_of_id(cmd.id);
    if (ring < 0) begin
      return;
    end
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (!strb[b]) begin
        continue;
      end
      addr = cmd.addr + index * BEAT_BYTES + b;
      checked[ring]++;
      if (written[ring].exists(addr)) begin
        if (repeats < REPEAT_PRINT) begin
          tb_fail($sformatf(
                  "encoder id %0d wrote byte %h again, first written at cycle %0d",
                  cmd.id,
                  addr,
                  written[ring][addr]
                  ));
        end
        repeats++;
      end
      written[ring][addr] = tb_cycle;
    end
  endfunction

  // W beats follow the order of AW, so each beat belongs to the oldest open burst
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_q.delete();
      w_q.delete();
      beat = 0;
      for (int ring = 0; ring < RINGS; ring++) begin
        written[ring].delete();
      end
    end else begin
      if (awvalid_i && awready_i) begin
        aw_q.push_back('{id: awid_i, addr: {awaddr_i[31:6], 6'd0}, beats: int'(awlen_i) + 1});
      end
      if (wvalid_i && wready_i) begin
        w_q.push_back(wstrb_i);
      end
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        note_beat(aw_q[0], beat, w_q.pop_front());
        beat++;
        if (beat == aw_q[0].beats) begin
          void'(aw_q.pop_front());
          beat = 0;
        end
      end
    end
  end

  // an encode's bytes are final once its record has its response, so its ring starts afresh
  always @(negedge clk_i) begin
    if (tb_top.u_mem.slot_log.size() < log_seen) begin
      log_seen = 0;
    end
    while (log_seen < tb_top.u_mem.slot_log.size()) begin
      int ring;
      if (tb_top.u_mem.slot_log[log_seen].data[7:0] == OP_ENCODE) begin
        ring = ring_of_slot(tb_top.u_mem.slot_log[log_seen].addr);
        if (ring >= 0) begin
          written[ring].delete();
        end
      end
      log_seen++;
    end
  end

  function automatic void report();
    if (repeats > REPEAT_PRINT) begin
      tb_fail($sformatf("encoders wrote %0d bytes more than once in total", repeats));
    end
    if (checked[0] + checked[1] != 0) begin
      tb_info($sformatf(
              "encoder writes: %0d normal-ring and %0d high-ring strobed bytes, %0d written twice by one encode",
              checked[0],
              checked[1],
              repeats
              ));
    end
  endfunction

endmodule
