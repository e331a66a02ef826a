module dlp_tb_ar_mon
  import dlp_tb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic [ 11:0] paddr_i,
    input logic         psel_i,
    input logic         penable_i,
    input logic         pwrite_i,
    input logic [ 31:0] pwdata_i,
    input logic         pready_i,
    input logic         pslverr_i,
    input logic [  3:0] arid_i,
    input logic [ 31:0] araddr_i,
    input logic [  7:0] arlen_i,
    input logic         arvalid_i,
    input logic         arready_i,
    input logic [  3:0] rid_i,
    input logic [511:0] rdata_i,
    input logic [  1:0] rresp_i,
    input logic         rlast_i,
    input logic         rvalid_i,
    input logic         rready_i,
    input logic [  3:0] awid_i,
    input logic [ 31:0] awaddr_i,
    input logic [  7:0] awlen_i,
    input logic         awvalid_i,
    input logic         awready_i,
    input logic [511:0] wdata_i,
    input logic         wvalid_i,
    input logic         wready_i,
    input logic [  3:0] bid_i,
    input logic         bvalid_i,
    input logic         bready_i
);

  localparam int unsigned IDS = 16;
  localparam int unsigned RINGS = 2;

  // read burst limits of the interface specification
  localparam int unsigned MAX_READS = 32;
  localparam int unsigned MAX_DATA_READS = MAX_READS - 1;
  localparam int unsigned MAX_NORMAL_READS = 28;
  localparam int unsigned MAX_ENC_READS = 4;
  localparam int unsigned MAX_NORMAL_DEC_READS = MAX_NORMAL_READS - MAX_ENC_READS;

  // bounds of the testbench, not of the specification. An AR up to ABORT_GRACE cycles after an abort
  // write still counts as issued before it, and an encode may hold two queued commands of up to 512
  // bytes each beyond its last AR.
  localparam longint unsigned ABORT_GRACE = 64;
  localparam longint unsigned QUEUED_BYTES = 1024;
  localparam longint unsigned LONG_WAIT = 200;
  localparam longint unsigned FIRST_WAIT = 64;

  // descriptor fetches. The specification gives no figure for how soon a high-ring fetch follows its
  // request, so the bound is the doorbell-to-AR time of a high-ring fetch on an idle port.
  localparam int unsigned JOB_ENTRIES[RINGS] = '{32, 8};
  localparam int unsigned FETCH_BURSTS = 2;
  localparam longint unsigned ARRIVAL_DELAY = 3;
  localparam longint unsigned HIGH_FETCH_BOUND = 4;

  // ring 0 is the normal ring, ring 1 the high ring
  localparam logic [11:0] RING_BLOCK[RINGS] = '{REG_Q_LO_BASE, REG_Q_HI_BASE};
  localparam logic [11:0] RING_SIZE = 12'h004;
  localparam logic [3:0] LLR_ID[RINGS] = '{4'd1, 4'd2};
  localparam logic [3:0] HARQ_ID[RINGS] = '{4'd3, 4'd4};
  localparam logic [3:0] ENC_ID[RINGS] = '{4'd5, 4'd6};
  localparam logic [7:0] OP_ENCODE = 8'h02;

  typedef struct {
    int unsigned     ring;
    bit              encode;
    logic [31:0]     slot;
    int unsigned     tag;
    int unsigned     c;
    int unsigned     kp;
    int unsigned     tbs;
    int unsigned     e0;
    int unsigned     e0_count;
    int unsigned     e1;
    int unsigned     ncb64;
    bit              harq_combine;
    logic [31:0]     src;
    logic [31:0]     harq_in;
    longint unsigned fetched;
    bit              retired;
    bit              aborted;
    int unsigned     reads;
    longint unsigned first_read;
    longint unsigned last_read;
    longint unsigned first_wait;
    bit              first_beside_normal;
  } job_t;

  typedef struct {
    int unsigned     job;
    longint unsigned cycle;
    logic [3:0]      id;
    logic [31:0]     addr;
    int unsigned     block;
    longint unsigned end_addr;
    longint unsigned waited;
  } read_t;

  typedef struct {
    int unsigned     ring;
    int unsigned     tag;
    longint unsigned cycle;
  } abort_t;

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    int unsigned beats;
  } aw_cmd_t;

  typedef struct {
    logic [31:0] addr;
    logic [31:0] word0;
  } record_t;

  // an outstanding normal-ring decode burst with the code block it reads for, -1 when it names none
  typedef struct {
    int              key;
    bit              staged;
    longint unsigned cycle;
  } ahead_t;

  bit                     enabled = 1'b0;
  bit                     reach_needed = 1'b1;
  bit                     trace = 1'b0;
  logic            [31:0] ring_base               [RINGS];
  int unsigned            ring_size               [RINGS];

  job_t                   jobs                    [    $];
  int unsigned            active                  [logic   [31:0]];
  read_t                  reads                   [    $];
  abort_t                 aborts                  [    $];

  int unsigned            rd_open                 [  IDS];
  int unsigned            rd_len                  [  IDS]          [$];
  logic            [31:0] rd_addr                 [  IDS]          [$];
  int unsigned            rd_beat                 [  IDS];
  aw_cmd_t                aw_q                    [    $];
  logic            [31:0] w_word0                 [    $];
  record_t                record_q                [    $];

  // Reads ahead of the normal-ring decode. A burst is staged for certain when a burst of the code block
  // before it still has beats to come, because that block is still loading. Its room stays taken at
  // least until the last of those beats. A block is named by a beat that holds no byte of another block,
  // so a beat shared by two LLR areas names neither.
  ahead_t                 rd_ahead                [  IDS]          [$];
  int unsigned            block_open              [int];
  int unsigned            block_staged            [int];
  int                     block_closing           [    $];
  longint unsigned        ahead_needed = 0;
  longint unsigned        staged_needed = 0;
  longint unsigned        ahead_bursts = 0;
  longint unsigned        ahead_beats = 0;
  longint unsigned        ahead_two = 0;
  longint unsigned        named_bursts = 0;
  longint unsigned        next_cycle = 0;
  longint unsigned        staged_now = 0;
  longint unsigned        staged_peak = 0;

  // fetch requests of each ring, from the ring's own counts alone
  bit                     fetch_check = 1'b1;
  longint unsigned        fetch_beside_needed = 0;
  longint unsigned        rung                    [RINGS];
  longint unsigned        fetched                 [RINGS];
  longint unsigned        completed               [RINGS];
  longint unsigned        fetch_release           [RINGS]          [$];
  int                     fetch_ring              [    $];
  int                     record_ring             [    $];
  bit                     fetch_pending           [RINGS];
  longint unsigned        fetch_since             [RINGS];
  longint unsigned        high_fetch_wait;
  bit                     apb_in_access;
  longint unsigned        apb_access_cycle;
  bit                     countable_before;
  bit                     ar_stalled_before;
  longint unsigned        high_fetches = 0;
  longint unsigned        high_fetch_worst = 0;
  longint unsigned        high_fetches_beside = 0;
  longint unsigned        normal_fetch_worst = 0;

  longint unsigned        ar_wait;
  longint unsigned        longest_wait = 0;
  longint unsigned        beats_asked = 0;
  longint unsigned        beats_seen = 0;
  int unsigned            peak_total = 0;
  int unsigned            peak_data = 0;
  int unsigned            peak_normal = 0;
  int unsigned            peak_enc                [RINGS];
  int unsigned            peak_dec_beside_enc = 0;
  int unsigned            late_first              [RINGS]          [2];
  int unsigned            preempt_waits = 0;
  int unsigned            stopped_jobs            [RINGS]          [2];
  int unsigned            drained_jobs            [RINGS]          [2];
  int unsigned            queued_jobs             [RINGS]          [2];
  int unsigned            reads_after_stop = 0;

  function automatic void clear();
    for (int id = 0; id < IDS; id++) begin
      rd_open[id] = 0;
      rd_len[id].delete();
      rd_addr[id].delete();
      rd_beat[id] = 0;
      rd_ahead[id].delete();
    end
    block_open.delete();
    block_staged.delete();
    block_closing.delete();
    staged_now = 0;
    aw_q.delete();
    w_word0.delete();
    record_q.delete();
    active.delete();
    for (int ring = 0; ring < RINGS; ring++) begin
      rung[ring] = 0;
      fetched[ring] = 0;
      completed[ring] = 0;
      fetch_release[ring].delete();
      fetch_pending[ring] = 1'b0;
      fetch_since[ring] = 0;
    end
    fetch_ring.delete();
    record_ring.delete();
    high_fetch_wait = 0;
    apb_in_access = 1'b0;
    apb_access_cycle = 0;
    countable_before = 1'b0;
    ar_stalled_before = 1'b0;
    foreach (jobs[i]) begin
      jobs[i].retired = 1'b1;
    end
    ar_wait = 0;
  endfunction

  initial begin
    int unsigned value;
    if ($value$plusargs("AR_MON=%d", value)) begin
      enabled = value != 0;
      reach_needed = value == 1;
    end
    if ($value$plusargs("AHEAD_MIN=%d", value)) begin
      ahead_needed = 64'(value);
    end
    if ($value$plusargs("STAGED_MIN=%d", value)) begin
      staged_needed = 64'(value);
    end
    if ($value$plusargs("TRACE_AR=%d", value)) begin
      trace = value != 0;
    end
    if ($value$plusargs("FETCH_MON=%d", value)) begin
      fetch_check = value != 0;
    end
    if ($value$plusargs("FETCH_BESIDE=%d", value)) begin
      fetch_beside_needed = 64'(value);
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_base[ring] = '0;
      ring_size[ring] = 0;
      peak_enc[ring]  = 0;
      for (int kind = 0; kind < 2; kind++) begin
        late_first[ring][kind]   = 0;
        stopped_jobs[ring][kind] = 0;
        drained_jobs[ring][kind] = 0;
        queued_jobs[ring][kind]  = 0;
      end
    end
    clear();
  end

  function automatic int ring_of_id(input logic [3:0] id);
    return (id == LLR_ID[1] || id == HARQ_ID[1] || id == ENC_ID[1]) ? 1 : 0;
  endfunction

  function automatic int ring_of_slot(input logic [31:0] addr);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_size[ring] != 0 && addr >= ring_base[ring]
          && 64'(addr) < 64'(ring_base[ring]) + 64 * 64'(ring_size[ring])) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned e_of(input job_t job, input int unsigned block);
    return block < job.e0_count ? job.e0 : job.e1;
  endfunction

  // descriptor fields as the specification lays them out
  function automatic job_t decode_descriptor(input logic [31:0] slot, input int ring,
                                             input logic [BEAT_BITS-1:0] beat);
    job_t               job;
    logic        [31:0] word[16];
    int unsigned        ncb;
    int unsigned        z;
    for (int w = 0; w < 16; w++) begin
      word[w] = beat[32*w+:32];
    end
    z   = int'(word[1][8:0]);
    ncb = int'(word[3][30:16]);
    if (ncb == 0) begin
      ncb = (word[0][16] ? 50 : 66) * z;
    end
    job = '{default: 0};
    job.ring = ring;
    job.encode = word[0][7:0] == OP_ENCODE;
    job.slot = slot;
    job.tag = int'(word[0][15:8]);
    job.c = int'(word[1][31:24]);
    job.kp = int'(word[3][13:0]);
    job.tbs = int'(word[2][20:0]);
    job.e0 = int'(word[4][23:0]);
    job.e0_count = int'(word[4][31:24]);
    job.e1 = int'(word[5][23:0]);
    job.ncb64 = (ncb + 63) / 64 * 64;
    job.harq_combine = word[0][23];
    job.src = word[8];
    job.harq_in = word[9];
    job.fetched = tb_cycle;
    return job;
  endfunction

  function automatic longint unsigned llr_bytes(input job_t job);
    longint unsigned total;
    total = 0;
    for (int unsigned r = 0; r < job.c; r++) begin
      total += 64'(e_of(job, r));
    end
    return total;
  endfunction

  // code block that holds an input byte: transport-block bits for an encode, LLRs and HARQ
  // buffers for a decode
  function automatic int unsigned enc_block(input job_t job, input longint unsigned byte_addr);
    longint unsigned span;
    if (job.c <= 1 || job.kp <= 24) begin
      return 0;
    end
    span = 64'(job.kp - 24) / 8;
    return int'((byte_addr - 64'(job.src)) / span < 64'(job.c - 1) ?
        (byte_addr - 64'(job.src)) / span : 64'(job.c - 1));
  endfunction

  function automatic int unsigned llr_block(input job_t job, input longint unsigned byte_addr);
    longint unsigned start;
    int unsigned     block;
    start = 64'(job.src);
    block = 0;
    while (block + 1 < job.c && byte_addr >= start + 64'(e_of(
        job, block
    ))) begin
      start += 64'(e_of(job, block));
      block++;
    end
    return block;
  endfunction

  function automatic int unsigned harq_block(input job_t job, input longint unsigned byte_addr);
    longint unsigned block;
    block = (byte_addr - 64'(job.harq_in)) / 64'(job.ncb64);
    return int'(block < 64'(job.c - 1) ? block : 64'(job.c - 1));
  endfunction

  // the oldest job in flight of the ID's ring and engine whose input the burst touches
  function automatic int owner(input logic [3:0] id, input logic [31:0] addr,
                               input int unsigned beats, output int unsigned block);
    longint unsigned low;
    longint unsigned high;
    longint unsigned first;
    longint unsigned last;
    bit              encode;
    bit              harq;
    int              ring;
    ring   = ring_of_id(id);
    encode = id == ENC_ID[0] || id == ENC_ID[1];
    harq   = id == HARQ_ID[0] || id == HARQ_ID[1];
    first  = 64'(addr);
    last   = first + 64'(beats) * BEAT_BYTES;
    block  = 0;
    foreach (jobs[i]) begin
      if (jobs[i].retired || jobs[i].ring != ring || jobs[i].encode != encode) begin
        continue;
      end
      if (harq && !jobs[i].harq_combine) begin
        continue;
      end
      if (encode) begin
        low  = 64'(jobs[i].src);
        high = low + 64'(jobs[i].tbs / 8);
      end else if (harq) begin
        low  = 64'(jobs[i].harq_in);
        high = low + 64'(jobs[i].c) * 64'(jobs[i].ncb64);
      end else begin
        low  = 64'(jobs[i].src);
        high = low + llr_bytes(jobs[i]);
      end
      if (first < high && last > low) begin
        first = first > low ? first : low;
        block = encode ? enc_block(jobs[i], first) :
            harq ? harq_block(jobs[i], first) : llr_block(jobs[i], first);
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned count_normal();
    return rd_open[LLR_ID[0]] + rd_open[HARQ_ID[0]] + rd_open[ENC_ID[0]];
  endfunction

  // outstanding bursts from AR to RLAST at the port, which never exceed the slots held inside
  function automatic void check_limits(input logic [3:0] id, input bit enc_beside);
    int unsigned total;
    int unsigned normal_dec;
    total = 0;
    for (int i = 0; i < IDS; i++) begin
      total += rd_open[i];
    end
    normal_dec = rd_open[LLR_ID[0]] + rd_open[HARQ_ID[0]];
    if (total > MAX_READS) begin
      tb_fail($sformatf("AR id %0d: %0d read bursts outstanding, at most %0d", id, total, MAX_READS
              ));
    end
    if (total - rd_open[0] > MAX_DATA_READS) begin
      tb_fail($sformatf(
              "AR id %0d: %0d data read bursts outstanding, none kept for descriptor fetches",
              id,
              total - rd_open[0]
              ));
    end
    if (count_normal() > MAX_NORMAL_READS) begin
      tb_fail($sformatf(
              "AR id %0d: normal-ring clients hold %0d read bursts, at most %0d",
              id,
              count_normal(),
              MAX_NORMAL_READS
              ));
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      if (rd_open[ENC_ID[ring]] > MAX_ENC_READS) begin
        tb_fail($sformatf(
                "AR id %0d: the encoder read client holds %0d bursts, at most %0d",
                ENC_ID[ring],
                rd_open[ENC_ID[ring]],
                MAX_ENC_READS
                ));
      end
      if (rd_open[ENC_ID[ring]] > peak_enc[ring]) begin
        peak_enc[ring] = rd_open[ENC_ID[ring]];
      end
    end
    if (enc_beside && normal_dec > MAX_NORMAL_DEC_READS) begin
      tb_fail($sformatf(
              "AR id %0d: with normal-ring encoder reads outstanding, the normal-ring decode holds %0d bursts, at most %0d",
              id,
              normal_dec,
              MAX_NORMAL_DEC_READS
              ));
    end
    if (enc_beside && normal_dec > peak_dec_beside_enc) begin
      peak_dec_beside_enc = normal_dec;
    end
    peak_total  = total > peak_total ? total : peak_total;
    peak_data   = total - rd_open[0] > peak_data ? total - rd_open[0] : peak_data;
    peak_normal = count_normal() > peak_normal ? count_normal() : peak_normal;
  endfunction

  // a normal-ring job of the engine that has read and not yet completed
  function automatic bit normal_in_flight(input bit encode);
    foreach (jobs[i]) begin
      if (jobs[i].ring == 0 && jobs[i].encode == encode && !jobs[i].retired && jobs[i].reads != 0)
      begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // code block of a beat of the burst that lies wholly inside one block of the area, or -1
  function automatic int pure_block(input job_t job, input bit harq, input longint unsigned first,
                                    input int unsigned beats);
    longint unsigned low;
    longint unsigned high;
    longint unsigned beat_low;
    longint unsigned beat_high;
    low  = harq ? 64'(job.harq_in) : 64'(job.src);
    high = harq ? low + 64'(job.c) * 64'(job.ncb64) : low + llr_bytes(job);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      beat_low  = first + 64'(beat) * BEAT_BYTES;
      beat_high = beat_low + 64'(BEAT_BYTES) - 1;
      if (beat_low < low || beat_high >= high) begin
        continue;
      end
      if (harq) begin
        return int'(harq_block(job, beat_low));
      end
      if (llr_block(job, beat_low) == llr_block(job, beat_high)) begin
        return int'(llr_block(job, beat_low));
      end
    end
    return -1;
  endfunction

  function automatic int block_key(input int index, input int block);
    return index * 256 + block;
  endfunction

  // the normal-ring decode block steps back in ring order, or -1
  function automatic int block_back(input int index, input int block, input int steps);
    while (steps > 0) begin
      if (block > 0) begin
        block--;
        steps--;
        continue;
      end
      index--;
      while (index >= 0 && (jobs[index].ring != 0 || jobs[index].encode || jobs[index].reads == 0)) begin
        index--;
      end
      if (index < 0) begin
        return -1;
      end
      block = int'(jobs[index].c) - 1;
      steps--;
    end
    return block_key(index, block);
  endfunction

  function automatic bit block_loading(input int key);
    return key >= 0 && block_open.exists(key) && block_open[key] != 0;
  endfunction

  function automatic void note_ahead(input logic [3:0] id, input int index,
                                     input int unsigned beats, input logic [31:0] addr);
    ahead_t entry;
    int     block;
    int     prior;
    entry = '{key: -1, staged: 1'b0, cycle: tb_cycle};
    if (index >= 0 && jobs[index].ring == 0 && !jobs[index].encode
        && (id == LLR_ID[0] || id == HARQ_ID[0])) begin
      block = pure_block(jobs[index], id == HARQ_ID[0], 64'(addr), beats);
      if (block >= 0) begin
        entry.key = block_key(index, block);
        prior = block_back(index, block, 1);
        if (block_loading(prior)) begin
          entry.staged = 1'b1;
          ahead_bursts++;
          ahead_beats += 64'(beats);
          block_staged[prior] = (block_staged.exists(prior) ? block_staged[prior] : 0) + beats;
          staged_now += 64'(beats);
          staged_peak = staged_now > staged_peak ? staged_now : staged_peak;
          if (block_loading(block_back(index, block, 2))) begin
            ahead_two++;
          end
        end
        block_open[entry.key] = (block_open.exists(entry.key) ? block_open[entry.key] : 0) + 1;
        named_bursts++;
      end
    end
    rd_ahead[id].push_back(entry);
  endfunction

  function automatic void note_ahead_beat(input logic [3:0] id, input bit last);
    ahead_t entry;
    if (rd_ahead[id].size() == 0) begin
      return;
    end
    entry = rd_ahead[id][0];
    if (rd_beat[id] == 0 && entry.key >= 0 && tb_cycle == entry.cycle + 1) begin
      next_cycle++;
    end
    if (!last) begin
      return;
    end
    void'(rd_ahead[id].pop_front());
    if (entry.key >= 0) begin
      block_closing.push_back(entry.key);
    end
  endfunction

  // a block whose last beat arrives in a cycle still counts as loading for an AR in that cycle
  function automatic void close_blocks();
    int key;
    while (block_closing.size() != 0) begin
      key = block_closing.pop_front();
      if (!block_open.exists(key)) begin
        continue;
      end
      block_open[key]--;
      if (block_open[key] == 0 && block_staged.exists(key)) begin
        staged_now -= 64'(block_staged[key]);
        block_staged.delete(key);
      end
    end
  endfunction

  function automatic void note_read(input logic [3:0] id, input logic [31:0] addr,
                                    input int unsigned beats, input longint unsigned waited);
    int          index;
    int unsigned block;
    index = owner(id, addr, beats, block);
    note_ahead(id, index, beats, addr);
    if (index < 0) begin
      tb_fail($sformatf(
              "AR id %0d addr %h len %0d reads no input of a job of its ring in flight",
              id,
              addr,
              beats - 1
              ));
      return;
    end
    if (jobs[index].reads == 0) begin
      jobs[index].first_read = tb_cycle;
      jobs[index].first_wait = waited;
      jobs[index].first_beside_normal = jobs[index].ring == 1 &&
          normal_in_flight(jobs[index].encode);
    end
    jobs[index].reads++;
    jobs[index].last_read = tb_cycle;
    if (trace) begin
      tb_info($sformatf(
              "AR id %0d addr %h len %0d after %0d cycles of waiting: %s ring tag %0d, code block %0d",
              id,
              addr,
              beats - 1,
              waited,
              ring_name(
                  jobs[index].ring
              ),
              jobs[index].tag,
              block
              ));
    end
    reads.push_back('{job: index, cycle: tb_cycle, id: id, addr: addr, block: block,
                    end_addr: 64'(addr) + 64'(beats) * BEAT_BYTES, waited: waited});
  endfunction

  // the abort of this job's tag on its ring written last before its record
  function automatic int stop_of(input job_t job);
    int found;
    found = -1;
    foreach (aborts[i]) begin
      if (aborts[i].ring == job.ring && aborts[i].tag == job.tag) begin
        found = i;
      end
    end
    return found;
  endfunction

  // after its stop a job reads only the code blocks it has started. For a decode these are the block
  // the front end loads and the task offered behind it, so at most two past the last block it read
  // before, and for an encode the block that its queued commands can reach.
  function automatic void check_stop(input int index);
    job_t            job;
    int              abort;
    longint unsigned stop;
    bit              any;
    int unsigned     block_before;
    longint unsigned end_before;
    int unsigned     allowed;
    longint unsigned limit;
    int unsigned     after;
    bit              queued;
    string           waiting;
    job   = jobs[index];
    abort = stop_of(job);
    if (abort < 0) begin
      tb_fail($sformatf(
              "%s ring tag %0d: the record says aborted, but no abort of the tag was written",
              ring_name(
                  job.ring
              ),
              job.tag
              ));
      return;
    end
    stop = aborts[abort].cycle + ABORT_GRACE;
    any = 1'b0;
    block_before = 0;
    end_before = 64'(job.src);
    foreach (reads[i]) begin
      if (reads[i].job == index && reads[i].cycle <= stop) begin
        any = 1'b1;
        block_before = reads[i].block > block_before ? reads[i].block : block_before;
        end_before = reads[i].end_addr > end_before ? reads[i].end_addr : end_before;
      end
    end
    if (job.encode) begin
      limit = end_before + QUEUED_BYTES;
      if (limit > 64'(job.src) + 64'(job.tbs / 8)) begin
        limit = 64'(job.src) + 64'(job.tbs / 8);
      end
      allowed = enc_block(job, limit - 1);
    end else begin
      allowed = any ? block_before + 2 : 1;
    end
    if (allowed + 1 > job.c) begin
      allowed = job.c - 1;
    end
    after  = 0;
    queued = 1'b0;
    foreach (reads[i]) begin
      if (reads[i].job != index || reads[i].cycle <= stop) begin
        continue;
      end
      after++;
      queued |= reads[i].cycle - reads[i].waited <= aborts[abort].cycle;
      if (reads[i].block > allowed) begin
        tb_fail($sformatf(
                "%s ring tag %0d: AR id %0d addr %h at cycle %0d reads code block %0d, %0d cycles after the abort write, when only blocks up to %0d may have started",
                ring_name(
                    job.ring
                ),
                job.tag,
                reads[i].id,
                reads[i].addr,
                reads[i].cycle,
                reads[i].block,
                reads[i].cycle - aborts[abort].cycle,
                allowed
                ));
      end
    end
    stopped_jobs[job.ring][job.encode]++;
    if (after != 0) begin
      drained_jobs[job.ring][job.encode]++;
    end
    waiting = "";
    if (queued) begin
      queued_jobs[job.ring][job.encode]++;
      waiting = ", the first of them waiting on AR at the abort";
    end
    reads_after_stop += after;
    tb_info($sformatf(
            "%s ring %s tag %0d aborted at cycle %0d: %0d reads before the abort, %0d after it%s, blocks up to %0d of %0d allowed",
            ring_name(
                job.ring
            ),
            job.encode ? "encode" : "decode",
            job.tag,
            aborts[abort].cycle,
            job.reads - after,
            after,
            waiting,
            allowed,
            job.c
            ));
  endfunction

  function automatic void retire(input record_t record);
    int index;
    if (!active.exists(record.addr)) begin
      return;
    end
    index = int'(active[record.addr]);
    active.delete(record.addr);
    jobs[index].retired = 1'b1;
    jobs[index].aborted = record.word0[18];
    if (jobs[index].reads != 0) begin
      tb_info($sformatf(
              "%s ring %s tag %0d: fetched at cycle %0d, %0d reads from cycle %0d to %0d, the first after %0d cycles of waiting",
              ring_name(
                  jobs[index].ring
              ),
              jobs[index].encode ? "encode" : "decode",
              jobs[index].tag,
              jobs[index].fetched,
              jobs[index].reads,
              jobs[index].first_read,
              jobs[index].last_read,
              jobs[index].first_wait
              ));
    end
    if (jobs[index].reads != 0 && jobs[index].first_wait >= FIRST_WAIT) begin
      late_first[jobs[index].ring][jobs[index].encode]++;
      if (jobs[index].first_beside_normal) begin
        preempt_waits++;
      end
    end
    if (jobs[index].aborted) begin
      check_stop(index);
    end
  endfunction

  // fetches of a ring from AR to the arrival of the last descriptor
  function automatic int unsigned fetches_open(input int ring);
    int unsigned open;
    open = 0;
    foreach (fetch_release[ring][i]) begin
      if (fetch_release[ring][i] >= tb_cycle) begin
        open++;
      end
    end
    return open;
  endfunction

  function automatic bit fetch_requestable(input int ring);
    return rung[ring] > fetched[ring] && fetched[ring] - completed[ring] < 64'(JOB_ENTRIES[ring])
        && fetches_open(ring) < FETCH_BURSTS;
  endfunction

  function automatic bit high_read_id(input logic [3:0] id);
    return id == LLR_ID[1] || id == HARQ_ID[1] || id == ENC_ID[1];
  endfunction

  // A cycle counts against a waiting high-ring fetch when ARREADY is high, no high-ring fetch holds the
  // kept burst and the AR slot is not taken by another high-ring client. An AR that was already waiting
  // for ARREADY does not count either, because AXI lets no other command pass it.
  function automatic void track_fetches();
    bit              ar_fire;
    int              ar_ring;
    bit              countable;
    bit              doorbell     [RINGS];
    bit              issued       [RINGS];
    longint unsigned delay;
    int              ring;

    if (psel_i && penable_i && !apb_in_access) begin
      apb_in_access = 1'b1;
      apb_access_cycle = tb_cycle;
    end
    ar_fire = arvalid_i && arready_i;
    ar_ring = ar_fire && arid_i == 4'd0 ? ring_of_slot(araddr_i) : -1;
    countable = arready_i && fetches_open(1) == 0 && !(ar_fire && high_read_id(arid_i))
        && !(ar_fire && ar_stalled_before);

    // high-ring fetch against its bound
    if (ar_ring == 1) begin
      if (fetch_pending[1]) begin
        delay = high_fetch_wait;
        high_fetches++;
        high_fetch_worst = delay > high_fetch_worst ? delay : high_fetch_worst;
        if (delay > HIGH_FETCH_BOUND) begin
          tb_fail($sformatf(
                  "high-ring fetch AR addr %h len %0d requested in cycle %0d: %0d cycles with the kept read burst free and ARREADY high before it, at most %0d",
                  araddr_i,
                  arlen_i,
                  fetch_since[1],
                  delay,
                  HIGH_FETCH_BOUND
                  ));
        end
        if (trace) begin
          tb_info($sformatf(
                  "high-ring fetch AR addr %h requested in cycle %0d after %0d counted cycles",
                  araddr_i,
                  fetch_since[1],
                  delay
                  ));
        end
      end
    end else if (fetch_pending[1] && countable) begin
      high_fetch_wait++;
    end

    // normal-ring fetch against an older high-ring request
    if (ar_ring == 0 && fetch_pending[0]) begin
      if (fetch_pending[1] && fetch_since[1] < fetch_since[0]) begin
        tb_fail($sformatf(
                "normal-ring fetch AR addr %h requested in cycle %0d passed the high-ring fetch requested in cycle %0d",
                araddr_i,
                fetch_since[0],
                fetch_since[1]
                ));
      end
      normal_fetch_worst = tb_cycle - fetch_since[0] > normal_fetch_worst ?
          tb_cycle - fetch_since[0] : normal_fetch_worst;
    end

    // ring counts
    for (ring = 0; ring < RINGS; ring++) begin
      doorbell[ring] = 1'b0;
      issued[ring]   = ar_ring == ring;
    end
    if (ar_ring >= 0) begin
      fetched[ar_ring] += 64'(arlen_i) + 1;
      fetch_release[ar_ring].push_back('1);
      fetch_pending[ar_ring] = 1'b0;
    end
    if (ar_fire && arid_i == 4'd0) begin
      fetch_ring.push_back(ar_ring);
    end
    if (rvalid_i && rready_i && rid_i == 4'd0 && rlast_i && fetch_ring.size() != 0) begin
      ring = fetch_ring.pop_front();
      if (ring >= 0) begin
        foreach (fetch_release[ring][i]) begin
          if (fetch_release[ring][i] == '1) begin
            fetch_release[ring][i] = tb_cycle + ARRIVAL_DELAY;
            break;
          end
        end
      end
    end
    while (fetch_release[0].size() != 0 && fetch_release[0][0] < tb_cycle) begin
      void'(fetch_release[0].pop_front());
    end
    while (fetch_release[1].size() != 0 && fetch_release[1][0] < tb_cycle) begin
      void'(fetch_release[1].pop_front());
    end
    if (awvalid_i && awready_i && awid_i == 4'd0) begin
      record_ring.push_back(ring_of_slot(awaddr_i));
    end
    if (bvalid_i && bready_i && bid_i == 4'd0 && record_ring.size() != 0) begin
      ring = record_ring.pop_front();
      if (ring >= 0) begin
        completed[ring]++;
      end
    end
    if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) begin
      for (ring = 0; ring < RINGS; ring++) begin
        if (paddr_i == RING_BLOCK[ring] + RING_DB && pwdata_i[10:0] != 11'd0) begin
          rung[ring] += 64'(pwdata_i[10:0]);
          doorbell[ring] = 1'b1;
        end
        if (paddr_i == RING_BLOCK[ring] + RING_SIZE) begin
          rung[ring] = 0;
          fetched[ring] = 0;
          completed[ring] = 0;
          fetch_pending[ring] = 1'b0;
        end
      end
    end

    // new requests, a doorbell's from its access cycle
    for (ring = 0; ring < RINGS; ring++) begin
      if (!fetch_requestable(ring) || fetch_pending[ring]) begin
        continue;
      end
      fetch_pending[ring] = 1'b1;
      if (doorbell[ring]) begin
        fetch_since[ring] = apb_access_cycle;
      end else begin
        fetch_since[ring] = issued[ring] ? tb_cycle + 1 : tb_cycle;
      end
      if (ring == 1) begin
        high_fetch_wait = 0;
        if (fetch_since[1] < tb_cycle) begin
          high_fetch_wait = 64'(countable_before) + 64'(countable);
        end else if (fetch_since[1] == tb_cycle) begin
          high_fetch_wait = 64'(countable);
        end
        if (fetch_pending[0] && fetch_since[0] < fetch_since[1]) begin
          high_fetches_beside++;
        end
      end
    end

    if (psel_i && penable_i && pready_i) begin
      apb_in_access = 1'b0;
    end
    countable_before = countable;
    ar_stalled_before = arvalid_i && !arready_i;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else begin
      // aborts and ring bases from the APB port
      if (psel_i && penable_i && pready_i && pwrite_i) begin
        for (int ring = 0; ring < RINGS; ring++) begin
          if (paddr_i == RING_BLOCK[ring] && !pslverr_i) begin
            ring_base[ring] = {pwdata_i[31:6], 6'd0};
          end
          if (paddr_i == RING_BLOCK[ring] + RING_SIZE && !pslverr_i) begin
            ring_size[ring] = int'(pwdata_i[10:0]);
          end
          if (enabled && paddr_i == RING_BLOCK[ring] + RING_ABORT) begin
            aborts.push_back('{ring: ring, tag: int'(pwdata_i[7:0]), cycle: tb_cycle});
          end
        end
      end

      if (fetch_check) begin
        track_fetches();
      end

      if (enabled) begin
        close_blocks();

        // read data, descriptors among it
        if (rvalid_i && rready_i) begin
          if (rd_open[rid_i] == 0) begin
            tb_fail($sformatf("R beat of id %0d without an outstanding burst", rid_i));
          end else begin
            // a fetch burst holds one slot per beat
            if (rid_i == 4'd0 && rresp_i == 2'b00 && ring_of_slot(
                    rd_addr[rid_i][0] + 32'(rd_beat[rid_i] * BEAT_BYTES)
                ) >= 0) begin
              logic [31:0] slot;
              slot = rd_addr[rid_i][0] + 32'(rd_beat[rid_i] * BEAT_BYTES);
              jobs.push_back(decode_descriptor(slot, ring_of_slot(slot), rdata_i));
              active[slot] = jobs.size() - 1;
            end
            beats_seen++;
            if (rid_i != 4'd0) begin
              note_ahead_beat(rid_i, rlast_i);
            end
            rd_beat[rid_i]++;
            if (rlast_i != (rd_beat[rid_i] == rd_len[rid_i][0])) begin
              tb_fail($sformatf(
                      "R id %0d: RLAST %0d on beat %0d of %0d",
                      rid_i,
                      rlast_i,
                      rd_beat[rid_i],
                      rd_len[rid_i][0]
                      ));
            end
            if (rlast_i) begin
              rd_open[rid_i]--;
              rd_beat[rid_i] = 0;
              void'(rd_len[rid_i].pop_front());
              void'(rd_addr[rid_i].pop_front());
            end
          end
        end

        // read address, with the cycles it waited for ARREADY
        if (arvalid_i && arready_i) begin
          bit enc_beside;
          enc_beside = rd_open[ENC_ID[0]] != 0 && (arid_i == LLR_ID[0] || arid_i == HARQ_ID[0]);
          rd_open[arid_i]++;
          rd_len[arid_i].push_back(int'(arlen_i) + 1);
          rd_addr[arid_i].push_back(araddr_i);
          beats_asked += 64'(arlen_i) + 1;
          check_limits(arid_i, enc_beside);
          if (arid_i != 4'd0) begin
            note_read(arid_i, araddr_i, int'(arlen_i) + 1, ar_wait);
          end
          longest_wait = ar_wait > longest_wait ? ar_wait : longest_wait;
          ar_wait = 0;
        end else if (arvalid_i) begin
          ar_wait++;
        end

        // job records: W beats follow AW order, and the record completes at its B response
        if (awvalid_i && awready_i) begin
          aw_q.push_back('{id: awid_i, addr: awaddr_i, beats: int'(awlen_i) + 1});
        end
        if (wvalid_i && wready_i) begin
          w_word0.push_back(wdata_i[31:0]);
        end
        while (aw_q.size() != 0 && w_word0.size() >= aw_q[0].beats) begin
          aw_cmd_t cmd;
          cmd = aw_q.pop_front();
          if (cmd.id == 4'd0) begin
            record_q.push_back('{addr: cmd.addr, word0: w_word0[0]});
          end
          for (int unsigned beat = 0; beat < cmd.beats; beat++) begin
            void'(w_word0.pop_front());
          end
        end
        if (bvalid_i && bready_i && bid_i == 4'd0 && record_q.size() != 0) begin
          retire(record_q.pop_front());
        end
      end
    end
  end

  function automatic string ring_name(input int ring);
    return ring == 1 ? "high" : "normal";
  endfunction

  function automatic void report();
    int unsigned open;
    if (fetch_check) begin
      tb_info($sformatf(
              "high-ring fetches: %0d, at most %0d counted cycles after the request, %0d requested beside an older waiting normal-ring fetch; a normal-ring fetch waited at most %0d cycles",
              high_fetches,
              high_fetch_worst,
              high_fetches_beside,
              normal_fetch_worst
              ));
      if (high_fetches_beside < fetch_beside_needed) begin
        tb_fail($sformatf(
                "%0d high-ring fetches requested beside an older waiting normal-ring fetch, %0d needed",
                high_fetches_beside,
                fetch_beside_needed
                ));
      end
    end
    if (!enabled) begin
      if (ahead_needed != 0 || staged_needed != 0) begin
        tb_fail("reads ahead cannot be counted without +AR_MON");
      end
      return;
    end
    open = 0;
    for (int id = 0; id < IDS; id++) begin
      open += rd_open[id];
    end
    tb_info($sformatf(
            "read bursts outstanding at most: %0d in all, %0d data, %0d normal ring, %0d and %0d by the normal and high encoder, %0d by the normal decode beside a normal encode",
            peak_total,
            peak_data,
            peak_normal,
            peak_enc[0],
            peak_enc[1],
            peak_dec_beside_enc
            ));
    tb_info($sformatf(
            "AR waited at most %0d cycles; first reads that waited at least %0d cycles: normal decode %0d, normal encode %0d, high decode %0d, high encode %0d, of which %0d high-ring beside a normal-ring job of their engine",
            longest_wait,
            FIRST_WAIT,
            late_first[0][0],
            late_first[0][1],
            late_first[1][0],
            late_first[1][1],
            preempt_waits
            ));
    tb_info($sformatf(
            "aborted and checked: normal encode %0d (%0d reading after the abort, %0d with AR waiting at it), high encode %0d (%0d, %0d), normal decode %0d (%0d, %0d), high decode %0d (%0d, %0d), %0d reads after an abort",
            stopped_jobs[0][1],
            drained_jobs[0][1],
            queued_jobs[0][1],
            stopped_jobs[1][1],
            drained_jobs[1][1],
            queued_jobs[1][1],
            stopped_jobs[0][0],
            drained_jobs[0][0],
            queued_jobs[0][0],
            stopped_jobs[1][0],
            drained_jobs[1][0],
            queued_jobs[1][0],
            reads_after_stop
            ));
    tb_info($sformatf(
            "normal-ring reads ahead: %0d bursts (%0d beats) issued while the code block before still had beats to come, %0d of them while the block two before did, at least %0d beats staged at once; %0d of %0d bursts that name a code block answered in the cycle after their AR",
            ahead_bursts,
            ahead_beats,
            ahead_two,
            staged_peak,
            next_cycle,
            named_bursts
            ));
    if (ahead_bursts < ahead_needed) begin
      tb_fail($sformatf(
              "%0d normal-ring bursts issued while the code block before still had beats to come, %0d needed",
              ahead_bursts,
              ahead_needed
              ));
    end
    if (staged_peak < staged_needed) begin
      tb_fail($sformatf(
              "at most %0d beats staged for certain at once, %0d needed", staged_peak, staged_needed
              ));
    end
    if (open != 0 || beats_seen != beats_asked) begin
      tb_fail($sformatf(
              "%0d read bursts still open at the end, %0d of %0d beats returned",
              open,
              beats_seen,
              beats_asked
              ));
    end
    foreach (jobs[i]) begin
      if (!jobs[i].retired) begin
        tb_fail($sformatf(
                "%s ring job with tag %0d at slot %h never completed",
                ring_name(
                    jobs[i].ring
                ),
                jobs[i].tag,
                jobs[i].slot
                ));
      end
    end

    // the scenario of ar_backpressure must have reached what it was written for
    if (!reach_needed) begin
      return;
    end
    if (longest_wait < LONG_WAIT) begin
      tb_fail($sformatf("no AR waited %0d cycles for ARREADY", LONG_WAIT));
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      for (int kind = 0; kind < 2; kind++) begin
        if (late_first[ring][kind] == 0) begin
          tb_fail($sformatf(
                  "no %s ring %s had its first read wait %0d cycles",
                  ring_name(
                      ring
                  ),
                  kind != 0 ? "encode" : "decode",
                  FIRST_WAIT
                  ));
        end
      end
      if (queued_jobs[ring][1] == 0) begin
        tb_fail($sformatf(
                "no aborted %s ring encode had a read waiting on AR at its abort", ring_name(ring)
                ));
      end
    end
    if (preempt_waits == 0) begin
      tb_fail("no high-ring job had its first read wait beside a normal-ring job of its engine");
    end
  endfunction

endmodule
