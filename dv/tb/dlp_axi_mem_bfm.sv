module dlp_axi_mem_bfm
  import dlp_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  3:0] awid_i,
    input  logic [ 31:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [511:0] wdata_i,
    input  logic [ 63:0] wstrb_i,
    input  logic         wlast_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    output logic [  3:0] bid_o,
    output logic [  1:0] bresp_o,
    output logic         bvalid_o,
    input  logic         bready_i,
    input  logic [  3:0] arid_i,
    input  logic [ 31:0] araddr_i,
    input  logic [  7:0] arlen_i,
    input  logic [  2:0] arsize_i,
    input  logic [  1:0] arburst_i,
    input  logic         arvalid_i,
    output logic         arready_o,
    output logic [  3:0] rid_o,
    output logic [511:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    output logic         rvalid_o,
    input  logic         rready_i
);

  localparam int unsigned MAX_BEATS = 8;
  localparam int unsigned BURST_BITS = MAX_BEATS * BEAT_BITS;

  typedef struct {
    logic [3:0]            id;
    logic [31:0]           addr;
    int unsigned           beats;
    longint unsigned       due;
    logic [BURST_BITS-1:0] data;
    logic [MAX_BEATS-1:0]  err;
    int unsigned           sent;
  } rd_burst_t;

  typedef struct {
    logic [3:0]      id;
    logic [31:0]     addr;
    int unsigned     beats;
    longint unsigned issued;
  } aw_cmd_t;

  typedef struct {
    logic [BEAT_BITS-1:0]  data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } w_beat_t;

  typedef struct {
    logic [3:0]                      id;
    logic [31:0]                     addr;
    int unsigned                     beats;
    longint unsigned                 due;
    logic                            err;
    logic [BURST_BITS-1:0]           data;
    logic [MAX_BEATS*BEAT_BYTES-1:0] strb;
    longint unsigned                 issued;
  } b_resp_t;

  typedef struct {
    logic [31:0]          addr;
    longint unsigned      cycle;
    logic [BEAT_BITS-1:0] data;
    longint unsigned      issued;
    bit                   err;
  } wr_event_t;

  typedef struct {
    bit          write;
    logic [3:0]  id;
    logic [31:0] addr;
  } err_burst_t;

  // memory image, one entry per 64-byte beat, absent beats read as zero
  logic            [BEAT_BITS-1:0] mem                    [int unsigned];

  // knobs, set by the runner before reset is released
  int unsigned                     lat_min = 100;
  int unsigned                     lat_max = 200;
  int unsigned                     ar_ready_pct = 100;
  int unsigned                     aw_ready_pct = 100;
  int unsigned                     w_ready_pct = 100;
  int unsigned                     r_gap_pct = 0;
  bit                              r_interleave = 1'b0;
  bit                              resp_reorder = 1'b1;
  bit                              write_at_b = 1'b0;
  int unsigned                     resp_batch = 0;
  longint unsigned                 hold_b_until = 0;
  int                              hold_b_id = -1;

  // write backpressure windows: the first len cycles of every period
  int unsigned                     w_stall_period = 0;
  int unsigned                     w_stall_len = 0;
  int unsigned                     b_stall_period = 0;
  int unsigned                     b_stall_len = 0;
  longint unsigned                 w_stall_cycles = 0;
  longint unsigned                 b_stall_cycles = 0;

  // read address backpressure: the first len cycles of every period, the scenario's windows in
  // cycles after reset, and a window opened at a random delay after a descriptor fetch
  int unsigned                     ar_stall_period = 0;
  int unsigned                     ar_stall_len = 0;
  int unsigned                     ar_fetch_stall_len = 0;
  int unsigned                     ar_fetch_stall_delay = 0;
  longint unsigned                 ar_stall_from          [$];
  longint unsigned                 ar_stall_to            [$];
  longint unsigned                 ar_fetch_from = 0;
  longint unsigned                 ar_fetch_to = 0;
  longint unsigned                 ar_fetch_stalls = 0;
  longint unsigned                 ar_stall_cycles = 0;

  logic            [         31:0] writable_lo            [$];
  logic            [         31:0] writable_hi            [$];
  logic            [         31:0] slverr_rd_lo           [$];
  logic            [         31:0] slverr_rd_hi           [$];
  logic            [         31:0] slverr_wr_lo           [$];
  logic            [         31:0] slverr_wr_hi           [$];

  // record slots watched for completion order
  bit                              watch_slot             [int unsigned];
  wr_event_t                       slot_log               [$];

  // bursts answered with an error response, for the error-log address check
  err_burst_t                      err_log                [$];

  // record write latency steered to either side of the job's budget, late_pct of them late
  bit                              late_steer = 1'b0;
  int unsigned                     late_pct = 50;
  int unsigned                     late_margin = 16;
  int unsigned                     late_share = 0;
  longint unsigned                 slot_budget            [int unsigned];

  // record responses held until the job's budget clock reads its budget, or one more, alternately per ring
  bit                              edge_steer = 1'b0;
  bit                              slot_hi                [int unsigned];
  int unsigned                     edge_count             [2];
  longint unsigned                 edge_target            [int unsigned];
  bit                              aw_waiting = 1'b0;
  longint unsigned                 aw_since = 0;

  rd_burst_t                       rd_q                   [$];
  aw_cmd_t                         aw_q                   [$];
  w_beat_t                         w_q                    [$];
  b_resp_t                         b_q                    [$];
  int                              r_cur;
  int                              b_cur;

  longint unsigned                 rd_bursts = 0;
  longint unsigned                 wr_bursts = 0;
  longint unsigned                 rd_beats = 0;
  longint unsigned                 wr_beats = 0;
  longint unsigned                 rd_errors_injected = 0;
  longint unsigned                 wr_errors_injected = 0;

  function automatic logic [BEAT_BITS-1:0] peek_beat(input logic [31:0] addr);
    int unsigned index = addr >> 6;
    if (mem.exists(index)) begin
      return mem[index];
    end
    return '0;
  endfunction

  function automatic void poke_beat(input logic [31:0] addr, input logic [BEAT_BITS-1:0] data);
    mem[addr>>6] = data;
  endfunction

  function automatic void write_beat(input logic [31:0] addr, input logic [BEAT_BITS-1:0] data,
                                     input logic [BEAT_BYTES-1:0] strb);
    logic [BEAT_BITS-1:0] mask;
    logic [BEAT_BITS-1:0] old;
    mask = strb_to_mask(strb);
    old = peek_beat(addr);
    mem[addr>>6] = (old & ~mask) | (data & mask);
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic bit in_ranges(input logic [31:0] addr, ref logic [31:0] lo[$],
                                   ref logic [31:0] hi[$]);
    foreach (lo[i]) begin
      if (addr >= lo[i] && addr < hi[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit burst_hits(input logic [31:0] addr, input int unsigned beats,
                                    ref logic [31:0] lo[$], ref logic [31:0] hi[$]);
    logic [31:0] last;
    last = addr + beats * BEAT_BYTES;
    foreach (lo[i]) begin
      if (addr < hi[i] && last > lo[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0;
  endfunction

  function automatic int unsigned draw_latency();
    return urand_range(lat_min, lat_max);
  endfunction

  // responses due at multiples of the batch period, so responses of several clients meet
  function automatic longint unsigned batched(input longint unsigned due);
    if (resp_batch == 0) begin
      return due;
    end
    return (due + 64'(resp_batch) - 1) / 64'(resp_batch) * 64'(resp_batch);
  endfunction

  // command checks common to AR and AW
  function automatic void check_cmd(input string channel, input logic [3:0] id,
                                    input logic [31:0] addr, input logic [7:0] len,
                                    input logic [2:0] size, input logic [1:0] burst);
    if (size != 3'd6) begin
      tb_fail($sformatf("%s id %0d addr %h: size %0d, expected 6", channel, id, addr, size));
    end
    if (burst != 2'b01) begin
      tb_fail($sformatf("%s id %0d addr %h: burst %0d, expected INCR", channel, id, addr, burst));
    end
    if (len > 8'd7) begin
      tb_fail($sformatf("%s id %0d addr %h: len %0d, expected at most 7", channel, id, addr, len));
    end
    if (addr[5:0] != 6'd0) begin
      tb_fail($sformatf("%s id %0d addr %h: not 64-byte aligned", channel, id, addr));
    end
    if ({23'd0, addr[8:0]} + (32'(len) + 1) * BEAT_BYTES > 512) begin
      tb_fail($sformatf(
              "%s id %0d addr %h len %0d: crosses a 512-byte boundary", channel, id, addr, len));
    end
  endfunction

  function automatic void check_writable(input logic [31:0] addr,
                                         input logic [BEAT_BYTES-1:0] strb);
    for (int i = 0; i < BEAT_BYTES; i++) begin
      if (strb[i] && !in_ranges(addr + i, writable_lo, writable_hi)) begin
        tb_fail($sformatf(
                "write to %h outside every writable range (beat %h, strb %h)", addr + i, addr, strb
                ));
        return;
      end
    end
  endfunction

  function automatic void commit_burst(input b_resp_t resp);
    for (int unsigned beat = 0; beat < resp.beats; beat++) begin
      write_beat(resp.addr + beat * BEAT_BYTES, resp.data[beat*BEAT_BITS+:BEAT_BITS],
                 resp.strb[beat*BEAT_BYTES+:BEAT_BYTES]);
    end
  endfunction

  function automatic void log_slots(input b_resp_t resp);
    logic [31:0] addr;
    for (int unsigned beat = 0; beat < resp.beats; beat++) begin
      addr = resp.addr + beat * BEAT_BYTES;
      if (watch_slot.exists(addr) && resp.strb[beat*BEAT_BYTES]) begin
        slot_log.push_back('{addr: addr, cycle: tb_cycle,
                           data: resp.data[beat*BEAT_BITS+:BEAT_BITS], issued: resp.issued,
                           err: resp.err});
      end
    end
  endfunction

  // write response of a job record due on one side of its budget, or at the drawn latency; the
  // margin keeps it clear of the four cycles between the record's grant and its AW
  function automatic longint unsigned record_due(input b_resp_t resp, input longint unsigned drawn);
    logic            [BEAT_BITS-1:0] beat;
    longint unsigned                 budget;
    longint unsigned                 cycles;
    longint unsigned                 target;
    longint unsigned                 earliest;
    beat = resp.data[BEAT_BITS-1:0];
    if (!late_steer || resp.beats != 1 || !resp.strb[0] || !watch_slot.exists(resp.addr)
        || !slot_budget.exists(resp.addr)) begin
      return drawn;
    end
    budget = slot_budget[resp.addr];
    cycles = 64'(beat[63:32]);
    if (beat[21] || cycles > budget) begin
      return drawn;
    end
    earliest = tb_cycle + 2 - resp.issued;
    late_share += late_pct;
    if (late_share < 100 && budget - cycles >= earliest + 64'(late_margin) + 16) begin
      target = budget - cycles - 64'(late_margin) - 64'(urand_range(0, 8));
    end else begin
      target = budget - cycles + 64'(late_margin) + 64'(urand_range(0, 8));
      late_share = late_share >= 100 ? late_share - 100 : 0;
    end
    return resp.issued + target;
  endfunction

  // the clock reads zero two cycles after the job's start and the scenario keeps the other ring idle, so
  // the response is due one cycle before the handshake at budget + offset
  function automatic longint unsigned edge_due(input b_resp_t resp, input longint unsigned drawn);
    logic            [BEAT_BITS-1:0] beat;
    int unsigned                     ring;
    int unsigned                     position;
    longint unsigned                 previous_done;
    longint unsigned                 start;
    longint unsigned                 target;
    beat = resp.data[BEAT_BITS-1:0];
    if (!edge_steer || resp.beats != 1 || !resp.strb[0] || !slot_hi.exists(resp.addr)
        || !slot_budget.exists(resp.addr) || beat[21]) begin
      return drawn;
    end
    ring = slot_hi[resp.addr] ? 1 : 0;

    // the predecessor's response must be known
    foreach (b_q[i]) begin
      if (slot_hi.exists(b_q[i].addr) && slot_hi[b_q[i].addr] == (ring == 1)) begin
        return drawn;
      end
    end
    position = 0;
    previous_done = 0;
    foreach (slot_log[i]) begin
      if (slot_hi.exists(slot_log[i].addr) && slot_hi[slot_log[i].addr] == (ring == 1)) begin
        position++;
        previous_done = slot_log[i].cycle;
      end
    end
    start = tb_top.u_sb.clock_start(ring, position, previous_done);
    if (start == 0) begin
      return drawn;
    end

    target = start + 2 + slot_budget[resp.addr] + 64'(edge_count[ring] % 2);
    if (target < tb_cycle + 1) begin
      return drawn;
    end
    edge_count[ring]++;
    edge_target[resp.addr] = target;
    return target - 1;
  endfunction

  // oldest entry of each id is eligible once due, pick one of them
  function automatic int pick_rd();
    bit seen[logic [3:0]];
    int candidates[$];
    foreach (rd_q[i]) begin
      if (!seen.exists(rd_q[i].id)) begin
        seen[rd_q[i].id] = 1'b1;
        if (rd_q[i].due <= tb_cycle) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    if (!resp_reorder) begin
      return candidates[0] == 0 ? 0 : -1;
    end
    return candidates[$urandom%candidates.size()];
  endfunction

  function automatic bit in_stall(input int unsigned period, input int unsigned len);
    return period != 0 && ((tb_cycle - tb_top.run_start) % 64'(period)) < 64'(len);
  endfunction

  function automatic bit ar_held();
    longint unsigned now;
    now = tb_cycle - tb_top.run_start;
    if (in_stall(ar_stall_period, ar_stall_len)) begin
      return 1'b1;
    end
    foreach (ar_stall_from[i]) begin
      if (now >= ar_stall_from[i] && now < ar_stall_to[i]) begin
        return 1'b1;
      end
    end
    return now >= ar_fetch_from && now < ar_fetch_to;
  endfunction

  // a fetch opens a window only once the last one has been closed for as long as it lasted
  function automatic void open_fetch_stall();
    longint unsigned now;
    now = tb_cycle - tb_top.run_start;
    if (ar_fetch_stall_len == 0 || (ar_fetch_stalls != 0 && now < 2 * ar_fetch_to - ar_fetch_from))
    begin
      return;
    end
    ar_fetch_from = now + 1 + 64'(urand_range(0, ar_fetch_stall_delay));
    ar_fetch_to = ar_fetch_from + 64'(urand_range(ar_fetch_stall_len / 2, ar_fetch_stall_len));
    ar_fetch_stalls++;
  endfunction

  function automatic int pick_b();
    bit seen[logic [3:0]];
    int candidates[$];
    // every response is held, or only those of one id
    if (tb_cycle < tb_top.run_start + hold_b_until && hold_b_id < 0) begin
      return -1;
    end
    if (in_stall(b_stall_period, b_stall_len)) begin
      if (b_q.size() != 0) begin
        b_stall_cycles++;
      end
      return -1;
    end
    foreach (b_q[i]) begin
      if (!seen.exists(b_q[i].id)) begin
        seen[b_q[i].id] = 1'b1;
        if (b_q[i].due <= tb_cycle && !(tb_cycle < tb_top.run_start + hold_b_until
                                         && int'(b_q[i].id) == hold_b_id)) begin
          candidates.push_back(i);
        end
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    if (!resp_reorder) begin
      return candidates[0] == 0 ? 0 : -1;
    end
    return candidates[$urandom%candidates.size()];
  endfunction

  // abandon everything outstanding, as the interconnect port does in reset
  function automatic void flush();
    aw_waiting = 1'b0;
    rd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    r_cur = -1;
    b_cur = -1;
  endfunction

  task automatic drive_r(input int index);
    rd_burst_t burst;
    burst = rd_q[index];
    rid_o <= burst.id;
    rdata_o <= burst.data[burst.sent*BEAT_BITS+:BEAT_BITS];
    rresp_o <= burst.err[burst.sent] ? 2'b10 : 2'b00;
    rlast_o <= (burst.sent + 1 == burst.beats);
    rvalid_o <= 1'b1;
  endtask

  initial begin
    r_cur = -1;
    b_cur = -1;
    awready_o = 1'b0;
    wready_o = 1'b0;
    arready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush();
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      rlast_o   <= 1'b0;
    end else begin
      // read address
      if (arvalid_i && arready_o) begin
        rd_burst_t burst;
        check_cmd("AR", arid_i, araddr_i, arlen_i, arsize_i, arburst_i);
        burst.id = arid_i;
        burst.addr = {araddr_i[31:6], 6'd0};
        burst.beats = (arlen_i > 8'd7) ? MAX_BEATS : int'(arlen_i) + 1;
        burst.due = batched(tb_cycle + 64'(draw_latency()));
        burst.sent = 0;
        burst.data = '0;
        burst.err = '0;
        for (int unsigned beat = 0; beat < burst.beats; beat++) begin
          logic [31:0] beat_addr;
          beat_addr = burst.addr + beat * BEAT_BYTES;
          burst.data[beat*BEAT_BITS+:BEAT_BITS] = peek_beat(beat_addr);
          if (burst_hits(beat_addr, 1, slverr_rd_lo, slverr_rd_hi)) begin
            burst.err[beat] = 1'b1;
            rd_errors_injected++;
          end
        end
        if (burst.err != '0) begin
          err_log.push_back('{write: 1'b0, id: burst.id, addr: burst.addr});
        end
        rd_q.push_back(burst);
        rd_bursts++;
        if (arid_i == 4'd0) begin
          open_fetch_stall();
        end
      end

      // read data
      if (rvalid_o && rready_i && rresp_o != 2'b00) begin
        tb_info($sformatf("R error response id %0d addr %h beat %0d", rid_o, rd_q[r_cur].addr,
                          rd_q[r_cur].sent));
      end
      if (rvalid_o && rready_i) begin
        rd_q[r_cur].sent++;
        rd_beats++;
        if (rd_q[r_cur].sent == rd_q[r_cur].beats) begin
          rd_q.delete(r_cur);
          r_cur = -1;
        end
      end
      if (!(rvalid_o && !rready_i)) begin
        rvalid_o <= 1'b0;
        rlast_o  <= 1'b0;
        if (r_cur < 0 || r_interleave) begin
          r_cur = pick_rd();
        end
        if (r_cur >= 0 && !chance(r_gap_pct)) begin
          drive_r(r_cur);
        end else if (r_interleave) begin
          r_cur = -1;
        end
      end

      // write address and data, with the cycle the address was first offered
      if (awvalid_i && !aw_waiting) begin
        aw_waiting = 1'b1;
        aw_since   = tb_cycle;
      end
      if (awvalid_i && awready_o) begin
        check_cmd("AW", awid_i, awaddr_i, awlen_i, awsize_i, awburst_i);
        aw_q.push_back('{id: awid_i, addr: {awaddr_i[31:6], 6'd0},
                       beats: (awlen_i > 8'd7) ? MAX_BEATS : int'(awlen_i) + 1, issued: aw_since});
        aw_waiting = 1'b0;
      end
      if (wvalid_i && wready_o) begin
        w_q.push_back('{data: wdata_i, strb: wstrb_i, last: wlast_i});
        wr_beats++;
      end
      while (aw_q.size() > 0 && w_q.size() >= aw_q[0].beats) begin
        aw_cmd_t cmd;
        b_resp_t resp;
        cmd = aw_q.pop_front();
        resp.id = cmd.id;
        resp.addr = cmd.addr;
        resp.beats = cmd.beats;
        resp.due = tb_cycle + 64'(draw_latency());
        resp.issued = cmd.issued;
        resp.data = '0;
        resp.strb = '0;
        for (int unsigned beat = 0; beat < cmd.beats; beat++) begin
          w_beat_t wbeat;
          wbeat = w_q.pop_front();
          if (wbeat.last != (beat + 1 == cmd.beats)) begin
            tb_fail($sformatf(
                    "W id %0d addr %h: WLAST %0d on beat %0d of %0d",
                    cmd.id,
                    cmd.addr,
                    wbeat.last,
                    beat,
                    cmd.beats
                    ));
          end
          check_writable(cmd.addr + beat * BEAT_BYTES, wbeat.strb);
          resp.data[beat*BEAT_BITS+:BEAT_BITS]   = wbeat.data;
          resp.strb[beat*BEAT_BYTES+:BEAT_BYTES] = wbeat.strb;
        end
        resp.err = burst_hits(cmd.addr, cmd.beats, slverr_wr_lo, slverr_wr_hi);
        resp.due = batched(edge_due(resp, record_due(resp, resp.due)));
        if (resp.err) begin
          wr_errors_injected++;
          err_log.push_back('{write: 1'b1, id: cmd.id, addr: cmd.addr});
        end else if (!write_at_b) begin
          commit_burst(resp);
        end
        b_q.push_back(resp);
        wr_bursts++;
      end

      // write response
      if (bvalid_o && bready_i && b_q[b_cur].err) begin
        tb_info($sformatf("B error response id %0d addr %h", b_q[b_cur].id, b_q[b_cur].addr));
      end
      if (bvalid_o && bready_i) begin
        if (write_at_b && !b_q[b_cur].err) begin
          commit_burst(b_q[b_cur]);
        end
        log_slots(b_q[b_cur]);
        b_q.delete(b_cur);
        b_cur = -1;
      end
      if (!(bvalid_o && !bready_i)) begin
        bvalid_o <= 1'b0;
        b_cur = pick_b();
        if (b_cur >= 0) begin
          bid_o <= b_q[b_cur].id;
          bresp_o <= b_q[b_cur].err ? 2'b10 : 2'b00;
          bvalid_o <= 1'b1;
        end
      end

      // ready signals for the next cycle
      if (in_stall(w_stall_period, w_stall_len) && (awvalid_i || wvalid_i)) begin
        w_stall_cycles++;
      end
      if (ar_held() && arvalid_i) begin
        ar_stall_cycles++;
      end
      arready_o <= chance(ar_ready_pct) && !ar_held();
      awready_o <= chance(aw_ready_pct) && !in_stall(w_stall_period, w_stall_len);
      wready_o  <= chance(w_ready_pct) && !in_stall(w_stall_period, w_stall_len);
    end
  end

endmodule
