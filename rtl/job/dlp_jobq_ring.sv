module dlp_jobq_ring
  import dlp_pkg::*;
#(
    parameter logic RING_HI = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // ring registers
    input  logic [AXI_ADDR_W-1:0]               regs_ring_base_i,
    input  logic [RING_IDX_W-1:0]               regs_ring_size_i,
    input  logic                                regs_ring_clear_i,
    input  logic                                regs_db_valid_i,
    input  logic [RING_IDX_W-1:0]               regs_db_count_i,
    input  logic                                regs_abort_valid_i,
    input  logic [     TAG_W-1:0]               regs_abort_tag_i,
    input  logic [           1:0][OFFSET_W-1:0] regs_oms_offset_i,
    input  logic [ LATENCY_W-1:0]               regs_mem_latency_i,
    output logic [RING_IDX_W-1:0]               ring_fetch_idx_o,
    output logic [RING_IDX_W-1:0]               ring_done_idx_o,
    output logic                                ring_done_adv_o,
    output logic                                ring_running_o,

    // budget clock of the high ring
    input  logic hi_clock_run_i,
    output logic clock_run_o,

    // descriptor fetch
    output logic                       fetch_req_o,
    output logic      [AXI_ADDR_W-1:0] fetch_addr_o,
    input  logic                       fetch_grant_i,
    input  logic                       desc_valid_i,
    input  dlp_desc_t                  desc_i,
    input  logic                       desc_err_i,

    // code-block tasks
    output logic         task_valid_o,
    input  logic         task_ready_i,
    output dlp_cb_task_t task_o,

    // code-block completions
    input logic         cb_done_valid_i,
    input dlp_cb_done_t cb_done_i,

    // AXI outcome
    input  logic [      1:0] wr_idle_i,
    input  logic             rd_err_i,
    input  logic             wr_err_i,
    input  logic             wr_err_seq_i,
    output logic [TAG_W-1:0] rd_err_tag_o,
    output logic [TAG_W-1:0] wr_err_tag_o,

    // job record
    output logic                          rec_req_o,
    output dlp_job_rec_t                  rec_o,
    output logic         [AXI_ADDR_W-1:0] rec_addr_o,
    input  logic                          rec_grant_i,
    input  logic                          rec_resp_valid_i,
    input  logic                          rec_resp_err_i,

    // error log events
    output logic           log_fetch_valid_o,
    output dlp_err_entry_t log_fetch_o,
    output logic           log_desc_valid_o,
    output dlp_err_entry_t log_desc_o,
    output logic           log_abort_valid_o,
    output dlp_err_entry_t log_abort_o,
    output logic           log_rec_valid_o,
    output dlp_err_entry_t log_rec_o,
    output logic           log_late_valid_o,
    output dlp_err_entry_t log_late_o
);

  localparam int unsigned POS_W = 16;
  localparam int unsigned CB_CNT_W = CB_W + 1;
  localparam int unsigned SLOT_BYTES_W = 6;
  localparam int unsigned HARQ_ALIGN = 64;
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned CB_REC_BYTES = 4;

  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    logic valid;
    logic arrived;
    logic fetch_err;
    logic [RING_IDX_W-1:0] slot;
    logic [7:0] opcode;
    logic [TAG_W-1:0] tag;
    logic [BUDGET_W-1:0] budget;
    logic [CB_W-1:0] c;
    logic [ITER_W-1:0] cap;
    logic claimed;
    logic desc_error;
    logic budget_hit;
    logic axi_error;
    logic tb_crc_pass;
    logic [CB_CNT_W-1:0] issued;
    logic [CB_CNT_W-1:0] finished;
    logic dispatched;
    logic rec_issued;
    logic overrun;
  } job_t;

  typedef enum logic [1:0] {
    DS_IDLE,
    DS_SETUP,
    DS_DISPATCH
  } disp_state_e;

  // ring positions, counted without wrap
  pos_t prod_pos_q;
  pos_t fetch_pos_q;
  pos_t proc_pos_q;
  pos_t done_pos_q;
  logic [RING_IDX_W-1:0] fetch_idx_q;
  logic [RING_IDX_W-1:0] done_idx_q;
  logic fetch_busy_q;
  logic alloc_seq_q;
  logic proc_seq_q;
  logic disp_seq_q;
  logic done_seq_q;
  logic ring_pending;

  job_t [1:0] job_q;
  disp_state_e disp_state_q;

  assign ring_pending = prod_pos_q != done_pos_q;

  // fetch when every job in flight has issued its last code block
  logic jobs_dispatched;
  logic job_room;
  logic [RING_IDX_W-1:0] fetch_idx_next;
  logic [RING_IDX_W-1:0] done_idx_next;

  assign jobs_dispatched = (!job_q[0].valid || job_q[0].dispatched)
      && (!job_q[1].valid || job_q[1].dispatched);
  assign job_room = !job_q[alloc_seq_q].valid;
  assign fetch_req_o = prod_pos_q != fetch_pos_q && job_room && jobs_dispatched && !fetch_busy_q
      && regs_ring_size_i != '0;
  assign fetch_addr_o = regs_ring_base_i + (AXI_ADDR_W'(fetch_idx_q) << SLOT_BYTES_W);
  assign fetch_idx_next = (fetch_idx_q + 1'b1 == regs_ring_size_i) ? '0 : fetch_idx_q + 1'b1;
  assign done_idx_next = (done_idx_q + 1'b1 == regs_ring_size_i) ? '0 : done_idx_q + 1'b1;

  // descriptor store and setup
  dlp_desc_t desc_q;
  logic setup_start_q;
  logic setup_done;
  logic setup_desc_ok;
  logic setup_budget_ok;
  logic [ITER_W-1:0] setup_cap;
  logic [NCB_W-1:0] setup_ncb;
  logic [NCB_W-1:0] setup_k0;
  logic [KP_W-1:0] setup_fillers;
  logic desc_arrive;

  assign desc_arrive = desc_valid_i && !desc_err_i;

  always_ff @(posedge clk_i) begin
    if (desc_arrive) begin
      desc_q <= desc_i;
    end
  end

  dlp_jobq_setup #(
      .RING_HI(RING_HI)
  ) u_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (setup_start_q),
      .desc_i       (desc_q),
      .mem_latency_i(regs_mem_latency_i),
      .done_o       (setup_done),
      .desc_ok_o    (setup_desc_ok),
      .budget_ok_o  (setup_budget_ok),
      .cap_o        (setup_cap),
      .ncb_o        (setup_ncb),
      .k0_o         (setup_k0),
      .fillers_o    (setup_fillers)
  );

  // aborts
  logic [1:0] job_claimable;
  logic [1:0][TAG_W-1:0] job_tag;
  logic [1:0] abort_job_hit;
  logic arrive_claim;
  logic abort_drop;
  logic [TAG_W-1:0] abort_drop_tag;

  always_comb begin
    for (int unsigned seq = 0; seq < 2; seq++) begin
      job_claimable[seq] = job_q[seq].valid && job_q[seq].arrived && !job_q[seq].fetch_err
          && !job_q[seq].claimed && !job_q[seq].rec_issued;
      job_tag[seq] = job_q[seq].tag;
    end
  end

  dlp_jobq_abort #(
      .POS_W(POS_W)
  ) u_abort (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_abort_valid_i(regs_abort_valid_i),
      .regs_abort_tag_i  (regs_abort_tag_i),
      .prod_pos_i        (prod_pos_q),
      .proc_pos_i        (proc_pos_q),
      .desc_valid_i      (desc_valid_i),
      .desc_arrive_i     (desc_arrive),
      .desc_tag_i        (desc_i.tag),
      .job_claimable_i   (job_claimable),
      .job_tag_i         (job_tag),
      .done_seq_i        (done_seq_q),
      .job_hit_o         (abort_job_hit),
      .arrive_claim_o    (arrive_claim),
      .drop_valid_o      (abort_drop),
      .drop_tag_o        (abort_drop_tag)
  );

  // dispatch
  logic task_valid_q;
  dlp_cb_task_t task_q;
  logic [CB_W-1:0] cb_index_q;
  logic [AXI_ADDR_W-1:0] llr_addr_q;
  logic [AXI_ADDR_W-1:0] harq_in_addr_q;
  logic [AXI_ADDR_W-1:0] harq_out_addr_q;
  logic [AXI_ADDR_W-1:0] out_addr_q;
  logic [AXI_ADDR_W-1:0] status_addr_q;
  logic [OFFSET_W-1:0] offset_q;
  logic [ITER_W-1:0] cap_q;
  logic [NCB_W-1:0] ncb_q;
  logic [NCB_W-1:0] k0_q;
  logic [KP_W-1:0] fillers_q;
  logic last_task_seq_q;
  logic task_fire;
  logic task_stop;
  logic task_offer;
  logic setup_go;
  logic [E_W-1:0] cb_e;
  logic [AXI_ADDR_W-1:0] ncb_stride;
  logic [AXI_ADDR_W-1:0] out_stride;
  logic [KP_W-1:0] cb_payload;

  assign task_fire = task_valid_q && task_ready_i;
  assign task_stop = job_q[disp_seq_q].claimed || job_q[disp_seq_q].axi_error;
  assign task_offer = disp_state_q == DS_DISPATCH && !task_valid_q && !task_stop;
  assign setup_go = setup_done && setup_desc_ok && setup_budget_ok && !job_q[disp_seq_q].claimed;
  assign cb_e = (cb_index_q < desc_q.e0_count) ? desc_q.e0 : desc_q.e1;
  assign ncb_stride = (AXI_ADDR_W'(ncb_q) + AXI_ADDR_W'(HARQ_ALIGN - 1))
      & ~AXI_ADDR_W'(HARQ_ALIGN - 1);
  assign cb_payload = (desc_q.c == CB_W'(1)) ? desc_q.kp : desc_q.kp - KP_W'(CB_CRC_BITS);
  assign out_stride = AXI_ADDR_W'(cb_payload >> 3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_state_q <= DS_IDLE;
      setup_start_q <= 1'b0;
      task_valid_q <= 1'b0;
      cb_index_q <= '0;
      last_task_seq_q <= 1'b0;
    end else begin
      setup_start_q <= desc_arrive;
      unique case (disp_state_q)
        DS_IDLE: begin
          if (desc_arrive) begin
            disp_state_q <= DS_SETUP;
          end
        end
        DS_SETUP: begin
          if (setup_done) begin
            disp_state_q <= setup_go ? DS_DISPATCH : DS_IDLE;
            cb_index_q   <= '0;
          end
        end
        DS_DISPATCH: begin
          if (task_offer) begin
            task_valid_q <= 1'b1;
          end else if (task_fire) begin
            task_valid_q <= 1'b0;
            cb_index_q <= cb_index_q + 1'b1;
            last_task_seq_q <= disp_seq_q;
            if (task_q.last_cb) begin
              disp_state_q <= DS_IDLE;
            end
          end else if (!task_valid_q && task_stop) begin
            disp_state_q <= DS_IDLE;
          end
        end
        default: disp_state_q <= DS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_state_q == DS_SETUP && setup_done) begin
      llr_addr_q <= desc_q.src_addr;
      harq_in_addr_q <= desc_q.harq_in_addr;
      harq_out_addr_q <= desc_q.harq_out_addr;
      out_addr_q <= desc_q.out_addr;
      status_addr_q <= desc_q.status_addr;
      offset_q <= regs_oms_offset_i[desc_q.bg];
      cap_q <= setup_cap;
      ncb_q <= setup_ncb;
      k0_q <= setup_k0;
      fillers_q <= setup_fillers;
    end else if (task_fire) begin
      llr_addr_q <= llr_addr_q + AXI_ADDR_W'(task_q.e);
      harq_in_addr_q <= harq_in_addr_q + ncb_stride;
      harq_out_addr_q <= harq_out_addr_q + ncb_stride;
      out_addr_q <= out_addr_q + out_stride;
      status_addr_q <= status_addr_q + AXI_ADDR_W'(CB_REC_BYTES);
    end
  end

  always_ff @(posedge clk_i) begin
    if (task_offer) begin
      task_q.prio <= RING_HI;
      task_q.seq <= disp_seq_q;
      task_q.slot <= job_q[disp_seq_q].slot;
      task_q.cb_index <= cb_index_q;
      task_q.c <= desc_q.c;
      task_q.first_cb <= cb_index_q == '0;
      task_q.last_cb <= cb_index_q == desc_q.c - 1'b1;
      task_q.bg <= desc_q.bg;
      task_q.z <= desc_q.z;
      task_q.ils <= z_to_ils(desc_q.z);
      task_q.rv <= desc_q.rv;
      task_q.qm <= desc_q.qm;
      task_q.kp <= desc_q.kp;
      task_q.fillers <= fillers_q;
      task_q.ncb <= ncb_q;
      task_q.k0 <= k0_q;
      task_q.e <= cb_e;
      task_q.llr_addr <= llr_addr_q;
      task_q.harq_in_addr <= harq_in_addr_q;
      task_q.harq_out_addr <= harq_out_addr_q;
      task_q.out_addr <= out_addr_q;
      task_q.status_addr <= status_addr_q;
      task_q.harq_combine <= desc_q.harq_combine;
      task_q.harq_write <= desc_q.harq_write;
      task_q.max_it <= desc_q.max_it;
      task_q.cap <= cap_q;
      task_q.offset <= offset_q;
      task_q.read_error <= 1'b0;
      task_q.harq_suppressed <= 1'b0;
    end
  end

  assign task_valid_o = task_valid_q;
  assign task_o = task_q;

  // budget clock
  logic [BUDGET_W-1:0] clock_q;
  logic clock_run;
  logic complete;

  assign clock_run   = ring_pending && (RING_HI || !hi_clock_run_i);
  assign clock_run_o = ring_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
    end else if (complete) begin
      clock_q <= '0;
    end else if (clock_run) begin
      clock_q <= clock_q + 1'b1;
    end
  end

  // completion in ring order
  job_t done_job;
  logic done_ready;
  logic done_ready_q;
  logic budget_known;
  logic late;
  logic cb_done_unused;

  assign done_job = job_q[done_seq_q];
  assign budget_known = done_job.arrived && !done_job.fetch_err;
  assign done_ready = done_job.valid && done_job.arrived && done_job.dispatched
      && done_job.finished == done_job.issued && wr_idle_i[done_seq_q] && !done_job.rec_issued;
  assign rec_req_o = done_ready && done_ready_q;
  assign rec_addr_o = regs_ring_base_i + (AXI_ADDR_W'(done_job.slot) << SLOT_BYTES_W);
  assign cb_done_unused = cb_done_i.prio;
  assign complete = rec_resp_valid_i;
  assign late = budget_known && clock_q > done_job.budget && !done_job.overrun;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_ready_q <= 1'b0;
    end else begin
      done_ready_q <= done_ready;
    end
  end

  always_comb begin
    rec_o = '0;
    rec_o.opcode = done_job.opcode;
    rec_o.tag = done_job.tag;
    rec_o.axi_error = done_job.axi_error || done_job.fetch_err;
    rec_o.aborted = done_job.claimed;
    rec_o.desc_error = done_job.desc_error;
    rec_o.budget_hit = done_job.budget_hit;
    rec_o.tb_crc_pass = done_job.tb_crc_pass && !done_job.claimed && !done_job.axi_error
        && !done_job.desc_error && done_job.finished == CB_CNT_W'(done_job.c);
    rec_o.budget_overrun = budget_known && clock_q > done_job.budget;
    rec_o.done = 1'b1;
    rec_o.cycles = clock_q;
    rec_o.cap = done_job.cap;
  end

  // job table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else begin
      for (int unsigned seq = 0; seq < 2; seq++) begin
        if (fetch_grant_i && alloc_seq_q == seq[0]) begin
          job_q[seq] <= '0;
          job_q[seq].valid <= 1'b1;
          job_q[seq].slot <= fetch_idx_q;
        end else if (complete && done_seq_q == seq[0]) begin
          job_q[seq].valid <= 1'b0;
        end else begin
          if (desc_valid_i && proc_seq_q == seq[0]) begin
            job_q[seq].arrived <= 1'b1;
            if (desc_err_i) begin
              job_q[seq].fetch_err  <= 1'b1;
              job_q[seq].dispatched <= 1'b1;
            end else begin
              job_q[seq].opcode <= desc_i.opcode;
              job_q[seq].tag <= desc_i.tag;
              job_q[seq].budget <= desc_i.budget;
              job_q[seq].c <= desc_i.c;
              job_q[seq].claimed <= arrive_claim;
            end
          end
          if (abort_job_hit[seq]) begin
            job_q[seq].claimed <= 1'b1;
          end
          if (disp_state_q == DS_SETUP && setup_done && disp_seq_q == seq[0]) begin
            job_q[seq].cap <= setup_cap;
            job_q[seq].desc_error <= !setup_desc_ok;
            job_q[seq].budget_hit <= setup_desc_ok && !setup_budget_ok;
            job_q[seq].dispatched <= !setup_go;
          end
          if (disp_state_q == DS_DISPATCH && disp_seq_q == seq[0]) begin
            if (task_fire) begin
              job_q[seq].issued <= job_q[seq].issued + 1'b1;
              job_q[seq].dispatched <= task_q.last_cb;
            end else if (!task_valid_q && task_stop) begin
              job_q[seq].dispatched <= 1'b1;
            end
          end
          if (cb_done_valid_i && cb_done_i.seq == seq[0]) begin
            job_q[seq].finished <= job_q[seq].finished + 1'b1;
            if (cb_done_i.rec.budget_hit) begin
              job_q[seq].budget_hit <= 1'b1;
            end
            if (cb_done_i.last_cb) begin
              job_q[seq].tb_crc_pass <= cb_done_i.tb_crc_pass;
            end
          end
          if ((cb_done_valid_i && cb_done_i.seq == seq[0]
              && (cb_done_i.rec.read_error || cb_done_i.write_error))
              || (rd_err_i && last_task_seq_q == seq[0]) || (wr_err_i && wr_err_seq_i == seq[0])) begin
            job_q[seq].axi_error <= 1'b1;
          end
          if (rec_grant_i && done_seq_q == seq[0]) begin
            job_q[seq].rec_issued <= 1'b1;
            job_q[seq].overrun <= rec_o.budget_overrun;
          end
        end
      end
    end
  end

  assign rd_err_tag_o = job_q[last_task_seq_q].tag;
  assign wr_err_tag_o = job_q[wr_err_seq_i].tag;

  // indices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_pos_q   <= '0;
      fetch_pos_q  <= '0;
      proc_pos_q   <= '0;
      done_pos_q   <= '0;
      fetch_idx_q  <= '0;
      done_idx_q   <= '0;
      fetch_busy_q <= 1'b0;
      alloc_seq_q  <= 1'b0;
      proc_seq_q   <= 1'b0;
      done_seq_q   <= 1'b0;
      disp_seq_q   <= 1'b0;
    end else begin
      if (regs_db_valid_i) begin
        prod_pos_q <= prod_pos_q + pos_t'(regs_db_count_i);
      end
      if (fetch_grant_i) begin
        fetch_pos_q  <= fetch_pos_q + 1'b1;
        fetch_idx_q  <= fetch_idx_next;
        fetch_busy_q <= 1'b1;
        alloc_seq_q  <= !alloc_seq_q;
      end else if (regs_ring_clear_i) begin
        fetch_idx_q <= '0;
      end
      if (desc_arrive) begin
        disp_seq_q <= proc_seq_q;
      end
      if (desc_valid_i) begin
        fetch_busy_q <= 1'b0;
        proc_pos_q   <= proc_pos_q + 1'b1;
        proc_seq_q   <= !proc_seq_q;
      end
      if (complete) begin
        done_pos_q <= done_pos_q + 1'b1;
        done_idx_q <= done_idx_next;
        done_seq_q <= !done_seq_q;
      end else if (regs_ring_clear_i) begin
        done_idx_q <= '0;
      end
    end
  end

  assign ring_fetch_idx_o = fetch_idx_q;
  assign ring_done_idx_o  = done_idx_q;
  assign ring_done_adv_o  = complete;
  assign ring_running_o   = job_q[0].valid || job_q[1].valid;

  // error log events
  always_comb begin
    log_fetch_valid_o = desc_valid_i && desc_err_i;
    log_fetch_o = '0;
    log_fetch_o.code = ERR_AXI_READ;
    log_fetch_o.ring = RING_HI;
    log_fetch_o.channel = ERR_CHANNEL_READ;
    log_fetch_o.axi_id = AXI_ID_W'(RD_DESC);
    log_fetch_o.addr = regs_ring_base_i + (AXI_ADDR_W'(job_q[proc_seq_q].slot) << SLOT_BYTES_W);

    log_desc_valid_o = disp_state_q == DS_SETUP && setup_done && !setup_desc_ok;
    log_desc_o = '0;
    log_desc_o.code = ERR_DESCRIPTOR;
    log_desc_o.ring = RING_HI;
    log_desc_o.tag = desc_q.tag;
    log_desc_o.addr = regs_ring_base_i + (AXI_ADDR_W'(job_q[disp_seq_q].slot) << SLOT_BYTES_W);

    log_abort_valid_o = abort_drop;
    log_abort_o = '0;
    log_abort_o.code = ERR_ABORT_DROPPED;
    log_abort_o.ring = RING_HI;
    log_abort_o.tag = abort_drop_tag;

    log_rec_valid_o = rec_resp_valid_i && rec_resp_err_i;
    log_rec_o = '0;
    log_rec_o.code = ERR_RECORD_WRITE;
    log_rec_o.ring = RING_HI;
    log_rec_o.channel = ERR_CHANNEL_WRITE;
    log_rec_o.tag = done_job.tag;
    log_rec_o.axi_id = AXI_ID_W'(WR_REC);
    log_rec_o.addr = rec_addr_o;

    log_late_valid_o = rec_resp_valid_i && late;
    log_late_o = '0;
    log_late_o.code = ERR_LATE_COMPLETION;
    log_late_o.ring = RING_HI;
    log_late_o.tag = done_job.tag;
    log_late_o.addr = rec_addr_o;
  end

endmodule
