module tb_top;
  import dlp_tb_pkg::*;

  localparam int unsigned POLL_INTERVAL = 64;
  localparam int unsigned DRAIN_QUIET = 256;
  localparam int unsigned MAX_SLVERR_RANGES = 64;
  localparam int unsigned MAX_AR_STALLS = 32;

  logic         clk_i = 1'b0;
  logic         rst_ni = 1'b1;

  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;

  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;

  logic         irq_hi;
  logic         irq_lo;
  logic         irq_err;
  logic [  2:0] irq_enable = '0;
  logic [  2:0] irq_enable_q = '0;
  logic [  2:0] irq_enable_q2 = '0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    tb_cycle <= tb_cycle + 1;
  end

  // an interrupt stays low while its enable is clear, with two cycles of grace after a write
  always @(posedge clk_i) begin
    irq_enable_q  <= irq_enable;
    irq_enable_q2 <= irq_enable_q;
    if (rst_ni && ({irq_err, irq_lo, irq_hi} & ~(irq_enable | irq_enable_q | irq_enable_q2)) != 3'd0)
    begin
      tb_fail($sformatf(
              "interrupt raised while disabled: hi %0d lo %0d err %0d", irq_hi, irq_lo, irq_err));
    end
  end

  dlp_top u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .irq_hi_o       (irq_hi),
      .irq_lo_o       (irq_lo),
      .irq_err_o      (irq_err)
  );

  dlp_apb_bfm u_apb (
      .clk_i    (clk_i),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  dlp_axi_mem_bfm u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  dlp_apb_mon u_apb_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  dlp_axi_mon u_axi_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .bvalid_i (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .irq_hi_i (irq_hi),
      .irq_lo_i (irq_lo),
      .irq_err_i(irq_err)
  );

  dlp_tb_engine_mon u_engine_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rlast_i  (rlast),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .bid_i    (bid),
      .bvalid_i (bvalid),
      .bready_i (bready)
  );

  dlp_tb_loopback u_loopback (
      .clk_i    (clk_i),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arvalid_i(arvalid),
      .arready_i(arready)
  );

  dlp_tb_write_once u_write_once (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wstrb_i  (wstrb),
      .wvalid_i (wvalid),
      .wready_i (wready)
  );

  dlp_tb_ar_mon u_ar_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pready_i (pready),
      .pslverr_i(pslverr),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .wdata_i  (wdata),
      .wvalid_i (wvalid),
      .wready_i (wready),
      .bid_i    (bid),
      .bvalid_i (bvalid),
      .bready_i (bready)
  );

  dlp_tb_scoreboard u_sb ();

  dlp_tb_watchdog u_watchdog (.clk_i(clk_i));

  dlp_tb_irq_mon u_irq_mon (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .paddr_i  (paddr),
      .psel_i   (psel),
      .penable_i(penable),
      .pwrite_i (pwrite),
      .pwdata_i (pwdata),
      .pstrb_i  (pstrb),
      .pready_i (pready),
      .pslverr_i(pslverr),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awvalid_i(awvalid),
      .awready_i(awready),
      .bid_i    (bid),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .arvalid_i(arvalid),
      .arready_i(arready),
      .rid_i    (rid),
      .rresp_i  (rresp),
      .rlast_i  (rlast),
      .rvalid_i (rvalid),
      .rready_i (rready),
      .irq_hi_i (irq_hi),
      .irq_lo_i (irq_lo),
      .irq_err_i(irq_err)
  );

  // run options
  string           test_name;
  string           vec_dir;
  int unsigned     seed;
  longint unsigned reset_at;
  int unsigned     reset_hold;
  bit              reset_pending;
  longint unsigned run_start;
  string           commands      [$];
  string           prologue      [$];
  string           epilogue      [$];
  bit              trace_apb;

  // doorbells of each ring (0 normal, 1 high) as the cycle their write ended and the entry count
  longint unsigned doorbell_end  [2] [$];
  int unsigned     doorbell_count[2] [$];

  // aborts placed against a job's record, with the cycle each was written
  typedef struct {
    int unsigned     ring;
    int unsigned     tag;
    int unsigned     target;
    int              planned;
    longint unsigned written;
  } record_abort_t;
  record_abort_t record_aborts[$];

  function automatic int unsigned plus_int(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) begin
      return value;
    end
    return fallback;
  endfunction

  function automatic void read_options();
    string range;
    logic [31:0] low;
    logic [31:0] high;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "unnamed";
    end
    if (!$value$plusargs("VEC=%s", vec_dir)) begin
      tb_fail("no +VEC=<vector directory> given");
    end
    seed = plus_int("SEED", 1);
    void'($urandom(seed));
    u_mem.lat_min = plus_int("LAT_MIN", 100);
    u_mem.lat_max = plus_int("LAT_MAX", 200);
    u_mem.ar_ready_pct = plus_int("AR_READY", 100);
    u_mem.aw_ready_pct = plus_int("AW_READY", 100);
    u_mem.w_ready_pct = plus_int("W_READY", 100);
    u_mem.r_gap_pct = plus_int("R_GAP", 0);
    u_mem.r_interleave = plus_int("R_INTERLEAVE", 0) != 0;
    u_mem.resp_reorder = plus_int("REORDER", 1) != 0;
    u_mem.write_at_b = plus_int("WRITE_AT_B", 0) != 0;
    u_mem.resp_batch = plus_int("RESP_BATCH", 0);
    u_mem.hold_b_until = 64'(plus_int("HOLD_B_UNTIL", 0));
    u_mem.hold_b_id = plus_int("HOLD_B_ID", -1);
    u_mem.w_stall_period = plus_int("W_STALL_PERIOD", 0);
    u_mem.w_stall_len = plus_int("W_STALL_LEN", 0);
    u_mem.b_stall_period = plus_int("B_STALL_PERIOD", 0);
    u_mem.b_stall_len = plus_int("B_STALL_LEN", 0);
    u_mem.ar_stall_period = plus_int("AR_STALL_PERIOD", 0);
    u_mem.ar_stall_len = plus_int("AR_STALL_LEN", 0);
    u_mem.ar_fetch_stall_len = plus_int("AR_FETCH_STALL_LEN", 0);
    u_mem.ar_fetch_stall_delay = plus_int("AR_FETCH_STALL_DELAY", 0);
    for (int i = 0; i < MAX_AR_STALLS; i++) begin
      if ($value$plusargs($sformatf("AR_STALL%0d=%%s", i), range)) begin
        longint unsigned window_start;
        longint unsigned window_end;
        if ($sscanf(
                range, "%d:%d", window_start, window_end
            ) == 2 && window_start < window_end) begin
          u_mem.ar_stall_from.push_back(window_start);
          u_mem.ar_stall_to.push_back(window_end);
        end else begin
          tb_fail($sformatf("bad +AR_STALL%0d window %s", i, range));
        end
      end
    end
    u_sb.allow_overrun = plus_int("ALLOW_OVERRUN", 0) != 0;
    u_mem.late_steer = plus_int("LATE_STEER", 0) != 0;
    u_mem.late_pct = plus_int("LATE_PCT", 50);
    u_mem.late_margin = plus_int("LATE_MARGIN", 16);
    u_mem.edge_steer = plus_int("EDGE_STEER", 0) != 0;
    u_sb.reachable_budget = 64'(2 * u_mem.lat_max + 64);
    u_watchdog.limit = 64'(plus_int("TIMEOUT", 2_000_000));
    reset_at = 64'(plus_int("RESET_AT", 0));
    reset_hold = plus_int("RESET_HOLD", 4);
    trace_apb = plus_int("TRACE_APB", 0) != 0;
    u_apb.back_to_back = plus_int("APB_BACK_TO_BACK", 0) != 0;
    reset_pending = reset_at != 0;
    for (int i = 0; i < MAX_SLVERR_RANGES; i++) begin
      if ($value$plusargs($sformatf("SLVERR_RD%0d=%%s", i), range)) begin
        if ($sscanf(range, "%h:%h", low, high) == 2) begin
          u_mem.slverr_rd_lo.push_back(low);
          u_mem.slverr_rd_hi.push_back(high);
        end else begin
          tb_fail($sformatf("bad +SLVERR_RD%0d range %s", i, range));
        end
      end
      if ($value$plusargs($sformatf("SLVERR_WR%0d=%%s", i), range)) begin
        if ($sscanf(range, "%h:%h", low, high) == 2) begin
          u_mem.slverr_wr_lo.push_back(low);
          u_mem.slverr_wr_hi.push_back(high);
        end else begin
          tb_fail($sformatf("bad +SLVERR_WR%0d range %s", i, range));
        end
      end
    end
  endfunction

  // vector files
  function automatic bit load_memory(input string path);
    string                 lines[$];
    int                    line_numbers[$];
    int                    line_no;
    string                 line;
    logic  [         31:0] addr;
    logic  [BEAT_BITS-1:0] data;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return 1'b0;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      if ($sscanf(line, "%h %h", addr, data) != 2 || addr[5:0] != 6'd0) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      u_mem.poke_beat(addr, data);
    end
    return 1'b1;
  endfunction

  function automatic bit load_writable(input string path);
    string        lines[$];
    int           line_numbers[$];
    int           line_no;
    string        line;
    logic  [31:0] low;
    logic  [31:0] high;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return 1'b0;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      if ($sscanf(line, "%h %h", low, high) != 2) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      u_mem.writable_lo.push_back(low);
      u_mem.writable_hi.push_back(high);
    end
    return 1'b1;
  endfunction

  function automatic bit load_program(input string path, ref string lines[$]);
    int line_numbers[$];
    return read_vector_lines(path, lines, line_numbers);
  endfunction

  function automatic longint unsigned run_cycle();
    return tb_cycle - run_start;
  endfunction

  // reset sequences
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic check_id_read(input string when);
    logic [31:0] data;
    bit          err;
    u_apb.apb_read(REG_ID, data, err);
    if (err || data != ID_VALUE) begin
      tb_fail($sformatf("ID read %s: got %h err %0d, expected %h", when, data, err, ID_VALUE));
    end
  endtask

  // power-on reset with an access already in its access phase when rst_ni rises
  task automatic power_on_reset();
    // a reset net that starts low sees no falling edge, so its flops keep their random value until
    // the first clock edge; assertions stay off over that edge and cover the rest of the reset
    $assertoff;
    #0.5;
    rst_ni = 1'b0;
    @(negedge clk_i);
    $asserton;
    wait_cycles(3);
    fork
      check_id_read("held through reset release");
      begin
        wait_cycles(3);
        @(negedge clk_i);
        rst_ni = 1'b1;
      end
    join
    run_start = tb_cycle;
  endtask

  // reset in mid-traffic, then an access in the first cycle after the logic leaves reset
  task automatic mid_traffic_reset();
    logic [31:0] data;
    bit          err;
    tb_info($sformatf("reset asserted in mid-traffic, %0d APB transfers so far", u_apb.transfers));
    #0.4;
    rst_ni = 1'b0;
    irq_enable = '0;
    wait_cycles(reset_hold);
    u_mem.clear_memory();
    u_mem.slot_log.delete();
    for (int ring = 0; ring < 2; ring++) begin
      doorbell_end[ring].delete();
      doorbell_count[ring].delete();
    end
    record_aborts.delete();
    u_sb.err_got.delete();
    u_mem.err_log.delete();
    void'(load_memory({vec_dir, "/mem.hex"}));
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(SYNC_CYCLES);
    run_start = tb_cycle;
    check_id_read("in the first cycle after reset");
    u_apb.apb_read(REG_Q_HI_BASE + RING_DONE, data, err);
    if (err || data != 32'd0) begin
      tb_fail($sformatf("Q_HI_DONE after reset: %h err %0d, expected 0", data, err));
    end
    u_apb.apb_read(REG_Q_LO_BASE + RING_DONE, data, err);
    if (err || data != 32'd0) begin
      tb_fail($sformatf("Q_LO_DONE after reset: %h err %0d, expected 0", data, err));
    end
    reset_pending = 1'b0;
  endtask

  function automatic bit reset_due();
    return reset_pending && run_cycle() >= reset_at;
  endfunction

  // the oldest error entry, kept for the comparison with the model before anything pops it
  task automatic capture_head(input string source, output bit valid);
    logic [31:0] head0;
    logic [31:0] head1;
    bit          err;
    u_apb.apb_read(REG_ERR_HEAD0, head0, err);
    valid = head0[31];
    if (err) begin
      tb_fail($sformatf("ERR_HEAD0 read answered PSLVERR (%s)", source));
    end
    if (!valid) begin
      if (head0 != 32'd0) begin
        tb_fail($sformatf("ERR_HEAD0 of an empty log reads %h (%s)", head0, source));
      end
      return;
    end
    u_apb.apb_read(REG_ERR_HEAD1, head1, err);
    u_sb.note_err_entry(head0, head1, source);
  endtask

  task automatic drain_errlog(input string source, output int unsigned count);
    bit valid;
    bit err;
    count = 0;
    forever begin
      capture_head(source, valid);
      if (!valid) begin
        break;
      end
      u_apb.apb_write(REG_ERR_POP, 32'd0, err);
      count++;
      if (count > 4 * ERR_LOG_DEPTH) begin
        tb_fail($sformatf("error log still not empty after %0d pops (%s)", count, source));
        break;
      end
    end
  endtask

  task automatic final_errlog();
    logic        [31:0] status;
    bit                 err;
    int unsigned        count;
    u_apb.apb_read(REG_ERR_STATUS, status, err);
    tb_info($sformatf("ERR_STATUS %h at the end of the test", status));
    drain_errlog("end of test", count);
    if (err || count != 32'(status[4:0])) begin
      tb_fail($sformatf("ERR_STATUS counted %0d entries (PSLVERR %0d), %0d were popped", status[4:0],
                        err, count));
    end
    u_sb.check_errlog(status[8]);
  endtask

  // PSLVERR against an optional OK or ERR token
  function automatic void check_slverr(input string response, input bit err, input string line);
    if ((response == "OK" && err) || (response == "ERR" && !err)) begin
      tb_fail($sformatf("'%s': PSLVERR %0d", line, err));
    end else if (response != "" && response != "OK" && response != "ERR") begin
      tb_fail($sformatf("'%s': unknown response token", line));
    end
  endfunction

  // the optional OK or ERR at the end of a command line
  function automatic string last_token(input string line);
    string token;
    int    stop;
    stop = line.len();
    while (stop > 0 && (line[stop-1] == "\n" || line[stop-1] == " " || line[stop-1] == "\r")) begin
      stop--;
    end
    token = "";
    for (int i = stop - 1; i >= 0 && line[i] != " "; i--) begin
      token = {line.substr(i, i), token};
    end
    return (token == "OK" || token == "ERR") ? token : "";
  endfunction

  function automatic int unsigned ring_block(input int unsigned ring);
    return ring == 1 ? 32'(REG_Q_HI_BASE) : 32'(REG_Q_LO_BASE);
  endfunction

  // index into the record log of the ring's job at a position, -1 before its record returned
  function automatic int record_index(input int unsigned ring, input int unsigned position);
    bit          member[int unsigned];
    int unsigned seen;
    foreach (u_sb.jobs[i]) begin
      if (u_sb.jobs[i].hi == (ring == 1)) begin
        member[u_sb.jobs[i].slot] = 1'b1;
      end
    end
    seen = 0;
    foreach (u_mem.slot_log[i]) begin
      if (!member.exists(u_mem.slot_log[i].addr)) begin
        continue;
      end
      if (seen == position) begin
        return i;
      end
      seen++;
    end
    return -1;
  endfunction

  // end of the doorbell write that made the ring's job at a position visible, 0 when none did
  function automatic longint unsigned doorbell_of(input int unsigned ring,
                                                  input int unsigned position);
    int unsigned covered;
    covered = 0;
    foreach (doorbell_count[ring][i]) begin
      covered += doorbell_count[ring][i];
      if (covered > position) begin
        return doorbell_end[ring][i];
      end
    end
    return 0;
  endfunction

  function automatic longint signed abort_offset(input record_abort_t abort);
    int index;
    index = record_index(abort.ring, abort.target);
    if (index < 0) begin
      return 0;
    end
    return longint'(abort.written) - longint'(u_mem.slot_log[index].issued);
  endfunction

  // every offset of the span must have been hit by an abort of the ring
  function automatic void check_abort_span(input int unsigned ring, input int low, input int high);
    bit hit[int];
    foreach (record_aborts[i]) begin
      if (record_aborts[i].ring == ring && record_index(ring, record_aborts[i].target) >= 0) begin
        hit[int'(abort_offset(record_aborts[i]))] = 1'b1;
      end
    end
    for (int offset = low; offset <= high; offset++) begin
      if (!hit.exists(offset)) begin
        tb_fail($sformatf(
                "ring %0d: no abort was written %0d cycles from its job's record AW", ring, offset
                ));
      end
    end
  endfunction

  function automatic void report_record_aborts();
    int index;
    int unsigned claimed;
    claimed = 0;
    foreach (record_aborts[i]) begin
      index = record_index(record_aborts[i].ring, record_aborts[i].target);
      if (index < 0) begin
        tb_fail($sformatf(
                "abort of tag %0d: job %0d of ring %0d wrote no record",
                record_aborts[i].tag,
                record_aborts[i].target,
                record_aborts[i].ring
                ));
        continue;
      end
      claimed += u_mem.slot_log[index].data[18] ? 1 : 0;
      tb_info($sformatf(
              "abort of tag %0d on ring %0d: planned %0d, written %0d cycles from the record AW of job %0d, %s",
              record_aborts[i].tag,
              record_aborts[i].ring,
              record_aborts[i].planned,
              abort_offset(
                  record_aborts[i]
              ),
              record_aborts[i].target,
              u_mem.slot_log[index].data[18] ? "job aborted" : "job completed"
              ));
    end
    if (record_aborts.size() != 0) begin
      tb_info($sformatf(
              "aborts against records: %0d written, %0d claimed their job",
              record_aborts.size(),
              claimed
              ));
    end
  endfunction

  function automatic bit pin_matches(input string level, input logic value);
    return level == "-" || (level == "1" && value) || (level == "0" && !value);
  endfunction

  // WAITDONE and WAITPEND polls
  task automatic wait_ring(input string op, input string ring, input int unsigned count,
                           output bit interrupted);
    logic            [31:0] addr;
    logic            [31:0] got;
    bit                     err;
    bit                     reached;
    longint unsigned        limit;
    interrupted = 1'b0;
    if (op == "WAITDONE") begin
      addr = {20'd0, (ring == "hi" ? REG_Q_HI_BASE : REG_Q_LO_BASE) + RING_DONE};
    end else begin
      addr = ring_block(ring == "hi" ? 1 : 0) + 32'(RING_STATUS);
    end
    limit = tb_cycle + u_watchdog.limit;
    forever begin
      u_apb.apb_read(addr[11:0], got, err);
      if (op == "WAITDONE") begin
        reached = got[9:0] == count[9:0];
      end else begin
        reached = !err && 32'(got[10:0]) <= count;
      end
      if (reached) begin
        break;
      end
      if (reset_due()) begin
        interrupted = 1'b1;
        return;
      end
      if (tb_cycle > limit) begin
        if (op == "WAITDONE") begin
          tb_fail($sformatf(
                  "WAITDONE %s %0d: completion index stuck at %0d", ring, count, got[9:0]));
        end else begin
          tb_fail($sformatf(
                  "WAITPEND %s %0d: pending entries stuck at %0d", ring, count, got[10:0]));
        end
        break;
      end
      wait_cycles(POLL_INTERVAL);
    end
  endtask

  // program interpreter, returns early when a mid-traffic reset falls due
  task automatic run_program(ref string lines[$], input string source, output bit interrupted);
    string                           op;
    string                           ring;
    string                           response;
    logic            [          2:0] enable_before;
    string                           pins          [3];
    logic            [         31:0] addr;
    logic            [         31:0] data;
    logic            [         31:0] mask;
    logic            [         31:0] got;
    logic            [          3:0] strb;
    longint unsigned                 at;
    int unsigned                     count;
    longint unsigned                 limit;
    bit                              err;
    bit                              popped;
    logic            [BEAT_BITS-1:0] beat;
    int                              offset;
    int                              span_high;
    int unsigned                     reference;
    int unsigned                     target;
    int unsigned                     ring_index;
    int                              ref_record;
    longint unsigned                 due;
    interrupted = 1'b0;
    foreach (lines[i]) begin
      if (reset_due()) begin
        interrupted = 1'b1;
        return;
      end
      response = last_token(lines[i]);
      if (trace_apb) begin
        tb_info($sformatf("%s: %s", source, lines[i].substr(0, lines[i].len() - 2)));
      end
      void'($sscanf(lines[i], "%s", op));
      case (op)
        "W": begin
          if ($sscanf(lines[i], "%s %h %h", op, addr, data) != 3) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          // a new enable may take effect from the access phase, before PREADY
          enable_before = irq_enable;
          if (addr[11:0] == REG_IRQ_ENABLE) begin
            irq_enable = irq_enable | data[2:0];
          end
          if (addr[11:0] == REG_ERR_POP) begin
            capture_head(source, popped);
          end
          u_apb.apb_write(addr[11:0], data, err);
          check_slverr(response, err, lines[i]);
          if (err && response == "") begin
            tb_info($sformatf("APB write %h = %h answered PSLVERR", addr, data));
          end
          if ((addr[11:0] == REG_Q_HI_BASE + RING_DB || addr[11:0] == REG_Q_LO_BASE + RING_DB)
              && !err && data[10:0] != 11'd0) begin
            ring_index = addr[11:0] == REG_Q_HI_BASE + RING_DB ? 1 : 0;
            doorbell_end[ring_index].push_back(tb_cycle);
            doorbell_count[ring_index].push_back(32'(data[10:0]));
          end
          if (addr[11:0] == REG_IRQ_ENABLE) begin
            irq_enable = err ? enable_before : data[2:0];
          end
        end
        "WS": begin
          if ($sscanf(lines[i], "%s %h %h %h", op, addr, data, strb) != 4) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          u_apb.apb_write_strb(addr[11:0], data, strb, err);
          check_slverr(response, err, lines[i]);
        end
        "R": begin
          if ($sscanf(lines[i], "%s %h %h %h", op, addr, data, mask) != 4) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          u_apb.apb_read(addr[11:0], got, err);
          check_slverr(response, err, lines[i]);
          if (((got ^ data) & mask) != 32'd0) begin
            tb_fail(
                $sformatf(
                "APB read %h: expected %h mask %h, got %h (PSLVERR %0d)", addr, data, mask, got, err
                ));
          end
        end
        "PIN": begin
          if ($sscanf(lines[i], "%s %s %s %s", op, pins[0], pins[1], pins[2]) != 4) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          @(posedge clk_i);
          if (!pin_matches(
                  pins[0], irq_hi
              ) || !pin_matches(
                  pins[1], irq_lo
              ) || !pin_matches(
                  pins[2], irq_err
              )) begin
            tb_fail($sformatf(
                    "'%s': interrupts hi %0d lo %0d err %0d", lines[i], irq_hi, irq_lo, irq_err));
          end
        end
        "AT": begin
          if ($sscanf(lines[i], "%s %d", op, at) != 2) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          while (run_cycle() < at) begin
            if (reset_due()) begin
              interrupted = 1'b1;
              return;
            end
            @(posedge clk_i);
          end
        end
        "WAITDONE", "WAITPEND": begin
          if ($sscanf(
                  lines[i], "%s %s %d", op, ring, count
              ) != 3 || !(ring == "hi" || ring == "lo")) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          wait_ring(op, ring, count, interrupted);
          if (interrupted) begin
            return;
          end
        end
        "MEM": begin
          // software writing a descriptor into a slot it has seen freed
          if ($sscanf(lines[i], "%s %h %h", op, addr, beat) != 3 || addr[5:0] != 6'd0) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          u_mem.poke_beat(addr, beat);
        end
        "ABORTREC": begin
          // the reference job ran alone from its doorbell as the target does, so its doorbell to
          // record time places the abort against the target's record
          if ($sscanf(
                  lines[i], "%s %s %h %d %d %d", op, ring, data, offset, reference, target
              ) != 6 || !(ring == "hi" || ring == "lo")) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          ring_index = ring == "hi" ? 1 : 0;
          ref_record = record_index(ring_index, reference);
          if (ref_record < 0 || doorbell_end[ring_index].size() == 0) begin
            tb_fail($sformatf("'%s': the reference job has no record yet", lines[i]));
            continue;
          end
          due = doorbell_end[ring_index][$] + u_mem.slot_log[ref_record].issued -
              doorbell_of(ring_index, reference);
          due = 64'(longint'(due) + longint'(offset));
          while (tb_cycle + 64'(APB_WRITE_CYCLES) < due) begin
            if (reset_due()) begin
              interrupted = 1'b1;
              return;
            end
            @(posedge clk_i);
          end
          addr = ring_block(ring_index) + 32'(RING_ABORT);
          u_apb.apb_write(addr[11:0], data, err);
          check_slverr("OK", err, lines[i]);
          record_aborts.push_back('{ring: ring_index, tag: 32'(data[7:0]), target: target,
                                  planned: offset, written: tb_cycle});
        end
        "ABORTSPAN": begin
          if ($sscanf(
                  lines[i], "%s %s %d %d", op, ring, offset, span_high
              ) != 4 || !(ring == "hi" || ring == "lo")) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          check_abort_span(ring == "hi" ? 1 : 0, offset, span_high);
        end
        "NOTE": begin
          tb_info(lines[i].substr(5, lines[i].len() - 2));
        end
        "ERRLOG": begin
          drain_errlog(source, count);
        end
        "HAMMER": begin
          // the same write back to back, for clears that meet a set in one cycle
          if ($sscanf(lines[i], "%s %h %h %d", op, addr, data, at) != 4) begin
            tb_fail($sformatf("%s: cannot parse '%s'", source, lines[i]));
            continue;
          end
          limit = run_cycle() + at;
          while (run_cycle() < limit) begin
            if (reset_due()) begin
              interrupted = 1'b1;
              return;
            end
            u_apb.apb_write(addr[11:0], data, err);
          end
        end
        "END": begin
          return;
        end
        default: begin
          tb_fail($sformatf("%s: unknown command '%s'", source, lines[i]));
        end
      endcase
    end
    tb_fail($sformatf("%s: no END", source));
  endtask

  // let outstanding traffic finish before memory is compared
  task automatic drain();
    int unsigned quiet;
    quiet = 0;
    while (quiet < DRAIN_QUIET) begin
      @(posedge clk_i);
      if (u_mem.idle() && !arvalid && !awvalid && !wvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  initial begin
    bit    interrupted;
    string path;
    read_options();
    void'(load_memory({vec_dir, "/mem.hex"}));
    void'(load_writable({vec_dir, "/writable.txt"}));
    void'(u_sb.load_expect({vec_dir, "/expect.hex"}));
    void'(u_sb.load_jobs({vec_dir, "/jobs.txt"}));
    void'(u_sb.load_errlog({vec_dir, "/errlog.txt"}));
    void'(u_sb.load_unaborted({vec_dir, "/unaborted.txt"}));
    void'(load_program({vec_dir, "/apb.txt"}, commands));
    if ($value$plusargs("APB_PRE=%s", path)) begin
      void'(load_program(path, prologue));
    end
    if ($value$plusargs("APB_POST=%s", path)) begin
      void'(load_program(path, epilogue));
    end
    tb_info($sformatf(
            "test %s seed %0d vectors %s: %0d expected beats, %0d jobs",
            test_name,
            seed,
            vec_dir,
            u_sb.expect_q.size(),
            u_sb.jobs.size()
            ));
    foreach (u_sb.jobs[i]) begin
      u_mem.watch_slot[u_sb.jobs[i].slot] = 1'b1;
      u_mem.slot_budget[u_sb.jobs[i].slot] = u_sb.jobs[i].budget;
      u_mem.slot_hi[u_sb.jobs[i].slot] = u_sb.jobs[i].hi;
    end

    power_on_reset();
    if (prologue.size() > 0) begin
      run_program(prologue, "prologue", interrupted);
    end
    do begin
      run_program(commands, "apb.txt", interrupted);
      if (interrupted) begin
        mid_traffic_reset();
      end
    end while (interrupted);
    if (reset_pending) begin
      tb_fail($sformatf("reset at cycle %0d never fell due, the program ended first", reset_at));
    end
    if (epilogue.size() > 0) begin
      run_program(epilogue, "epilogue", interrupted);
    end

    drain();
    final_errlog();
    u_irq_mon.report();
    if (plus_int("IRQ_PHASES", 0) != 0) begin
      for (int b = 0; b < 2; b++) begin
        if (!u_irq_mon.phases_covered(b, u_irq_mon.clear_period())) begin
          tb_fail($sformatf("interrupt %0d: completions did not meet the clears in all %0d phases", b,
                            u_irq_mon.clear_period()));
        end
      end
    end
    u_sb.check_memory();
    u_sb.check_unaborted();
    u_sb.check_records();
    report_record_aborts();
    if (u_mem.w_stall_period != 0 || u_mem.b_stall_period != 0) begin
      tb_info($sformatf(
              "write channel held off for %0d cycles with AW or W waiting, B for %0d",
              u_mem.w_stall_cycles,
              u_mem.b_stall_cycles
              ));
    end
    if (u_mem.ar_stall_period != 0 || u_mem.ar_stall_from.size() != 0
        || u_mem.ar_fetch_stall_len != 0) begin
      tb_info($sformatf(
              "read address channel held off for %0d cycles with AR waiting, %0d windows opened by descriptor fetches",
              u_mem.ar_stall_cycles,
              u_mem.ar_fetch_stalls
              ));
    end
    u_engine_mon.report();
    u_ar_mon.report();
    u_loopback.report();
    u_write_once.report();
    tb_info($sformatf(
            "AXI: %0d read bursts, %0d write bursts, %0d read and %0d write errors injected",
            u_mem.rd_bursts,
            u_mem.wr_bursts,
            u_mem.rd_errors_injected,
            u_mem.wr_errors_injected
            ));
    if (tb_errors == 0) begin
      $display("TEST PASSED %s seed %0d at cycle %0d", test_name, seed, tb_cycle);
    end else begin
      $display("TEST FAILED %s seed %0d: %0d errors", test_name, seed, tb_errors);
    end
    $finish;
  end

endmodule
