module dlp_enc_tb;
  import dlp_pkg::*;

  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned MAX_CBS = 8;
  localparam int unsigned NONE = 32'hffff_ffff;
  localparam int unsigned SRC_BASE = 32'h1000_0000;
  localparam int unsigned DST_BASE = 32'h2000_0000;
  localparam int unsigned REGION_SHIFT = 16;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam longint unsigned STALL_CYCLES = 200_000;

  typedef struct {
    int unsigned id;
    int unsigned ring;
    int unsigned slot;
    int unsigned bg;
    int unsigned z;
    int unsigned ils;
    int unsigned rv;
    int unsigned qm;
    int unsigned tbs;
    int unsigned c;
    int unsigned kp;
    int unsigned fillers;
    int unsigned ncb;
    int unsigned k0;
    int unsigned e0;
    int unsigned e0_count;
    int unsigned e1;
    int unsigned src;
    int unsigned dst;
    int unsigned nbytes;
    int unsigned delay;
    int unsigned abort_after;
    int unsigned after;
    int unsigned anchor;
    int unsigned rd_lo;
    int unsigned rd_hi;
    int unsigned wr_lo;
    int unsigned wr_hi;
    int unsigned lat_lo;
    int unsigned lat_hi;
    int unsigned perf;
    int unsigned exp_rd_err;
    int unsigned exp_wr_err;
    int unsigned clean;
    string name;
  } job_t;

  typedef struct {
    int unsigned addr;
    int unsigned beats;
    int unsigned done;
    longint unsigned due;
  } burst_t;

  typedef struct {
    longint unsigned due;
    bit err;
  } resp_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned done_count;
  int unsigned progress_count;
  longint unsigned progress_cycle;
  int unsigned backpressure;

  job_t jobs[MAX_JOBS];
  int unsigned job_count;
  bit job_done[MAX_JOBS];
  bit job_taken[MAX_JOBS];
  longint unsigned job_take_cycle[MAX_JOBS];
  longint unsigned job_done_cycle[MAX_JOBS];
  int cur_job[2];
  byte unsigned src_mem[int unsigned];
  byte unsigned exp_mem[int unsigned];
  byte unsigned out_mem[int unsigned];
  int unsigned out_count[int unsigned];

  // DUT ports
  logic [1:0] job_valid;
  logic [1:0] job_ready;
  dlp_enc_job_t [1:0] job;
  logic [1:0] abort;
  logic [1:0] done_valid;
  logic [1:0] done_ready;
  dlp_enc_done_t [1:0] done;
  logic [1:0] rd_cmd_valid;
  logic [1:0] rd_cmd_ready;
  dlp_rd_cmd_t [1:0] rd_cmd;
  logic [1:0] rd_beat_valid;
  logic [1:0] rd_beat_ready;
  dlp_rd_beat_t [1:0] rd_beat;
  logic [1:0] wr_cmd_valid;
  logic [1:0] wr_cmd_ready;
  dlp_wr_cmd_t [1:0] wr_cmd;
  logic [1:0] wr_beat_valid;
  logic [1:0] wr_beat_ready;
  dlp_wr_beat_t [1:0] wr_beat;
  logic [1:0] wr_resp_valid;
  logic [1:0] wr_resp_err;

  dlp_enc dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .jobq_enc_job_valid_i   (job_valid),
      .enc_jobq_job_ready_o   (job_ready),
      .jobq_enc_job_i         (job),
      .jobq_enc_abort_i       (abort),
      .enc_jobq_done_valid_o  (done_valid),
      .jobq_enc_done_ready_i  (done_ready),
      .enc_jobq_done_o        (done),
      .enc_axi_rd_cmd_valid_o (rd_cmd_valid),
      .axi_enc_rd_cmd_ready_i (rd_cmd_ready),
      .enc_axi_rd_cmd_o       (rd_cmd),
      .axi_enc_rd_beat_valid_i(rd_beat_valid),
      .enc_axi_rd_beat_ready_o(rd_beat_ready),
      .axi_enc_rd_beat_i      (rd_beat),
      .enc_axi_wr_cmd_valid_o (wr_cmd_valid),
      .axi_enc_wr_cmd_ready_i (wr_cmd_ready),
      .enc_axi_wr_cmd_o       (wr_cmd),
      .enc_axi_wr_beat_valid_o(wr_beat_valid),
      .axi_enc_wr_beat_ready_i(wr_beat_ready),
      .enc_axi_wr_beat_o      (wr_beat),
      .axi_enc_wr_resp_valid_i(wr_resp_valid),
      .axi_enc_wr_resp_err_i  (wr_resp_err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 40) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  // measured jobs run alone and without backpressure
  function automatic bit chance(input int unsigned percent);
    for (int ring = 0; ring < 2; ring++) begin
      if (cur_job[ring] >= 0 && jobs[cur_job[ring]].perf != 0) begin
        return 1'b1;
      end
    end
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned job_of(input int unsigned addr, input int unsigned base);
    return (addr - base) >> REGION_SHIFT;
  endfunction

  function automatic longint unsigned latency_of(input int unsigned id);
    if (id >= job_count) begin
      return 1;
    end
    return jobs[id].lat_lo + ($urandom % (jobs[id].lat_hi - jobs[id].lat_lo + 1));
  endfunction

  function automatic int unsigned e_of(input job_t j, input int unsigned r);
    return (r < j.e0_count) ? j.e0 : j.e1;
  endfunction

  // vector files
  function automatic int unsigned read_hex(input int fd);
    int unsigned value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $display("FAIL: vector file ends early");
      $finish;
    end
    return value;
  endfunction

  task automatic load_jobs(input string dir);
    int fd;
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s/jobs.txt", dir);
      $finish;
    end
    job_count = read_hex(fd);
    if (job_count > MAX_JOBS) begin
      $display("FAIL: %0d jobs, the bench holds %0d", job_count, MAX_JOBS);
      $finish;
    end
    for (int index = 0; index < int'(job_count); index++) begin
      job_t j;
      j.id = read_hex(fd);
      j.ring = read_hex(fd);
      j.slot = read_hex(fd);
      j.bg = read_hex(fd);
      j.z = read_hex(fd);
      j.ils = read_hex(fd);
      j.rv = read_hex(fd);
      j.qm = read_hex(fd);
      j.tbs = read_hex(fd);
      j.c = read_hex(fd);
      j.kp = read_hex(fd);
      j.fillers = read_hex(fd);
      j.ncb = read_hex(fd);
      j.k0 = read_hex(fd);
      j.e0 = read_hex(fd);
      j.e0_count = read_hex(fd);
      j.e1 = read_hex(fd);
      j.src = read_hex(fd);
      j.dst = read_hex(fd);
      j.nbytes = read_hex(fd);
      j.delay = read_hex(fd);
      j.abort_after = read_hex(fd);
      j.after = read_hex(fd);
      j.anchor = read_hex(fd);
      j.rd_lo = read_hex(fd);
      j.rd_hi = read_hex(fd);
      j.wr_lo = read_hex(fd);
      j.wr_hi = read_hex(fd);
      j.lat_lo = read_hex(fd);
      j.lat_hi = read_hex(fd);
      j.perf = read_hex(fd);
      j.exp_rd_err = read_hex(fd);
      j.exp_wr_err = read_hex(fd);
      j.clean = read_hex(fd);
      void'($fscanf(fd, "%s", j.name));
      if (j.id != index || j.c > MAX_CBS) begin
        $display("FAIL: job %0d is malformed", index);
        $finish;
      end
      jobs[index] = j;
    end
    $fclose(fd);

    fd = $fopen({dir, "/memory.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s/memory.txt", dir);
      $finish;
    end
    for (int index = 0; index < 2 * int'(job_count); index++) begin
      int unsigned id;
      int unsigned addr;
      int unsigned length;
      string text;
      id = read_hex(fd);
      addr = read_hex(fd);
      length = read_hex(fd);
      void'($fscanf(fd, "%s", text));
      if (text.len() != 2 * length) begin
        $display("FAIL: memory line %0d holds %0d characters for %0d bytes", index, text.len(),
                 length);
        $finish;
      end
      for (int b = 0; b < int'(length); b++) begin
        byte unsigned value;
        value = byte'(text.substr(2 * b, 2 * b + 1).atohex());
        if (index % 2 == 0) begin
          src_mem[addr+b] = value;
        end else begin
          exp_mem[addr+b] = value;
        end
      end
      if (id != index / 2) begin
        $display("FAIL: memory line %0d belongs to job %0d", index, id);
        $finish;
      end
    end
    $fclose(fd);
  endtask

  function automatic dlp_enc_job_t job_struct(input job_t j);
    dlp_enc_job_t s;
    s = '0;
    s.prio = j.ring[0];
    s.slot = RING_IDX_W'(j.slot);
    s.tag = TAG_W'(j.id);
    s.bg = j.bg[0];
    s.z = Z_W'(j.z);
    s.ils = ILS_W'(j.ils);
    s.rv = 2'(j.rv);
    s.qm = 4'(j.qm);
    s.tbs = A_W'(j.tbs);
    s.c = CB_W'(j.c);
    s.kp = KP_W'(j.kp);
    s.fillers = KP_W'(j.fillers);
    s.ncb = NCB_W'(j.ncb);
    s.k0 = NCB_W'(j.k0);
    s.e0 = E_W'(j.e0);
    s.e0_count = CB_W'(j.e0_count);
    s.e1 = E_W'(j.e1);
    s.src_addr = j.src;
    s.dst_addr = j.dst;
    return s;
  endfunction

  // job drivers, one per ring, jobs in file order
  task automatic run_ring(input int ring);
    for (int index = 0; index < int'(job_count); index++) begin
      job_t j;
      j = jobs[index];
      if (j.ring != ring) begin
        continue;
      end
      if (j.after != NONE) begin
        while (!job_done[j.after]) @(negedge clk);
      end
      if (j.anchor != NONE) begin
        // the delay counts from the take of the anchor job
        while (!job_taken[j.anchor]) @(negedge clk);
        while (cycle < job_take_cycle[j.anchor] + j.delay) @(negedge clk);
      end else begin
        repeat (j.delay) @(negedge clk);
      end
      job[ring] = job_struct(j);
      job_valid[ring] = 1'b1;
      do @(posedge clk); while (!job_ready[ring]);
      @(negedge clk);
      job_valid[ring] = 1'b0;
      job[ring] = 'x;
      while (!job_done[index]) @(negedge clk);
    end
  endtask

  always @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (rst_n && job_valid[ring] && job_ready[ring]) begin
        int unsigned id;
        id = job[ring].tag;
        if (cur_job[ring] >= 0) begin
          fail($sformatf("ring %0d took job %0d while job %0d is running", ring, id, cur_job[ring]
               ));
        end
        cur_job[ring] <= id;
        job_take_cycle[id] <= cycle;
        job_taken[id] <= 1'b1;
      end
    end
  end

  // abort, held until the done handshake
  always @(negedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (cur_job[ring] >= 0 && jobs[cur_job[ring]].abort_after != NONE
          && cycle >= job_take_cycle[cur_job[ring]] + jobs[cur_job[ring]].abort_after) begin
        abort[ring] <= 1'b1;
      end
    end
  end

  // job end
  always @(negedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      done_ready[ring] <= backpressure == 0 || chance(70);
    end
  end

  int unsigned wr_outstanding[2];

  always @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (rst_n && done_valid[ring] && done_ready[ring]) begin
        int   id;
        job_t j;
        id = cur_job[ring];
        if (id < 0) begin
          fail($sformatf("ring %0d sent a done with no job running", ring));
        end else begin
          j = jobs[id];
          if (done[ring].prio != ring[0] || done[ring].slot != RING_IDX_W'(j.slot)) begin
            fail($sformatf(
                 "%s: done names ring %0d slot %0d", j.name, done[ring].prio, done[ring].slot));
          end
          if (j.abort_after == NONE && (done[ring].read_error != j.exp_rd_err[0]
              || done[ring].write_error != j.exp_wr_err[0])) begin
            fail($sformatf(
                 "%s: done read_error %0d write_error %0d, expected %0d %0d",
                 j.name,
                 done[ring].read_error,
                 done[ring].write_error,
                 j.exp_rd_err,
                 j.exp_wr_err
                 ));
          end
          if (wr_outstanding[ring] != 0) begin
            fail($sformatf("%s: done with %0d writes unanswered", j.name, wr_outstanding[ring]));
          end
          check_output(j);
          if (j.perf != 0) begin
            report_perf(j);
          end
          job_done[id] <= 1'b1;
          job_done_cycle[id] <= cycle;
          cur_job[ring] <= -1;
          abort[ring] <= 1'b0;
          done_count++;
        end
      end
    end
  end

  function automatic void check_output(input job_t j);
    int unsigned bad;
    int unsigned unwritten;
    bad = 0;
    unwritten = 0;
    if (j.clean == 0) begin
      return;
    end
    for (int unsigned a = j.dst; a < j.dst + j.nbytes; a++) begin
      if (!out_count.exists(a)) begin
        unwritten++;
        if (unwritten <= 4) begin
          fail($sformatf("%s: byte %0d of the stream not written", j.name, a - j.dst));
        end
      end else if (out_mem[a] != exp_mem[a]) begin
        bad++;
        if (bad <= 4) begin
          fail($sformatf(
               "%s: byte %0d (stream bit %0d) is %02x, model %02x",
               j.name,
               a - j.dst,
               8 * (a - j.dst),
               out_mem[a],
               exp_mem[a]
               ));
        end
      end
    end
    if (bad != 0 || unwritten != 0) begin
      fail($sformatf(
           "%s: %0d bytes differ and %0d are missing of %0d", j.name, bad, unwritten, j.nbytes));
    end
  endfunction

  // read memory behind the encoder read clients
  burst_t rd_queue[2][$];
  int unsigned rd_outstanding[2];

  always @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (rst_n && rd_cmd_valid[ring] && rd_cmd_ready[ring]) begin
        burst_t burst;
        burst.addr  = rd_cmd[ring].addr;
        burst.beats = int'(rd_cmd[ring].len) + 1;
        burst.done  = 0;
        burst.due   = cycle + latency_of(job_of(burst.addr, SRC_BASE));
        if (burst.addr[5:0] != 0 || (burst.addr[8:6] + burst.beats) > 8) begin
          fail($sformatf(
               "ring %0d read burst at %08x with %0d beats is not legal",
               ring,
               burst.addr,
               burst.beats
               ));
        end
        if (rd_outstanding[ring] >= ENC_READ_SLOTS) begin
          fail($sformatf("ring %0d holds more than %0d read bursts", ring, ENC_READ_SLOTS));
        end
        rd_outstanding[ring]++;
        rd_queue[ring].push_back(burst);
      end
      if (rst_n && rd_beat_valid[ring] && rd_beat_ready[ring]) begin
        note_read_beat(ring, rd_queue[ring][0].addr + 64 * rd_queue[ring][0].done);
        rd_queue[ring][0].done++;
        if (rd_queue[ring][0].done == rd_queue[ring][0].beats) begin
          void'(rd_queue[ring].pop_front());
          rd_outstanding[ring]--;
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      rd_cmd_ready[ring] <= rst_n && (backpressure == 0 || chance(80));
      if (rd_queue[ring].size() != 0 && rd_queue[ring][0].due <= cycle
          && (backpressure == 0 || chance(
              85
          ))) begin
        dlp_rd_beat_t beat;
        int unsigned addr;
        int id;
        addr = rd_queue[ring][0].addr + 64 * rd_queue[ring][0].done;
        id   = int'(job_of(addr, SRC_BASE));
        for (int b = 0; b < 64; b++) begin
          beat.data[8*b+:8] = src_mem.exists(addr + b) ? src_mem[addr+b] : 8'h00;
        end
        beat.err  = id < int'(job_count) && addr + 64 > jobs[id].rd_lo && addr < jobs[id].rd_hi;
        beat.last = rd_queue[ring][0].done + 1 == rd_queue[ring][0].beats;
        rd_beat[ring] <= beat;
        rd_beat_valid[ring] <= 1'b1;
      end else begin
        rd_beat_valid[ring] <= 1'b0;
        rd_beat[ring] <= 'x;
      end
    end
  end

  // write memory behind the encoder write clients
  burst_t wr_queue  [2][$];
  resp_t  resp_queue[2][$];

  always @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (rst_n && wr_cmd_valid[ring] && wr_cmd_ready[ring]) begin
        burst_t burst;
        burst.addr  = wr_cmd[ring].addr;
        burst.beats = int'(wr_cmd[ring].len) + 1;
        burst.done  = 0;
        burst.due   = cycle;
        if (burst.addr[5:0] != 0 || (burst.addr[8:6] + burst.beats) > 8) begin
          fail($sformatf(
               "ring %0d write burst at %08x with %0d beats is not legal",
               ring,
               burst.addr,
               burst.beats
               ));
        end
        if (wr_cmd[ring].job != '0) begin
          fail($sformatf("ring %0d write command with seq set", ring));
        end
        wr_queue[ring].push_back(burst);
        wr_outstanding[ring]++;
      end
      // a command is given only with its whole burst buffered
      if (rst_n && wr_beat_ready[ring] && !wr_beat_valid[ring] && wr_queue[ring].size() != 0
          && wr_queue[ring][0].due < cycle) begin
        fail($sformatf(
             "ring %0d burst at %08x not buffered behind its command", ring, wr_queue[ring][0].addr
             ));
      end
      if (rst_n && wr_beat_valid[ring] && wr_beat_ready[ring]) begin
        if (wr_queue[ring].size() == 0) begin
          fail($sformatf("ring %0d write beat without a command", ring));
        end else begin
          write_beat(ring, wr_queue[ring][0].addr + 64 * wr_queue[ring][0].done, wr_beat[ring],
                     wr_queue[ring][0].done + 1 == wr_queue[ring][0].beats);
          wr_queue[ring][0].done++;
          if (wr_queue[ring][0].done == wr_queue[ring][0].beats) begin
            resp_t resp;
            burst_t burst;
            int id;
            burst = wr_queue[ring].pop_front();
            id = int'(job_of(burst.addr, DST_BASE));
            resp.due = cycle + latency_of(id);
            resp.err = id < int'(job_count) && burst.addr + 64 * burst.beats > jobs[id].wr_lo
                && burst.addr < jobs[id].wr_hi;
            if (resp_queue[ring].size() != 0 && resp.due < resp_queue[ring][$].due) begin
              resp.due = resp_queue[ring][$].due;
            end
            resp_queue[ring].push_back(resp);
          end
        end
      end
      if (rst_n && wr_resp_valid[ring]) begin
        void'(resp_queue[ring].pop_front());
        wr_outstanding[ring]--;
      end
    end
  end

  always @(negedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      wr_cmd_ready[ring] <= rst_n && (backpressure == 0 || chance(75));
      wr_beat_ready[ring] <= rst_n && wr_queue[ring].size() != 0 && (backpressure == 0 || chance(
          85
      ));
      if (resp_queue[ring].size() != 0 && resp_queue[ring][0].due <= cycle && !wr_resp_valid[ring])
      begin
        wr_resp_valid[ring] <= 1'b1;
        wr_resp_err[ring]   <= resp_queue[ring][0].err;
      end else begin
        wr_resp_valid[ring] <= 1'b0;
        wr_resp_err[ring]   <= 1'bx;
      end
    end
  end

  function automatic void write_beat(input int ring, input int unsigned addr,
                                     input dlp_wr_beat_t beat, input bit last);
    int id;
    id = cur_job[ring];
    if (beat.last != last) begin
      fail($sformatf("ring %0d beat at %08x has last %0d, expected %0d", ring, addr, beat.last, last
           ));
    end
    for (int b = 0; b < 64; b++) begin
      if (beat.strb[b]) begin
        int unsigned a;
        a = addr + b;
        if (id < 0 || a < jobs[id].dst || a >= jobs[id].dst + jobs[id].nbytes) begin
          fail($sformatf("ring %0d wrote byte %08x outside the stream of its job", ring, a));
        end else if (out_count.exists(a)) begin
          fail($sformatf("%s: byte %0d written twice", jobs[id].name, a - jobs[id].dst));
        end
        out_count[a] = out_count.exists(a) ? out_count[a] + 1 : 1;
        out_mem[a]   = beat.data[8*b+:8];
      end
    end
  endfunction

  // per-code-block timing of measured jobs
  longint unsigned t_rd_first[MAX_CBS];
  longint unsigned t_rd_last[MAX_CBS];
  longint unsigned t_handoff[MAX_CBS];
  longint unsigned t_copy[MAX_CBS];
  longint unsigned t_out_first[MAX_CBS];
  longint unsigned t_out_last[MAX_CBS];
  int unsigned cb_slot[MAX_CBS];
  int unsigned out_reads[MAX_CBS];
  int unsigned cb_seen;
  longint unsigned out_bits[2];

  logic [1:0] probe_word_issue;
  logic [1:0][6:0] probe_word_bits;

  assign probe_word_issue[0] = dut.u_rate.g_wr[0].u_wr.word_issue;
  assign probe_word_issue[1] = dut.u_rate.g_wr[1].u_wr.word_issue;
  assign probe_word_bits[0]  = dut.u_rate.g_wr[0].u_wr.word_bits;
  assign probe_word_bits[1]  = dut.u_rate.g_wr[1].u_wr.word_bits;

  // a source beat counts for the code block that holds its first byte
  function automatic void note_read_beat(input int ring, input int unsigned addr);
    int id;
    job_t j;
    int unsigned payload;
    int unsigned first;
    id = cur_job[ring];
    if (id < 0 || jobs[id].perf == 0) begin
      return;
    end
    j = jobs[id];
    payload = j.kp - ((j.c > 1) ? 24 : 0);
    first = (addr > j.src) ? addr - j.src : 0;
    for (int r = 0; r < int'(j.c); r++) begin
      if (8 * first >= r * payload && (8 * first < (r + 1) * payload || r == int'(j.c) - 1)) begin
        if (t_rd_first[r] == 0) begin
          t_rd_first[r] = cycle;
        end
        t_rd_last[r] = cycle;
      end
    end
  endfunction

  always @(posedge clk) begin
    for (int ring = 0; ring < 2; ring++) begin
      int id;
      id = cur_job[ring];
      if (rst_n && id >= 0 && jobs[id].perf != 0) begin
        job_t j;
        j = jobs[id];
        if (dut.code_rate_cb_valid[ring] && dut.code_rate_cb_ready[ring]
            && !dut.code_rate_cb[ring].no_cb) begin
          int unsigned r;
          r = dut.code_rate_cb[ring].cb_index;
          t_handoff[r] = cycle;
          cb_slot[r] = dut.u_rate.fill_slot[ring];
          cb_seen = r + 1;
        end
        for (int r = 0; r < int'(cb_seen); r++) begin
          if (t_copy[r] == 0 && dut.u_rate.copy_done_valid
              && dut.u_rate.copy_done_slot == 2'(cb_slot[r])) begin
            t_copy[r] = cycle;
          end
          if (t_copy[r] != 0 && t_out_last[r] == 0 && dut.u_rate.u_rm.issue
              && dut.u_rate.u_rm.issue_slot == 2'(cb_slot[r])) begin
            if (t_out_first[r] == 0) begin
              t_out_first[r] = cycle;
            end
            out_reads[r]++;
          end
        end
      end
      if (rst_n && probe_word_issue[ring]) begin
        out_bits[ring] += probe_word_bits[ring];
        if (id >= 0 && jobs[id].perf != 0) begin
          longint unsigned end_bit;
          end_bit = 0;
          for (int r = 0; r < int'(jobs[id].c); r++) begin
            end_bit += e_of(jobs[id], r);
            if (t_out_last[r] == 0 && out_bits[ring] >= end_bit) begin
              t_out_last[r] = cycle;
            end
          end
        end
      end
      if (rst_n && job_valid[ring] && job_ready[ring]) begin
        out_bits[ring] = 0;
      end
    end
  end

  function automatic int unsigned ceil64(input int unsigned value);
    return (value + 63) / 64;
  endfunction

  function automatic void report_perf(input job_t j);
    int unsigned n_col;
    int unsigned nnz;
    n_col = (j.bg == 0) ? 68 : 52;
    nnz   = (j.bg == 0) ? dlp_bg_pkg::BG1_NNZ : dlp_bg_pkg::BG2_NNZ;
    $display("perf %s: BG%0d Z %0d C %0d Qm %0d, memory latency %0d, %0d cycles from job to done",
             j.name, j.bg + 1, j.z, j.c, j.qm, j.lat_hi, cycle - job_take_cycle[j.id]);
    for (int r = 0; r < int'(j.c); r++) begin
      int unsigned e;
      int unsigned intake;
      int unsigned parity;
      int unsigned copy;
      int unsigned reads;
      int unsigned output_cycles;
      longint unsigned parity_start;
      // intake over the block's source beats, parity from the later of its last source beat and
      // the previous handoff
      e = e_of(j, r);
      intake = (t_rd_first[r] == 0) ? 0 : t_rd_last[r] - t_rd_first[r] + 1;
      parity_start = t_rd_last[r];
      if (r != 0 && t_handoff[r-1] > parity_start) begin
        parity_start = t_handoff[r-1];
      end
      parity = t_handoff[r] - parity_start;
      copy = t_copy[r] - t_handoff[r];
      reads = out_reads[r];
      output_cycles = t_out_last[r] - t_out_first[r] + 1;
      $display(
          "perf %s cb %0d: intake %0d (target %0d), parity %0d (target %0d), copy %0d (target %0d), output %0d with %0d span reads (target %0d, %0.1f bits per cycle)",
          j.name, r, intake, 2 * ceil64(n_col == 68 ? 22 * j.z : 10 * j.z), parity,
          nnz + ENC_PAR_OVH, copy, n_col - 2, output_cycles, reads, ceil64(e) + 2 * j.qm,
          real'(e) / real'(output_cycles));
      // the rate stage: one span read per output beat plus the corner-turn fill, and its
      // latencies inside the per-block overhead
      if (reads > ceil64(
              e
          ) + 2 * j.qm || output_cycles > ceil64(
              e
          ) + 2 * j.qm + ENC_CB_OVH || copy > n_col - 2 + ENC_CB_OVH) begin
        fail($sformatf(
             "%s cb %0d: %0d span reads, output %0d or copy %0d cycles past the budget",
             j.name,
             r,
             reads,
             output_cycles,
             copy
             ));
      end
    end
    for (int r = 0; r < MAX_CBS; r++) begin
      t_rd_first[r] = 0;
      t_rd_last[r] = 0;
      t_handoff[r] = 0;
      t_copy[r] = 0;
      t_out_first[r] = 0;
      t_out_last[r] = 0;
      out_reads[r] = 0;
    end
    cb_seen = 0;
  endfunction

  // preemption points: a high-ring issue right after a normal-ring one that could go on
  int unsigned preempt_output;
  int unsigned preempt_copy;
  logic last_rm_lo;
  logic last_copy_lo;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_rate.u_rm.issue && dut.u_rate.u_rm.issue_ring == 1'b1 && last_rm_lo
          && dut.u_rate.u_rm.can_issue[0]) begin
        preempt_output++;
      end
      if (dut.u_rate.u_copy.issue && dut.u_rate.u_copy.issue_ring == 1'b1 && last_copy_lo
          && dut.u_rate.u_copy.ctx_ready[0]) begin
        preempt_copy++;
      end
      last_rm_lo   <= dut.u_rate.u_rm.issue && dut.u_rate.u_rm.issue_ring == 1'b0;
      last_copy_lo <= dut.u_rate.u_copy.issue && dut.u_rate.u_copy.issue_ring == 1'b0;
    end
  end

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || cycle > progress_cycle + STALL_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles, %0d of %0d jobs done", cycle, done_count,
               job_count);
      for (int ring = 0; ring < 2; ring++) begin
        if (cur_job[ring] >= 0) begin
          $display("  ring %0d runs %s", ring, jobs[cur_job[ring]].name);
        end
      end
      $finish;
    end
    if (done_count != progress_count) begin
      progress_count <= done_count;
      progress_cycle <= cycle;
    end
  end

  initial begin
    string dir;
    cycle = 0;
    errors = 0;
    done_count = 0;
    progress_count = 0;
    progress_cycle = 0;
    cb_seen = 0;
    preempt_output = 0;
    preempt_copy = 0;
    last_rm_lo = 1'b0;
    last_copy_lo = 1'b0;
    cur_job[0] = -1;
    cur_job[1] = -1;
    wr_outstanding = '{0, 0};
    rd_outstanding = '{0, 0};
    out_bits = '{0, 0};
    job_valid = '0;
    job = 'x;
    abort = '0;
    done_ready = '0;
    rd_cmd_ready = '0;
    rd_beat_valid = '0;
    wr_cmd_ready = '0;
    wr_beat_ready = '0;
    wr_resp_valid = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", dir)) begin
      $display("FAIL: +vectors=<dir> is missing");
      $finish;
    end
    if (!$value$plusargs("backpressure=%d", backpressure)) begin
      backpressure = 1;
    end
    load_jobs(dir);
    for (int index = 0; index < MAX_JOBS; index++) begin
      job_done[index] = 1'b0;
      job_taken[index] = 1'b0;
      t_rd_first[index%MAX_CBS] = 0;
    end
    for (int r = 0; r < MAX_CBS; r++) begin
      t_rd_last[r] = 0;
      t_handoff[r] = 0;
      t_copy[r] = 0;
      t_out_first[r] = 0;
      t_out_last[r] = 0;
      out_reads[r] = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_ring(PRIO_LO);
      run_ring(PRIO_HI);
    join
    repeat (20) @(negedge clk);
    for (int ring = 0; ring < 2; ring++) begin
      if (wr_queue[ring].size() != 0 || resp_queue[ring].size() != 0
          || rd_queue[ring].size() != 0) begin
        fail($sformatf("ring %0d has AXI traffic left after its last job", ring));
      end
    end
    $display("preemptions of normal-ring output %0d, of normal-ring copy %0d", preempt_output,
             preempt_copy);
    for (int index = 0; index < int'(job_count); index++) begin
      if (jobs[index].name.substr(
              0, 9
          ) == "preempt_hi" && (preempt_output == 0 || preempt_copy == 0)) begin
        fail("the preemption jobs preempted no normal-ring output or copy");
        break;
      end
    end
    if (errors == 0) begin
      $display("PASS: %0d encode jobs, %0d cycles", job_count, cycle);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
