module dlp_tb_scoreboard
  import dlp_tb_pkg::*;
();

  localparam int unsigned MISMATCH_PRINT = 16;

  typedef struct {
    logic [31:0]          addr;
    logic [BEAT_BITS-1:0] data;
    logic [BEAT_BITS-1:0] mask;
  } expect_beat_t;

  typedef struct {
    bit              hi;
    logic [31:0]     slot;
    int unsigned     tag;
    longint unsigned budget;
    int unsigned     cbs;
    int unsigned     cap;
  } job_t;

  expect_beat_t    expect_q             [$];
  job_t            jobs                 [$];
  bit              allow_overrun = 1'b0;

  // below a descriptor fetch plus a record write no job can meet its budget
  longint unsigned reachable_budget = 0;

  // high-ring doorbells as cycle and entry count, for the latency check
  longint unsigned hi_doorbell_cycle    [$];
  int unsigned     hi_doorbell_count    [$];

  function automatic bit load_expect(input string path);
    int           fd;
    int           line_no;
    string        line;
    expect_beat_t beat;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      if ($sscanf(line, "%h %h %h", beat.addr, beat.data, beat.mask) != 3) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      expect_q.push_back(beat);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit load_jobs(input string path);
    int    fd;
    int    line_no;
    string line;
    string ring;
    job_t  job;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      if ($sscanf(
              line, "%s %h %d %d %d %d", ring, job.slot, job.tag, job.budget, job.cbs, job.cap
          ) != 6 || !(ring == "hi" || ring == "lo")) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      job.hi = (ring == "hi");
      jobs.push_back(job);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // final memory against the model under mask
  function automatic void check_memory();
    int unsigned mismatches;
    int unsigned beats_bad;
    logic [BEAT_BITS-1:0] got;
    logic [BEAT_BITS-1:0] diff;
    mismatches = 0;
    beats_bad  = 0;
    foreach (expect_q[i]) begin
      got  = tb_top.u_mem.peek_beat(expect_q[i].addr);
      diff = (got ^ expect_q[i].data) & expect_q[i].mask;
      if (diff != '0) begin
        beats_bad++;
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (diff[8*b+:8] != 8'd0) begin
            if (mismatches < MISMATCH_PRINT) begin
              tb_fail($sformatf(
                      "memory %h: expected %h got %h (mask %h)",
                      expect_q[i].addr + b,
                      expect_q[i].data[8*b+:8],
                      got[8*b+:8],
                      expect_q[i].mask[8*b+:8]
                      ));
            end
            mismatches++;
          end
        end
      end
    end
    if (mismatches > MISMATCH_PRINT) begin
      tb_fail($sformatf("memory: %0d mismatching bytes in %0d beats in total", mismatches, beats_bad
              ));
    end
    tb_info(
        $sformatf(
        "memory: %0d expected beats compared, %0d mismatching bytes", expect_q.size(), mismatches));
  endfunction

  // a high-ring job's clock never pauses, so doorbell to record response bounds it
  longint unsigned hi_last_done = 0;

  function automatic void check_hi_latency(input int unsigned index, input longint unsigned done,
                                           input job_t job, input bit timed);
    int unsigned     covered;
    longint unsigned start;
    covered = 0;
    start   = 0;
    foreach (hi_doorbell_cycle[i]) begin
      covered += hi_doorbell_count[i];
      if (covered > index) begin
        start = hi_doorbell_cycle[i];
        break;
      end
    end
    if (covered <= index) begin
      tb_fail($sformatf("hi ring: job %0d completed without a doorbell", index));
      return;
    end
    if (index > 0 && hi_last_done > start) begin
      start = hi_last_done;
    end
    hi_last_done = done;
    if (timed && done - start > job.budget) begin
      tb_fail($sformatf(
              "hi ring tag %0d: completed %0d cycles after its start, budget %0d",
              job.tag,
              done - start,
              job.budget
              ));
    end
    tb_info(
        $sformatf(
        "hi ring tag %0d: doorbell or predecessor to completion %0d cycles", job.tag, done - start
        ));
  endfunction

  // completion order per ring and the records as written
  function automatic void check_records();
    job_t                            expected   [$];
    int unsigned                     next_index;
    logic            [         31:0] slot;
    logic            [BEAT_BITS-1:0] record;
    int unsigned                     tag;
    int unsigned                     cap;
    longint unsigned                 cycles;
    bit                              timed;
    for (int ring = 0; ring < 2; ring++) begin
      bit    ring_slot[int unsigned];
      string ring_name;
      ring_name = (ring == 1) ? "hi" : "lo";
      expected.delete();
      foreach (jobs[i]) begin
        if (jobs[i].hi == (ring == 1)) begin
          expected.push_back(jobs[i]);
          ring_slot[jobs[i].slot] = 1'b1;
        end
      end
      next_index = 0;
      foreach (tb_top.u_mem.slot_log[i]) begin
        slot = tb_top.u_mem.slot_log[i].addr;
        if (!ring_slot.exists(slot)) begin
          continue;
        end
        record = tb_top.u_mem.slot_log[i].data;
        if (next_index >= expected.size()) begin
          tb_fail($sformatf("%s ring: extra record written to slot %h", ring_name, slot));
          continue;
        end
        if (slot != expected[next_index].slot) begin
          tb_fail($sformatf(
                  "%s ring: completion %0d at slot %h, expected slot %h",
                  ring_name,
                  next_index,
                  slot,
                  expected[next_index].slot
                  ));
        end
        tag = 32'(record[15:8]);
        cycles = 64'(record[63:32]);
        cap = 32'(record[68:64]);
        if (!record[31]) begin
          tb_fail($sformatf("record at %h: done bit clear", slot));
        end
        // a failed descriptor fetch completes its slot with tag zero
        if (tag != expected[next_index].tag && !(tag == 0 && record[17])) begin
          tb_fail($sformatf(
                  "record at %h: tag %0d, expected %0d", slot, tag, expected[next_index].tag));
        end
        timed = !allow_overrun && expected[next_index].budget >= reachable_budget;
        if (timed && cycles > expected[next_index].budget) begin
          tb_fail($sformatf(
                  "record at %h tag %0d: %0d cycles, budget %0d",
                  slot,
                  tag,
                  cycles,
                  expected[next_index].budget
                  ));
        end
        if (timed && record[21]) begin
          tb_fail($sformatf("record at %h tag %0d: budget_overrun set", slot, tag));
        end
        if (ring == 1) begin
          check_hi_latency(next_index, tb_top.u_mem.slot_log[i].cycle, expected[next_index], timed);
        end
        tb_info($sformatf(
                "%s ring slot %h tag %0d: record B at cycle %0d, %0d budget cycles of %0d, cap %0d, flags %h",
                ring_name,
                slot,
                tag,
                tb_top.u_mem.slot_log[i].cycle,
                cycles,
                expected[next_index].budget,
                cap,
                record[21:16]
                ));
        next_index++;
      end
      if (next_index != expected.size()) begin
        tb_fail($sformatf(
                "%s ring: %0d of %0d jobs completed", ring_name, next_index, expected.size()));
      end
    end
  endfunction

endmodule
