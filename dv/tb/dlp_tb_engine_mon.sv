module dlp_tb_engine_mon
  import dlp_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 3:0] arid_i,
    input logic [31:0] araddr_i,
    input logic [ 7:0] arlen_i,
    input logic        arvalid_i,
    input logic        arready_i,
    input logic [ 3:0] rid_i,
    input logic        rlast_i,
    input logic        rvalid_i,
    input logic        rready_i,
    input logic [ 3:0] awid_i,
    input logic [31:0] awaddr_i,
    input logic [ 7:0] awlen_i,
    input logic        awvalid_i,
    input logic        awready_i,
    input logic [ 3:0] bid_i,
    input logic        bvalid_i,
    input logic        bready_i
);

  localparam int unsigned IDS = 16;
  localparam int unsigned RINGS = 2;
  localparam int unsigned MAX_RANGES = 8;
  localparam int unsigned PHASE_PRINT = 12;

  // ring 0 is the normal ring, ring 1 the high ring
  localparam logic [3:0] LLR_ID[RINGS] = '{4'd1, 4'd2};
  localparam logic [3:0] HARQ_ID[RINGS] = '{4'd3, 4'd4};
  localparam logic [3:0] ENC_ID[RINGS] = '{4'd5, 4'd6};
  localparam logic [3:0] HARQ_WR_ID[RINGS] = '{4'd1, 4'd2};
  localparam logic [3:0] OUT_WR_ID[RINGS] = '{4'd3, 4'd4};

  // a descriptor's check verdict falls this many cycles after the handshake of its R beat
  localparam longint unsigned VERDICT_DELAY = 32;

  // bounds of the testbench. A high-ring job that ends at once has its record AW issued after at most
  // RECORD_GRANTS other AWs, one on the port and one of each other high-ring write client, counted
  // from RECORD_GRACE cycles after it falls due. The grace covers the dispatch and its setup searches,
  // which the specification does not time.
  localparam longint unsigned RECORD_GRACE = 80;
  localparam int unsigned RECORD_GRANTS = 4;
  localparam int unsigned RECORD_PRINT = 16;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    longint unsigned beats;
    longint unsigned enc_busy;
  } phase_t;

  typedef struct {
    longint unsigned enc_busy;
    longint unsigned dec_busy;
    longint unsigned both;
    longint unsigned windows;
    longint unsigned first_both;
    longint unsigned longest;
    longint unsigned run;
  } overlap_t;

  typedef struct {
    logic [31:0] first;
    logic [31:0] last;
  } range_t;

  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
  } fetch_t;

  typedef struct {
    logic [31:0]     slot;
    int unsigned     tag;
    bit              exact;
    bit              at_once;
    bit              arrived;
    longint unsigned verdict;
    int unsigned     high_after;
    int unsigned     normal_after;
    int unsigned     beside;
  } hi_job_t;

  // knobs from plusargs
  bit              [RINGS-1:0] overlap_required = '0;
  bit              [RINGS-1:0] rate_required = '0;
  longint unsigned             rate_gap = 200;
  longint unsigned             rate_min_beats = 64;
  longint unsigned             harq_beside_required = 0;
  logic            [     31:0] noaccess_lo              [    $];
  logic            [     31:0] noaccess_hi              [    $];

  int unsigned                 rd_open                  [  IDS];
  int unsigned                 wr_open                  [  IDS];
  overlap_t                    overlap                  [RINGS];
  phase_t                      phases                   [RINGS] [$];
  bit                          phase_open               [RINGS];
  phase_t                      current                  [RINGS];
  longint unsigned             enc_tail                 [RINGS];

  // HARQ write-back bursts from AW to B, and the HARQ reads issued beside them
  range_t                      harq_writes              [RINGS] [$];
  longint unsigned             harq_reads               [RINGS];
  longint unsigned             harq_beside              [RINGS];
  longint unsigned             harq_beside_first        [RINGS];

  // high-ring jobs in slot order, with their descriptor arrivals and record write responses
  hi_job_t                     hi_jobs                  [    $];
  bit                          hi_slot                  [logic   [31:0]];
  bit                          hi_loaded = 1'b0;
  bit                          hi_lost = 1'b0;
  int unsigned                 hi_arrived = 0;
  int unsigned                 hi_issued = 0;
  longint unsigned             hi_done                  [    $];
  fetch_t                      fetch_q                  [    $];
  int unsigned                 fetch_beat = 0;
  logic            [     31:0] record_q                 [    $];
  int unsigned                 records_checked = 0;
  int unsigned                 records_beside = 0;
  int unsigned                 records_failed = 0;
  int unsigned                 most_after = 0;
  int unsigned                 record_beside_required = 0;

  function automatic bit dec_busy(input int ring);
    return rd_open[LLR_ID[ring]] + rd_open[HARQ_ID[ring]] + wr_open[LLR_ID[ring]]
        + wr_open[HARQ_ID[ring]] != 0;
  endfunction

  function automatic bit enc_busy(input int ring);
    return rd_open[ENC_ID[ring]] + wr_open[ENC_ID[ring]] != 0;
  endfunction

  function automatic void check_noaccess(input string channel, input logic [3:0] id,
                                         input logic [31:0] addr, input logic [7:0] len);
    logic [31:0] last;
    last = addr + (32'(len) + 1) * BEAT_BYTES;
    foreach (noaccess_lo[i]) begin
      if (addr < noaccess_hi[i] && last > noaccess_lo[i]) begin
        tb_fail($sformatf(
                "%s id %0d addr %h len %0d: touches the quiet range %h to %h",
                channel,
                id,
                addr,
                len,
                noaccess_lo[i],
                noaccess_hi[i]
                ));
      end
    end
  endfunction

  function automatic void close_phase(input int ring);
    if (phase_open[ring]) begin
      phases[ring].push_back(current[ring]);
      phase_open[ring] = 1'b0;
    end
  endfunction

  function automatic void clear();
    for (int i = 0; i < IDS; i++) begin
      rd_open[i] = 0;
      wr_open[i] = 0;
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      close_phase(ring);
      overlap[ring].run = 0;
      harq_writes[ring].delete();
    end
    fetch_q.delete();
    fetch_beat = 0;
    record_q.delete();
  endfunction

  function automatic string ring_name(input int ring);
    return ring == 1 ? "high" : "normal";
  endfunction

  // a HARQ read never meets a HARQ write of its ring that still waits for its response, since the
  // write belongs to an older code block
  function automatic void note_harq_read(input int ring, input logic [31:0] addr,
                                         input logic [7:0] len);
    logic [31:0] last;
    last = addr + (32'(len) + 1) * BEAT_BYTES;
    harq_reads[ring]++;
    foreach (harq_writes[ring][i]) begin
      if (addr < harq_writes[ring][i].last && last > harq_writes[ring][i].first) begin
        tb_fail($sformatf(
                "%s ring HARQ read %h len %0d overlaps the HARQ write %h to %h, which has no response yet",
                ring_name(
                    ring
                ),
                addr,
                len,
                harq_writes[ring][i].first,
                harq_writes[ring][i].last
                ));
        return;
      end
    end
    if (harq_writes[ring].size() != 0) begin
      if (harq_beside[ring] == 0) begin
        harq_beside_first[ring] = tb_cycle;
      end
      harq_beside[ring]++;
    end
  endfunction

  function automatic void read_options();
    int unsigned        value;
    string              range;
    logic        [31:0] low;
    logic        [31:0] high;
    if ($value$plusargs("ENGINE_OVERLAP=%d", value)) begin
      overlap_required = value[RINGS-1:0];
    end
    if ($value$plusargs("FE_RATE=%d", value)) begin
      rate_required = value[RINGS-1:0];
    end
    if ($value$plusargs("RATE_GAP=%d", value)) begin
      rate_gap = 64'(value);
    end
    if ($value$plusargs("RATE_MIN_BEATS=%d", value)) begin
      rate_min_beats = 64'(value);
    end
    if ($value$plusargs("HARQ_BESIDE=%d", value)) begin
      harq_beside_required = 64'(value);
    end
    if ($value$plusargs("RECORD_BESIDE=%d", value)) begin
      record_beside_required = value;
    end
    for (int i = 0; i < MAX_RANGES; i++) begin
      if ($value$plusargs($sformatf("NOACCESS%0d=%%s", i), range)) begin
        if ($sscanf(range, "%h:%h", low, high) == 2) begin
          noaccess_lo.push_back(low);
          noaccess_hi.push_back(high);
        end else begin
          tb_fail($sformatf("bad +NOACCESS%0d range %s", i, range));
        end
      end
    end
  endfunction

  initial begin
    for (int ring = 0; ring < RINGS; ring++) begin
      overlap[ring] = '{default: 0};
      phase_open[ring] = 1'b0;
      enc_tail[ring] = 0;
      harq_reads[ring] = 0;
      harq_beside[ring] = 0;
      harq_beside_first[ring] = 0;
    end
    clear();
    read_options();
  end

  // the model's record says desc_error, or budget_hit at a cap of 0
  function automatic bit ends_at_once(input logic [31:0] slot);
    logic [BEAT_BITS-1:0] data;
    logic [BEAT_BITS-1:0] mask;
    foreach (tb_top.u_sb.expect_q[i]) begin
      if (tb_top.u_sb.expect_q[i].addr == slot) begin
        data = tb_top.u_sb.expect_q[i].data;
        mask = tb_top.u_sb.expect_q[i].mask;
        if (mask[19] && data[19]) begin
          return 1'b1;
        end
        return mask[20] && data[20] && mask[68:64] == '1 && data[68:64] == '0;
      end
    end
    return 1'b0;
  endfunction

  function automatic void load_hi_jobs();
    int unsigned uses[logic [31:0]];
    hi_loaded = 1'b1;
    foreach (tb_top.u_sb.jobs[i]) begin
      logic [31:0] slot;
      slot = tb_top.u_sb.jobs[i].slot;
      uses[slot] = uses.exists(slot) ? uses[slot] + 1 : 1;
    end
    foreach (tb_top.u_sb.jobs[i]) begin
      hi_job_t job;
      if (!tb_top.u_sb.jobs[i].hi) begin
        continue;
      end
      job = '{default: 0};
      job.slot = tb_top.u_sb.jobs[i].slot;
      job.tag = tb_top.u_sb.jobs[i].tag;
      job.exact = tb_top.u_sb.jobs[i].exact && uses[job.slot] == 1;
      job.at_once = job.exact && tb_top.u_sb.jobs[i].no_blocks && ends_at_once(job.slot);
      hi_jobs.push_back(job);
      hi_slot[job.slot] = 1'b1;
    end
  endfunction

  // the later of the verdict and the write response of the ring's previous record
  function automatic bit record_due(input int unsigned index, output longint unsigned due);
    if (index >= hi_jobs.size() || !hi_jobs[index].arrived || hi_done.size() < index) begin
      return 1'b0;
    end
    due = hi_jobs[index].verdict;
    if (index > 0 && hi_done[index-1] > due) begin
      due = hi_done[index-1];
    end
    return 1'b1;
  endfunction

  function automatic bit checked_record(input int unsigned index);
    return !hi_lost && index < hi_jobs.size() && hi_jobs[index].at_once
        && (index == 0 || hi_jobs[index-1].exact);
  endfunction

  // other AWs while the next high-ring record is due
  function automatic void note_other_aw(input logic [3:0] id, input logic [31:0] addr);
    longint unsigned due;
    bit              high;
    if (!checked_record(hi_issued) || !record_due(hi_issued, due)) begin
      return;
    end
    high = id == 4'd0 ? hi_slot.exists(addr) : ring_of_wr_id(id) == 1;
    if (high && id != 4'd0) begin
      hi_jobs[hi_issued].beside++;
    end
    if (tb_cycle <= due + RECORD_GRACE) begin
      return;
    end
    if (high) begin
      hi_jobs[hi_issued].high_after++;
    end else begin
      hi_jobs[hi_issued].normal_after++;
    end
  endfunction

  function automatic void check_record_aw();
    hi_job_t         job;
    longint unsigned due;
    int unsigned     after;
    if (!checked_record(hi_issued) || !record_due(hi_issued, due)) begin
      return;
    end
    job   = hi_jobs[hi_issued];
    after = job.high_after + job.normal_after;
    records_checked++;
    records_beside += job.beside != 0 ? 1 : 0;
    most_after = after > most_after ? after : most_after;
    if (after > RECORD_GRANTS) begin
      records_failed++;
      if (records_failed <= RECORD_PRINT) begin
        tb_fail($sformatf(
                "high ring tag %0d slot %h ended at once and fell due at cycle %0d, but its record AW came %0d cycles later after %0d other AWs (%0d high-ring, %0d normal-ring) past the grace of %0d cycles, at most %0d expected",
                job.tag,
                job.slot,
                due,
                tb_cycle - due,
                after,
                job.high_after,
                job.normal_after,
                RECORD_GRACE,
                RECORD_GRANTS
                ));
      end
    end
  endfunction

  function automatic int ring_of_wr_id(input logic [3:0] id);
    return (id == HARQ_WR_ID[1] || id == OUT_WR_ID[1] || id == ENC_ID[1]) ? 1 : 0;
  endfunction

  // descriptor beats follow their fetch in order, one slot per beat
  function automatic void note_fetch_beat(input logic rlast);
    logic [31:0] slot;
    if (fetch_q.size() == 0) begin
      return;
    end
    slot = fetch_q[0].addr + 32'(fetch_beat * BEAT_BYTES);
    fetch_beat++;
    if (rlast || fetch_beat == fetch_q[0].beats) begin
      void'(fetch_q.pop_front());
      fetch_beat = 0;
    end
    if (!hi_loaded) begin
      load_hi_jobs();
    end
    if (!hi_slot.exists(slot) || hi_arrived >= hi_jobs.size()) begin
      return;
    end
    hi_jobs[hi_arrived].arrived = 1'b1;
    hi_jobs[hi_arrived].verdict = tb_cycle + VERDICT_DELAY;
    hi_arrived++;
  endfunction

  function automatic void note_record_b();
    logic [31:0] slot;
    if (record_q.size() == 0) begin
      return;
    end
    slot = record_q.pop_front();
    if (hi_slot.exists(slot)) begin
      hi_done.push_back(tb_cycle);
    end
  endfunction

  // outstanding bursts per id, the abandoned ones dropped in reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // the job order is lost once a reset abandons fetched descriptors
      hi_lost |= hi_arrived != 0;
      clear();
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        bit enc;
        bit dec;
        enc = enc_busy(ring);
        dec = dec_busy(ring);
        overlap[ring].enc_busy += 64'(enc);
        overlap[ring].dec_busy += 64'(dec);
        if (enc && dec) begin
          if (overlap[ring].both == 0) begin
            overlap[ring].first_both = tb_cycle;
          end
          if (overlap[ring].run == 0) begin
            overlap[ring].windows++;
          end
          overlap[ring].both++;
          overlap[ring].run++;
          if (overlap[ring].run > overlap[ring].longest) begin
            overlap[ring].longest = overlap[ring].run;
          end
        end else begin
          overlap[ring].run = 0;
        end

        // read phases of the decode front end, split where the beats pause for long
        if (phase_open[ring] && tb_cycle - current[ring].last > rate_gap) begin
          close_phase(ring);
        end
        // encoder cycles after the last beat count only once another beat follows
        if (phase_open[ring]) begin
          enc_tail[ring] += 64'(enc);
        end
        if (rvalid_i && rready_i && rid_i == LLR_ID[ring]) begin
          if (!phase_open[ring]) begin
            current[ring] = '{first: tb_cycle, last: tb_cycle, beats: 0, enc_busy: 0};
            enc_tail[ring] = 64'(enc);
            phase_open[ring] = 1'b1;
          end
          current[ring].beats++;
          current[ring].last = tb_cycle;
          current[ring].enc_busy += enc_tail[ring];
          enc_tail[ring] = 0;
        end
      end

      // high-ring records of jobs that end at once
      if (rvalid_i && rready_i && rid_i == 4'd0) begin
        note_fetch_beat(rlast_i);
      end
      if (bvalid_i && bready_i && bid_i == 4'd0) begin
        note_record_b();
      end
      if (awvalid_i && awready_i) begin
        if (awid_i == 4'd0 && hi_slot.exists(awaddr_i)) begin
          check_record_aw();
          hi_issued++;
        end else begin
          note_other_aw(awid_i, awaddr_i);
        end
        if (awid_i == 4'd0) begin
          record_q.push_back(awaddr_i);
        end
      end

      if (arvalid_i && arready_i) begin
        if (arid_i == 4'd0) begin
          fetch_q.push_back('{addr: araddr_i, beats: int'(arlen_i) + 1});
        end
        rd_open[arid_i]++;
        check_noaccess("AR", arid_i, araddr_i, arlen_i);
        for (int ring = 0; ring < RINGS; ring++) begin
          if (arid_i == HARQ_ID[ring]) begin
            note_harq_read(ring, araddr_i, arlen_i);
          end
        end
      end
      if (rvalid_i && rready_i && rlast_i && rd_open[rid_i] > 0) begin
        rd_open[rid_i]--;
      end
      if (bvalid_i && bready_i && wr_open[bid_i] > 0) begin
        wr_open[bid_i]--;
        for (int ring = 0; ring < RINGS; ring++) begin
          if (bid_i == HARQ_WR_ID[ring] && harq_writes[ring].size() != 0) begin
            void'(harq_writes[ring].pop_front());
          end
        end
      end
      if (awvalid_i && awready_i) begin
        wr_open[awid_i]++;
        check_noaccess("AW", awid_i, awaddr_i, awlen_i);
        for (int ring = 0; ring < RINGS; ring++) begin
          if (awid_i == HARQ_WR_ID[ring]) begin
            harq_writes[ring].push_back('{first: awaddr_i,
                                        last: awaddr_i + (32'(awlen_i) + 1) * BEAT_BYTES});
          end
        end
      end
    end
  end

  function automatic void report_overlap();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (overlap[ring].both != 0) begin
        tb_info($sformatf(
                "%s ring engines: encoder (id %0d) busy %0d cycles, decoder busy %0d cycles, both at once %0d cycles in %0d windows, first at cycle %0d, longest %0d cycles",
                ring_name(
                    ring
                ),
                ENC_ID[ring],
                overlap[ring].enc_busy,
                overlap[ring].dec_busy,
                overlap[ring].both,
                overlap[ring].windows,
                overlap[ring].first_both,
                overlap[ring].longest
                ));
      end else if (overlap[ring].enc_busy != 0 || overlap_required[ring]) begin
        tb_info($sformatf(
                "%s ring engines: encoder (id %0d) busy %0d cycles, decoder busy %0d cycles, never both at once",
                ring_name(
                    ring
                ),
                ENC_ID[ring],
                overlap[ring].enc_busy,
                overlap[ring].dec_busy
                ));
      end
      if (overlap_required[ring] && overlap[ring].both == 0) begin
        tb_fail($sformatf(
                "%s ring: the encoder and the decoder never had AXI traffic outstanding at once",
                ring_name(
                    ring
                )
                ));
      end
    end
  endfunction

  // LLR beats per cycle from the first to the last beat of each read phase
  function automatic void report_rate();
    for (int ring = 0; ring < RINGS; ring++) begin
      longint unsigned beats;
      longint unsigned cycles;
      longint unsigned beside_beats;
      longint unsigned beside_cycles;
      int unsigned     counted;
      close_phase(ring);
      beats = 0;
      cycles = 0;
      beside_beats = 0;
      beside_cycles = 0;
      counted = 0;
      for (int i = 0; i < phases[ring].size(); i++) begin
        phase_t          phase;
        longint unsigned span;
        phase = phases[ring][i];
        span  = phase.last - phase.first + 1;
        if (phase.beats < rate_min_beats) begin
          continue;
        end
        if (counted < PHASE_PRINT) begin
          tb_info($sformatf(
                  "%s ring LLR reads, cycles %0d to %0d: %0d beats in %0d cycles, %0.3f beats per cycle, encoder busy in %0d of them",
                  ring_name(
                      ring
                  ),
                  phase.first,
                  phase.last,
                  phase.beats,
                  span,
                  real'(phase.beats) / real'(span),
                  phase.enc_busy
                  ));
        end
        counted++;
        beats += phase.beats;
        cycles += span;
        if (phase.enc_busy != 0) begin
          beside_beats += phase.beats;
          beside_cycles += span;
        end
      end
      if (counted == 0) begin
        if (rate_required[ring]) begin
          tb_fail($sformatf(
                  "%s ring: no LLR read phase of at least %0d beats to measure",
                  ring_name(
                      ring
                  ),
                  rate_min_beats
                  ));
        end
        continue;
      end
      tb_info($sformatf(
              "%s ring decode front-end rate: %0d LLR beats in %0d reading cycles over %0d phases, %0.3f beats per cycle (%0.1f LLRs per cycle)",
              ring_name(
                  ring
              ),
              beats,
              cycles,
              counted,
              real'(beats) / real'(cycles),
              64.0 * real'(beats) / real'(cycles)
              ));
      if (beside_cycles != 0) begin
        tb_info($sformatf(
                "%s ring decode front-end rate with an encode of the ring beside it: %0.3f beats per cycle over %0d beats",
                ring_name(
                    ring
                ),
                real'(beside_beats) / real'(beside_cycles),
                beside_beats
                ));
      end else if (rate_required[ring]) begin
        tb_fail($sformatf(
                "%s ring: no LLR read phase had an encode of the ring beside it", ring_name(ring)));
      end
    end
  endfunction

  function automatic void report_harq();
    longint unsigned beside;
    beside = 0;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (harq_reads[ring] != 0) begin
        tb_info($sformatf(
                "%s ring HARQ reads: %0d bursts, %0d issued while a HARQ write of the ring waited for its response, the first in cycle %0d",
                ring_name(
                    ring
                ),
                harq_reads[ring],
                harq_beside[ring],
                harq_beside_first[ring]
                ));
      end
      beside += harq_beside[ring];
    end
    if (beside < harq_beside_required) begin
      tb_fail($sformatf(
              "%0d HARQ read bursts were issued beside a HARQ write awaiting its response, expected at least %0d",
              beside,
              harq_beside_required
              ));
    end
  endfunction

  function automatic void report_records();
    if (records_checked == 0 && record_beside_required == 0) begin
      return;
    end
    tb_info($sformatf(
            "high-ring records of jobs that ended at once: %0d checked, %0d fell due beside high-ring data writes, at most %0d other AWs after the grace, %0d late",
            records_checked,
            records_beside,
            most_after,
            records_failed
            ));
    if (records_beside < record_beside_required) begin
      tb_fail($sformatf(
              "%0d high-ring records of jobs that ended at once fell due beside high-ring data writes, expected at least %0d",
              records_beside,
              record_beside_required
              ));
    end
  endfunction

  function automatic void report();
    report_overlap();
    report_harq();
    report_records();
    if (rate_required != '0) begin
      report_rate();
    end
  endfunction

endmodule
