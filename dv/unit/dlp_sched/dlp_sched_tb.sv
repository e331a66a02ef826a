module dlp_sched_tb #(
    parameter int unsigned LANES = dlp_pkg::LANES,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned V2C_DEPTH = 64
);
  import dlp_pkg::*;

  // smaller buffers than the schedule assumes, to make the interlocks stall
  localparam logic REDUCED = SLOTS != 8 || V2C_DEPTH != 64;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam real EFFICIENCY_TARGET = 1.15;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // device under test
  logic                          pack_en;
  logic          [          1:0] task_valid;
  logic          [          1:0] task_ready;
  dlp_cb_task_t  [          1:0] task_data;
  logic                          beat_valid;
  logic                          beat_ready;
  dlp_fin_beat_t                 beat_data;
  logic          [          1:0] done_valid;
  logic          [          1:0] done_ready;
  dlp_dec_done_t [          1:0] done_data;
  logic                          rd_valid;
  logic          [   BANK_W-1:0] rd_bank;
  logic          [    COL_W-1:0] rd_col;
  logic          [SEG_IDX_W-1:0] rd_segment;
  logic                          rd_data_valid;
  logic          [    LANES-1:0] rd_data;
  logic                          release_valid;
  logic          [   BANK_W-1:0] release_bank;

  dlp_core #(
      .LANES    (LANES),
      .SLOTS    (SLOTS),
      .V2C_DEPTH(V2C_DEPTH)
  ) u_core (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .regs_core_pack_en_i     (pack_en),
      .rrec_core_task_valid_i  (task_valid),
      .rrec_core_task_ready_o  (task_ready),
      .rrec_core_task_i        (task_data),
      .rrec_core_beat_valid_i  (beat_valid),
      .rrec_core_beat_ready_o  (beat_ready),
      .rrec_core_beat_i        (beat_data),
      .core_out_done_valid_o   (done_valid),
      .core_out_done_ready_i   (done_ready),
      .core_out_done_o         (done_data),
      .out_core_rd_valid_i     (rd_valid),
      .out_core_rd_bank_i      (rd_bank),
      .out_core_rd_col_i       (rd_col),
      .out_core_rd_segment_i   (rd_segment),
      .core_out_rd_valid_o     (rd_data_valid),
      .core_out_rd_data_o      (rd_data),
      .out_core_release_valid_i(release_valid),
      .out_core_release_bank_i (release_bank)
  );

  // code blocks from the vector files
  class code_block;
    string name;
    int bg;
    int z;
    int cap;
    int max_it;
    int offset;
    int count;
    int fill_lo;
    int fill_hi;
    int iterations;
    int early_term;
    int values[];
    logic [LANES-1:0] words[];

    function int cols();
      return bg != 0 ? 52 : 68;
    endfunction

    function bit filler(int entry);
      return entry >= fill_lo && entry < fill_hi;
    endfunction

    function void load(string folder, string case_name);
      int fd;
      int code;
      name = case_name;
      fd   = $fopen({folder, "/", case_name, ".txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/%s.txt", folder, case_name);
      code   = $fscanf(fd, "%d %d %d %d %d", bg, z, cap, max_it, offset);
      code   = $fscanf(fd, "%d %d %d", count, fill_lo, fill_hi);
      values = new[count];
      for (int entry = 0; entry < count; entry++) begin
        code = $fscanf(fd, "%d", values[entry]);
      end
      code  = $fscanf(fd, "%d %d", iterations, early_term);
      words = new[cols()];
      for (int col = 0; col < cols(); col++) begin
        logic [LANES-1:0] word;
        code = $fscanf(fd, "%h", word);
        words[col] = word;
      end
      if (code != 1) $fatal(1, "short vector file %s", case_name);
      $fclose(fd);
    endfunction
  endclass

  code_block blocks[string];
  code_block by_tag[256];
  int segment_of_tag[256];
  logic last_of_tag[256];
  logic [LANES-1:0] unpreempted[string][];
  int errors;
  int checks;

  function automatic code_block get_block(string folder, string case_name);
    if (!blocks.exists(case_name)) begin
      blocks[case_name] = new();
      blocks[case_name].load(folder, case_name);
    end
    return blocks[case_name];
  endfunction

  // load port driver, shared beat by beat by the two rings
  semaphore     beat_lock = new(1);

  // one task offer per ring, each held until its bank takes it
  logic         task_pending       [2];
  dlp_cb_task_t task_offer         [2];

  for (genvar prio = 0; prio < 2; prio++) begin : g_offer
    always begin
      @(negedge clk);
      if (!rst_n || !task_pending[prio]) begin
        task_valid[prio] = 1'b0;
      end else begin
        task_valid[prio] = 1'b1;
        task_data[prio]  = task_offer[prio];
        #1;
        if (task_ready[prio]) begin
          @(posedge clk);
          #1;
          task_pending[prio] = 1'b0;
          task_valid[prio]   = 1'b0;
        end
      end
    end
  end

  task automatic send_task(code_block block, int prio, int tag);
    dlp_cb_task_t offer;
    offer = '0;
    offer.prio = 1'(prio);
    offer.cb_index = CB_W'(tag);
    offer.c = CB_W'(1);
    offer.bg = 1'(block.bg);
    offer.z = Z_W'(block.z);
    offer.ils = z_to_ils(Z_W'(block.z));
    offer.cap = ITER_W'(block.cap);
    offer.max_it = ITER_W'(block.max_it);
    offer.offset = OFFSET_W'(block.offset);
    while (task_pending[prio]) @(negedge clk);
    task_offer[prio]   = offer;
    task_pending[prio] = 1'b1;
    while (task_pending[prio]) @(negedge clk);
  endtask

  task automatic send_beat(code_block block, int prio, int beat, int beats);
    beat_lock.get(1);
    @(negedge clk);
    beat_data = '0;
    beat_data.prio = 1'(prio);
    beat_data.last = beat == beats - 1;
    for (int lane = 0; lane < FE_LANES; lane++) begin
      int entry = beat * FE_LANES + lane;
      if (entry < block.count) begin
        beat_data.data[lane]   = LLR_W'(block.values[entry]);
        beat_data.filler[lane] = block.filler(entry);
      end
    end
    beat_valid = 1'b1;
    #1;
    while (!beat_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    beat_valid = 1'b0;
    beat_lock.put(1);
  endtask

  // load a code block; the final beat waits for hold_last to drop
  logic hold_last;
  logic abort_load;
  int   next_tag;
  int   expect_tag [2][$];

  task automatic load_block(code_block block, int prio, int segment = 0, logic last = 1'b1);
    int beats;
    int tag;
    beats = (block.count + FE_LANES - 1) / FE_LANES;
    tag = next_tag;
    next_tag = next_tag % 255 + 1;
    by_tag[tag] = block;
    segment_of_tag[tag] = segment;
    last_of_tag[tag] = last;
    send_task(block, prio, tag);
    expect_tag[prio].push_back(tag);
    for (int beat = 0; beat < beats; beat++) begin
      if (beat == beats - 1 && prio == int'(PRIO_HI)) begin
        while (hold_last && !abort_load) @(negedge clk);
        if (abort_load) return;
      end
      send_beat(block, prio, beat, beats);
    end
  endtask

  // result side: take a result, read its bank out and release it
  logic [LANES-1:0] readout[COLS_MAX];
  int readout_count;

  always @(negedge clk) begin
    if (rst_n && rd_data_valid) begin
      readout[readout_count] = rd_data;
      readout_count++;
    end
  end

  int finished[2];
  logic [LANES-1:0] last_words[2][];

  int done_delay_max;

  task automatic take_result(int prio);
    dlp_dec_done_t done;
    code_block block;
    logic [LANES-1:0] mask;
    int expected_tag;
    repeat ($urandom_range(0, done_delay_max)) @(negedge clk);
    @(negedge clk);
    done_ready[prio] = 1'b1;
    done = done_data[prio];
    @(posedge clk);
    #1;
    done_ready[prio] = 1'b0;
    block = by_tag[done.task_info.cb_index];
    expected_tag = expect_tag[prio].size() != 0 ? expect_tag[prio].pop_front() : -1;
    if (int'(done.task_info.cb_index) != expected_tag) begin
      errors++;
      $display("FAIL prio %0d: result of tag %0d, expected tag %0d first", prio,
               done.task_info.cb_index, expected_tag);
    end

    readout_count = 0;
    for (int col = 0; col < block.cols(); col++) begin
      @(negedge clk);
      rd_valid   = 1'b1;
      rd_bank    = done.res.bank;
      rd_col     = COL_W'(col);
      rd_segment = done.res.segment;
    end
    @(negedge clk);
    rd_valid = 1'b0;
    repeat (3) @(negedge clk);

    // a pack's bank is released after its last member's readout
    if (done.res.pack_last) begin
      release_valid = 1'b1;
      release_bank  = done.res.bank;
      @(negedge clk);
      release_valid = 1'b0;
    end

    checks++;
    if (int'(done.res.segment) != segment_of_tag[done.task_info.cb_index] ||
        done.res.pack_last != last_of_tag[done.task_info.cb_index]) begin
      errors++;
      $display("FAIL %s prio %0d: segment %0d pack_last %0d, expected %0d %0d", block.name, prio,
               done.res.segment, done.res.pack_last, segment_of_tag[done.task_info.cb_index],
               last_of_tag[done.task_info.cb_index]);
    end
    if (int'(done.res.iterations) != block.iterations ||
        int'(done.res.early_term) != block.early_term) begin
      errors++;
      $display("FAIL %s prio %0d: iterations %0d early_term %0d, expected %0d %0d", block.name,
               prio, done.res.iterations, done.res.early_term, block.iterations, block.early_term);
    end
    if (readout_count != block.cols()) begin
      errors++;
      $display("FAIL %s: %0d readout words, expected %0d", block.name, readout_count, block.cols());
    end
    mask = (LANES'(1) << block.z) - LANES'(1);
    last_words[prio] = new[block.cols()];
    for (int col = 0; col < block.cols(); col++) begin
      last_words[prio][col] = readout[col];
      if ((readout[col] & mask) !== block.words[col] || (readout[col] & ~mask) != '0) begin
        errors++;
        $display("FAIL %s: column %0d differs from the model: %h expected %h", block.name, col,
                 readout[col] & mask, block.words[col]);
        break;
      end
    end
    finished[prio]++;
  endtask

  always begin
    @(negedge clk);
    if (rst_n) begin
      if (done_valid[PRIO_HI]) begin
        take_result(PRIO_HI);
      end else if (done_valid[PRIO_LO]) begin
        take_result(PRIO_LO);
      end
    end
  end

  // first read of every iteration, per context
  longint unsigned first_read[2][$];
  int hi_reads_while_lo;
  int lo_layer_at_preempt;
  int lo_last_layer;
  longint unsigned hi_loaded_cycle;
  longint unsigned hi_first_read_cycle;
  int start_latency_worst;

  always @(negedge clk) begin
    if (rst_n && beat_valid && beat_ready && beat_data.last && beat_data.prio == 1'(PRIO_HI)) begin
      hi_loaded_cycle = cycle;
      hi_first_read_cycle = 0;
    end
    if (rst_n && u_core.u_sched.issue_go && u_core.u_sched.issue_ctx == 1'(PRIO_HI) &&
        hi_first_read_cycle == 0) begin
      hi_first_read_cycle = cycle;
    end
  end

  always @(negedge clk) begin
    if (rst_n && u_core.u_sched.issue_go) begin
      automatic int ctx = int'(u_core.u_sched.issue_ctx);
      if (u_core.u_sched.head_first[ctx] && u_core.u_sched.head_layer[ctx] == '0) begin
        first_read[ctx].push_back(cycle);
      end
      if (ctx == int'(PRIO_LO)) begin
        lo_last_layer = int'(u_core.u_sched.head_layer[ctx]);
      end
      if (ctx == int'(PRIO_HI) && u_core.u_sched.ctx_q[PRIO_LO].active) begin
        if (hi_reads_while_lo == 0) begin
          lo_layer_at_preempt = lo_last_layer;
        end
        hi_reads_while_lo++;
      end
    end
  end

  // where the write phase takes its record from
  int record_source[3];

  always @(negedge clk) begin
    if (rst_n && u_core.u_sched.wr_valid_s5 && u_core.u_sched.wr_tag_s5.first) begin
      record_source[u_core.u_sched.sched_llrmem_rec_sel_s5_o]++;
    end
  end

  // read stalls by cause
  int stall_hazard;
  int stall_v2c;
  int stall_slots;

  always @(negedge clk) begin
    if (rst_n && u_core.u_sched.issue_valid) begin
      if (u_core.u_sched.issue_hazard) stall_hazard++;
      if (!u_core.u_sched.issue_v2c_ok) stall_v2c++;
      if (!u_core.u_sched.issue_slot_ok) stall_slots++;
    end
  end

  // both normal-ring banks holding results at once, and high-ring tasks taken past a
  // waiting normal-ring one
  int both_done_cycles;
  int task_overtaken;

  always @(posedge clk) begin
    if (rst_n && task_valid[PRIO_LO] && !task_ready[PRIO_LO] && task_valid[PRIO_HI] &&
        task_ready[PRIO_HI]) begin
      task_overtaken++;
    end
  end

  always @(negedge clk) begin
    if (rst_n && u_core.u_llrmem.bank_done[BANK_A] && u_core.u_llrmem.bank_done[BANK_B]) begin
      both_done_cycles++;
    end
  end

  task automatic wait_finished(int prio, int count);
    longint unsigned start;
    start = cycle;
    while (finished[prio] < count) begin
      @(negedge clk);
      if (cycle - start > longint'(WATCHDOG_CYCLES)) begin
        $display("FAIL watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
        $fatal(1, "watchdog");
      end
    end
  endtask

  // runs
  string folder;
  logic efficiency_only;
  string table_lines[$];
  int target_missed;

  task automatic run_single(string case_name, int prio, logic measure);
    code_block block;
    int done_before;
    longint unsigned period;
    longint unsigned worst;
    int expected;
    block = get_block(folder, case_name);
    done_before = finished[prio];
    first_read[prio].delete();
    load_block(block, prio);
    wait_finished(prio, done_before + 1);
    unpreempted[case_name] = last_words[prio];
    if (measure) begin
      worst = 0;
      for (int index = 1; index < first_read[prio].size(); index++) begin
        period = first_read[prio][index] - first_read[prio][index-1];
        if (period > worst) worst = period;
      end
      expected = block.bg != 0 ? dlp_sched_pkg::CPI_BG2 : dlp_sched_pkg::CPI_BG1;
      checks++;
      if (first_read[prio].size() != block.cap || (!REDUCED && int'(worst) != expected)) begin
        errors++;
        $display("FAIL %s: %0d iterations measured, cycles per iteration %0d, package %0d",
                 case_name, first_read[prio].size(), worst, expected);
      end
      begin
        real per_circulant;
        int  nnz;
        nnz = block.bg != 0 ? dlp_bg_pkg::BG2_NNZ : dlp_bg_pkg::BG1_NNZ;
        per_circulant = real'(worst) / real'(nnz);
        if (per_circulant > EFFICIENCY_TARGET) target_missed++;
        table_lines.push_back($sformatf(
                              "  BG%0d  %3d  %5d  %5d  %4d  %6.3f  %s",
                              block.bg + 1,
                              block.z,
                              worst,
                              expected,
                              nnz,
                              per_circulant,
                              per_circulant > EFFICIENCY_TARGET ? "missed" : "met"
                              ));
      end
    end
  endtask

  task automatic run_preempt(int iteration, int layer, string lo_name, string hi_name);
    code_block lo;
    code_block hi;
    int lo_before;
    int hi_before;
    lo = get_block(folder, lo_name);
    hi = get_block(folder, hi_name);
    lo_before = finished[PRIO_LO];
    hi_before = finished[PRIO_HI];
    hi_reads_while_lo = 0;
    lo_layer_at_preempt = -1;
    hold_last = 1'b1;
    load_block(lo, PRIO_LO);
    fork
      load_block(hi, PRIO_HI);
      begin
        // release the high-ring block as the normal one reaches the chosen layer
        while (!(u_core.u_sched.issue_go && u_core.u_sched.issue_ctx == 1'b0 &&
                 u_core.u_sched.head_first[0] &&
                 int'(u_core.u_sched.head_iter[0]) == iteration &&
                 int'(u_core.u_sched.head_layer[0]) == layer) &&
               finished[PRIO_LO] == lo_before) begin
          @(negedge clk);
        end
        hold_last = 1'b0;
      end
    join
    wait_finished(PRIO_LO, lo_before + 1);
    wait_finished(PRIO_HI, hi_before + 1);
    checks++;
    if (!unpreempted.exists(lo_name)) begin
      errors++;
      $display("FAIL %s: no unpreempted run to compare with", lo_name);
    end else begin
      for (int col = 0; col < lo.cols(); col++) begin
        if (last_words[PRIO_LO][col] !== unpreempted[lo_name][col]) begin
          errors++;
          $display("FAIL %s: preempted at iteration %0d layer %0d, column %0d differs", lo_name,
                   iteration, layer, col);
          break;
        end
      end
    end
    $display(
        "preempt %s by %s: loaded at iteration %0d layer %0d, normal-ring layer %0d read last, %0d high-ring reads during the normal decode",
        lo_name, hi_name, iteration, layer, lo_layer_at_preempt, hi_reads_while_lo);
    if (hi_reads_while_lo == 0) begin
      errors++;
      $display("FAIL %s: the high-ring decode did not overlap the normal one", lo_name);
    end
    begin
      // cycles from the last loaded beat to the first check-node update, stage 3
      int latency;
      latency = int'(hi_first_read_cycle - hi_loaded_cycle) + 3;
      if (latency > start_latency_worst) start_latency_worst = latency;
      $display("  start latency %0d cycles", latency);
      checks++;
      if (latency > int'(DEG_MAX) + 40) begin
        errors++;
        $display("FAIL %s: high-ring start latency %0d cycles, above one layer and 40", hi_name,
                 latency);
      end
    end
  endtask

  task automatic run_stream(int delay, string lo_names[$], string hi_names[$]);
    int lo_before;
    int hi_before;
    lo_before = finished[PRIO_LO];
    hi_before = finished[PRIO_HI];
    done_delay_max = delay;
    both_done_cycles = 0;
    task_overtaken = 0;
    fork
      foreach (lo_names[index]) load_block(get_block(folder, lo_names[index]), PRIO_LO);
      foreach (hi_names[index]) begin
        repeat ($urandom_range(50, 1500)) @(negedge clk);
        load_block(get_block(folder, hi_names[index]), PRIO_HI);
      end
    join
    wait_finished(PRIO_LO, lo_before + lo_names.size());
    wait_finished(PRIO_HI, hi_before + hi_names.size());
    done_delay_max = 0;
    $display(
        "stream: %0d normal-ring and %0d high-ring blocks, results taken after up to %0d cycles",
        lo_names.size(), hi_names.size(), delay);
    $display("  %0d cycles with results waiting in both normal-ring banks", both_done_cycles);
    $display("  %0d high-ring tasks taken while a normal-ring task waited", task_overtaken);
  endtask

  // Packs. A lone decode is loaded first and the members while it runs, so that they join one
  // pack in the other normal bank, which starts when the lone decode ends.
  code_block pack_member[SEGMENTS_MAX];
  int pack_count;
  logic pack_active;
  int pack_starts;
  logic pack_started;
  int pack_decisions;
  int pack_frozen_writes;
  logic pack_res_seen;
  dlp_pack_res_t pack_res;

  // pack start, then every APP write of the pass must spare exactly the members frozen by the
  // decisions so far, this cycle's included
  always @(negedge clk) begin
    if (rst_n && pack_active && u_core.sched_llrmem_start[PRIO_LO]) begin
      pack_starts++;
      if (pack_starts == 2) begin
        pack_started = 1'b1;
        checks++;
        if (int'(u_core.llrmem_sched_segments[PRIO_LO]) != pack_count) begin
          errors++;
          $display("FAIL %s: pack started with %0d members, expected %0d", pack_member[0].name,
                   u_core.llrmem_sched_segments[PRIO_LO], pack_count);
        end
        for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
          int cap;
          cap = seg < pack_count ? pack_member[seg].cap : 0;
          if (int'(u_core.llrmem_sched_caps[PRIO_LO][seg]) != cap) begin
            errors++;
            $display("FAIL %s: member %0d starts with cap %0d, expected %0d", pack_member[0].name,
                     seg, u_core.llrmem_sched_caps[PRIO_LO][seg], cap);
          end
        end
      end
    end
    if (rst_n && pack_started) begin
      if (u_core.term_sched_decide_valid && u_core.term_sched_decide_ctx == 1'(PRIO_LO)) begin
        pack_decisions++;
      end
      if (u_core.u_sched.wr_valid_s6 && u_core.u_sched.wr_ctx_s6 == 1'(PRIO_LO)) begin
        checks++;
        if (u_core.sched_llrmem_app_wr_en_s6) begin
          for (int seg = 0; seg < pack_count; seg++) begin
            if (u_core.sched_llrmem_app_wr_frozen_s6[seg] !=
                (pack_decisions >= pack_member[seg].iterations)) begin
              errors++;
              $display("FAIL %s: write after %0d decisions has member %0d frozen %0d",
                       pack_member[seg].name, pack_decisions, seg,
                       u_core.sched_llrmem_app_wr_frozen_s6[seg]);
            end
          end
          if ((u_core.sched_llrmem_app_wr_frozen_s6 & ((SEGMENTS_MAX'(1) << pack_count) - 1)) != '0)
            pack_frozen_writes++;
        end else begin
          for (int seg = 0; seg < pack_count; seg++) begin
            if (pack_decisions < pack_member[seg].iterations) begin
              errors++;
              $display("FAIL %s: write dropped after %0d decisions with member %0d open",
                       pack_member[seg].name, pack_decisions, seg);
            end
          end
        end
      end
      if (u_core.sched_llrmem_done[PRIO_LO]) begin
        pack_res = u_core.sched_llrmem_res[PRIO_LO];
        pack_res_seen = 1'b1;
        pack_started = 1'b0;
      end
    end
  end

  // Each member's result and readout are checked against its own decode in the model as it is
  // taken, like those of an unpacked decode.
  task automatic run_pack(string lone_name, string hi_name, int iteration, int layer,
                          string names[$]);
    code_block lone;
    code_block hi;
    int lo_before;
    int hi_before;
    int lo_after;
    lo_before  = finished[PRIO_LO];
    hi_before  = finished[PRIO_HI];
    lone       = get_block(folder, lone_name);
    pack_count = names.size();
    foreach (names[seg]) pack_member[seg] = get_block(folder, names[seg]);
    lo_after = lo_before + 1 + pack_count;

    pack_starts = 0;
    pack_started = 1'b0;
    pack_decisions = 0;
    pack_frozen_writes = 0;
    pack_res_seen = 1'b0;
    pack_active = 1'b1;
    hi_reads_while_lo = 0;
    pack_en = 1'b1;
    hold_last = hi_name != "-";
    load_block(lone, PRIO_LO);
    for (int seg = 0; seg < pack_count; seg++) begin
      load_block(pack_member[seg], PRIO_LO, seg, seg == pack_count - 1);
    end
    if (hi_name != "-") begin
      hi = get_block(folder, hi_name);
      fork
        load_block(hi, PRIO_HI);
        begin
          while (!(pack_started && u_core.u_sched.issue_go && u_core.u_sched.issue_ctx == 1'b0 &&
                   u_core.u_sched.head_first[0] &&
                   int'(u_core.u_sched.head_iter[0]) == iteration &&
                   int'(u_core.u_sched.head_layer[0]) == layer) &&
                 finished[PRIO_LO] < lo_after) begin
            @(negedge clk);
          end
          hold_last = 1'b0;
        end
      join
    end
    wait_finished(PRIO_LO, lo_after);
    if (hi_name != "-") begin
      wait_finished(PRIO_HI, hi_before + 1);
      checks++;
      if (hi_reads_while_lo == 0) begin
        errors++;
        $display("FAIL %s: the high-ring decode did not overlap the pack", pack_member[0].name);
      end
    end
    pack_active = 1'b0;
    pack_en = 1'b0;

    // the sequencer's result of each member
    checks++;
    if (!pack_res_seen) begin
      errors++;
      $display("FAIL %s: no pack result", pack_member[0].name);
    end
    for (int seg = 0; seg < SEGMENTS_MAX; seg++) begin
      int iterations;
      int early_term;
      iterations = seg < pack_count ? pack_member[seg].iterations : 0;
      early_term = seg < pack_count ? pack_member[seg].early_term : 0;
      checks++;
      if (int'(pack_res.seg[seg].iterations) != iterations ||
          int'(pack_res.seg[seg].early_term) != early_term) begin
        errors++;
        $display("FAIL %s member %0d: iterations %0d early_term %0d, expected %0d %0d",
                 pack_member[0].name, seg, pack_res.seg[seg].iterations,
                 pack_res.seg[seg].early_term, iterations, early_term);
      end
    end
    begin
      string preempted;
      preempted = hi_name == "-" ? "" :
          $sformatf(", %s loaded at iteration %0d layer %0d", hi_name, iteration, layer);
      $display("pack of %0d members of BG%0d z %0d behind %s, %0d decisions, %0d writes %s%s",
               pack_count, pack_member[0].bg + 1, pack_member[0].z, lone_name, pack_decisions,
               pack_frozen_writes, "sparing frozen members", preempted);
    end
  endtask

  // reset during a decode with a high-ring block half loaded, then a task in the first
  // cycle after the reset
  task automatic run_reset(string lo_name, string hi_name, int delay);
    code_block lo;
    lo = get_block(folder, lo_name);
    hold_last = 1'b1;
    abort_load = 1'b0;
    load_block(lo, PRIO_LO);
    fork
      load_block(get_block(folder, hi_name), PRIO_HI);
    join_none
    repeat (delay) @(negedge clk);
    rst_n = 1'b0;
    abort_load = 1'b1;
    repeat (4) begin
      @(negedge clk);
      #1;
      checks++;
      if (task_ready != '0 || beat_ready || done_valid != '0 || rd_data_valid) begin
        errors++;
        $display("FAIL reset: a port is open while in reset");
      end
    end
    wait fork;
    expect_tag[PRIO_LO].delete();
    expect_tag[PRIO_HI].delete();
    hold_last = 1'b0;
    abort_load = 1'b0;
    rst_n = 1'b1;
    run_single(lo_name, PRIO_LO, 1'b0);
    $display("reset after %0d cycles of decode, then a task in the first cycle", delay);
  endtask

  initial begin
    int fd;
    int code;
    string kind;
    string name_a;
    string name_b;
    int arg_a;
    int arg_b;
    int arg_c;

    cycle = 0;
    errors = 0;
    checks = 0;
    finished = '{0, 0};
    task_valid = '0;
    beat_valid = 1'b0;
    task_data = '0;
    beat_data = '0;
    done_ready = '0;
    rd_valid = 1'b0;
    rd_bank = '0;
    rd_col = '0;
    release_valid = 1'b0;
    release_bank = '0;
    hold_last = 1'b0;
    abort_load = 1'b0;
    task_pending = '{1'b0, 1'b0};
    next_tag = 1;
    start_latency_worst = 0;
    stall_hazard = 0;
    record_source = '{0, 0, 0};
    stall_v2c = 0;
    stall_slots = 0;
    done_delay_max = 0;
    pack_active = 1'b0;
    pack_started = 1'b0;
    pack_en = 1'b0;
    rd_segment = '0;

    // reset from time zero without a falling edge, so the first clock edges reset the flops
    rst_n = 1'b0;
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "+vectors=<folder> missing");
    efficiency_only = $test$plusargs("efficiency");
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fd = $fopen({folder, "/runs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/runs.txt", folder);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1) break;
      if (kind == "measure") begin
        code = $fscanf(fd, "%d %s", arg_a, name_a);
        run_single(name_a, arg_a, 1'b1);
      end else if (kind == "single") begin
        code = $fscanf(fd, "%d %s", arg_a, name_a);
        if (!efficiency_only) run_single(name_a, arg_a, 1'b0);
      end else if (kind == "stream") begin
        string lo_names[$];
        string hi_names[$];
        int delay;
        lo_names.delete();
        hi_names.delete();
        code = $fscanf(fd, "%d", delay);
        code = $fscanf(fd, "%d", arg_a);
        repeat (arg_a) begin
          code = $fscanf(fd, "%s", name_a);
          lo_names.push_back(name_a);
        end
        code = $fscanf(fd, "%d", arg_b);
        repeat (arg_b) begin
          code = $fscanf(fd, "%s", name_b);
          hi_names.push_back(name_b);
        end
        if (!efficiency_only) run_stream(delay, lo_names, hi_names);
      end else if (kind == "reset") begin
        code = $fscanf(fd, "%s %s %d", name_a, name_b, arg_a);
        if (!efficiency_only) run_reset(name_a, name_b, arg_a);
      end else if (kind == "pack") begin
        string names[$];
        string lone_name;
        names.delete();
        code = $fscanf(fd, "%s %s %d %d %d", lone_name, name_b, arg_a, arg_b, arg_c);
        repeat (arg_c) begin
          code = $fscanf(fd, "%s", name_a);
          names.push_back(name_a);
        end
        if (!efficiency_only) run_pack(lone_name, name_b, arg_a, arg_b, names);
      end else if (kind == "preempt") begin
        code = $fscanf(fd, "%d %d %s %s", arg_a, arg_b, name_a, name_b);
        if (!efficiency_only) run_preempt(arg_a, arg_b, name_a, name_b);
      end else begin
        $fatal(1, "unknown run %s", kind);
      end
    end
    $fclose(fd);

    if (!efficiency_only) begin
      $display("high-ring start latency, worst of the preemption runs: %0d cycles",
               start_latency_worst);
    end
    $display("read stalls: %0d on a pending write, %0d on a full V2C buffer, %0d on layer slots",
             stall_hazard, stall_v2c, stall_slots);
    $display("write-phase records: %0d from the accumulator, %0d held, %0d from the queue",
             record_source[0], record_source[1], record_source[2]);
    if (!efficiency_only) begin
      checks++;
      if (record_source[0] == 0 || record_source[1] == 0 || record_source[2] == 0) begin
        errors++;
        $display("FAIL records: a record source of the write phase was never used");
      end
    end
    if (REDUCED) begin
      $display("reduced build: %0d lanes, %0d V2C entries, %0d layer slots", LANES, V2C_DEPTH,
               SLOTS);
      checks++;
      if (stall_v2c == 0 || stall_slots == 0) begin
        errors++;
        $display("FAIL reduced build: the V2C and layer-slot interlocks never stalled");
      end
    end
    $display("cycles per iteration against the target of %0.2f cycles per circulant",
             EFFICIENCY_TARGET);
    $display("  bg   z    measured  package  nnz  per circulant  target");
    foreach (table_lines[index]) $display("%s", table_lines[index]);

    if (efficiency_only) begin
      if (errors != 0 || target_missed != 0) begin
        $display("FAIL efficiency: %0d rows miss the target, %0d mismatches", target_missed,
                 errors);
        $fatal(1, "efficiency");
      end
      $display("PASS efficiency");
    end else if (errors != 0) begin
      $display("FAIL dlp_sched: %0d of %0d checks failed", errors, checks);
      $fatal(1, "dlp_sched");
    end else begin
      $display("PASS dlp_sched: %0d checks", checks);
    end
    $finish;
  end

  // cycle watchdog for the whole run
  initial begin
    #(64'd10 * 64'd40000000);
    $display("FAIL watchdog: run did not finish");
    $fatal(1, "watchdog");
  end

endmodule
