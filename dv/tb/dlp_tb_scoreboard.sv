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
    bit              exact;
    bit              no_blocks;
  } job_t;

  // what an abort candidate must have written if its record says it was not aborted
  typedef struct {
    bit                   hi;
    int unsigned          position;
    logic [31:0]          addr;
    logic [BEAT_BITS-1:0] data;
    logic [BEAT_BITS-1:0] mask;
  } unaborted_beat_t;

  expect_beat_t    expect_q             [$];
  job_t            jobs                 [$];
  unaborted_beat_t unaborted_q          [$];
  bit              candidate            [2] [int unsigned];
  bit              allow_overrun = 1'b0;

  // below a descriptor fetch plus a record write no job can meet its budget
  longint unsigned reachable_budget = 0;

  // doorbells of each ring (0 normal, 1 high) as APB access cycle and entry count
  longint unsigned doorbell_access      [2] [$];
  int unsigned     doorbell_entries     [2] [$];
  bit              apb_open = 1'b0;
  longint unsigned apb_access;

  // error log, as the model predicts it and as it was read from the instance
  typedef struct {
    string           kind;
    int unsigned     id;
    logic [3:0]      code;
    bit              hi;
    logic [2:0]      channel;
    logic [7:0]      tag;
    logic [3:0]      axi_id;
    logic [31:0]     addr_lo;
    logic [31:0]     addr_hi;
    logic [31:0]     slot;
    longint unsigned budget;
    int unsigned     after_first;
    int unsigned     after_count;
    int unsigned     slots_first;
    int unsigned     slots_count;
    bit              optional;
    int unsigned     group;
    bit              must;
  } err_item_t;

  typedef struct {
    logic [31:0]     head0;
    logic [31:0]     head1;
    longint unsigned cycle;
    string           source;
  } err_read_t;

  err_item_t       err_items            [$];
  int unsigned     err_after            [$];
  int unsigned     err_slots            [$];
  string           err_overflow = "-";
  err_read_t       err_got              [$];
  int unsigned     err_group_min_lost   [int unsigned];
  bit              err_replaceable      [int unsigned];

  // the record's grant may lead its AW, and the clock counts from the cycle of its start event
  localparam int unsigned GRANT_LEAD = 4;
  localparam int unsigned CLOCK_SLACK = 1;

  // doorbells at the APB port, where one answered with PSLVERR makes no job visible
  always @(posedge tb_top.clk_i) begin
    if (!tb_top.rst_ni) begin
      apb_open = 1'b0;
      for (int ring = 0; ring < 2; ring++) begin
        doorbell_access[ring].delete();
        doorbell_entries[ring].delete();
      end
    end else if (tb_top.psel && tb_top.penable) begin
      if (!apb_open) begin
        apb_open   = 1'b1;
        apb_access = tb_cycle;
      end
      if (tb_top.pready) begin
        apb_open = 1'b0;
        if (tb_top.pwrite && !tb_top.pslverr && tb_top.pwdata[10:0] != 11'd0
            && tb_top.paddr inside {REG_Q_HI_BASE + RING_DB, REG_Q_LO_BASE + RING_DB}) begin
          doorbell_access[tb_top.paddr == REG_Q_HI_BASE + RING_DB].push_back(apb_access);
          doorbell_entries[tb_top.paddr == REG_Q_HI_BASE + RING_DB].push_back(32'(tb_top.pwdata[10:0]));
        end
      end
    end
  end

  function automatic bit load_expect(input string path);
    string        lines[$];
    int           line_numbers[$];
    int           line_no;
    string        line;
    expect_beat_t beat;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return 1'b0;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      if ($sscanf(line, "%h %h %h", beat.addr, beat.data, beat.mask) != 3) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      expect_q.push_back(beat);
    end
    return 1'b1;
  endfunction

  function automatic bit load_jobs(input string path);
    string lines[$];
    int    line_numbers[$];
    int    line_no;
    string line;
    string ring;
    int    exact;
    int    no_blocks;
    job_t  job;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return 1'b0;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      if ($sscanf(
              line,
              "%s %h %d %d %d %d %d %d",
              ring,
              job.slot,
              job.tag,
              job.budget,
              job.cbs,
              job.cap,
              exact,
              no_blocks
          ) != 8 || !(ring == "hi" || ring == "lo")) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      job.hi = (ring == "hi");
      job.exact = exact != 0;
      job.no_blocks = no_blocks != 0;
      jobs.push_back(job);
    end
    return 1'b1;
  endfunction

  // J <ring> <position> names an abort candidate, B <ring> <position> <addr> <data> <mask> a beat it
  // writes when it is not aborted
  function automatic bit load_unaborted(input string path);
    string           lines[$];
    int              line_numbers[$];
    int              line_no;
    string           line;
    string           kind;
    string           ring;
    unaborted_beat_t beat;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return 1'b0;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      void'($sscanf(line, "%s", kind));
      if (kind == "J" && $sscanf(
              line, "%s %s %d", kind, ring, beat.position
          ) == 3 && (ring == "hi" || ring == "lo")) begin
        candidate[ring=="hi"][beat.position] = 1'b1;
      end else if (kind == "B" && $sscanf(
              line, "%s %s %d %h %h %h", kind, ring, beat.position, beat.addr, beat.data, beat.mask
          ) == 6 && (ring == "hi" || ring == "lo")) begin
        beat.hi = ring == "hi";
        unaborted_q.push_back(beat);
      end else begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
      end
    end
    return 1'b1;
  endfunction

  function automatic void add_list(input string text, ref int unsigned store[$], output int unsigned first,
                                   output int unsigned count, input string path, input int line_no);
    int unsigned values[$];
    if (!parse_list(text, values)) begin
      tb_fail($sformatf("%s line %0d: cannot parse the list '%s'", path, line_no, text));
    end
    first = store.size();
    count = values.size();
    foreach (values[i]) begin
      store.push_back(values[i]);
    end
  endfunction

  function automatic bit load_errlog(input string path);
    string     lines[$];
    int        line_numbers[$];
    int        line_no;
    string     line;
    string     kind;
    string     after;
    string     slots;
    int        ring;
    err_item_t item;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return 1'b0;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      void'($sscanf(line, "%s", kind));
      item = '{kind: kind, default: 0};
      if (kind == "OVERFLOW") begin
        if ($sscanf(line, "%s %s", kind, err_overflow) != 2 || !(err_overflow inside {"0", "1", "-", "M"}))
        begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        end
        continue;
      end
      if (kind == "GROUP") begin
        int unsigned group;
        int unsigned min_lost;
        if ($sscanf(line, "%s %d %d", kind, group, min_lost) != 3) begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        end
        err_group_min_lost[group] = min_lost;
        continue;
      end
      if (kind == "REPLACEABLE") begin
        int unsigned id;
        if ($sscanf(line, "%s %d", kind, id) != 2) begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        end
        err_replaceable[id] = 1'b1;
        continue;
      end
      if (kind == "M") begin
        if ($sscanf(
                line,
                "%s %d %s %d %d %d %d %d %h %h %d %d",
                kind,
                item.id,
                after,
                item.code,
                ring,
                item.channel,
                item.tag,
                item.axi_id,
                item.addr_lo,
                item.addr_hi,
                item.group,
                item.must
            ) != 12) begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
          continue;
        end
        item.optional = !item.must;
      end else if (kind == "E" || kind == "O") begin
        if ($sscanf(
                line,
                "%s %d %s %d %d %d %d %d %h %h",
                kind,
                item.id,
                after,
                item.code,
                ring,
                item.channel,
                item.tag,
                item.axi_id,
                item.addr_lo,
                item.addr_hi
            ) != 10) begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
          continue;
        end
        item.optional = kind == "O";
      end else if (kind == "L") begin
        if ($sscanf(
                line,
                "%s %d %s %d %h %d %d %h %h",
                kind,
                item.id,
                after,
                ring,
                item.slot,
                item.tag,
                item.budget,
                item.addr_lo,
                item.addr_hi
            ) != 9) begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
          continue;
        end
        item.code = 4'd9;
      end else if (kind == "A") begin
        if ($sscanf(
                line,
                "%s %d %s %d %d %s %h %h",
                kind,
                item.id,
                after,
                ring,
                item.tag,
                slots,
                item.addr_lo,
                item.addr_hi
            ) != 8) begin
          tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
          continue;
        end
        item.code = 4'd7;
        add_list(slots, err_slots, item.slots_first, item.slots_count, path, line_no);
      end else begin
        tb_fail($sformatf("%s line %0d: unknown item '%s'", path, line_no, kind));
        continue;
      end
      item.hi = ring == 1;
      add_list(after, err_after, item.after_first, item.after_count, path, line_no);
      err_items.push_back(item);
    end
    return 1'b1;
  endfunction

  function automatic void note_err_entry(input logic [31:0] head0, input logic [31:0] head1,
                                         input string source);
    err_got.push_back('{head0: head0, head1: head1, cycle: tb_cycle, source: source});
    tb_info($sformatf(
            "error log (%s): code %0d ring %0d channel %0d tag %0d id %0d addr %h",
            source,
            head0[3:0],
            head0[4],
            head0[7:5],
            head0[15:8],
            head0[19:16],
            head1
            ));
  endfunction

  // start of a job's budget clock, the later of the access cycle of the doorbell that made it visible
  // and the record response of its predecessor in the ring, 0 when no doorbell covers it
  function automatic longint unsigned clock_start(input int unsigned ring, input int unsigned index,
                                                  input longint unsigned previous_done);
    int unsigned     covered;
    longint unsigned start;
    covered = 0;
    start   = 0;
    foreach (doorbell_access[ring][i]) begin
      covered += doorbell_entries[ring][i];
      if (covered > index) begin
        start = doorbell_access[ring][i];
        break;
      end
    end
    if (covered <= index) begin
      return 0;
    end
    return (index > 0 && previous_done > start) ? previous_done : start;
  endfunction

  // cycles from..to-1 in which a high-ring job's budget clock ran, from its start to its record response
  function automatic longint unsigned hi_clock_overlap(input longint unsigned from,
                                                       input longint unsigned to);
    longint unsigned start;
    longint unsigned last_done;
    longint unsigned overlap;
    int unsigned     index;
    bit              hi_slot  [int unsigned];
    foreach (jobs[i]) begin
      if (jobs[i].hi) begin
        hi_slot[jobs[i].slot] = 1'b1;
      end
    end
    overlap   = 0;
    last_done = 0;
    index     = 0;
    foreach (tb_top.u_mem.slot_log[i]) begin
      if (!hi_slot.exists(tb_top.u_mem.slot_log[i].addr)) begin
        continue;
      end
      start     = clock_start(1, index, last_done);
      last_done = tb_top.u_mem.slot_log[i].cycle;
      if (start < to && last_done > from) begin
        overlap += (last_done < to ? last_done : to) - (start > from ? start : from);
      end
      index++;
    end
    return overlap;
  endfunction

  // ring of a watched slot, 1 for high, -1 when no job uses it
  function automatic int ring_of_slot(input logic [31:0] slot);
    foreach (jobs[i]) begin
      if (jobs[i].slot == slot) begin
        return jobs[i].hi ? 1 : 0;
      end
    end
    return -1;
  endfunction

  // cycles first..last in which the normal-ring clock stands still: those in which a high-ring clock
  // advances, from the third cycle after its start to its record response, and the cycle after that response
  function automatic longint unsigned hi_pause(input longint unsigned first,
                                               input longint unsigned last);
    longint unsigned start;
    longint unsigned done;
    longint unsigned from;
    longint unsigned to;
    longint unsigned last_done;
    longint unsigned paused;
    int unsigned     index;
    paused    = 0;
    last_done = 0;
    index     = 0;
    foreach (tb_top.u_mem.slot_log[i]) begin
      if (ring_of_slot(tb_top.u_mem.slot_log[i].addr) != 1) begin
        continue;
      end
      start     = clock_start(1, index, last_done);
      done      = tb_top.u_mem.slot_log[i].cycle;
      last_done = done;
      index++;
      if (start == 0) begin
        continue;
      end
      from = start + 3 > first ? start + 3 : first;
      to   = done + 1 < last ? done + 1 : last;
      if (to >= from) begin
        paused += to - from + 1;
      end
    end
    return paused;
  endfunction

  // budget clock of the job of a record in a cycle from the second after its start, which is when it
  // reads zero; 0 when no doorbell covers the job
  function automatic bit clock_at(input int unsigned log_index, input longint unsigned cycle,
                                  output longint unsigned clock);
    int              ring;
    int unsigned     position;
    longint unsigned previous_done;
    longint unsigned start;
    ring          = ring_of_slot(tb_top.u_mem.slot_log[log_index].addr);
    position      = 0;
    previous_done = 0;
    clock         = 0;
    for (int i = 0; i < int'(log_index); i++) begin
      if (ring_of_slot(tb_top.u_mem.slot_log[i].addr) == ring) begin
        position++;
        previous_done = tb_top.u_mem.slot_log[i].cycle;
      end
    end
    start = ring < 0 ? 0 : clock_start(ring, position, previous_done);
    if (start == 0 || cycle < start + 2) begin
      return 1'b0;
    end
    clock = cycle - start - 2;
    if (ring == 0) begin
      clock -= hi_pause(start + 3, cycle);
    end
    return 1'b1;
  endfunction

  // code 9 is due when the clock at the record's B handshake exceeds the budget and the record left
  // budget_overrun clear
  function automatic bit late_outcome(input err_item_t item, input int unsigned occurrence,
                                      output string why);
    int unsigned                     seen;
    logic            [BEAT_BITS-1:0] record;
    longint unsigned                 done;
    longint unsigned                 clock;
    seen = 0;
    foreach (tb_top.u_mem.slot_log[i]) begin
      if (tb_top.u_mem.slot_log[i].addr != item.slot) begin
        continue;
      end
      if (seen++ != occurrence) begin
        continue;
      end
      record = tb_top.u_mem.slot_log[i].data;
      done   = tb_top.u_mem.slot_log[i].cycle;
      if (!clock_at(i, done, clock)) begin
        why = "no doorbell covers the job";
        return 1'b0;
      end
      why = $sformatf(
          "record B at cycle %0d, clock %0d, budget %0d, budget_overrun %0d",
          done,
          clock,
          item.budget,
          record[21]
      );
      return !record[21] && clock > item.budget;
    end
    why = "no record written";
    return 1'b0;
  endfunction

  function automatic bit fields_match(input err_item_t item, input err_read_t got);
    return got.head0[31] && got.head0[30:20] == '0 && got.head0[3:0] == item.code
        && got.head0[4] == item.hi && got.head0[7:5] == item.channel
        && got.head0[15:8] == item.tag && got.head0[19:16] == item.axi_id
        && got.head1 >= item.addr_lo && got.head1 <= item.addr_hi;
  endfunction

  function automatic string item_text(input err_item_t item);
    return $sformatf(
        "item %0d code %0d ring %0d channel %0d tag %0d id %0d addr %h..%h",
        item.id,
        item.code,
        item.hi,
        item.channel,
        item.tag,
        item.axi_id,
        item.addr_lo,
        item.addr_hi
    );
  endfunction

  // an AXI error entry names a burst that the memory answered with an error
  function automatic void check_err_burst(input err_read_t got);
    bit write;
    if (!(got.head0[3:0] inside {4'd1, 4'd2, 4'd3})) begin
      return;
    end
    write = got.head0[3:0] != 4'd1;
    foreach (tb_top.u_mem.err_log[i]) begin
      if (tb_top.u_mem.err_log[i].write == write && tb_top.u_mem.err_log[i].id == got.head0[19:16]
          && tb_top.u_mem.err_log[i].addr == got.head1) begin
        return;
      end
    end
    tb_fail($sformatf(
            "error log code %0d: no %s burst of id %0d at %h got an error response",
            got.head0[3:0],
            write ? "write" : "read",
            got.head0[19:16],
            got.head1
            ));
  endfunction

  // every entry read against the model's items, in any order the items' predecessors allow
  function automatic void check_errlog(input bit overflow);
    err_item_t   expected     [$];
    bit          done         [int unsigned];
    int unsigned occurrence   [logic          [31:0]];
    bit          claimed      [logic          [31:0]];
    bit          claimed_log  [int];
    bit          late;
    int          found;
    int          waiting;
    bit          ready;
    string       why;
    err_item_t   item;
    int unsigned merged;
    int unsigned replaced;
    int unsigned late_count;
    int unsigned ontime_count;
    bit          optional     [int unsigned];
    bit          passed       [int unsigned];
    late_count   = 0;
    ontime_count = 0;
    foreach (err_items[i]) begin
      item = err_items[i];
      if (item.kind inside {"E", "O", "M"}) begin
        expected.push_back(item);
      end else if (item.kind == "L") begin
        if (!occurrence.exists(item.slot)) begin
          occurrence[item.slot] = 0;
        end
        late = late_outcome(item, occurrence[item.slot], why);
        occurrence[item.slot]++;
        tb_info($sformatf(
                "slot %h tag %0d: late completion %sexpected (%s)",
                item.slot,
                item.tag,
                late ? "" : "not ",
                why
                ));
        late_count += late ? 1 : 0;
        ontime_count += late ? 0 : 1;
        if (late) begin
          expected.push_back(item);
        end else begin
          done[item.id] = 1'b1;
        end
      end else begin
        // an abort that claimed one of its candidate jobs logs nothing
        found = -1;
        for (int k = 0; k < item.slots_count; k++) begin
          logic [31:0] slot;
          slot = 32'(err_slots[item.slots_first+k]);
          if (claimed.exists(slot)) begin
            continue;
          end
          foreach (tb_top.u_mem.slot_log[i]) begin
            if (tb_top.u_mem.slot_log[i].addr == slot && tb_top.u_mem.slot_log[i].data[18]) begin
              found = k;
              claimed[slot] = 1'b1;
              claimed_log[i] = 1'b1;
              break;
            end
          end
          if (found >= 0) begin
            break;
          end
        end
        if (found >= 0) begin
          done[item.id] = 1'b1;
        end else begin
          expected.push_back(item);
        end
      end
    end

    foreach (expected[e]) begin
      if (expected[e].optional || err_replaceable.exists(expected[e].id)) begin
        optional[expected[e].id] = 1'b1;
      end
    end
    if (tb_top.u_mem.late_steer && (late_count == 0 || ontime_count == 0)) begin
      tb_fail($sformatf("steered record responses gave %0d late and %0d timely completions, expected both",
                        late_count, ontime_count));
    end
    foreach (err_got[g]) begin
      check_err_burst(err_got[g]);
      found   = -1;
      waiting = -1;
      foreach (expected[e]) begin
        if (done.exists(expected[e].id) || !fields_match(expected[e], err_got[g])) begin
          continue;
        end
        // an optional predecessor that has not appeared is passed over, and cannot appear later
        ready = 1'b1;
        for (int k = 0; k < expected[e].after_count; k++) begin
          if (!done.exists(err_after[expected[e].after_first+k])
              && !optional.exists(err_after[expected[e].after_first+k])) begin
            ready = 1'b0;
          end
        end
        if (ready) begin
          found = e;
          break;
        end else if (waiting < 0) begin
          waiting = e;
        end
      end
      if (found >= 0) begin
        done[expected[found].id] = 1'b1;
        for (int k = 0; k < expected[found].after_count; k++) begin
          if (optional.exists(err_after[expected[found].after_first+k])
              && !done.exists(err_after[expected[found].after_first+k])) begin
            passed[err_after[expected[found].after_first+k]] = 1'b1;
            done[err_after[expected[found].after_first+k]] = 1'b1;
          end
        end
      end else if (waiting >= 0) begin
        tb_fail($sformatf(
                "error log entry %0d (%h %h) came before an entry it must follow: %s",
                g,
                err_got[g].head0,
                err_got[g].head1,
                item_text(expected[waiting])
                ));
        done[expected[waiting].id] = 1'b1;
      end else begin
        tb_fail($sformatf(
                "error log entry %0d not expected: %h %h, code %0d ring %0d channel %0d tag %0d id %0d",
                g,
                err_got[g].head0,
                err_got[g].head1,
                err_got[g].head0[3:0],
                err_got[g].head0[4],
                err_got[g].head0[7:5],
                err_got[g].head0[15:8],
                err_got[g].head0[19:16]
                ));
      end
    end
    // a missing replaceable drop is left to the port replay, which must find it replaced in its source
    replaced = 0;
    foreach (expected[e]) begin
      if (done.exists(expected[e].id) && !passed.exists(expected[e].id)) begin
        continue;
      end
      if (err_replaceable.exists(expected[e].id)) begin
        string note;
        note = "";
        if (expected[e].optional) begin
          note = " but optional";
        end
        replaced++;
        tb_info($sformatf(
                "error log: replaceable item %0d (ring %0d tag %0d) not logged%s",
                expected[e].id,
                expected[e].hi,
                expected[e].tag,
                note
                ));
      end else if (!expected[e].optional) begin
        tb_fail($sformatf("error log: missing %s", item_text(expected[e])));
      end
    end

    // a candidate's aborted bit is not compared, so an abort must account for it
    for (int ring = 0; ring < 2; ring++) begin
      foreach (candidate[ring][position]) begin
        int index;
        index = tb_top.record_index(ring, position);
        if (index >= 0 && tb_top.u_mem.slot_log[index].data[18] && !claimed_log.exists(index)) begin
          tb_fail($sformatf(
                  "%s ring job %0d (slot %h): aborted, but no abort of its tag claimed it",
                  ring == 1 ? "hi" : "lo",
                  position,
                  tb_top.u_mem.slot_log[index].addr
                  ));
        end
      end
    end

    // events merged into a later one of their source are lost, and each loss sets the overflow bit
    merged = 0;
    foreach (err_group_min_lost[group]) begin
      int unsigned members;
      int unsigned logged;
      members = 0;
      logged  = 0;
      foreach (expected[e]) begin
        if (expected[e].kind == "M" && expected[e].group == group) begin
          members++;
          logged += done.exists(expected[e].id) && !passed.exists(expected[e].id) ? 1 : 0;
        end
      end
      tb_info($sformatf("merge group %0d: %0d of %0d events logged, at least %0d must be merged", group,
                        logged, members, err_group_min_lost[group]));
      if (members - logged < err_group_min_lost[group]) begin
        tb_fail($sformatf("merge group %0d: %0d events merged, expected at least %0d", group,
                          members - logged, err_group_min_lost[group]));
      end
      merged += members - logged;
    end
    if ((err_overflow inside {"0", "1"} && overflow != (err_overflow == "1"))
        || (err_overflow == "M" && overflow != (merged + replaced > 0))) begin
      tb_fail($sformatf("ERR_STATUS overflow %0d at the end, expected %s (%0d events merged, %0d replaced)",
                        overflow, err_overflow, merged, replaced));
    end
    tb_info($sformatf("error log: %0d entries read, %0d model items", err_got.size(), err_items.size()));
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

  // an abort candidate whose record says it was not aborted must have the unaborted results
  function automatic void check_unaborted();
    int unsigned                 mismatches;
    int unsigned                 compared;
    int                          index;
    logic        [BEAT_BITS-1:0] got;
    logic        [BEAT_BITS-1:0] diff;
    bit                          normal     [2][int unsigned];
    mismatches = 0;
    foreach (unaborted_q[i]) begin
      index = tb_top.record_index(32'(unaborted_q[i].hi), unaborted_q[i].position);
      if (index < 0 || tb_top.u_mem.slot_log[index].data[18]) begin
        continue;
      end
      normal[unaborted_q[i].hi][unaborted_q[i].position] = 1'b1;
      got = tb_top.u_mem.peek_beat(unaborted_q[i].addr);
      diff = (got ^ unaborted_q[i].data) & unaborted_q[i].mask;
      if (diff != '0) begin
        for (int b = 0; b < BEAT_BYTES; b++) begin
          if (diff[8*b+:8] != 8'd0 && mismatches++ < MISMATCH_PRINT) begin
            tb_fail($sformatf(
                    "%s ring job %0d completed unaborted: memory %h expected %h got %h",
                    unaborted_q[i].hi ? "hi" : "lo",
                    unaborted_q[i].position,
                    unaborted_q[i].addr + b,
                    unaborted_q[i].data[8*b+:8],
                    got[8*b+:8]
                    ));
          end
        end
      end
    end
    compared = normal[0].size() + normal[1].size();
    if (candidate[0].size() + candidate[1].size() != 0) begin
      tb_info($sformatf(
              "abort candidates: %0d of %0d completed unaborted and were compared in full, %0d bytes differ",
              compared,
              candidate[0].size() + candidate[1].size(),
              mismatches
              ));
    end
  endfunction

  // a high-ring clock never pauses and reads zero two cycles after its start
  function automatic void check_hi_latency(input longint unsigned start, input longint unsigned done,
                                           input job_t job, input bit timed);
    if (timed && done - start - 2 > job.budget) begin
      tb_fail($sformatf(
              "hi ring tag %0d: clock %0d at its record response (cycle %0d), budget %0d",
              job.tag,
              done - start - 2,
              done,
              job.budget
              ));
    end
    tb_info($sformatf(
            "hi ring tag %0d: doorbell or predecessor to completion %0d cycles, clock %0d at the response",
            job.tag,
            done - start,
            done - start - 2
            ));
  endfunction

  // the record's cycles against the clock at its AW, which the grant may lead by up to GRANT_LEAD cycles
  function automatic void check_record_clock(input int unsigned ring, input longint unsigned start,
                                             input int unsigned log_index, input job_t job,
                                             input bit fetch_failed);
    logic            [BEAT_BITS-1:0] record;
    longint unsigned                 issued;
    longint unsigned                 cycles;
    longint unsigned                 clock;
    longint unsigned                 paused;
    record = tb_top.u_mem.slot_log[log_index].data;
    issued = tb_top.u_mem.slot_log[log_index].issued;
    cycles = 64'(record[63:32]);
    paused = ring == 1 ? 0 : hi_clock_overlap(start, issued);
    clock  = issued - start - paused;
    tb_info($sformatf(
            "%s ring slot %h tag %0d: record AW at cycle %0d, clock %0d (paused %0d), record cycles %0d, lead %0d",
            ring == 1 ? "hi" : "lo",
            job.slot,
            job.tag,
            issued,
            clock,
            paused,
            cycles,
            longint'(clock) - longint'(cycles)
            ));
    if (cycles + GRANT_LEAD + CLOCK_SLACK < clock || cycles > clock + CLOCK_SLACK) begin
      tb_fail($sformatf(
              "record at %h tag %0d: %0d cycles, clock at its AW (cycle %0d) %0d, expected %0d to %0d",
              job.slot,
              job.tag,
              cycles,
              issued,
              clock,
              clock > GRANT_LEAD + CLOCK_SLACK ? clock - GRANT_LEAD - CLOCK_SLACK : 0,
              clock + CLOCK_SLACK
              ));
    end
    if (!fetch_failed && record[21] != (cycles > job.budget)) begin
      tb_fail($sformatf(
              "record at %h tag %0d: budget_overrun %0d with %0d cycles, budget %0d",
              job.slot,
              job.tag,
              record[21],
              cycles,
              job.budget
              ));
    end
  endfunction

  // each ring must show a record response at a clock equal to the budget and one at a clock one above it,
  // both with budget_overrun clear, and every steered response must fall in the cycle it was steered to
  function automatic void check_edge_hits();
    int unsigned                     hits   [2][2];
    int                              ring;
    logic            [         31:0] slot;
    logic            [BEAT_BITS-1:0] record;
    longint unsigned                 done;
    longint unsigned                 clock;
    longint unsigned                 budget;
    string                           how;
    hits = '{default: 0};
    foreach (tb_top.u_mem.slot_log[i]) begin
      slot   = tb_top.u_mem.slot_log[i].addr;
      record = tb_top.u_mem.slot_log[i].data;
      done   = tb_top.u_mem.slot_log[i].cycle;
      ring   = ring_of_slot(slot);
      if (ring < 0 || !clock_at(i, done, clock)) begin
        continue;
      end
      budget = tb_top.u_mem.slot_budget[slot];
      if (tb_top.u_mem.edge_target.exists(slot) && tb_top.u_mem.edge_target[slot] != done) begin
        tb_fail($sformatf("slot %h: record response at cycle %0d, steered to cycle %0d", slot, done,
                          tb_top.u_mem.edge_target[slot]));
      end
      if (!record[21] && clock >= budget && clock <= budget + 1) begin
        hits[ring][clock-budget]++;
      end
      how = tb_top.u_mem.edge_target.exists(slot) ? "steered" : "drawn";
      tb_info($sformatf(
              "%s ring slot %h: record response at cycle %0d, clock %0d, budget %0d, budget_overrun %0d, %s",
              ring == 1 ? "hi" : "lo",
              slot,
              done,
              clock,
              budget,
              record[21],
              how
              ));
    end
    for (int r = 0; r < 2; r++) begin
      tb_info($sformatf("%s ring: %0d record responses at clock = budget and %0d at budget + 1",
                        r == 1 ? "hi" : "lo", hits[r][0], hits[r][1]));
      if (hits[r][0] == 0 || hits[r][1] == 0) begin
        tb_fail($sformatf("%s ring: no record response at clock = budget (%0d) or none at budget + 1 (%0d)",
                          r == 1 ? "hi" : "lo", hits[r][0], hits[r][1]));
      end
    end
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
    longint unsigned                 start;
    longint unsigned                 last_done;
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
      last_done  = 0;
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
        start = clock_start(ring, next_index, last_done);
        if (start == 0) begin
          tb_fail($sformatf("%s ring: job %0d completed without a doorbell", ring_name, next_index));
        end else begin
          check_record_clock(ring, start, i, expected[next_index],
                             tag != expected[next_index].tag && record[17]);
          if (ring == 1) begin
            check_hi_latency(start, tb_top.u_mem.slot_log[i].cycle, expected[next_index], timed);
          end
        end
        last_done = tb_top.u_mem.slot_log[i].cycle;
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
    if (tb_top.u_mem.edge_steer) begin
      check_edge_hits();
    end
  endfunction

endmodule
