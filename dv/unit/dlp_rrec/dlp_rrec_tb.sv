module dlp_rrec_tb;
  import dlp_pkg::*;

  localparam int unsigned MAX_CASES = 256;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam longint unsigned STALL_CYCLES = 200_000;
  localparam int unsigned LATENCY_MAX = 200;
  localparam int unsigned WAIT_TIMEOUT = 100_000;
  localparam real PERF_MIN_RATE = 63.0;

  typedef struct {
    int unsigned id;
    int unsigned prio;
    int unsigned bg;
    int unsigned z;
    int unsigned kp;
    int unsigned fillers;
    int unsigned ncb;
    int unsigned k0;
    int unsigned rv;
    int unsigned qm;
    int unsigned e;
    int unsigned llr_addr;
    int unsigned harq_in;
    int unsigned harq_out;
    int unsigned combine;
    int unsigned write;
    int unsigned err;
    int unsigned err_beat;
    int unsigned wait_kind;
    int unsigned perf;
    int unsigned fin_count;
    int unsigned fin_offset;
    int unsigned harq_count;
    int unsigned harq_offset;
    string name;
  } case_t;

  class wr_burst_c;
    longint unsigned due;
    int unsigned addr[$];
    byte unsigned data[$];
  endclass

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  bit perf_mode;
  int unsigned perf_latency;
  bit trace;
  bit offer_in_reset;

  case_t cases[MAX_CASES];
  int unsigned case_count;
  byte unsigned exp_value[$];
  bit exp_filler[$];
  byte unsigned exp_harq[$];
  byte unsigned mem[int unsigned];
  bit err_beats[int unsigned];
  int unsigned last_writer[int unsigned];
  bit case_done[MAX_CASES];
  longint unsigned case_push_cycle[MAX_CASES];
  longint unsigned case_done_cycle[MAX_CASES];
  longint unsigned first_llr_cycle[2];
  longint unsigned last_llr_cycle[2];
  int unsigned done_count;
  int unsigned progress_count;
  longint unsigned progress_cycle;

  // DUT ports
  logic [1:0] jobq_rrec_task_valid;
  logic [1:0] jobq_rrec_task_ready;
  dlp_cb_task_t [1:0] jobq_rrec_task;
  logic [1:0] rrec_axi_llr_cmd_valid;
  logic [1:0] rrec_axi_llr_cmd_ready;
  dlp_rd_cmd_t [1:0] rrec_axi_llr_cmd;
  logic [1:0] axi_rrec_llr_beat_valid;
  logic [1:0] axi_rrec_llr_beat_ready;
  dlp_rd_beat_t [1:0] axi_rrec_llr_beat;
  logic [1:0] harq_axi_rd_cmd_valid;
  logic [1:0] harq_axi_rd_cmd_ready;
  dlp_rd_cmd_t [1:0] harq_axi_rd_cmd;
  logic [1:0] axi_harq_rd_beat_valid;
  logic [1:0] axi_harq_rd_beat_ready;
  dlp_rd_beat_t [1:0] axi_harq_rd_beat;
  logic [1:0] harq_axi_wr_cmd_valid;
  logic [1:0] harq_axi_wr_cmd_ready;
  dlp_wr_cmd_t [1:0] harq_axi_wr_cmd;
  logic [1:0] harq_axi_wr_beat_valid;
  logic [1:0] harq_axi_wr_beat_ready;
  dlp_wr_beat_t [1:0] harq_axi_wr_beat;
  logic [1:0] axi_harq_wr_resp_valid;
  logic [1:0] axi_harq_wr_resp_err;
  logic [1:0] harq_axi_wb_open;
  logic [1:0][JOB_IDX_W-1:0] harq_axi_wb_job;
  logic [1:0] rrec_core_task_valid;
  logic [1:0] rrec_core_task_ready;
  dlp_cb_task_t [1:0] rrec_core_task;
  logic rrec_core_beat_valid;
  logic rrec_core_beat_ready;
  dlp_fin_beat_t rrec_core_beat;

  dlp_front dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .jobq_rrec_task_valid_i   (jobq_rrec_task_valid),
      .jobq_rrec_task_ready_o   (jobq_rrec_task_ready),
      .jobq_rrec_task_i         (jobq_rrec_task),
      .rrec_axi_llr_cmd_valid_o (rrec_axi_llr_cmd_valid),
      .rrec_axi_llr_cmd_ready_i (rrec_axi_llr_cmd_ready),
      .rrec_axi_llr_cmd_o       (rrec_axi_llr_cmd),
      .axi_rrec_llr_beat_valid_i(axi_rrec_llr_beat_valid),
      .axi_rrec_llr_beat_ready_o(axi_rrec_llr_beat_ready),
      .axi_rrec_llr_beat_i      (axi_rrec_llr_beat),
      .harq_axi_rd_cmd_valid_o  (harq_axi_rd_cmd_valid),
      .harq_axi_rd_cmd_ready_i  (harq_axi_rd_cmd_ready),
      .harq_axi_rd_cmd_o        (harq_axi_rd_cmd),
      .axi_harq_rd_beat_valid_i (axi_harq_rd_beat_valid),
      .axi_harq_rd_beat_ready_o (axi_harq_rd_beat_ready),
      .axi_harq_rd_beat_i       (axi_harq_rd_beat),
      .harq_axi_wr_cmd_valid_o  (harq_axi_wr_cmd_valid),
      .harq_axi_wr_cmd_ready_i  (harq_axi_wr_cmd_ready),
      .harq_axi_wr_cmd_o        (harq_axi_wr_cmd),
      .harq_axi_wr_beat_valid_o (harq_axi_wr_beat_valid),
      .harq_axi_wr_beat_ready_i (harq_axi_wr_beat_ready),
      .harq_axi_wr_beat_o       (harq_axi_wr_beat),
      .axi_harq_wr_resp_valid_i (axi_harq_wr_resp_valid),
      .axi_harq_wr_resp_err_i   (axi_harq_wr_resp_err),
      .harq_axi_wb_open_o       (harq_axi_wb_open),
      .harq_axi_wb_job_o        (harq_axi_wb_job),
      .rrec_core_task_valid_o   (rrec_core_task_valid),
      .rrec_core_task_ready_i   (rrec_core_task_ready),
      .rrec_core_task_o         (rrec_core_task),
      .rrec_core_beat_valid_o   (rrec_core_beat_valid),
      .rrec_core_beat_ready_i   (rrec_core_beat_ready),
      .rrec_core_beat_o         (rrec_core_beat)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || cycle > progress_cycle + STALL_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles, %0d of %0d code blocks done", cycle, done_count,
               case_count);
      $finish;
    end
    if (done_count != progress_count) begin
      progress_count <= done_count;
      progress_cycle <= cycle;
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 40) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  function automatic bit chance(input int unsigned percent);
    return perf_mode || (($urandom % 100) < percent);
  endfunction

  // vector file
  function automatic int unsigned read_hex(input int fd);
    int unsigned value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $display("FAIL: vector file ends early");
      $finish;
    end
    return value;
  endfunction

  task automatic load_cases(input string path);
    int fd;
    int unsigned count;
    int unsigned ncb64;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    case_count = read_hex(fd);
    if (case_count > MAX_CASES) begin
      $display("FAIL: %0d cases, the bench holds %0d", case_count, MAX_CASES);
      $finish;
    end
    for (int index = 0; index < int'(case_count); index++) begin
      case_t c;
      string tag;
      void'($fscanf(fd, "%s", tag));
      c.id = read_hex(fd);
      c.prio = read_hex(fd);
      c.bg = read_hex(fd);
      c.z = read_hex(fd);
      c.kp = read_hex(fd);
      c.fillers = read_hex(fd);
      c.ncb = read_hex(fd);
      c.k0 = read_hex(fd);
      c.rv = read_hex(fd);
      c.qm = read_hex(fd);
      c.e = read_hex(fd);
      c.llr_addr = read_hex(fd);
      c.harq_in = read_hex(fd);
      c.harq_out = read_hex(fd);
      c.combine = read_hex(fd);
      c.write = read_hex(fd);
      c.err = read_hex(fd);
      c.err_beat = read_hex(fd);
      c.wait_kind = read_hex(fd);
      c.perf = read_hex(fd);
      void'(read_hex(fd));
      void'($fscanf(fd, "%s", c.name));

      count = read_hex(fd);
      for (int unsigned i = 0; i < count; i++) begin
        mem[c.llr_addr+i] = 8'(read_hex(fd));
      end
      count = read_hex(fd);
      for (int unsigned i = 0; i < count; i++) begin
        mem[c.harq_in+i] = 8'(read_hex(fd));
      end
      c.fin_count = read_hex(fd);
      c.fin_offset = exp_value.size();
      count = read_hex(fd);
      for (int unsigned i = 0; i < count; i++) begin
        exp_value.push_back(8'(read_hex(fd)));
      end
      count = read_hex(fd);
      for (int unsigned i = 0; i < count; i++) begin
        exp_filler.push_back(read_hex(fd) != 0);
      end
      c.harq_count  = read_hex(fd);
      c.harq_offset = exp_harq.size();
      for (int unsigned i = 0; i < c.harq_count; i++) begin
        exp_harq.push_back(8'(read_hex(fd)));
      end

      // untouched HARQ-out bytes keep a marker
      ncb64 = (c.ncb + 63) / 64 * 64;
      for (int unsigned i = 0; i < ncb64; i++) begin
        if (!mem.exists(c.harq_out + i)) begin
          mem[c.harq_out+i] = 8'hEE;
        end
      end
      if (c.err != 0) begin
        err_beats[c.err_beat] = 1'b1;
      end
      if (c.write != 0 && c.err == 0) begin
        last_writer[c.harq_out] = index;
      end
      cases[index] = c;
    end
    $fclose(fd);
  endtask

  function automatic dlp_cb_task_t make_task(input case_t c);
    dlp_cb_task_t t;
    t = '0;
    t.prio = c.prio[0];
    t.job = dlp_pkg::JOB_IDX_W'(c.id[0]);
    t.slot = RING_IDX_W'(c.id);
    t.c = 8'd1;
    t.first_cb = 1'b1;
    t.last_cb = 1'b1;
    t.bg = c.bg[0];
    t.z = Z_W'(c.z);
    t.ils = z_to_ils(Z_W'(c.z));
    t.rv = 2'(c.rv);
    t.qm = 4'(c.qm);
    t.kp = KP_W'(c.kp);
    t.fillers = KP_W'(c.fillers);
    t.ncb = NCB_W'(c.ncb);
    t.k0 = NCB_W'(c.k0);
    t.e = E_W'(c.e);
    t.llr_addr = c.llr_addr;
    t.harq_in_addr = c.harq_in;
    t.harq_out_addr = c.harq_out;
    t.out_addr = 32'h7000_0000 + c.id * 32'h1000;
    t.status_addr = 32'h7800_0000 + c.id * 4;
    t.harq_combine = (c.combine != 0);
    t.harq_write = (c.write != 0);
    t.max_it = 5'd8;
    t.cap = 5'd6;
    t.offset = 4'd2;
    return t;
  endfunction

  // task drivers, one per ring
  int unsigned pushed_queue[2][$];

  // task ports, driven from one clocked process
  int unsigned offer_queue[2][$];
  int unsigned offer_case[2];
  bit case_pushed[MAX_CASES];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int prio = 0; prio < 2; prio++) begin
        if (offer_in_reset && !jobq_rrec_task_valid[prio] && offer_queue[prio].size() != 0) begin
          offer_case[prio] = offer_queue[prio].pop_front();
          jobq_rrec_task[prio] <= make_task(cases[offer_case[prio]]);
          jobq_rrec_task_valid[prio] <= 1'b1;
        end else if (!offer_in_reset) begin
          jobq_rrec_task_valid[prio] <= 1'b0;
        end
      end
    end else begin
      for (int prio = 0; prio < 2; prio++) begin
        if (jobq_rrec_task_valid[prio] && jobq_rrec_task_ready[prio]) begin
          case_push_cycle[offer_case[prio]] = cycle;
          case_pushed[offer_case[prio]] = 1'b1;
          pushed_queue[prio].push_back(offer_case[prio]);
          if (trace) $display("trace %0d: push slot %0d ring %0d", cycle, offer_case[prio], prio);
          jobq_rrec_task_valid[prio] <= 1'b0;
        end
        if ((!jobq_rrec_task_valid[prio] || jobq_rrec_task_ready[prio])
            && offer_queue[prio].size() != 0) begin
          offer_case[prio] = offer_queue[prio].pop_front();
          jobq_rrec_task[prio] <= make_task(cases[offer_case[prio]]);
          jobq_rrec_task_valid[prio] <= 1'b1;
        end
      end
    end
  end

  task automatic push_task(input int unsigned index);
    offer_queue[cases[index].prio].push_back(index);
    while (!case_pushed[index]) @(posedge clk);
  endtask

  task automatic wait_lo_phase(input int unsigned kind);
    int unsigned waited;
    waited = 0;
    while (waited < WAIT_TIMEOUT) begin
      @(posedge clk);
      waited++;
      if ((kind == 1) && dut.u_harq.harq_axi_rd_cmd_valid_o[PRIO_LO]) return;
      if ((kind == 2) && dut.u_rrec.ctx_fetch_run[PRIO_LO]) return;
      if ((kind == 3) && dut.u_rrec.ctx_fin_start[PRIO_LO]) return;
    end
    fail($sformatf("normal ring never reached phase %0d", kind));
  endtask

  task automatic drive_ring(input int unsigned prio, input int unsigned first,
                            input int unsigned last);
    for (int unsigned index = first; index <= last; index++) begin
      if (cases[index].prio != prio) continue;
      if (!perf_mode) begin
        repeat ($urandom % 20) @(posedge clk);
      end
      if (cases[index].wait_kind != 0) begin
        wait_lo_phase(cases[index].wait_kind);
      end
      push_task(index);
    end
  endtask

  // read memory model, one per read client
  typedef struct {
    int unsigned addr;
    int unsigned beats;
    longint unsigned due;
  } rd_req_t;

  rd_req_t rd_queue[4][$];
  int unsigned rd_beat[4];
  int unsigned wr_outstanding[2];

  function automatic dlp_rd_beat_t make_rd_beat(input int unsigned addr, input bit last);
    dlp_rd_beat_t beat;
    for (int i = 0; i < 64; i++) begin
      beat.data[8*i+:8] = mem.exists(addr + i) ? mem[addr+i] : 8'(addr + i * 7);
    end
    beat.err  = err_beats.exists(addr);
    beat.last = last;
    return beat;
  endfunction

  function automatic int unsigned latency();
    return perf_mode ? perf_latency : 1 + ($urandom % LATENCY_MAX);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rrec_axi_llr_cmd_ready  <= '0;
      harq_axi_rd_cmd_ready   <= '0;
      axi_rrec_llr_beat_valid <= '0;
      axi_harq_rd_beat_valid  <= '0;
    end else begin
      for (int client = 0; client < 4; client++) begin
        logic cmd_valid;
        logic cmd_ready;
        dlp_rd_cmd_t cmd;
        logic beat_valid;
        logic beat_ready;
        int prio;
        prio = client % 2;
        if (client < 2) begin
          cmd_valid = rrec_axi_llr_cmd_valid[prio];
          cmd_ready = rrec_axi_llr_cmd_ready[prio];
          cmd = rrec_axi_llr_cmd[prio];
          beat_valid = axi_rrec_llr_beat_valid[prio];
          beat_ready = axi_rrec_llr_beat_ready[prio];
        end else begin
          cmd_valid = harq_axi_rd_cmd_valid[prio];
          cmd_ready = harq_axi_rd_cmd_ready[prio];
          cmd = harq_axi_rd_cmd[prio];
          beat_valid = axi_harq_rd_beat_valid[prio];
          beat_ready = axi_harq_rd_beat_ready[prio];
          if (cmd_valid && cmd_ready && harq_write_pending(prio, cmd.addr, cmd.len + 1)) begin
            fail($sformatf(
                 "HARQ read %h of ring %0d issued with an overlapping write outstanding",
                 cmd.addr,
                 prio
                 ));
          end
        end

        // commands
        if (cmd_valid && cmd_ready) begin
          if ((cmd.addr % 64) != 0 || ((cmd.addr % 512) + (cmd.len + 1) * 64 > 512)) begin
            fail($sformatf("read burst %h len %0d breaks the burst rules", cmd.addr, cmd.len));
          end
          rd_queue[client].push_back('{addr: cmd.addr, beats: cmd.len + 1, due: cycle + latency()
                                     });
        end
        if (client < 2) begin
          // normal-ring commands are granted slowly and never while the high ring loads,
          // as an arbiter serving the high ring first can do
          rrec_axi_llr_cmd_ready[prio] <= (prio == PRIO_HI) ? chance(
              70
          ) : chance(
              4
          ) && !dut.u_rrec.ctx_loading[PRIO_HI];
        end else begin
          harq_axi_rd_cmd_ready[prio] <= chance(70);
        end

        // beats, in command order, with gaps
        if (beat_valid && beat_ready) begin
          if (client < 2) begin
            if (first_llr_cycle[prio] == 0) first_llr_cycle[prio] = cycle;
            last_llr_cycle[prio] = cycle;
          end
          rd_beat[client]++;
          if (rd_beat[client] == rd_queue[client][0].beats) begin
            void'(rd_queue[client].pop_front());
            rd_beat[client] = 0;
          end
        end
        if (!beat_valid || beat_ready) begin
          logic present;
          dlp_rd_beat_t beat;
          present = (rd_queue[client].size() != 0) && chance(85);
          if (present) present = (rd_queue[client][0].due <= cycle);
          if (present) begin
            beat = make_rd_beat(
              rd_queue[client][0].addr + rd_beat[client] * 64,
              rd_beat[client] == rd_queue[client][0].beats - 1
            );
          end else begin
            beat = '0;
          end
          if (client < 2) begin
            axi_rrec_llr_beat_valid[prio] <= present;
            axi_rrec_llr_beat[prio] <= beat;
          end else begin
            axi_harq_rd_beat_valid[prio] <= present;
            axi_harq_rd_beat[prio] <= beat;
          end
        end
      end
    end
  end

  // write memory model, bytes land when the response is given
  typedef struct {
    int unsigned addr;
    int unsigned beats;
  } wr_req_t;

  wr_req_t wr_cmds[2][$];
  int unsigned wr_beat[2];
  wr_burst_c wr_open[2];
  wr_burst_c wr_resp[2][$];
  bit wr_in_burst[2];
  int unsigned wb_queue[2][$];
  int unsigned wb_beats_left[2];

  // a write burst of the ring whose response has not returned, overlapping a read burst
  function automatic bit harq_write_pending(input int prio, input int unsigned addr,
                                            input int unsigned beats);
    foreach (wr_cmds[prio][i]) begin
      if ((wr_cmds[prio][i].addr < addr + beats * 64)
          && (addr < wr_cmds[prio][i].addr + wr_cmds[prio][i].beats * 64)) begin
        return 1'b1;
      end
    end
    foreach (wr_resp[prio][i]) begin
      foreach (wr_resp[prio][i].addr[j]) begin
        if ((wr_resp[prio][i].addr[j] >= addr) && (wr_resp[prio][i].addr[j] < addr + beats * 64))
        begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      harq_axi_wr_cmd_ready  <= '0;
      harq_axi_wr_beat_ready <= '0;
      axi_harq_wr_resp_valid <= '0;
    end else begin
      for (int prio = 0; prio < 2; prio++) begin
        axi_harq_wr_resp_valid[prio] <= 1'b0;
        axi_harq_wr_resp_err[prio]   <= 1'b0;

        if (harq_axi_wr_cmd_valid[prio] && harq_axi_wr_cmd_ready[prio]) begin
          dlp_wr_cmd_t cmd;
          cmd = harq_axi_wr_cmd[prio];
          if ((cmd.addr % 64) != 0 || ((cmd.addr % 512) + (cmd.len + 1) * 64 > 512)) begin
            fail($sformatf("write burst %h len %0d breaks the burst rules", cmd.addr, cmd.len));
          end
          if (wb_queue[prio].size() == 0) begin
            fail($sformatf("HARQ write of ring %0d without a code block", prio));
          end else if (cmd.job[0] != cases[wb_queue[prio][0]].id[0]) begin
            fail($sformatf(
                 "HARQ write job %0d, expected %0d", cmd.job[0], cases[wb_queue[prio][0]].id[0]));
          end
          wr_cmds[prio].push_back('{addr: cmd.addr, beats: cmd.len + 1});
          wr_outstanding[prio]++;
        end
        harq_axi_wr_cmd_ready[prio] <= chance(60);

        if (wr_in_burst[prio] && !harq_axi_wr_beat_valid[prio]) begin
          fail($sformatf("HARQ write of ring %0d has a bubble inside a burst", prio));
        end
        if (harq_axi_wr_beat_valid[prio] && harq_axi_wr_beat_ready[prio]) begin
          dlp_wr_beat_t beat;
          beat = harq_axi_wr_beat[prio];
          if (wr_cmds[prio].size() == 0) begin
            fail("HARQ write beat before its command");
          end else begin
            int unsigned base;
            if (wr_beat[prio] == 0) wr_open[prio] = new();
            base = wr_cmds[prio][0].addr + wr_beat[prio] * 64;
            for (int i = 0; i < 64; i++) begin
              if (beat.strb[i]) begin
                wr_open[prio].addr.push_back(base + i);
                wr_open[prio].data.push_back(beat.data[8*i+:8]);
              end
            end
            wr_beat[prio]++;
            wr_in_burst[prio] = 1'b1;
            if (beat.last != (wr_beat[prio] == wr_cmds[prio][0].beats)) begin
              fail("HARQ write last flag misplaced");
            end
            if (wr_beat[prio] == wr_cmds[prio][0].beats) begin
              wr_open[prio].due = cycle + latency();
              wr_resp[prio].push_back(wr_open[prio]);
              void'(wr_cmds[prio].pop_front());
              wr_beat[prio] = 0;
              wr_in_burst[prio] = 1'b0;
            end
            if (wb_beats_left[prio] != 0) begin
              wb_beats_left[prio]--;
              if (wb_beats_left[prio] == 0) begin
                void'(wb_queue[prio].pop_front());
              end
            end
          end
        end
        harq_axi_wr_beat_ready[prio] <= chance(75);

        if (wr_resp[prio].size() != 0 && wr_resp[prio][0].due <= cycle) begin
          wr_burst_c burst;
          burst = wr_resp[prio].pop_front();
          foreach (burst.addr[i]) mem[burst.addr[i]] = burst.data[i];
          axi_harq_wr_resp_valid[prio] <= 1'b1;
          wr_outstanding[prio]--;
        end
        if (wb_beats_left[prio] == 0 && wb_queue[prio].size() != 0) begin
          wb_beats_left[prio] = (cases[wb_queue[prio][0]].ncb + 63) / 64;
        end
      end
    end
  end

  // core side: finalize task and beats
  int unsigned core_case[2];
  bit core_active[2];
  int unsigned core_beat[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      rrec_core_task_ready <= '0;
      rrec_core_beat_ready <= 1'b0;
    end else begin
      for (int unsigned prio = 0; prio < 2; prio++) begin
        if (rrec_core_task_valid[prio] && rrec_core_task_ready[prio]) begin
          int unsigned  index;
          dlp_cb_task_t expect_task;
          if (pushed_queue[prio].size() == 0) begin
            fail("finalize task without a pushed task");
          end else begin
            index = pushed_queue[prio].pop_front();
            if (trace)
              $display(
                  "trace %0d: finalize slot %0d ring %0d", cycle, rrec_core_task[prio].slot, prio
              );
            expect_task = make_task(cases[index]);
            expect_task.read_error = (cases[index].err != 0);
            expect_task.harq_suppressed = (cases[index].err != 0) && (cases[index].write != 0);
            if (rrec_core_task[prio] != expect_task) begin
              fail($sformatf(
                   "%s: finalize task differs, got %h expected %h",
                   cases[index].name,
                   rrec_core_task[prio],
                   expect_task
                   ));
            end
            if (core_active[prio]) begin
              fail("finalize task before the previous stream of the ring ended");
            end
            core_case[prio]   = index;
            core_active[prio] = 1'b1;
            core_beat[prio]   = 0;
            if (expect_task.harq_write && !expect_task.harq_suppressed) begin
              wb_queue[prio].push_back(index);
            end
          end
        end
        rrec_core_task_ready[prio] <= chance(30);
      end

      if (rrec_core_beat_valid && rrec_core_beat_ready) begin
        int unsigned prio;
        prio = rrec_core_beat.prio;
        if (!core_active[prio]) begin
          fail($sformatf("finalize beat of ring %0d without a task", prio));
        end else begin
          case_t c;
          int unsigned beats;
          int mismatches;
          c = cases[core_case[prio]];
          beats = (c.fin_count + 63) / 64;
          mismatches = 0;
          for (int lane = 0; lane < 64; lane++) begin
            int unsigned entry;
            entry = core_beat[prio] * 64 + lane;
            if (entry < c.fin_count) begin
              if (rrec_core_beat.data[lane] != exp_value[c.fin_offset+entry]
                  || rrec_core_beat.filler[lane] != exp_filler[c.fin_offset+entry]) begin
                if (mismatches < 4) begin
                  byte got;
                  byte want;
                  got  = rrec_core_beat.data[lane];
                  want = exp_value[c.fin_offset+entry];
                  fail($sformatf(
                       "%s: entry %0d got %0d filler %0d, expected %0d filler %0d",
                       c.name,
                       entry,
                       got,
                       rrec_core_beat.filler[lane],
                       want,
                       exp_filler[c.fin_offset+entry]
                       ));
                end
                mismatches++;
              end
            end
          end
          if (rrec_core_beat.last != (core_beat[prio] == beats - 1)) begin
            fail($sformatf("%s: last flag on beat %0d of %0d", c.name, core_beat[prio], beats));
          end
          core_beat[prio]++;
          if (core_beat[prio] == beats) begin
            core_active[prio] = 1'b0;
            case_done[core_case[prio]] = 1'b1;
            case_done_cycle[core_case[prio]] = cycle;
            done_count++;
          end
        end
      end
      rrec_core_beat_ready <= chance(80);
    end
  end

  task automatic wait_done(input int unsigned first, input int unsigned last);
    bit all_done;
    do begin
      @(posedge clk);
      all_done = 1'b1;
      for (int unsigned index = first; index <= last; index++) begin
        all_done &= case_done[index];
      end
    end while (!all_done);
  endtask

  task automatic wait_writes();
    while (wb_queue[0].size() != 0 || wb_queue[1].size() != 0 || wr_resp[0].size() != 0
           || wr_resp[1].size() != 0 || wr_outstanding[0] != 0 || wr_outstanding[1] != 0) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic check_harq();
    for (int unsigned index = 0; index < case_count; index++) begin
      case_t c;
      int unsigned ncb64;
      int bad;
      c = cases[index];
      ncb64 = (c.ncb + 63) / 64 * 64;
      bad = 0;
      if (c.write == 0) continue;
      if (c.err != 0) begin
        // a suppressed write-back leaves a fresh buffer untouched
        for (int unsigned i = 0; i < ncb64; i++) begin
          if (mem[c.harq_out+i] != 8'hEE) bad++;
        end
      end else if (last_writer[c.harq_out] == index) begin
        for (int unsigned i = 0; i < c.ncb; i++) begin
          if (mem[c.harq_out+i] != exp_harq[c.harq_offset+i]) begin
            if (bad < 4) begin
              fail($sformatf(
                   "%s: HARQ byte %0d is %02h, expected %02h",
                   c.name,
                   i,
                   mem[c.harq_out+i],
                   exp_harq[c.harq_offset+i]
                   ));
            end
            bad++;
          end
        end
        for (int unsigned i = c.ncb; i < ncb64; i++) begin
          if (mem[c.harq_out+i] != 8'hEE) bad++;
        end
      end
      if (bad != 0) begin
        fail($sformatf("%s: %0d HARQ-out bytes wrong", c.name, bad));
      end
    end
  endtask

  function automatic int find_case(input string name);
    for (int unsigned index = 0; index < case_count; index++) begin
      if (cases[index].name == name) return index;
    end
    $display("FAIL: no case %s", name);
    $finish;
    return 0;
  endfunction

  // reset while both rings load, then replay with a task offered in the first cycle after reset
  task automatic reset_in_traffic();
    int unsigned cut[2];
    int unsigned replay[6];
    cut[0] = find_case("lo_long_0");
    cut[1] = find_case("hi_1_wait2");
    replay = '{
        find_case("hi_1_wait2"),
        find_case("bg2_z96_f40_rv0"),
        find_case("rv3_ncb2000_wrap"),
        find_case("qm1_bg2_z20"),
        find_case("repeat_bg2_z2"),
        find_case("lo_long_0")
    };
    foreach (cut[i]) begin
      case_pushed[cut[i]] = 1'b0;
      offer_queue[cases[cut[i]].prio].push_back(cut[i]);
    end
    repeat (150 + $urandom % 300) @(posedge clk);

    rst_n <= 1'b0;
    @(posedge clk);
    for (int prio = 0; prio < 2; prio++) begin
      offer_queue[prio].delete();
      pushed_queue[prio].delete();
      wb_queue[prio].delete();
      wr_cmds[prio].delete();
      wr_resp[prio].delete();
      rd_queue[prio].delete();
      rd_queue[prio+2].delete();
      rd_beat[prio] = 0;
      rd_beat[prio+2] = 0;
      wr_beat[prio] = 0;
      wr_in_burst[prio] = 1'b0;
      wb_beats_left[prio] = 0;
      wr_outstanding[prio] = 0;
      core_active[prio] = 1'b0;
    end
    repeat (4) @(posedge clk);
    foreach (replay[i]) begin
      case_pushed[replay[i]] = 1'b0;
      case_done[replay[i]]   = 1'b0;
      offer_queue[cases[replay[i]].prio].push_back(replay[i]);
    end
    // offer from the last reset cycle on, so the first cycle after reset can transfer
    offer_in_reset = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    offer_in_reset = 1'b0;
    $display("reset in traffic at cycle %0d, replaying %0d code blocks", cycle, $size(replay));
    foreach (replay[i]) begin
      while (!case_done[replay[i]]) @(posedge clk);
    end
    wait_writes();
    check_harq();
  endtask

  task automatic report_rate(input int unsigned index);
    real   rate;
    case_t c;
    c = cases[index];
    rate = real'(c.e) / real'(last_llr_cycle[c.prio] - first_llr_cycle[c.prio] + 1);
    $display(
        "RATE %s: %0d LLRs in %0d cycles of accumulate, %0.2f LLRs per cycle, %0d cycles from task to last beat",
        c.name, c.e, last_llr_cycle[c.prio] - first_llr_cycle[c.prio] + 1, rate,
        case_done_cycle[index] - case_push_cycle[index]);
    if (c.perf == 1 && rate < PERF_MIN_RATE) begin
      fail($sformatf("%s: %0.2f LLRs per cycle is below %0.1f", c.name, rate, PERF_MIN_RATE));
    end
  endtask

  initial begin
    string path;
    int unsigned perf_count;
    int unsigned seed;
    cycle = 0;
    errors = 0;
    done_count = 0;
    perf_mode = 1'b1;
    rst_n = 1'b0;
    jobq_rrec_task_valid = '0;
    jobq_rrec_task = '0;
    rrec_axi_llr_cmd_ready = '0;
    axi_rrec_llr_beat_valid = '0;
    axi_rrec_llr_beat = '0;
    harq_axi_rd_cmd_ready = '0;
    axi_harq_rd_beat_valid = '0;
    axi_harq_rd_beat = '0;
    harq_axi_wr_cmd_ready = '0;
    harq_axi_wr_beat_ready = '0;
    axi_harq_wr_resp_valid = '0;
    axi_harq_wr_resp_err = '0;
    rrec_core_task_ready = '0;
    rrec_core_beat_ready = 1'b0;
    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL: no +cases= file");
      $finish;
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    trace = $test$plusargs("trace");
    if (!$value$plusargs("perf_latency=%d", perf_latency)) begin
      perf_latency = LATENCY_MAX;
    end
    load_cases(path);
    $display("loaded %0d cases", case_count);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // throughput, one code block at a time with a steady memory
    perf_count = 0;
    while (perf_count < case_count && cases[perf_count].perf != 0) begin
      first_llr_cycle = '{0, 0};
      push_task(perf_count);
      wait_done(perf_count, perf_count);
      report_rate(perf_count);
      perf_count++;
    end

    // random traffic with both rings
    perf_mode = 1'b0;
    fork
      drive_ring(PRIO_LO, perf_count, case_count - 1);
      drive_ring(PRIO_HI, perf_count, case_count - 1);
    join
    wait_done(perf_count, case_count - 1);
    wait_writes();
    check_harq();
    reset_in_traffic();

    for (int unsigned index = perf_count; index < case_count; index++) begin
      $display(
          "case %-22s ring %0d bg %0d z %3d qm %0d rv %0d e %5d ncb %5d: done after %0d cycles",
          cases[index].name, cases[index].prio, cases[index].bg + 1, cases[index].z,
          cases[index].qm, cases[index].rv, cases[index].e, cases[index].ncb,
          case_done_cycle[index] - case_push_cycle[index]);
    end
    if (errors == 0) begin
      $display("PASS: %0d code blocks, %0d cycles", case_count, cycle);
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "dlp_rrec unit bench failed");
    end
    $finish;
  end

endmodule
