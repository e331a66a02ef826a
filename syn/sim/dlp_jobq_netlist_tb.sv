module dlp_jobq_netlist_tb
  import dlp_pkg::*;
;

  localparam int unsigned RD_CLIENT_W = $clog2(RD_CLIENTS);
  localparam int unsigned WR_CLIENT_W = $clog2(WR_CLIENTS);
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SEGMENTS = 16;
  localparam int unsigned SEGMENT_CYCLES = 4000;
  localparam int unsigned DESC_MAX = 64;
  localparam int unsigned REPORT_MAX = 10;

  typedef struct packed {
    logic [1:0][AXI_ADDR_W-1:0] ring_base;
    logic [1:0][RING_IDX_W-1:0] ring_size;
    logic [1:0]                 ring_clear;
    logic [1:0]                 db_valid;
    logic [RING_IDX_W-1:0]      db_count;
    logic [1:0]                 abort_valid;
    logic [TAG_W-1:0]           abort_tag;
    logic [1:0][OFFSET_W-1:0]   oms_offset;
    logic [LATENCY_W-1:0]       mem_latency;
    logic [1:0]                 task_ready;
    logic [1:0]                 cb_done_valid;
    dlp_cb_done_t [1:0]         cb_done;
    logic [1:0]                 enc_job_ready;
    logic [1:0]                 enc_done_valid;
    dlp_enc_done_t [1:0]        enc_done;
    logic                       rd_cmd_ready;
    logic                       rd_beat_valid;
    dlp_rd_beat_t               rd_beat;
    logic                       wr_cmd_ready;
    logic                       wr_beat_ready;
    logic                       wr_resp_valid;
    logic                       wr_resp_err;
    logic [1:0][1:0]            wr_idle;
    logic                       rd_err_valid;
    logic [RD_CLIENT_W-1:0]     rd_err_client;
    logic [AXI_ADDR_W-1:0]      rd_err_addr;
    dlp_rd_tag_t                rd_err_tag;
    logic                       wr_err_valid;
    logic [WR_CLIENT_W-1:0]     wr_err_client;
    logic                       wr_err_seq;
    logic [AXI_ADDR_W-1:0]      wr_err_addr;
  } stimulus_t;

  typedef struct packed {
    logic [1:0][RING_IDX_W-1:0] fetch_idx;
    logic [1:0][RING_IDX_W-1:0] done_idx;
    logic [1:0]                 done_adv;
    logic [1:0]                 running;
    logic                       err_valid;
    dlp_err_entry_t             err;
    logic                       err_lost;
    logic [1:0]                 task_valid;
    dlp_cb_task_t [1:0]         task_info;
    logic [1:0]                 cb_done_ready;
    logic [1:0]                 enc_job_valid;
    dlp_enc_job_t [1:0]         enc_job;
    logic [1:0]                 enc_abort;
    logic [1:0]                 enc_done_ready;
    logic                       enc_lo_busy;
    logic                       rd_cmd_valid;
    dlp_rd_cmd_t                rd_cmd;
    logic                       desc_hi;
    logic                       rd_beat_ready;
    logic                       wr_cmd_valid;
    dlp_wr_cmd_t                wr_cmd;
    logic                       rec_hi;
    logic                       wr_beat_valid;
    dlp_wr_beat_t               wr_beat;
  } response_t;

  typedef struct {
    logic                  prio;
    logic                  seq;
    logic                  last_cb;
    logic [RING_IDX_W-1:0] slot;
    int unsigned           due;
  } pending_t;

  logic                         clk;
  logic                         rst_n;
  stimulus_t                    stim;
  response_t                    rtl_out;
  response_t                    netlist_out;
  logic        [          63:0] random_state;
  logic        [AXI_DATA_W-1:0] desc_pool    [DESC_MAX];
  int unsigned                  desc_count;
  int unsigned                  cycle;
  int unsigned                  mismatches;
  int unsigned                  fetches;
  int unsigned                  enc_jobs;
  int unsigned                  tasks;
  int unsigned                  records;
  int unsigned                  errors;
  pending_t                     enc_pending  [       $];
  pending_t                     task_pending [       $];
  int unsigned                  beats_due    [       $];
  int unsigned                  resps_due    [       $];

  dlp_jobq u_rtl (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .regs_jobq_ring_base_i   (stim.ring_base),
      .regs_jobq_ring_size_i   (stim.ring_size),
      .regs_jobq_ring_clear_i  (stim.ring_clear),
      .regs_jobq_db_valid_i    (stim.db_valid),
      .regs_jobq_db_count_i    (stim.db_count),
      .regs_jobq_abort_valid_i (stim.abort_valid),
      .regs_jobq_abort_tag_i   (stim.abort_tag),
      .regs_jobq_oms_offset_i  (stim.oms_offset),
      .regs_jobq_mem_latency_i (stim.mem_latency),
      .jobq_regs_fetch_idx_o   (rtl_out.fetch_idx),
      .jobq_regs_done_idx_o    (rtl_out.done_idx),
      .jobq_regs_done_adv_o    (rtl_out.done_adv),
      .jobq_regs_running_o     (rtl_out.running),
      .jobq_regs_err_valid_o   (rtl_out.err_valid),
      .jobq_regs_err_o         (rtl_out.err),
      .jobq_regs_err_lost_o    (rtl_out.err_lost),
      .jobq_rrec_task_valid_o  (rtl_out.task_valid),
      .jobq_rrec_task_ready_i  (stim.task_ready),
      .jobq_rrec_task_o        (rtl_out.task_info),
      .out_jobq_cb_done_valid_i(stim.cb_done_valid),
      .out_jobq_cb_done_ready_o(rtl_out.cb_done_ready),
      .out_jobq_cb_done_i      (stim.cb_done),
      .jobq_enc_job_valid_o    (rtl_out.enc_job_valid),
      .enc_jobq_job_ready_i    (stim.enc_job_ready),
      .jobq_enc_job_o          (rtl_out.enc_job),
      .jobq_enc_abort_o        (rtl_out.enc_abort),
      .enc_jobq_done_valid_i   (stim.enc_done_valid),
      .jobq_enc_done_ready_o   (rtl_out.enc_done_ready),
      .enc_jobq_done_i         (stim.enc_done),
      .jobq_axi_enc_lo_busy_o  (rtl_out.enc_lo_busy),
      .jobq_axi_rd_cmd_valid_o (rtl_out.rd_cmd_valid),
      .axi_jobq_rd_cmd_ready_i (stim.rd_cmd_ready),
      .jobq_axi_rd_cmd_o       (rtl_out.rd_cmd),
      .jobq_axi_desc_hi_o      (rtl_out.desc_hi),
      .axi_jobq_rd_beat_valid_i(stim.rd_beat_valid),
      .jobq_axi_rd_beat_ready_o(rtl_out.rd_beat_ready),
      .axi_jobq_rd_beat_i      (stim.rd_beat),
      .jobq_axi_wr_cmd_valid_o (rtl_out.wr_cmd_valid),
      .axi_jobq_wr_cmd_ready_i (stim.wr_cmd_ready),
      .jobq_axi_wr_cmd_o       (rtl_out.wr_cmd),
      .jobq_axi_rec_hi_o       (rtl_out.rec_hi),
      .jobq_axi_wr_beat_valid_o(rtl_out.wr_beat_valid),
      .axi_jobq_wr_beat_ready_i(stim.wr_beat_ready),
      .jobq_axi_wr_beat_o      (rtl_out.wr_beat),
      .axi_jobq_wr_resp_valid_i(stim.wr_resp_valid),
      .axi_jobq_wr_resp_err_i  (stim.wr_resp_err),
      .axi_jobq_wr_idle_i      (stim.wr_idle),
      .axi_jobq_rd_err_valid_i (stim.rd_err_valid),
      .axi_jobq_rd_err_client_i(stim.rd_err_client),
      .axi_jobq_rd_err_addr_i  (stim.rd_err_addr),
      .axi_jobq_rd_err_tag_i   (stim.rd_err_tag),
      .axi_jobq_wr_err_valid_i (stim.wr_err_valid),
      .axi_jobq_wr_err_client_i(stim.wr_err_client),
      .axi_jobq_wr_err_seq_i   (stim.wr_err_seq),
      .axi_jobq_wr_err_addr_i  (stim.wr_err_addr)
  );

  dlp_jobq_netlist u_netlist (
      .clk_i                   (clk),
      .rst_ni                  (rst_n),
      .regs_jobq_ring_base_i   (stim.ring_base),
      .regs_jobq_ring_size_i   (stim.ring_size),
      .regs_jobq_ring_clear_i  (stim.ring_clear),
      .regs_jobq_db_valid_i    (stim.db_valid),
      .regs_jobq_db_count_i    (stim.db_count),
      .regs_jobq_abort_valid_i (stim.abort_valid),
      .regs_jobq_abort_tag_i   (stim.abort_tag),
      .regs_jobq_oms_offset_i  (stim.oms_offset),
      .regs_jobq_mem_latency_i (stim.mem_latency),
      .jobq_regs_fetch_idx_o   (netlist_out.fetch_idx),
      .jobq_regs_done_idx_o    (netlist_out.done_idx),
      .jobq_regs_done_adv_o    (netlist_out.done_adv),
      .jobq_regs_running_o     (netlist_out.running),
      .jobq_regs_err_valid_o   (netlist_out.err_valid),
      .jobq_regs_err_o         (netlist_out.err),
      .jobq_regs_err_lost_o    (netlist_out.err_lost),
      .jobq_rrec_task_valid_o  (netlist_out.task_valid),
      .jobq_rrec_task_ready_i  (stim.task_ready),
      .jobq_rrec_task_o        (netlist_out.task_info),
      .out_jobq_cb_done_valid_i(stim.cb_done_valid),
      .out_jobq_cb_done_ready_o(netlist_out.cb_done_ready),
      .out_jobq_cb_done_i      (stim.cb_done),
      .jobq_enc_job_valid_o    (netlist_out.enc_job_valid),
      .enc_jobq_job_ready_i    (stim.enc_job_ready),
      .jobq_enc_job_o          (netlist_out.enc_job),
      .jobq_enc_abort_o        (netlist_out.enc_abort),
      .enc_jobq_done_valid_i   (stim.enc_done_valid),
      .jobq_enc_done_ready_o   (netlist_out.enc_done_ready),
      .enc_jobq_done_i         (stim.enc_done),
      .jobq_axi_enc_lo_busy_o  (netlist_out.enc_lo_busy),
      .jobq_axi_rd_cmd_valid_o (netlist_out.rd_cmd_valid),
      .axi_jobq_rd_cmd_ready_i (stim.rd_cmd_ready),
      .jobq_axi_rd_cmd_o       (netlist_out.rd_cmd),
      .jobq_axi_desc_hi_o      (netlist_out.desc_hi),
      .axi_jobq_rd_beat_valid_i(stim.rd_beat_valid),
      .jobq_axi_rd_beat_ready_o(netlist_out.rd_beat_ready),
      .axi_jobq_rd_beat_i      (stim.rd_beat),
      .jobq_axi_wr_cmd_valid_o (netlist_out.wr_cmd_valid),
      .axi_jobq_wr_cmd_ready_i (stim.wr_cmd_ready),
      .jobq_axi_wr_cmd_o       (netlist_out.wr_cmd),
      .jobq_axi_rec_hi_o       (netlist_out.rec_hi),
      .jobq_axi_wr_beat_valid_o(netlist_out.wr_beat_valid),
      .axi_jobq_wr_beat_ready_i(stim.wr_beat_ready),
      .jobq_axi_wr_beat_o      (netlist_out.wr_beat),
      .axi_jobq_wr_resp_valid_i(stim.wr_resp_valid),
      .axi_jobq_wr_resp_err_i  (stim.wr_resp_err),
      .axi_jobq_wr_idle_i      (stim.wr_idle),
      .axi_jobq_rd_err_valid_i (stim.rd_err_valid),
      .axi_jobq_rd_err_client_i(stim.rd_err_client),
      .axi_jobq_rd_err_addr_i  (stim.rd_err_addr),
      .axi_jobq_rd_err_tag_i   (stim.rd_err_tag),
      .axi_jobq_wr_err_valid_i (stim.wr_err_valid),
      .axi_jobq_wr_err_client_i(stim.wr_err_client),
      .axi_jobq_wr_err_seq_i   (stim.wr_err_seq),
      .axi_jobq_wr_err_addr_i  (stim.wr_err_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [63:0] draw();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return random_state;
  endfunction

  // true with a chance of one in 2**bits
  function automatic logic rare(input int unsigned bits);
    logic [63:0] value;
    value = draw();
    return (value & ((64'd1 << bits) - 64'd1)) == '0;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] draw_beat();
    logic [AXI_DATA_W-1:0] value;
    for (int unsigned word = 0; word < AXI_DATA_W / 64; word++) begin
      value[word*64+:64] = draw();
    end
    return value;
  endfunction

  task automatic load_descriptors();
    string path;
    int    file;
    int    status;
    desc_count = 0;
    if (!$value$plusargs("descriptors=%s", path)) begin
      $fatal(1, "dlp_jobq netlist: no +descriptors= file");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "dlp_jobq netlist: cannot open %s", path);
    end
    while (desc_count < DESC_MAX) begin
      status = $fscanf(file, "%h", desc_pool[desc_count]);
      if (status != 1) begin
        break;
      end
      desc_count++;
    end
    $fclose(file);
    if (desc_count == 0) begin
      $fatal(1, "dlp_jobq netlist: no descriptors in %s", path);
    end
  endtask

  // half of the segments use the rings of the top-level tests, the others random rings
  task automatic draw_config(input int unsigned segment);
    logic [63:0] value;
    value = draw();
    if (segment % 2 == 0) begin
      stim.ring_base   = {32'h8000_0000, 32'h8001_0000};
      stim.ring_size   = {RING_IDX_W'(64), RING_IDX_W'(64)};
      stim.mem_latency = 16'd200;
    end else begin
      stim.ring_base = {value[63:38], 6'd0, value[31:6], 6'd0};
      stim.ring_size = {
        RING_IDX_W'(value[36:32]) + RING_IDX_W'(1), RING_IDX_W'(value[4:0]) + RING_IDX_W'(1)
      };
      stim.mem_latency = LATENCY_W'(value[47:40]);
    end
    stim.oms_offset = {OFFSET_W'(2), OFFSET_W'(2)};
  endtask

  task automatic draw_inputs();
    logic [63:0] value;
    logic [AXI_DATA_W-1:0] noise;
    value = draw();
    stim.ring_clear = {rare(10), rare(10)};
    stim.db_valid = {rare(5), rare(5)};
    stim.db_count = RING_IDX_W'(value[2:0]) + RING_IDX_W'(1);
    stim.abort_valid = {rare(8), rare(8)};
    stim.abort_tag = TAG_W'(value[15:8]);
    stim.task_ready = {!rare(2), !rare(2)};
    stim.enc_job_ready = {!rare(2), !rare(2)};
    stim.rd_cmd_ready = !rare(2);
    stim.wr_cmd_ready = !rare(2);
    stim.wr_beat_ready = !rare(2);
    stim.wr_idle = {!rare(4), !rare(4), !rare(4), !rare(4)};
    stim.rd_err_valid = rare(11);
    stim.rd_err_client = RD_CLIENT_W'(value[18:16]);
    stim.rd_err_addr = value[63:32];
    stim.rd_err_tag = '{ring: value[19], slot: RING_IDX_W'(value[27:24]), cb_index: value[47:40]};
    stim.wr_err_valid = rare(11);
    stim.wr_err_client = WR_CLIENT_W'(value[22:20]);
    stim.wr_err_seq = value[23];
    stim.wr_err_addr = {value[31:24], value[55:32]};

    // descriptor beats answer the fetches, mostly with descriptors of the tests
    stim.rd_beat_valid = 1'b0;
    stim.rd_beat = '0;
    if (beats_due.size() != 0 && beats_due[0] <= cycle) begin
      void'(beats_due.pop_front());
      stim.rd_beat_valid = 1'b1;
      noise = draw_beat();
      if (!rare(2)) begin
        stim.rd_beat.data = desc_pool[int'(value[37:32])%desc_count];
        if (rare(2)) begin
          stim.rd_beat.data[value[43:40]*32+:32] = noise[31:0];
        end
      end else begin
        stim.rd_beat.data = noise;
      end
      stim.rd_beat.err  = rare(6);
      stim.rd_beat.last = 1'b1;
    end

    stim.wr_resp_valid = 1'b0;
    stim.wr_resp_err   = 1'b0;
    if (resps_due.size() != 0 && resps_due[0] <= cycle) begin
      void'(resps_due.pop_front());
      stim.wr_resp_valid = 1'b1;
      stim.wr_resp_err   = rare(6);
    end

    // code blocks and encodes end in the order they were handed out
    stim.cb_done_valid = '0;
    stim.cb_done = '0;
    if (task_pending.size() != 0 && task_pending[0].due <= cycle) begin
      pending_t done;
      done = task_pending.pop_front();
      stim.cb_done_valid[done.prio] = 1'b1;
      stim.cb_done[done.prio].prio = done.prio;
      stim.cb_done[done.prio].seq = done.seq;
      stim.cb_done[done.prio].last_cb = done.last_cb;
      stim.cb_done[done.prio].tb_crc_pass = !rare(3);
      stim.cb_done[done.prio].write_error = rare(5);
      stim.cb_done[done.prio].rec = $bits(dlp_cb_rec_t)'(draw());
    end
    stim.enc_done_valid = '0;
    stim.enc_done = '0;
    if (enc_pending.size() != 0 && enc_pending[0].due <= cycle) begin
      pending_t done;
      done = enc_pending.pop_front();
      stim.enc_done_valid[done.prio] = 1'b1;
      stim.enc_done[done.prio].prio = done.prio;
      stim.enc_done[done.prio].slot = done.slot;
      stim.enc_done[done.prio].read_error = rare(5);
      stim.enc_done[done.prio].write_error = rare(5);
    end
  endtask

  // the handshakes of the RTL outputs drive the responses that both copies receive
  always @(posedge clk) begin
    if (rst_n) begin
      follow_handshakes();
    end
  end

  task automatic follow_handshakes();
    logic [63:0] value;
    value = draw();
    if (rtl_out.rd_cmd_valid && stim.rd_cmd_ready) begin
      beats_due.push_back(cycle + 2 + int'(value[3:0]));
      fetches++;
    end
    if (rtl_out.wr_cmd_valid && stim.wr_cmd_ready) begin
      resps_due.push_back(cycle + 4 + int'(value[7:4]));
      records++;
    end
    for (int unsigned prio = 0; prio < 2; prio++) begin
      if (rtl_out.task_valid[prio] && stim.task_ready[prio]) begin
        task_pending.push_back('{prio: prio[0], seq: rtl_out.task_info[prio].seq,
                               last_cb: rtl_out.task_info[prio].last_cb,
                               slot: rtl_out.task_info[prio].slot,
                               due: cycle + 20 + int'(value[15:8])});
        tasks++;
      end
      if (rtl_out.enc_job_valid[prio] && stim.enc_job_ready[prio]) begin
        enc_pending.push_back('{prio: prio[0], seq: 1'b0, last_cb: 1'b1,
                              slot: rtl_out.enc_job[prio].slot,
                              due: cycle + 20 + int'(value[23:16])});
        enc_jobs++;
      end
    end
    if (rtl_out.err_valid) begin
      errors++;
    end
  endtask

  task automatic report(input string name, input logic [1023:0] expected, input logic [1023:0] got);
    if (expected != got) begin
      if (mismatches < REPORT_MAX) begin
        $display("dlp_jobq netlist: cycle %0d %s rtl %0h netlist %0h", cycle, name, expected, got);
      end
      mismatches++;
    end
  endtask

  // a payload is compared while its valid is high, because its flops are not reset
  task automatic compare();
    report("jobq_regs_fetch_idx_o", 1024'(rtl_out.fetch_idx), 1024'(netlist_out.fetch_idx));
    report("jobq_regs_done_idx_o", 1024'(rtl_out.done_idx), 1024'(netlist_out.done_idx));
    report("jobq_regs_done_adv_o", 1024'(rtl_out.done_adv), 1024'(netlist_out.done_adv));
    report("jobq_regs_running_o", 1024'(rtl_out.running), 1024'(netlist_out.running));
    report("jobq_regs_err_valid_o", 1024'(rtl_out.err_valid), 1024'(netlist_out.err_valid));
    report("jobq_regs_err_lost_o", 1024'(rtl_out.err_lost), 1024'(netlist_out.err_lost));
    report("jobq_rrec_task_valid_o", 1024'(rtl_out.task_valid), 1024'(netlist_out.task_valid));
    report("out_jobq_cb_done_ready_o", 1024'(rtl_out.cb_done_ready),
           1024'(netlist_out.cb_done_ready));
    report("jobq_enc_job_valid_o", 1024'(rtl_out.enc_job_valid), 1024'(netlist_out.enc_job_valid));
    report("jobq_enc_abort_o", 1024'(rtl_out.enc_abort), 1024'(netlist_out.enc_abort));
    report("jobq_enc_done_ready_o", 1024'(rtl_out.enc_done_ready),
           1024'(netlist_out.enc_done_ready));
    report("jobq_axi_enc_lo_busy_o", 1024'(rtl_out.enc_lo_busy), 1024'(netlist_out.enc_lo_busy));
    report("jobq_axi_rd_cmd_valid_o", 1024'(rtl_out.rd_cmd_valid), 1024'(netlist_out.rd_cmd_valid));
    report("jobq_axi_desc_hi_o", 1024'(rtl_out.desc_hi), 1024'(netlist_out.desc_hi));
    report("jobq_axi_rd_beat_ready_o", 1024'(rtl_out.rd_beat_ready),
           1024'(netlist_out.rd_beat_ready));
    report("jobq_axi_wr_cmd_valid_o", 1024'(rtl_out.wr_cmd_valid), 1024'(netlist_out.wr_cmd_valid));
    report("jobq_axi_rec_hi_o", 1024'(rtl_out.rec_hi), 1024'(netlist_out.rec_hi));
    report("jobq_axi_wr_beat_valid_o", 1024'(rtl_out.wr_beat_valid),
           1024'(netlist_out.wr_beat_valid));

    if (rtl_out.err_valid) begin
      report("jobq_regs_err_o", 1024'(rtl_out.err), 1024'(netlist_out.err));
    end
    for (int unsigned prio = 0; prio < 2; prio++) begin
      if (rtl_out.task_valid[prio]) begin
        report("jobq_rrec_task_o", 1024'(rtl_out.task_info[prio]),
               1024'(netlist_out.task_info[prio]));
      end
      if (rtl_out.enc_job_valid[prio]) begin
        report("jobq_enc_job_o", 1024'(rtl_out.enc_job[prio]), 1024'(netlist_out.enc_job[prio]));
      end
    end
    if (rtl_out.rd_cmd_valid) begin
      report("jobq_axi_rd_cmd_o", 1024'(rtl_out.rd_cmd), 1024'(netlist_out.rd_cmd));
    end
    if (rtl_out.wr_cmd_valid) begin
      report("jobq_axi_wr_cmd_o", 1024'(rtl_out.wr_cmd), 1024'(netlist_out.wr_cmd));
    end
    if (rtl_out.wr_beat_valid) begin
      report("jobq_axi_wr_beat_o", 1024'(rtl_out.wr_beat), 1024'(netlist_out.wr_beat));
    end
  endtask

  initial begin
    random_state = 64'h9e37_79b9_7f4a_7c15;
    load_descriptors();
    stim = '0;
    mismatches = 0;
    fetches = 0;
    enc_jobs = 0;
    tasks = 0;
    records = 0;
    errors = 0;
    cycle = 0;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      rst_n = 1'b0;
      beats_due.delete();
      resps_due.delete();
      task_pending.delete();
      enc_pending.delete();
      draw_config(segment);
      draw_inputs();
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n = 1'b1;
      repeat (SEGMENT_CYCLES) begin
        @(negedge clk);
        compare();
        cycle++;
        draw_inputs();
      end
    end
    $display("dlp_jobq netlist: %0d cycles, %0d descriptor fetches, %0d code-block tasks,", cycle,
             fetches, tasks);
    $display("dlp_jobq netlist: %0d encode jobs, %0d record writes, %0d error entries", enc_jobs,
             records, errors);
    if (mismatches != 0) begin
      $fatal(1, "dlp_jobq netlist: %0d output mismatches against the RTL", mismatches);
    end
    $display("dlp_jobq netlist: outputs equal to the RTL on every cycle");
    $finish;
  end

endmodule
