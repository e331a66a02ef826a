module dlp_enc_code_tb;
  import dlp_pkg::*;

  localparam int unsigned MAX_JOBS = 256;
  localparam int unsigned MAX_PHASES = 16;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam longint unsigned STALL_CYCLES = 50_000;
  localparam int unsigned LATENCY_MAX = 200;
  localparam int unsigned PERF_LATENCY = 200;
  localparam int unsigned CW_RD_LATENCY = 2;
  localparam int unsigned NO_ERROR = 32'hFFFF_FFFF;
  localparam int unsigned ABORT_NONE = 0;
  localparam int unsigned ABORT_AT_START = 1;
  localparam int unsigned ABORT_LATER = 2;
  localparam int unsigned ABORT_AT_BLOCK = 3;
  localparam int unsigned NO_JOB = 32'hFFFF_FFFF;

  typedef struct {
    string name;
    int unsigned ring;
    int unsigned delay;
    int unsigned abort;
    int unsigned abort_delay;
    int unsigned err_addr;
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
    int unsigned slot;
    int unsigned phase;
    int unsigned col_base;
  } job_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned errors;
  bit perf_mode;

  job_t jobs[MAX_JOBS];
  int unsigned job_count;
  int unsigned phase_count;
  bit phase_perf[MAX_PHASES];
  logic [LANES-1:0] cols[$];
  byte unsigned mem[int unsigned];

  // DUT ports
  logic [1:0] job_valid;
  logic [1:0] job_ready;
  dlp_enc_job_t [1:0] job_data;
  logic [1:0] abort;
  logic [1:0] rd_cmd_valid;
  logic [1:0] rd_cmd_ready;
  dlp_rd_cmd_t [1:0] rd_cmd;
  logic [1:0] rd_beat_valid;
  logic [1:0] rd_beat_ready;
  dlp_rd_beat_t [1:0] rd_beat;
  logic [1:0] cb_valid;
  logic [1:0] cb_ready;
  dlp_enc_cb_t [1:0] cb_data;
  logic cw_rd_valid;
  logic [ENC_BUF_W-1:0] cw_rd_buffer;
  logic [COL_W-1:0] cw_rd_col;
  logic [LANES-1:0] cw_rd_data;
  logic free_valid;
  logic [ENC_BUF_W-1:0] free_buffer;

  dlp_enc_code dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .job_valid_i            (job_valid),
      .job_ready_o            (job_ready),
      .job_i                  (job_data),
      .abort_i                (abort),
      .enc_axi_rd_cmd_valid_o (rd_cmd_valid),
      .axi_enc_rd_cmd_ready_i (rd_cmd_ready),
      .enc_axi_rd_cmd_o       (rd_cmd),
      .axi_enc_rd_beat_valid_i(rd_beat_valid),
      .enc_axi_rd_beat_ready_o(rd_beat_ready),
      .axi_enc_rd_beat_i      (rd_beat),
      .code_rate_cb_valid_o   (cb_valid),
      .code_rate_cb_ready_i   (cb_ready),
      .code_rate_cb_o         (cb_data),
      .rate_code_rd_valid_i   (cw_rd_valid),
      .rate_code_rd_buffer_i  (cw_rd_buffer),
      .rate_code_rd_col_i     (cw_rd_col),
      .code_rate_rd_data_o    (cw_rd_data),
      .rate_code_free_valid_i (free_valid),
      .rate_code_free_buffer_i(free_buffer)
  );

  bind dlp_shift dlp_shift_chk #(
      .LANES(LANES),
      .WIDTH(WIDTH),
      .SEGMENTS_MAX(SEGMENTS_MAX)
  ) u_shift_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_z_i       (in_z_i),
      .in_segments_i(in_segments_i),
      .in_amount_i  (in_amount_i),
      .in_inverse_i (in_inverse_i),
      .in_data_i    (in_data_i),
      .out_valid_o  (out_valid_o),
      .out_data_o   (out_data_o)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // progress
  int unsigned jobs_done;
  int unsigned records_taken;
  int unsigned progress_count;
  longint unsigned progress_cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || cycle > progress_cycle + STALL_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles, %0d of %0d jobs done", cycle, jobs_done,
               job_count);
      dump_state();
      $finish;
    end
    if (records_taken != progress_count) begin
      progress_count <= records_taken;
      progress_cycle <= cycle;
    end
  end

  task automatic dump_state();
    for (int ring = 0; ring < 2; ring++) begin
      $display("ring %0d: job %0d, %0d code blocks taken, %0d started, %0d reads open", ring,
               cur_job[ring], blocks_taken[ring], starts[ring], outstanding[ring]);
    end
    $display("intake state %0d %0d, code block %0d %0d", dut.g_intake[0].u_intake.state_q,
             dut.g_intake[1].u_intake.state_q, dut.g_intake[0].u_intake.cb_q,
             dut.g_intake[1].u_intake.cb_q);
    $display("parity active %b issued %b pending %b buffers busy %b", dut.u_parity.active_q,
             dut.u_parity.issued_all_q, dut.pend_valid_q, dut.buf_busy_q);
    $display("parity pc %0d %0d, can issue %b, in flight %b", dut.u_parity.pc_q[0],
             dut.u_parity.pc_q[1], dut.u_parity.can_issue, dut.u_parity.in_flight);
  endtask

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

  task automatic load_vectors(input string path);
    int fd;
    int unsigned phase_jobs;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path);
      $finish;
    end
    phase_count = read_hex(fd);
    job_count   = 0;
    for (int unsigned phase = 0; phase < phase_count; phase++) begin
      string tag;
      void'($fscanf(fd, "%s", tag));
      if (tag != "phase") begin
        $display("FAIL: expected a phase line, read %s", tag);
        $finish;
      end
      phase_perf[phase] = read_hex(fd) != 0;
      phase_jobs = read_hex(fd);
      for (int unsigned index = 0; index < phase_jobs; index++) begin
        job_t j;
        int unsigned id;
        int unsigned bytes;
        int unsigned n_col;
        void'($fscanf(fd, "%s", tag));
        if (tag != "job") begin
          $display("FAIL: expected a job line, read %s", tag);
          $finish;
        end
        void'($fscanf(fd, "%s", j.name));
        id = read_hex(fd);
        if (id != job_count || job_count >= MAX_JOBS) begin
          $display("FAIL: job %0d out of order or beyond %0d", id, MAX_JOBS);
          $finish;
        end
        j.ring = read_hex(fd);
        j.delay = read_hex(fd);
        j.abort = read_hex(fd);
        j.abort_delay = read_hex(fd);
        j.err_addr = read_hex(fd);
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
        j.slot = read_hex(fd);
        j.phase = phase;
        bytes = j.tbs / 8;
        for (int unsigned offset = 0; offset < bytes; offset++) begin
          mem[j.src+offset] = 8'(read_hex(fd));
        end
        j.col_base = cols.size();
        n_col = j.bg != 0 ? 52 : 68;
        for (int unsigned word = 0; word < j.c * n_col; word++) begin
          logic [LANES-1:0] value;
          if ($fscanf(fd, "%h", value) != 1) begin
            $display("FAIL: vector file ends in the codewords of %s", j.name);
            $finish;
          end
          cols.push_back(value);
        end
        jobs[job_count] = j;
        job_count++;
      end
    end
    $fclose(fd);
  endtask

  function automatic int unsigned n_cols(input int unsigned j);
    return jobs[j].bg != 0 ? 52 : 68;
  endfunction

  function automatic int unsigned e_of(input int unsigned j, input int unsigned r);
    return (r < jobs[j].e0_count) ? jobs[j].e0 : jobs[j].e1;
  endfunction

  function automatic int unsigned ceil64(input int unsigned x);
    return (x + 63) / 64;
  endfunction

  function automatic dlp_enc_job_t make_job(input int unsigned j);
    dlp_enc_job_t t;
    t = '0;
    t.prio = jobs[j].ring[0];
    t.slot = RING_IDX_W'(jobs[j].slot);
    t.tag = TAG_W'(j);
    t.bg = jobs[j].bg[0];
    t.z = Z_W'(jobs[j].z);
    t.ils = ILS_W'(jobs[j].ils);
    t.rv = 2'(jobs[j].rv);
    t.qm = 4'(jobs[j].qm);
    t.tbs = A_W'(jobs[j].tbs);
    t.c = CB_W'(jobs[j].c);
    t.kp = KP_W'(jobs[j].kp);
    t.fillers = KP_W'(jobs[j].fillers);
    t.ncb = NCB_W'(jobs[j].ncb);
    t.k0 = NCB_W'(jobs[j].k0);
    t.e0 = E_W'(jobs[j].e0);
    t.e0_count = CB_W'(jobs[j].e0_count);
    t.e1 = E_W'(jobs[j].e1);
    t.src_addr = jobs[j].src;
    t.dst_addr = jobs[j].dst;
    return t;
  endfunction

  // per ring: offer, abort, records taken, measured cycles
  int unsigned offer_job[2];
  bit offer_pending[2];
  bit job_accepted[MAX_JOBS];
  bit job_done[MAX_JOBS];
  int unsigned cur_job[2];
  longint unsigned accept_cycle[2];
  longint unsigned abort_cycle[2];
  bit abort_seen[2];
  int unsigned starts[2];
  int unsigned starts_at_abort[2];
  int unsigned blocks_taken[2];
  int unsigned out_bit[2];
  bit error_reported[2];
  bit error_block_seen[2];
  int unsigned job_cmds[2];
  int unsigned lo_next_buffer;
  longint unsigned intake_start[2][$];
  longint unsigned parity_start[2][$];
  int unsigned intake_done_count[2];
  int unsigned parity_done_count[2];
  int unsigned budget_misses;
  int unsigned preemptions;
  bit lo_held_q;

  typedef struct {
    int unsigned ring;
    int unsigned job;
    int unsigned cb;
    int unsigned buffer;
    bit read_error;
  } copy_req_t;

  copy_req_t copy_queue[$];

  function automatic void check_entry(input int unsigned ring, input dlp_enc_cb_t entry);
    int unsigned j;
    int unsigned r;
    j = cur_job[ring];
    if (j == NO_JOB) begin
      fail($sformatf("ring %0d hands over a record with no job", ring));
      return;
    end
    r = blocks_taken[ring];
    if (entry.prio != ring[0] || entry.slot != RING_IDX_W'(jobs[j].slot)
        || entry.bg != jobs[j].bg[0] || entry.z != Z_W'(jobs[j].z)
        || entry.qm != 4'(jobs[j].qm) || entry.kp != KP_W'(jobs[j].kp)
        || entry.fillers != KP_W'(jobs[j].fillers) || entry.ncb != NCB_W'(jobs[j].ncb)
        || entry.k0 != NCB_W'(jobs[j].k0) || entry.dst_addr != jobs[j].dst) begin
      fail($sformatf("%s: record fields differ from the job", jobs[j].name));
    end
    if (error_block_seen[ring] && !entry.no_cb) begin
      fail($sformatf(
           "%s: code block %0d handed over after a read error", jobs[j].name, entry.cb_index));
    end
    if (entry.no_cb) begin
      if (!entry.job_end) begin
        fail($sformatf("%s: early end without job_end", jobs[j].name));
      end
      if (jobs[j].abort == ABORT_NONE && jobs[j].err_addr == NO_ERROR) begin
        fail($sformatf("%s: early end of a job with neither abort nor read error", jobs[j].name));
      end
      if (jobs[j].err_addr == NO_ERROR && entry.read_error) begin
        fail($sformatf("%s: read error on the early end of a job without one", jobs[j].name));
      end
      if (entry.read_error) begin
        error_reported[ring] = 1'b1;
      end
      if (r >= jobs[j].c) begin
        fail($sformatf("%s: early end after the last code block", jobs[j].name));
      end
      return;
    end
    if (entry.cb_index != CB_W'(r)) begin
      fail($sformatf("%s: code block %0d handed over, expected %0d", jobs[j].name, entry.cb_index, r
           ));
    end
    if (entry.e != E_W'(e_of(j, r)) || entry.out_bit != out_bit[ring]) begin
      fail($sformatf(
           "%s: code block %0d e %0d out_bit %0d, expected %0d and %0d",
           jobs[j].name,
           r,
           entry.e,
           entry.out_bit,
           e_of(
               j, r
           ),
           out_bit[ring]
           ));
    end
    if (ring == PRIO_HI && entry.buffer != ENC_BUF_HI) begin
      fail($sformatf("%s: high-ring code block in buffer %0d", jobs[j].name, entry.buffer));
    end
    if (ring == PRIO_LO) begin
      if (entry.buffer != ENC_BUF_W'(lo_next_buffer)) begin
        fail($sformatf(
             "%s: normal-ring code block in buffer %0d, expected %0d",
             jobs[j].name,
             entry.buffer,
             lo_next_buffer
             ));
      end
      lo_next_buffer = 1 - lo_next_buffer;
    end
    if (entry.read_error && jobs[j].err_addr == NO_ERROR) begin
      fail($sformatf("%s: read error on code block %0d without one", jobs[j].name, r));
    end
    if (entry.read_error) begin
      error_reported[ring]   = 1'b1;
      error_block_seen[ring] = 1'b1;
    end
    if (entry.job_end != (r == jobs[j].c - 1) && !(entry.job_end && entry.read_error)) begin
      fail($sformatf("%s: code block %0d job_end %0d", jobs[j].name, r, entry.job_end));
    end
    copy_queue.push_back('{ring, j, r, int'(entry.buffer), entry.read_error});
    blocks_taken[ring]++;
    out_bit[ring] += e_of(j, r);
  endfunction

  function automatic void finish_job(input int unsigned ring);
    int unsigned j;
    string note;
    j = cur_job[ring];
    if (jobs[j].abort == ABORT_AT_START) begin
      if (blocks_taken[ring] != 0 || job_cmds[ring] != 0) begin
        fail($sformatf(
             "%s: %0d code blocks and %0d reads after an abort before the start",
             jobs[j].name,
             blocks_taken[ring],
             job_cmds[ring]
             ));
      end
    end
    if (jobs[j].abort != ABORT_NONE && abort_seen[ring]
        && blocks_taken[ring] != starts_at_abort[ring]) begin
      fail($sformatf(
           "%s: %0d code blocks handed over, %0d started before the abort",
           jobs[j].name,
           blocks_taken[ring],
           starts_at_abort[ring]
           ));
    end
    if (jobs[j].abort == ABORT_NONE && jobs[j].err_addr == NO_ERROR
        && blocks_taken[ring] != jobs[j].c) begin
      fail($sformatf("%s: %0d of %0d code blocks", jobs[j].name, blocks_taken[ring], jobs[j].c));
    end
    if (jobs[j].err_addr != NO_ERROR && !error_reported[ring]) begin
      fail($sformatf("%s: the read error was not reported", jobs[j].name));
    end
    note = "";
    if (ring == PRIO_LO && preemptions != 0) begin
      note = $sformatf(", held %0d times for the high ring", preemptions);
    end
    if (ring == PRIO_LO && jobs[j].name.substr(0, 9) == "preempt_lo" && preemptions == 0) begin
      fail($sformatf("%s: never preempted", jobs[j].name));
    end
    if (abort_seen[ring]) begin
      note = {note, ", aborted"};
    end
    if (error_reported[ring]) begin
      note = {note, ", read error"};
    end
    $display("job %0d %s ring %0d: %0d of %0d code blocks, %0d cycles%s", j, jobs[j].name, ring,
             blocks_taken[ring], jobs[j].c, cycle - accept_cycle[ring], note);
    job_done[j] = 1'b1;
    jobs_done++;
    cur_job[ring] = NO_JOB;
  endfunction

  // measured cycles per code block
  function automatic void report_block(input int unsigned ring, input string what,
                                       input longint unsigned taken, input int unsigned budget,
                                       input int unsigned cb, input bit enforce);
    int unsigned j;
    bit over;
    string note;
    j = cur_job[ring];
    if (!perf_mode || j == NO_JOB) begin
      return;
    end
    over = taken > longint'(budget);
    note = "";
    if (over) begin
      note = enforce ? " MISSED" : " exceeded, one column write per cycle";
    end
    $display("perf %s cb %0d: %s %0d cycles, target %0d%s", jobs[j].name, cb, what, taken, budget,
             note);
    if (over && enforce) begin
      budget_misses++;
      fail($sformatf(
           "%s cb %0d: %s took %0d cycles, target %0d", jobs[j].name, cb, what, taken, budget));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
      abort <= '0;
      cb_ready <= '0;
    end else begin
      // the normal ring's parity held at a circulant boundary for the high ring
      if (dut.u_parity.can_issue[PRIO_LO] && dut.u_parity.issue[PRIO_HI]) begin
        if (!lo_held_q) begin
          preemptions++;
        end
        lo_held_q = 1'b1;
      end else if (dut.u_parity.issue[PRIO_LO]) begin
        lo_held_q = 1'b0;
      end

      for (int ring = 0; ring < 2; ring++) begin
        // job port
        if (job_valid[ring] && job_ready[ring]) begin
          int unsigned j;
          j = offer_job[ring];
          job_accepted[j] = 1'b1;
          cur_job[ring] = j;
          accept_cycle[ring] = cycle;
          abort_seen[ring] = 1'b0;
          starts[ring] = 0;
          blocks_taken[ring] = 0;
          out_bit[ring] = 0;
          error_reported[ring] = 1'b0;
          error_block_seen[ring] = 1'b0;
          job_cmds[ring] = 0;
          if (ring == PRIO_LO) begin
            preemptions = 0;
          end
          intake_done_count[ring] = 0;
          parity_done_count[ring] = 0;
          intake_start[ring].delete();
          parity_start[ring].delete();
          job_valid[ring] <= 1'b0;
          offer_pending[ring] = 1'b0;
          if (jobs[j].abort == ABORT_AT_START) begin
            abort[ring] <= 1'b1;
            abort_seen[ring] = 1'b1;
            abort_cycle[ring] = cycle;
            starts_at_abort[ring] = 0;
          end
        end else if (!job_valid[ring] && offer_pending[ring]) begin
          job_valid[ring] <= 1'b1;
          job_data[ring]  <= make_job(offer_job[ring]);
        end

        // code-block starts and measured stage times
        if (dut.block_start[ring]) begin
          starts[ring]++;
          intake_start[ring].push_back(cycle);
        end
        if (dut.filled_valid[ring] && cur_job[ring] != NO_JOB) begin
          int unsigned j;
          int unsigned cb;
          longint unsigned began;
          j = cur_job[ring];
          cb = intake_done_count[ring]++;
          began = intake_start[ring].pop_front();
          if (cb == 0) begin
            if (perf_mode) begin
              $display(
                  "perf %s cb 0: intake %0d cycles from the job start, with the memory latency",
                  jobs[j].name, cycle - accept_cycle[ring]);
            end
          end else begin
            report_block(ring, "intake", cycle - began, 2 * ceil64(
                         jobs[j].z * (jobs[j].bg != 0 ? 10 : 22)), cb, jobs[j].z >= 64);
          end
        end
        if (dut.par_load[ring]) begin
          parity_start[ring].push_back(cycle);
        end
        if (dut.par_done[ring] && cur_job[ring] != NO_JOB) begin
          int unsigned j;
          int unsigned cb;
          longint unsigned began;
          j = cur_job[ring];
          cb = parity_done_count[ring]++;
          began = parity_start[ring].pop_front();
          report_block(ring, "parity", cycle - began,
                       (jobs[j].bg != 0 ? dlp_bg_pkg::BG2_NNZ : dlp_bg_pkg::BG1_NNZ) + ENC_PAR_OVH, cb, 1'b1);
        end

        // abort, held until the job's last record is taken
        if (cur_job[ring] != NO_JOB && jobs[cur_job[ring]].abort == ABORT_AT_BLOCK
            && !abort_seen[ring] && starts[ring] >= jobs[cur_job[ring]].abort_delay) begin
          abort[ring] <= 1'b1;
          abort_seen[ring] = 1'b1;
          abort_cycle[ring] = cycle;
          starts_at_abort[ring] = starts[ring];
        end
        if (cur_job[ring] != NO_JOB && jobs[cur_job[ring]].abort == ABORT_LATER
            && !abort_seen[ring]
            && cycle >= accept_cycle[ring] + longint'(jobs[cur_job[ring]].abort_delay)) begin
          abort[ring] <= 1'b1;
          abort_seen[ring] = 1'b1;
          abort_cycle[ring] = cycle;
          starts_at_abort[ring] = starts[ring];
        end

        // records
        if (cb_valid[ring] && cb_ready[ring]) begin
          records_taken++;
          check_entry(ring, cb_data[ring]);
          if (cb_data[ring].job_end) begin
            abort[ring] <= 1'b0;
            finish_job(ring);
          end
        end
        cb_ready[ring] <= chance(70);
      end
    end
  end

  // copy stage: reads every column of a handed-over buffer, then frees it
  int unsigned copy_col;
  bit copy_busy;
  copy_req_t copy_cur;
  int unsigned copy_returned;
  int unsigned free_wait;
  logic [CW_RD_LATENCY:1] rd_pipe_valid;
  int unsigned rd_pipe_col[CW_RD_LATENCY+1];

  always @(posedge clk) begin
    if (!rst_n) begin
      cw_rd_valid <= 1'b0;
      free_valid  <= 1'b0;
      copy_busy = 1'b0;
      rd_pipe_valid <= '0;
    end else begin
      free_valid <= 1'b0;

      // data of the request two cycles back
      if (rd_pipe_valid[CW_RD_LATENCY]) begin
        logic [LANES-1:0] expected;
        logic [LANES-1:0] mask;
        int unsigned col;
        col = rd_pipe_col[CW_RD_LATENCY];
        expected = cols[jobs[copy_cur.job].col_base+copy_cur.cb*n_cols(copy_cur.job)+col];
        mask = (LANES'(1) << jobs[copy_cur.job].z) - 1'b1;
        if (!copy_cur.read_error && ((cw_rd_data & mask) != expected)) begin
          fail($sformatf(
               "%s cb %0d column %0d: got %h, expected %h",
               jobs[copy_cur.job].name,
               copy_cur.cb,
               col,
               cw_rd_data & mask,
               expected
               ));
        end
        copy_returned++;
      end
      for (int stage = CW_RD_LATENCY; stage > 1; stage--) begin
        rd_pipe_valid[stage] <= rd_pipe_valid[stage-1];
        rd_pipe_col[stage] = rd_pipe_col[stage-1];
      end
      rd_pipe_valid[1] <= cw_rd_valid;
      rd_pipe_col[1] = int'(cw_rd_col);

      cw_rd_valid <= 1'b0;
      if (!copy_busy && copy_queue.size() != 0) begin
        copy_cur = copy_queue.pop_front();
        copy_busy = 1'b1;
        copy_col = 0;
        copy_returned = 0;
        free_wait = perf_mode ? 0 : $urandom % 16;
      end else if (copy_busy) begin
        if (copy_col < n_cols(copy_cur.job)) begin
          if (chance(80)) begin
            cw_rd_valid <= 1'b1;
            cw_rd_buffer <= ENC_BUF_W'(copy_cur.buffer);
            cw_rd_col <= COL_W'(copy_col);
            copy_col++;
          end
        end else if (copy_returned == n_cols(copy_cur.job) && rd_pipe_valid == '0) begin
          if (free_wait != 0) begin
            free_wait--;
          end else begin
            free_valid  <= 1'b1;
            free_buffer <= ENC_BUF_W'(copy_cur.buffer);
            copy_busy = 1'b0;
          end
        end
      end
    end
  end

  // memory behind the two read clients
  typedef struct {
    int unsigned addr;
    int unsigned beats;
    longint unsigned due;
  } burst_t;

  burst_t bursts[2][$];
  int unsigned beat_index[2];
  int unsigned outstanding[2];
  longint unsigned last_due[2];

  function automatic dlp_rd_beat_t make_beat(input int unsigned ring, input int unsigned addr,
                                             input bit last);
    dlp_rd_beat_t beat;
    bit err;
    int unsigned j;
    j   = cur_job[ring];
    err = (j != NO_JOB) && (jobs[j].err_addr == addr);
    for (int i = 0; i < 64; i++) begin
      if (!mem.exists(addr + i)) begin
        mem[addr+i] = 8'($urandom);
      end
      beat.data[8*i+:8] = err ? 8'($urandom) : mem[addr+i];
    end
    beat.err  = err;
    beat.last = last;
    return beat;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready  <= '0;
      rd_beat_valid <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (rd_cmd_valid[ring] && rd_cmd_ready[ring]) begin
          int unsigned j;
          int unsigned addr;
          int unsigned beats;
          int unsigned latency;
          burst_t burst;
          addr = rd_cmd[ring].addr;
          beats = int'(rd_cmd[ring].len) + 1;
          j = cur_job[ring];
          job_cmds[ring]++;
          if (addr[5:0] != 0 || (int'(addr[8:6]) + beats) > 8) begin
            fail($sformatf(
                 "ring %0d read at %h of %0d beats is unaligned or crosses 512 bytes",
                 ring,
                 addr,
                 beats
                 ));
          end
          if (j == NO_JOB) begin
            fail($sformatf("ring %0d reads with no job", ring));
          end else if (addr < (jobs[j].src & ~32'h3F)
                       || addr + 64 * beats > jobs[j].src + jobs[j].tbs / 8 + 63) begin
            fail(
                $sformatf(
                "%s: read at %h of %0d beats outside the transport block", jobs[j].name, addr, beats
                ));
          end
          outstanding[ring]++;
          if (outstanding[ring] > ENC_READ_SLOTS) begin
            fail($sformatf("ring %0d has %0d read bursts open", ring, outstanding[ring]));
          end
          latency = perf_mode ? PERF_LATENCY : 1 + ($urandom % LATENCY_MAX);
          burst.addr = addr;
          burst.beats = beats;
          burst.due = cycle + longint'(latency);
          if (burst.due < last_due[ring]) burst.due = last_due[ring];
          last_due[ring] = burst.due;
          bursts[ring].push_back(burst);
        end
        rd_cmd_ready[ring] <= chance(75);

        if (rd_beat_valid[ring] && rd_beat_ready[ring]) begin
          beat_index[ring]++;
          if (beat_index[ring] == bursts[ring][0].beats) begin
            void'(bursts[ring].pop_front());
            beat_index[ring] = 0;
            outstanding[ring]--;
          end
          rd_beat_valid[ring] <= 1'b0;
        end
        if ((!rd_beat_valid[ring] || rd_beat_ready[ring]) && bursts[ring].size() != 0
            && cycle + 1 >= bursts[ring][0].due && chance(
                85
            )) begin
          rd_beat_valid[ring] <= 1'b1;
          rd_beat[ring] <= make_beat(
              ring,
              bursts[ring][0].addr + 64 * beat_index[ring],
              beat_index[ring] + 1 == bursts[ring][0].beats
          );
        end
      end
    end
  end

  // jobs of a phase, one ring after the other in file order
  task automatic drive_ring(input int unsigned phase, input int unsigned ring);
    for (int unsigned j = 0; j < job_count; j++) begin
      if (jobs[j].phase != phase || jobs[j].ring != ring) continue;
      repeat (jobs[j].delay) @(posedge clk);
      offer_job[ring] = j;
      offer_pending[ring] = 1'b1;
      while (!job_accepted[j]) @(posedge clk);
    end
  endtask

  task automatic wait_phase(input int unsigned phase);
    bit all_done;
    do begin
      @(posedge clk);
      all_done = 1'b1;
      for (int unsigned j = 0; j < job_count; j++) begin
        if (jobs[j].phase == phase && !job_done[j]) begin
          all_done = 1'b0;
        end
      end
    end while (!all_done || copy_busy || copy_queue.size() != 0);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: no +vectors file");
      $finish;
    end
    load_vectors(path);
    cur_job[0] = NO_JOB;
    cur_job[1] = NO_JOB;
    rst_n = 1'b0;
    perf_mode = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int unsigned phase = 0; phase < phase_count; phase++) begin
      perf_mode = phase_perf[phase];
      fork
        drive_ring(phase, PRIO_LO);
        drive_ring(phase, PRIO_HI);
      join
      wait_phase(phase);
    end
    repeat (20) @(posedge clk);
    for (int ring = 0; ring < 2; ring++) begin
      if (outstanding[ring] != 0 || bursts[ring].size() != 0) begin
        fail($sformatf("ring %0d ends with %0d read bursts open", ring, outstanding[ring]));
      end
      if (cb_valid[ring]) begin
        fail($sformatf("ring %0d offers a record after its last job", ring));
      end
    end
    if (errors == 0) begin
      $display("PASS: %0d jobs in %0d phases, %0d cycles", job_count, phase_count, cycle);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
