module dlp_jobq_disp
  import dlp_pkg::*;
#(
    parameter logic RING_HI = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [          1:0][OFFSET_W-1:0] regs_oms_offset_i,
    input logic [LATENCY_W-1:0]               regs_mem_latency_i,

    // next job in ring order, as it arrives or from the descriptor store a cycle later
    input  logic                       take_now_i,
    input  logic                       take_stored_i,
    input  dlp_desc_t                  desc_i,
    input  dlp_desc_t                  stored_desc_i,
    input  logic      [RING_IDX_W-1:0] take_slot_i,
    output logic                       idle_o,

    // state of the job in hand
    input logic                 job_checked_i,
    input logic                 job_desc_ok_i,
    input logic                 job_claimed_i,
    input logic                 job_axi_error_i,
    input logic                 fence_clear_i,
    input logic                 enc_room_i,
    input logic [JOB_IDX_W-1:0] job_idx_i,

    // job events
    output logic              setup_done_o,
    output logic              setup_budget_ok_o,
    output logic [ITER_W-1:0] setup_cap_o,
    output logic              dec_start_o,
    output logic              enc_start_o,
    output logic              task_fire_o,
    output logic              close_o,

    // code-block tasks
    output logic         task_valid_o,
    input  logic         task_ready_i,
    output dlp_cb_task_t task_o,

    // encode jobs
    output logic         enc_job_valid_o,
    input  logic         enc_job_ready_i,
    output dlp_enc_job_t enc_job_o
);

  localparam int unsigned HARQ_ALIGN = 64;
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned CB_REC_BYTES = 4;

  typedef enum logic [2:0] {
    DS_IDLE,
    DS_SETUP,
    DS_WAIT,
    DS_DISPATCH,
    DS_OFFER,
    DS_LOAD
  } disp_state_e;

  disp_state_e state_q;

  // descriptor store and setup
  dlp_desc_t desc_q;
  logic [RING_IDX_W-1:0] slot_q;
  logic setup_start_q;
  logic setup_done;
  logic searched_q;
  logic setup_budget_ok;
  logic [ITER_W-1:0] setup_cap;
  logic [NCB_W-1:0] setup_ncb;
  logic [NCB_W-1:0] setup_k0;
  logic [KP_W-1:0] setup_fillers;

  always_ff @(posedge clk_i) begin
    if (take_now_i) begin
      desc_q <= desc_i;
    end else if (state_q == DS_LOAD) begin
      desc_q <= stored_desc_i;
    end
    if (take_now_i || take_stored_i) begin
      slot_q <= take_slot_i;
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
      .budget_ok_o  (setup_budget_ok),
      .cap_o        (setup_cap),
      .ncb_o        (setup_ncb),
      .k0_o         (setup_k0),
      .fillers_o    (setup_fillers)
  );

  // start conditions
  logic op_encode;
  logic setup_go;
  logic setup_end;
  logic start_ok;
  logic wait_drop;
  logic dec_start;
  logic enc_start;

  assign op_encode = desc_q.opcode == OP_ENCODE;
  // the searches and the field check end independently, so the job waits for the later of the two
  assign setup_end = state_q == DS_SETUP && (setup_done || searched_q) && job_checked_i;
  assign setup_go  = job_desc_ok_i && setup_budget_ok && !job_claimed_i;
  assign start_ok  = (!desc_q.fence || fence_clear_i) && (!op_encode || enc_room_i);
  assign wait_drop = state_q == DS_WAIT && job_claimed_i;
  assign dec_start = state_q == DS_WAIT && !job_claimed_i && start_ok && !op_encode;
  assign enc_start = state_q == DS_WAIT && !job_claimed_i && start_ok && op_encode;

  // code-block tasks
  logic task_valid_q;
  dlp_cb_task_t task_q;
  logic [JOB_IDX_W-1:0] task_job_q;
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
  logic task_fire;
  logic task_stop;
  logic task_offer;
  logic task_close;
  logic [E_W-1:0] cb_e;
  logic [AXI_ADDR_W-1:0] ncb_stride;
  logic [AXI_ADDR_W-1:0] out_stride;
  logic [KP_W-1:0] cb_payload;

  assign task_fire = task_valid_q && task_ready_i;
  assign task_stop = job_claimed_i || job_axi_error_i;
  // load a task only while the front end can take it, so an abort still stops a waiting decode
  assign task_offer = state_q == DS_DISPATCH && !task_valid_q && !task_stop && task_ready_i;
  assign task_close = state_q == DS_DISPATCH
      && ((task_fire && task_q.last_cb) || (!task_valid_q && task_stop));
  assign cb_e = (cb_index_q < desc_q.e0_count) ? desc_q.e0 : desc_q.e1;
  assign ncb_stride = (AXI_ADDR_W'(ncb_q) + AXI_ADDR_W'(HARQ_ALIGN - 1))
      & ~AXI_ADDR_W'(HARQ_ALIGN - 1);
  assign cb_payload = (desc_q.c == CB_W'(1)) ? desc_q.kp : desc_q.kp - KP_W'(CB_CRC_BITS);
  assign out_stride = AXI_ADDR_W'(cb_payload >> 3);

  // encode offer
  logic enc_valid_q;
  dlp_enc_job_t enc_job_q;
  logic enc_fire;

  assign enc_fire = enc_valid_q && enc_job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DS_IDLE;
      setup_start_q <= 1'b0;
      searched_q <= 1'b0;
      task_valid_q <= 1'b0;
      task_job_q <= '0;
      cb_index_q <= '0;
      enc_valid_q <= 1'b0;
    end else begin
      setup_start_q <= take_now_i || state_q == DS_LOAD;
      if (setup_end) begin
        searched_q <= 1'b0;
      end else if (setup_done) begin
        searched_q <= 1'b1;
      end
      unique case (state_q)
        DS_IDLE: begin
          if (take_now_i) begin
            state_q <= DS_SETUP;
          end else if (take_stored_i) begin
            state_q <= DS_LOAD;
          end
        end
        DS_LOAD: state_q <= DS_SETUP;
        DS_SETUP: begin
          if (setup_end) begin
            state_q <= setup_go ? DS_WAIT : DS_IDLE;
            cb_index_q <= '0;
          end
        end
        DS_WAIT: begin
          if (wait_drop) begin
            state_q <= DS_IDLE;
          end else if (dec_start) begin
            state_q <= DS_DISPATCH;
            task_job_q <= job_idx_i;
          end else if (enc_start) begin
            state_q <= DS_OFFER;
            enc_valid_q <= 1'b1;
          end
        end
        DS_DISPATCH: begin
          if (task_offer) begin
            task_valid_q <= 1'b1;
          end else if (task_fire) begin
            task_valid_q <= 1'b0;
            cb_index_q   <= cb_index_q + 1'b1;
          end
          if (task_close) begin
            state_q <= DS_IDLE;
          end
        end
        DS_OFFER: begin
          if (enc_fire) begin
            enc_valid_q <= 1'b0;
            state_q <= DS_IDLE;
          end
        end
        default: state_q <= DS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (setup_end) begin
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
      task_q.job <= task_job_q;
      task_q.slot <= slot_q;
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

  always_ff @(posedge clk_i) begin
    if (enc_start) begin
      enc_job_q.prio <= RING_HI;
      enc_job_q.slot <= slot_q;
      enc_job_q.tag <= desc_q.tag;
      enc_job_q.bg <= desc_q.bg;
      enc_job_q.z <= desc_q.z;
      enc_job_q.ils <= z_to_ils(desc_q.z);
      enc_job_q.rv <= desc_q.rv;
      enc_job_q.qm <= desc_q.qm;
      enc_job_q.tbs <= desc_q.tbs;
      enc_job_q.c <= desc_q.c;
      enc_job_q.kp <= desc_q.kp;
      enc_job_q.fillers <= fillers_q;
      enc_job_q.ncb <= ncb_q;
      enc_job_q.k0 <= k0_q;
      enc_job_q.e0 <= desc_q.e0;
      enc_job_q.e0_count <= desc_q.e0_count;
      enc_job_q.e1 <= desc_q.e1;
      enc_job_q.src_addr <= desc_q.src_addr;
      enc_job_q.dst_addr <= desc_q.out_addr;
    end
  end

  assign task_valid_o = task_valid_q;
  assign task_o = task_q;
  assign enc_job_valid_o = enc_valid_q;
  assign enc_job_o = enc_job_q;

  assign idle_o = state_q == DS_IDLE;
  assign setup_done_o = setup_end;
  assign setup_budget_ok_o = setup_budget_ok;
  assign setup_cap_o = setup_cap;
  assign dec_start_o = dec_start;
  assign enc_start_o = enc_start;
  assign task_fire_o = task_fire;
  assign close_o = (setup_end && !setup_go) || wait_drop || task_close || enc_fire;

endmodule
