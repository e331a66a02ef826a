module dlp_tb_cover
  import dlp_pkg::*;
  import dlp_tb_pkg::*;
();

  localparam int unsigned RINGS = 2;
  localparam int unsigned IDS = 16;

  // AXI IDs of the interface specification, index 0 for the normal ring and 1 for the high ring
  localparam logic [3:0] ID_DESC = 4'd0;
  localparam logic [3:0] ID_REC = 4'd0;
  localparam logic [3:0] ID_LLR[RINGS] = '{4'd1, 4'd2};
  localparam logic [3:0] ID_HARQ_RD[RINGS] = '{4'd3, 4'd4};
  localparam logic [3:0] ID_HARQ_WR[RINGS] = '{4'd1, 4'd2};
  localparam logic [3:0] ID_OUT[RINGS] = '{4'd3, 4'd4};
  localparam logic [3:0] ID_ENC[RINGS] = '{4'd5, 4'd6};

  localparam logic [11:0] OFFSET_ERR_STATUS = 12'h048;
  localparam logic [11:0] OFFSET_ERR_HEAD0 = 12'h04C;
  localparam logic [11:0] OFFSET_RING_SIZE = 12'h004;
  localparam logic [11:0] OFFSET_PACK_CTRL = 12'h034;

  typedef enum int {
    AXI_AR_STALL,
    AXI_AW_STALL,
    AXI_W_STALL,
    AXI_R_INTERLEAVE,
    AXI_R_REORDER,
    AXI_RD_ERR_DESC,
    AXI_RD_ERR_LLR,
    AXI_WR_ERR_REC,
    AXI_WR_ERR_HARQ,
    AXI_WR_ERR_OUT,
    AXI_RD_ERR_ENC,
    AXI_WR_ERR_ENC
  } axi_event_e;

  typedef enum int {
    REG_SLVERR,
    REG_ERR_OVERFLOW,
    REG_IRQ_HI,
    REG_IRQ_LO,
    REG_IRQ_ERR,
    REG_DB_PENDING_LO,
    REG_DB_PENDING_HI,
    REG_RESET_BUSY,
    REG_RESET_IDLE
  } reg_event_e;

  typedef enum int {
    CORNER_RV3_WRAP,
    CORNER_FILLER_SPAN,
    CORNER_E_OVER_NCB,
    CORNER_HARQ_SATURATED,
    CORNER_PREEMPT_LAST_LAYER
  } corner_e;

  localparam int unsigned CORNERS = 5;
  localparam string CORNER_NAME[CORNERS] = '{
      "rv3_wrap",
      "filler_in_span",
      "e_over_ncb",
      "harq_saturated_fourth",
      "preempt_last_layer"
  };

  typedef enum int {
    CHECK_Z,
    CHECK_QM,
    CHECK_MAX_IT,
    CHECK_KP,
    CHECK_NCB,
    CHECK_E
  } check_e;

  typedef enum int {
    CLOSE_NONE,
    CLOSE_FULL,
    CLOSE_SHAPE,
    CLOSE_CAP,
    CLOSE_OFFSET,
    CLOSE_PACKING_OFF,
    CLOSE_IDLE_START,
    CLOSE_ALONE
  } close_e;

  localparam string CLOSE_NAME[CLOSE_IDLE_START+1] = '{
      "none",
      "full",
      "z_or_bg",
      "larger_cap",
      "offset",
      "packing_off",
      "idle_start"
  };

  typedef struct {
    logic [3:0] id;
    logic [31:0] addr;
    int unsigned beats;
    longint unsigned order;
  } burst_t;

  logic         clk;
  logic         rst_n;
  logic [  3:0] arid;
  logic [ 31:0] araddr;
  logic [  7:0] arlen;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
  logic [  3:0] awid;
  logic [ 31:0] awaddr;
  logic [  7:0] awlen;
  logic         awvalid;
  logic         awready;
  logic [511:0] wdata;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic [  2:0] irq;

  assign clk = tb_top.clk_i;
  assign rst_n = tb_top.rst_ni;
  assign arid = tb_top.arid;
  assign araddr = tb_top.araddr;
  assign arlen = tb_top.arlen;
  assign arvalid = tb_top.arvalid;
  assign arready = tb_top.arready;
  assign rid = tb_top.rid;
  assign rdata = tb_top.rdata;
  assign rresp = tb_top.rresp;
  assign rlast = tb_top.rlast;
  assign rvalid = tb_top.rvalid;
  assign rready = tb_top.rready;
  assign awid = tb_top.awid;
  assign awaddr = tb_top.awaddr;
  assign awlen = tb_top.awlen;
  assign awvalid = tb_top.awvalid;
  assign awready = tb_top.awready;
  assign wdata = tb_top.wdata;
  assign wvalid = tb_top.wvalid;
  assign wready = tb_top.wready;
  assign bid = tb_top.bid;
  assign bresp = tb_top.bresp;
  assign bvalid = tb_top.bvalid;
  assign bready = tb_top.bready;
  assign paddr = tb_top.paddr;
  assign psel = tb_top.psel;
  assign penable = tb_top.penable;
  assign pwrite = tb_top.pwrite;
  assign pwdata = tb_top.pwdata;
  assign pready = tb_top.pready;
  assign prdata = tb_top.prdata;
  assign pslverr = tb_top.pslverr;
  assign irq = {tb_top.irq_err, tb_top.irq_lo, tb_top.irq_hi};

  // unit interfaces of the top level
  logic         [1:0] task_valid;
  logic         [1:0] task_ready;
  dlp_cb_task_t [1:0] task_info;
  logic         [1:0] cb_done_valid;
  logic         [1:0] cb_done_ready;
  dlp_cb_done_t [1:0] cb_done;

  assign task_valid = tb_top.u_dut.jobq_rrec_task_valid;
  assign task_ready = tb_top.u_dut.rrec_jobq_task_ready;
  assign task_info = tb_top.u_dut.jobq_rrec_task;
  assign cb_done_valid = tb_top.u_dut.out_jobq_cb_done_valid;
  assign cb_done_ready = tb_top.u_dut.jobq_out_cb_done_ready;
  assign cb_done = tb_top.u_dut.out_jobq_cb_done;

  logic         [1:0] enc_job_valid;
  logic         [1:0] enc_job_ready;
  dlp_enc_job_t [1:0] enc_job;
  logic         [1:0] enc_done_valid;
  logic         [1:0] enc_done_ready;

  assign enc_job_valid = tb_top.u_dut.jobq_enc_job_valid;
  assign enc_job_ready = tb_top.u_dut.enc_jobq_job_ready;
  assign enc_job = tb_top.u_dut.jobq_enc_job;
  assign enc_done_valid = tb_top.u_dut.enc_jobq_done_valid;
  assign enc_done_ready = tb_top.u_dut.jobq_enc_done_ready;

  // decode contexts of the sequencer
  logic         [1:0] ctx_start;
  logic         [1:0] ctx_done;
  dlp_cb_task_t [1:0] ctx_task;
  logic               decide_valid;
  logic               decide_ctx;

  assign ctx_start = tb_top.u_dut.u_core.sched_llrmem_start;
  assign ctx_done = tb_top.u_dut.u_core.sched_llrmem_done;
  assign ctx_task = tb_top.u_dut.u_core.llrmem_sched_task;
  assign decide_valid = tb_top.u_dut.u_core.term_sched_decide_valid;
  assign decide_ctx = tb_top.u_dut.u_core.term_sched_decide_ctx;

  // APP writes of the sequencer
  logic              ctx_wr_en;
  logic [BANK_W-1:0] ctx_wr_bank;

  assign ctx_wr_en   = tb_top.u_dut.u_core.sched_llrmem_app_wr_en_s6;
  assign ctx_wr_bank = tb_top.u_dut.u_core.sched_llrmem_app_wr_bank_s6;

  // first read of every layer, as the termination unit sees it
  logic layer_read_valid;
  logic layer_read_first;
  logic layer_read_ctx;

  assign layer_read_valid = tb_top.u_dut.u_core.sched_term_rd_valid_s3;
  assign layer_read_first = tb_top.u_dut.u_core.sched_term_rd_first_s3;
  assign layer_read_ctx   = tb_top.u_dut.u_core.sched_term_rd_ctx_s3;

  // copy stage of the encoder, with the phase encoding of its formal harness (2 wait, 3 extension)
  logic [1:0]      copy_start;
  logic [1:0]      copy_busy;
  logic [1:0][1:0] copy_phase;
  logic [1:0]      copy_ready;

  assign copy_start = tb_top.u_dut.u_enc.u_rate.u_copy.start_valid_i;
  assign copy_busy  = tb_top.u_dut.u_enc.u_rate.u_copy.busy_o;
  assign copy_phase = tb_top.u_dut.u_enc.u_rate.u_copy.phase_q;
  assign copy_ready = tb_top.u_dut.u_enc.u_rate.u_copy.ctx_ready;

  covergroup cg_code with function sample (
      bit bg,
      int unsigned ils,
      int unsigned z,
      int unsigned qm,
      int unsigned rv,
      bit limited,
      int unsigned c,
      bit split,
      int unsigned crc,
      bit smallest_tb,
      bit largest_cb,
      int unsigned harq
  );
    cp_bg: coverpoint bg {bins bg1 = {0}; bins bg2 = {1};}
    cp_ils: coverpoint ils {bins set[] = {[0 : 7]};}
    cp_z_edge: coverpoint z {bins smallest = {2}; bins largest = {384};}
    cp_qm: coverpoint qm {
      bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};
    }
    cp_rv: coverpoint rv {bins rv[] = {[0 : 3]};}
    cp_ncb: coverpoint limited {bins full = {0}; bins limited = {1};}
    cp_c: coverpoint c {bins one = {1}; bins two = {2}; bins three_up = {[3 : 255]};}
    cp_split: coverpoint split {bins e_split = {1};}
    cp_crc: coverpoint crc {bins c1_crc16 = {0}; bins c1_crc24a = {1}; bins crc24b = {2};}
    cp_smallest_tb: coverpoint smallest_tb {bins a8 = {1};}
    cp_largest_cb: coverpoint largest_cb {bins kp8448 = {1};}
    cp_harq: coverpoint harq {bins fresh = {0}; bins write = {1}; bins combine_write = {3};}
    x_bg_ils: cross cp_bg, cp_ils;
    x_rv_ncb: cross cp_rv, cp_ncb;
  endgroup

  covergroup cg_rate with function sample (
      int unsigned repeat_class, bit combine, int unsigned filler_class
  );
    cp_repeat: coverpoint repeat_class {
      bins single = {0}; bins over_ncb = {1}; bins over_twice = {2};
    }
    cp_combine: coverpoint combine {bins fresh = {0}; bins combine = {1};}
    cp_filler: coverpoint filler_class {
      bins k0_in_span = {1}; bins span_from_below = {2}; bins span_after_wrap = {3};
    }
    x_repeat_combine: cross cp_repeat, cp_combine;
  endgroup

  covergroup cg_corner with function sample (bit bg, corner_e corner);
    cp_bg: coverpoint bg {bins bg1 = {0}; bins bg2 = {1};}
    cp_corner: coverpoint corner {
      bins rv3_wrap = {CORNER_RV3_WRAP};
      bins filler_in_span = {CORNER_FILLER_SPAN};
      bins e_over_ncb = {CORNER_E_OVER_NCB};
      bins harq_saturated_fourth = {CORNER_HARQ_SATURATED};
      bins preempt_last_layer = {CORNER_PREEMPT_LAST_LAYER};
    }
    x_bg_corner: cross cp_bg, cp_corner;
  endgroup

  covergroup cg_result with function sample (
      bit early_term, bit budget_hit, bit read_error, bit harq_suppressed, bit crc_pass, bit crc_na
  );
    cp_early_term: coverpoint early_term {bins stop = {1};}
    cp_budget_hit: coverpoint budget_hit {bins capped = {1};}
    cp_read_error: coverpoint {read_error, harq_suppressed} {bins suppressed = {2'b11};}
    cp_crc: coverpoint {crc_na, crc_pass} {bins cb_pass = {2'b01}; bins no_cb_crc = {2'b10};}
  endgroup

  covergroup cg_job with function sample (
      bit hi,
      bit tb_crc_pass,
      bit desc_error,
      int unsigned cap_class,
      bit repeat_cap,
      bit overrun,
      int unsigned abort_class,
      bit fetch_error
  );
    cp_ring: coverpoint {hi, tb_crc_pass} {bins lo_pass = {2'b01}; bins hi_pass = {2'b11};}
    cp_desc_error: coverpoint desc_error {bins rejected = {1};}
    cp_cap: coverpoint cap_class {
      bins not_covered = {1}; bins below_max_it = {2}; bins max_it = {3};
    }
    cp_repeat_cap: coverpoint repeat_cap {bins below_max_it = {1};}
    cp_overrun: coverpoint overrun {bins overrun = {1};}
    cp_abort: coverpoint abort_class {bins queued = {1}; bins running = {2};}
    cp_fetch_error: coverpoint fetch_error {bins fetch_error = {1};}
  endgroup

  covergroup cg_enc with function sample (
      bit bg,
      int unsigned ils,
      int unsigned qm,
      int unsigned rv,
      bit limited,
      int unsigned c,
      int unsigned crc,
      bit repeated,
      bit k0_in_span,
      bit src_unaligned,
      bit out_unaligned,
      bit fence,
      bit hi
  );
    cp_bg: coverpoint bg {bins bg1 = {0}; bins bg2 = {1};}
    cp_ils: coverpoint ils {bins set[] = {[0 : 7]};}
    cp_qm: coverpoint qm {
      bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};
    }
    cp_rv: coverpoint rv {bins rv[] = {[0 : 3]};}
    cp_ncb: coverpoint limited {bins full = {0}; bins limited = {1};}
    cp_c: coverpoint c {bins one = {1}; bins two = {2}; bins three_up = {[3 : 255]};}
    cp_crc: coverpoint crc {bins c1_crc16 = {0}; bins c1_crc24a = {1}; bins crc24b = {2};}
    cp_repeat: coverpoint repeated {bins over_ncb = {1};}
    cp_filler: coverpoint k0_in_span {bins k0_in_span = {1};}
    cp_src: coverpoint src_unaligned {bins unaligned = {1};}
    cp_out: coverpoint out_unaligned {bins unaligned = {1};}
    cp_fence: coverpoint fence {bins fence = {1};}
    cp_ring: coverpoint hi {bins lo = {0}; bins hi = {1};}
    x_bg_ils: cross cp_bg, cp_ils;
    x_rv_ncb: cross cp_rv, cp_ncb;
  endgroup

  covergroup cg_enc_rate with function sample (
      bit bg, int unsigned rv, bit limited, int unsigned qm
  );
    cp_bg: coverpoint bg {bins bg1 = {0}; bins bg2 = {1};}
    cp_rv: coverpoint rv {bins rv[] = {[0 : 3]};}
    cp_ncb: coverpoint limited {bins full = {0}; bins limited = {1};}
    cp_qm: coverpoint qm {
      bins qm1 = {1}; bins qm2 = {2}; bins qm4 = {4}; bins qm6 = {6}; bins qm8 = {8};
    }
    x_bg_rv_ncb_qm: cross cp_bg, cp_rv, cp_ncb, cp_qm;
  endgroup

  covergroup cg_enc_job with function sample (
      bit done_ok, bit not_covered, int unsigned abort_class, bit axi_error
  );
    cp_done: coverpoint done_ok {bins tb_crc_na = {1};}
    cp_budget: coverpoint not_covered {bins not_covered = {1};}
    cp_abort: coverpoint abort_class {bins queued = {1}; bins running = {2};}
    cp_axi_error: coverpoint axi_error {bins axi_error = {1};}
  endgroup

  covergroup cg_enc_flow with function sample (int unsigned event_id);
    cp_event: coverpoint event_id {
      bins hi_beside_lo_encode = {0};
      bins lo_decode_beside_encode = {1};
      bins hi_decode_beside_encode = {2};
      bins lo_copy_wait_held = {3};
      bins lo_copy_extension_held = {4};
    }
  endgroup

  covergroup cg_check with function sample (int unsigned check);
    cp_check: coverpoint check {
      bins z = {CHECK_Z};
      bins qm = {CHECK_QM};
      bins max_it = {CHECK_MAX_IT};
      bins kp = {CHECK_KP};
      bins ncb = {CHECK_NCB};
      bins e = {CHECK_E};
    }
  endgroup

  covergroup cg_preempt with function sample (int unsigned when);
    cp_when: coverpoint when {bins earlier_iteration = {0}; bins capped_iteration = {1};}
  endgroup

  covergroup cg_harq with function sample (bit saturated);
    cp_reread: coverpoint saturated {bins rewritten = {0}; bins saturated = {1};}
  endgroup

  covergroup cg_axi with function sample (axi_event_e event_id);
    cp_event: coverpoint event_id {
      bins ar_stall = {AXI_AR_STALL};
      bins aw_stall = {AXI_AW_STALL};
      bins w_stall = {AXI_W_STALL};
      bins r_interleave = {AXI_R_INTERLEAVE};
      bins r_reorder = {AXI_R_REORDER};
      bins rd_err_desc = {AXI_RD_ERR_DESC};
      bins rd_err_llr = {AXI_RD_ERR_LLR};
      bins wr_err_rec = {AXI_WR_ERR_REC};
      bins wr_err_harq = {AXI_WR_ERR_HARQ};
      bins wr_err_out = {AXI_WR_ERR_OUT};
      bins rd_err_enc = {AXI_RD_ERR_ENC};
      bins wr_err_enc = {AXI_WR_ERR_ENC};
    }
  endgroup

  covergroup cg_reg with function sample (reg_event_e event_id);
    cp_event: coverpoint event_id {
      bins slverr = {REG_SLVERR};
      bins err_overflow = {REG_ERR_OVERFLOW};
      bins irq_hi = {REG_IRQ_HI};
      bins irq_lo = {REG_IRQ_LO};
      bins irq_err = {REG_IRQ_ERR};
      bins db_pending_lo = {REG_DB_PENDING_LO};
      bins db_pending_hi = {REG_DB_PENDING_HI};
      bins reset_busy = {REG_RESET_BUSY};
      bins reset_idle = {REG_RESET_IDLE};
    }
  endgroup

  covergroup cg_errlog with function sample (int unsigned code);
    cp_code: coverpoint code {
      bins axi_read = {ERR_AXI_READ};
      bins axi_write = {ERR_AXI_WRITE};
      bins record_write = {ERR_RECORD_WRITE};
      bins ring_overflow = {ERR_RING_OVERFLOW};
      bins ring_busy = {ERR_RING_BUSY};
      bins apb_unmapped = {ERR_APB_UNMAPPED};
      bins abort_dropped = {ERR_ABORT_DROPPED};
      bins descriptor = {ERR_DESCRIPTOR};
      bins late_completion = {ERR_LATE_COMPLETION};
    }
  endgroup

  covergroup cg_pack_size with function sample (int unsigned members);
    cp_members: coverpoint members {bins members[] = {[1 : SEGMENTS_MAX]};}
  endgroup

  covergroup cg_pack_close with function sample (close_e reason);
    cp_reason: coverpoint reason {
      bins full = {CLOSE_FULL};
      bins z_or_bg = {CLOSE_SHAPE};
      bins larger_cap = {CLOSE_CAP};
      bins offset = {CLOSE_OFFSET};
      bins packing_off = {CLOSE_PACKING_OFF};
      bins idle_start = {CLOSE_IDLE_START};
    }
  endgroup

  covergroup cg_pack_preempt with function sample (bit member_last_layer);
    cp_when: coverpoint member_last_layer {bins pack = {0}; bins member_capped_last_layer = {1};}
  endgroup

  covergroup cg_pack_frozen with function sample (int unsigned frozen);
    cp_frozen: coverpoint frozen {bins frozen[] = {[0 : SEGMENTS_MAX - 1]};}
  endgroup

  cg_code                 cov_code = new();
  cg_rate                 cov_rate = new();
  cg_corner               cov_corner = new();
  cg_result               cov_result = new();
  cg_job                  cov_job = new();
  cg_check                cov_check = new();
  cg_enc                  cov_enc = new();
  cg_enc_rate             cov_enc_rate = new();
  cg_enc_job              cov_enc_job = new();
  cg_enc_flow             cov_enc_flow = new();
  cg_preempt              cov_preempt = new();
  cg_harq                 cov_harq = new();
  cg_axi                  cov_axi = new();
  cg_reg                  cov_reg = new();
  cg_errlog               cov_errlog = new();
  cg_pack_size            cov_pack_size = new();
  cg_pack_close           cov_pack_close = new();
  cg_pack_preempt         cov_pack_preempt = new();
  cg_pack_frozen          cov_pack_frozen = new();

  // transfers in flight and what they carried
  burst_t                 rd_q                     [                 IDS]          [$];
  burst_t                 wr_q                     [                   $];
  int unsigned            rd_beat                  [                 IDS];
  int unsigned            wr_beat;
  longint unsigned        rd_order;
  bit                     rd_waiting               [longint unsigned];
  logic            [ 3:0] r_last_id;
  bit                     r_open;
  dlp_desc_t              desc_at                  [logic                  [31:0]];
  bit                     fetch_failed             [logic                  [31:0]];
  int unsigned            harq_written             [logic                  [31:0]];
  bit                     harq_bg                  [logic                  [31:0]];
  bit                     started                  [logic                  [31:0]];
  int unsigned            enc_open                 [               RINGS];

  // ring registers as written over APB
  logic            [31:0] ring_base                [               RINGS];
  int unsigned            ring_size                [               RINGS];
  int unsigned            pending                  [               RINGS];
  bit                     released;
  logic            [ 2:0] irq_q;

  // normal-ring decode context
  bit                     lo_active;
  int unsigned            lo_iterations;
  int unsigned            lo_cap;
  int unsigned            lo_layers;
  int unsigned            lo_rows;
  bit                     lo_bg;

  // forming normal-ring pack as the join rule builds it from the load port
  logic            [ 1:0] load_valid;
  logic            [ 1:0] load_ready;
  dlp_cb_task_t    [ 1:0] load_task;
  bit                     pack_enable;
  bit                     offer_open;
  bit                     forming;
  bit                     forming_enable;
  int unsigned            forming_count;
  dlp_cb_task_t           forming_task;
  bit                     lo_held;
  int unsigned            lo_members;
  int unsigned            lo_caps                  [        SEGMENTS_MAX];
  bit                     lo_first_write;
  int unsigned            packs_seen               [    SEGMENTS_MAX + 1];
  int unsigned            packs_formed             [    SEGMENTS_MAX + 1];
  int unsigned            close_hits               [CLOSE_IDLE_START + 1];
  int unsigned            frozen_hits              [    SEGMENTS_MAX + 1];
  int unsigned            pack_preempt_hits        [                   2];

  // hits of the corner cases and of the held copy, printed at the end
  int unsigned            corner_hits              [             CORNERS]          [2];
  int unsigned            copy_held                [                   2];
  bit                     trace;

  initial begin
    rd_order = 0;
    released = 1'b0;
    irq_q = '0;
    lo_active = 1'b0;
    trace = $test$plusargs("TRACE_COVER");
    pack_enable = PACK_ENABLE_RESET;
    offer_open = 1'b0;
    forming = 1'b0;
    lo_held = 1'b0;
    lo_members = 0;
    lo_first_write = 1'b0;
    for (int size = 0; size <= SEGMENTS_MAX; size++) begin
      packs_seen[size]   = 0;
      packs_formed[size] = 0;
    end
    close_hits = '{default: 0};
    frozen_hits = '{default: 0};
    pack_preempt_hits = '{0, 0};
    copy_held = '{0, 0};
    for (int corner = 0; corner < CORNERS; corner++) begin
      corner_hits[corner] = '{0, 0};
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_base[ring] = '0;
      ring_size[ring] = 0;
      pending[ring]   = 0;
      enc_open[ring]  = 0;
    end
  end

  function automatic int ring_of(input logic [31:0] slot);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (slot >= ring_base[ring] && slot < ring_base[ring] + 32'(ring_size[ring] * BEAT_BYTES)) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic void sample_corner(input bit bg, input corner_e corner);
    cov_corner.sample(bg, corner);
    corner_hits[corner][bg]++;
    if (trace) begin
      $display("TB_INFO cover %0t %s bg%0d", $time, CORNER_NAME[corner], int'(bg) + 1);
    end
  endfunction

  // code-block quantities of the specification
  function automatic int unsigned info_bits(input dlp_desc_t desc);
    return desc.bg ? 10 * int'(desc.z) : 22 * int'(desc.z);
  endfunction

  function automatic int unsigned full_bits(input dlp_desc_t desc);
    return desc.bg ? 50 * int'(desc.z) : 66 * int'(desc.z);
  endfunction

  function automatic int unsigned buffer_bits(input dlp_desc_t desc);
    return desc.ncb == '0 ? full_bits(desc) : int'(desc.ncb);
  endfunction

  function automatic int unsigned start_position(input dlp_desc_t desc);
    int unsigned factor;
    case (desc.rv)
      2'd1: factor = desc.bg ? 13 : 17;
      2'd2: factor = desc.bg ? 25 : 33;
      2'd3: factor = desc.bg ? 43 : 56;
      default: factor = 0;
    endcase
    return int'((longint'(factor) * buffer_bits(desc)) / longint'(full_bits(desc))) * int'(desc.z);
  endfunction

  function automatic int unsigned block_e(input dlp_desc_t desc, input int unsigned block);
    return block < int'(desc.e0_count) ? int'(desc.e0) : int'(desc.e1);
  endfunction

  function automatic bit repeats(input dlp_desc_t desc);
    int unsigned plain;
    plain = buffer_bits(desc) - (info_bits(desc) - int'(desc.kp));
    for (int unsigned block = 0; block < int'(desc.c); block++) begin
      if (block_e(desc, block) > plain) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // lifting sizes a 2^j and the set index of a
  function automatic int unsigned odd_part(input int unsigned z);
    int unsigned base;
    base = z;
    while (base > 2 && base % 2 == 0) begin
      base = base / 2;
    end
    return base;
  endfunction

  function automatic bit lifting_size(input int unsigned z);
    return z >= 2 && z <= 384 && odd_part(z) inside {2, 3, 5, 7, 9, 11, 13, 15};
  endfunction

  function automatic int unsigned set_index(input int unsigned z);
    case (odd_part(
        z
    ))
      2: return 0;
      3: return 1;
      5: return 2;
      7: return 3;
      9: return 4;
      11: return 5;
      13: return 6;
      default: return 7;
    endcase
  endfunction

  // the checks of the specification that a rejected decode fails
  function automatic void sample_checks(input dlp_desc_t desc);
    int unsigned k;
    int unsigned tb_crc;
    k = info_bits(desc);
    if (!lifting_size(int'(desc.z))) begin
      cov_check.sample(CHECK_Z);
      return;
    end
    if (!(desc.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8})) begin
      cov_check.sample(CHECK_QM);
    end
    if (desc.max_it == '0) begin
      cov_check.sample(CHECK_MAX_IT);
    end
    tb_crc = desc.tbs <= 3824 ? 16 : 24;
    if ((desc.c == 8'd1 && int'(desc.kp) != int'(desc.tbs) + tb_crc) ||
        (desc.c > 8'd1 && int'(desc.c) * (int'(desc.kp) - 24) != int'(desc.tbs) + 24) ||
        int'(desc.kp) <= 2 * int'(desc.z) || int'(desc.kp) > k) begin
      cov_check.sample(CHECK_KP);
    end
    if (desc.ncb != '0 && (int'(desc.ncb) < k - 2 * int'(desc.z) || int'(desc.ncb) > full_bits(
            desc
        ))) begin
      cov_check.sample(CHECK_NCB);
    end
    if (desc.qm != '0 && ((desc.e0_count != '0 && int'(desc.e0) % int'(desc.qm) != 0) ||
                          (desc.e0_count < desc.c && int'(desc.e1) % int'(desc.qm) != 0))) begin
      cov_check.sample(CHECK_E);
    end
  endfunction

  // positions a span from k0 takes before it wraps at Ncb, fillers skipped
  function automatic int unsigned before_wrap(input dlp_desc_t desc, input int unsigned k0);
    int unsigned ncb;
    int unsigned first;
    int unsigned last;
    int unsigned low;
    int unsigned high;
    ncb   = buffer_bits(desc);
    first = int'(desc.kp) - 2 * int'(desc.z);
    last  = info_bits(desc) - 2 * int'(desc.z);
    low   = k0 > first ? k0 : first;
    high  = ncb < last ? ncb : last;
    return ncb - k0 - (high > low ? high - low : 0);
  endfunction

  // parameters of a decode that ran, per job and per code block
  function automatic void sample_code(input dlp_desc_t desc);
    int unsigned k0;
    int unsigned ncb;
    int unsigned fillers;
    int unsigned plain;
    int unsigned first;
    int unsigned last;
    int unsigned e;
    int unsigned crc;
    int unsigned repeat_class;
    int unsigned filler_class;
    k0 = start_position(desc);
    ncb = buffer_bits(desc);
    fillers = info_bits(desc) - int'(desc.kp);
    plain = ncb - fillers;
    first = int'(desc.kp) - 2 * int'(desc.z);
    last = info_bits(desc) - 2 * int'(desc.z);
    crc = desc.c != 8'd1 ? 2 : desc.tbs <= 3824 ? 0 : 1;
    cov_code.sample(desc.bg, set_index(int'(desc.z)), int'(desc.z), int'(desc.qm), int'(desc.rv),
                    desc.ncb != '0, int'(desc.c), desc.e0_count != '0 && desc.e0_count < desc.c,
                    crc, desc.tbs == 21'd8, desc.c == 8'd1 && desc.kp == 14'd8448, int'({
                    desc.harq_combine, desc.harq_write}));
    for (int unsigned block = 0; block < int'(desc.c); block++) begin
      e = block_e(desc, block);
      repeat_class = e > 2 * plain ? 2 : e > plain ? 1 : 0;
      filler_class = 0;
      if (fillers != 0) begin
        if (k0 >= first && k0 < last) begin
          filler_class = 1;
        end else if (k0 < first && e > first - k0) begin
          filler_class = 2;
        end else if (k0 >= last && e > ncb - k0 + first) begin
          filler_class = 3;
        end
      end
      cov_rate.sample(repeat_class, desc.harq_combine, filler_class);
      if (desc.rv == 2'd3 && desc.ncb != '0 && e > before_wrap(desc, k0)) begin
        sample_corner(desc.bg, CORNER_RV3_WRAP);
      end
      if (filler_class != 0) begin
        sample_corner(desc.bg, CORNER_FILLER_SPAN);
      end
      if (e > ncb) begin
        sample_corner(desc.bg, CORNER_E_OVER_NCB);
      end
    end
  endfunction

  // parameters of an encode that ran, and the outcome of every encode
  function automatic void sample_encode(input dlp_desc_t desc, input dlp_job_rec_t rec,
                                        input bit ran, input int ring);
    int unsigned k0;
    int unsigned first;
    int unsigned last;
    int unsigned crc;
    cov_enc_job.sample(
        rec.tb_crc_na && !rec.desc_error && !rec.aborted && !rec.axi_error && !rec.budget_hit,
        rec.budget_hit && !rec.desc_error, rec.aborted ? (ran ? 2 : 1) : 0, rec.axi_error);
    if (!ran || rec.desc_error) begin
      return;
    end
    k0 = start_position(desc);
    first = int'(desc.kp) - 2 * int'(desc.z);
    last = info_bits(desc) - 2 * int'(desc.z);
    crc = desc.c != 8'd1 ? 2 : desc.tbs <= 3824 ? 0 : 1;
    cov_enc.sample(desc.bg, set_index(int'(desc.z)), int'(desc.qm), int'(desc.rv), desc.ncb != '0,
                   int'(desc.c), crc, repeats(desc), first != last && k0 >= first && k0 < last,
                   desc.src_addr[5:0] != '0, desc.out_addr[5:0] != '0, desc.fence, ring == 1);
    cov_enc_rate.sample(desc.bg, int'(desc.rv), desc.ncb != '0, int'(desc.qm));
  endfunction

  function automatic int unsigned task_ncb(input dlp_cb_task_t cb_task);
    if (cb_task.ncb != '0) begin
      return int'(cb_task.ncb);
    end
    return cb_task.bg ? 50 * int'(cb_task.z) : 66 * int'(cb_task.z);
  endfunction

  function automatic void sample_record(input logic [31:0] slot, input dlp_job_rec_t rec);
    dlp_desc_t   desc;
    bit          known;
    bit          ran;
    int          ring;
    int unsigned cap_class;
    int unsigned abort_class;
    known = desc_at.exists(slot);
    desc  = known ? desc_at[slot] : '0;
    ran   = started.exists(slot);
    ring  = ring_of(slot);
    if (ring >= 0 && pending[ring] != 0) begin
      pending[ring]--;
    end
    cap_class = 0;
    if (known && desc.opcode == OP_DECODE && !rec.desc_error && !rec.aborted && !rec.axi_error) begin
      cap_class = rec.cap == '0 ? (rec.budget_hit ? 1 : 0) : rec.cap < desc.max_it ? 2 : 3;
    end
    abort_class = rec.aborted ? (ran ? 2 : 1) : 0;
    if (known && desc.opcode == OP_ENCODE) begin
      cap_class = 0;
    end
    cov_job.sample(ring == 1, rec.tb_crc_pass, rec.desc_error, cap_class, cap_class == 2 && repeats(
                   desc), rec.budget_overrun, abort_class, rec.axi_error && fetch_failed.exists(slot
                   ));
    started.delete(slot);
    if (known && desc.opcode == OP_ENCODE) begin
      sample_encode(desc, rec, ran, ring);
    end
    if (!known || desc.opcode != OP_DECODE) begin
      return;
    end
    if (rec.desc_error) begin
      sample_checks(desc);
    end else if (ran) begin
      sample_code(desc);
    end
  endfunction

  // reads: descriptors, HARQ buffers read back, order and errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        rd_q[id].delete();
        rd_beat[id] = 0;
      end
      rd_waiting.delete();
      r_open = 1'b0;
    end else begin
      if (arvalid && !arready) begin
        cov_axi.sample(AXI_AR_STALL);
      end
      if (arvalid && arready) begin
        rd_q[arid].push_back('{id: arid, addr: araddr, beats: int'(arlen) + 1, order: rd_order
                             });
        rd_waiting[rd_order] = 1'b1;
        rd_order++;
      end
      if (rvalid && rready && rd_q[rid].size() != 0) begin
        burst_t        burst;
        logic   [31:0] addr;
        bit            saturated;
        burst = rd_q[rid][0];
        addr  = burst.addr + 32'(rd_beat[rid] * BEAT_BYTES);
        if (r_open && rid != r_last_id) begin
          cov_axi.sample(AXI_R_INTERLEAVE);
        end
        // an older burst of another ID still waiting for its first beat
        if (rd_beat[rid] == 0) begin
          foreach (rd_waiting[order]) begin
            if (order < burst.order) begin
              cov_axi.sample(AXI_R_REORDER);
            end
            break;
          end
          rd_waiting.delete(burst.order);
        end
        if (rresp != AXI_RESP_OKAY) begin
          if (rid == ID_DESC) begin
            cov_axi.sample(AXI_RD_ERR_DESC);
            desc_at.delete(addr);
            fetch_failed[addr] = 1'b1;
          end else if (rid == ID_LLR[0] || rid == ID_LLR[1]) begin
            cov_axi.sample(AXI_RD_ERR_LLR);
          end else if (rid == ID_ENC[0] || rid == ID_ENC[1]) begin
            cov_axi.sample(AXI_RD_ERR_ENC);
          end
        end else if (rid == ID_DESC) begin
          desc_at[addr] = dlp_desc_t'(rdata);
          fetch_failed.delete(addr);
        end else if ((rid == ID_HARQ_RD[0] || rid == ID_HARQ_RD[1]) && harq_written.exists(
                addr
            )) begin
          saturated = 1'b0;
          for (int b = 0; b < BEAT_BYTES; b++) begin
            saturated |= rdata[8*b+:8] == 8'h81 || rdata[8*b+:8] == 8'h80;
          end
          cov_harq.sample(saturated);
        end
        r_last_id = rid;
        r_open = !rlast;
        rd_beat[rid]++;
        if (rlast) begin
          void'(rd_q[rid].pop_front());
          rd_beat[rid] = 0;
        end
      end
    end
  end

  // writes: job records, HARQ write-back and error responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q.delete();
      wr_beat = 0;
    end else begin
      if (awvalid && !awready) begin
        cov_axi.sample(AXI_AW_STALL);
      end
      if (wvalid && !wready) begin
        cov_axi.sample(AXI_W_STALL);
      end
      if (awvalid && awready) begin
        wr_q.push_back('{id: awid, addr: awaddr, beats: int'(awlen) + 1, order: 0});
      end
      if (wvalid && wready && wr_q.size() != 0) begin
        logic [31:0] addr;
        addr = wr_q[0].addr + 32'(wr_beat * BEAT_BYTES);
        if (wr_q[0].id == ID_REC) begin
          sample_record(addr, dlp_job_rec_t'(wdata));
        end else if (wr_q[0].id == ID_HARQ_WR[0] || wr_q[0].id == ID_HARQ_WR[1]) begin
          if (harq_written.exists(addr) && harq_written[addr] >= 3 && harq_bg.exists(addr)) begin
            bit saturated;
            saturated = 1'b0;
            for (int b = 0; b < BEAT_BYTES; b++) begin
              saturated |= wdata[8*b+:8] inside {8'h7F, 8'h80, 8'h81};
            end
            if (saturated) begin
              sample_corner(harq_bg[addr], CORNER_HARQ_SATURATED);
            end
          end
          harq_written[addr] = harq_written.exists(addr) ? harq_written[addr] + 1 : 1;
        end
        wr_beat++;
        if (wr_beat == wr_q[0].beats) begin
          void'(wr_q.pop_front());
          wr_beat = 0;
        end
      end
      if (bvalid && bready && bresp != AXI_RESP_OKAY) begin
        if (bid == ID_REC) begin
          cov_axi.sample(AXI_WR_ERR_REC);
        end else if (bid == ID_HARQ_WR[0] || bid == ID_HARQ_WR[1]) begin
          cov_axi.sample(AXI_WR_ERR_HARQ);
        end else if (bid == ID_OUT[0] || bid == ID_OUT[1]) begin
          cov_axi.sample(AXI_WR_ERR_OUT);
        end else if (bid == ID_ENC[0] || bid == ID_ENC[1]) begin
          cov_axi.sample(AXI_WR_ERR_ENC);
        end
      end
    end
  end

  // code blocks handed to the front end and encodes handed to the encoder, and their results
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        enc_open[ring] = 0;
      end
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (task_valid[ring] && task_ready[ring]) begin
          started[ring_base[ring]+32'(int'(task_info[ring].slot)*BEAT_BYTES)] = 1'b1;
          if (task_info[ring].harq_write) begin
            for (int unsigned beat = 0; beat * BEAT_BYTES < task_ncb(task_info[ring]); beat++) begin
              harq_bg[task_info[ring].harq_out_addr+32'(beat*BEAT_BYTES)] = task_info[ring].bg;
            end
          end
          if (enc_open[ring] != 0) begin
            cov_enc_flow.sample(ring == 1 ? 2 : 1);
          end
        end
        if (enc_job_valid[ring] && enc_job_ready[ring]) begin
          started[ring_base[ring]+32'(int'(enc_job[ring].slot)*BEAT_BYTES)] = 1'b1;
          if (ring == 1 && enc_open[0] != 0) begin
            cov_enc_flow.sample(0);
          end
          enc_open[ring]++;
        end
        if (enc_done_valid[ring] && enc_done_ready[ring] && enc_open[ring] != 0) begin
          enc_open[ring]--;
        end
        if (cb_done_valid[ring] && cb_done_ready[ring]) begin
          cov_result.sample(cb_done[ring].rec.early_term, cb_done[ring].rec.budget_hit,
                            cb_done[ring].rec.read_error, cb_done[ring].rec.harq_suppressed,
                            cb_done[ring].rec.crc_pass, cb_done[ring].rec.crc_na);
        end
      end
    end
  end

  // a high-ring decode that interrupts a normal-ring one, by the iteration it meets
  always @(posedge clk) begin
    if (!rst_n) begin
      lo_active = 1'b0;
    end else begin
      if (ctx_start[PRIO_HI] && lo_active && lo_iterations < lo_cap) begin
        cov_preempt.sample(lo_iterations + 1 == lo_cap ? 1 : 0);
        if (lo_members > 1) begin
          cov_pack_preempt.sample(1'b0);
          pack_preempt_hits[0]++;
          for (int member = 1; member < int'(lo_members); member++) begin
            if (lo_caps[member] == lo_iterations + 1 && lo_layers == lo_caps[member] * lo_rows) begin
              cov_pack_preempt.sample(1'b1);
              pack_preempt_hits[1]++;
            end
          end
        end
        // the normal decode has begun the last layer of its capped iteration and not decided it
        if (lo_iterations + 1 == lo_cap && lo_layers == lo_cap * lo_rows) begin
          sample_corner(lo_bg, CORNER_PREEMPT_LAST_LAYER);
        end
        if (trace) begin
          $display("TB_INFO cover %0t hi start, lo iteration %0d of %0d, layer reads %0d", $time,
                   lo_iterations, lo_cap, lo_layers);
        end
      end
      if (layer_read_valid && layer_read_first && layer_read_ctx == 1'(PRIO_LO)) begin
        lo_layers++;
      end
      if (decide_valid && decide_ctx == 1'(PRIO_LO)) begin
        lo_iterations++;
        if (trace) begin
          $display("TB_INFO cover %0t lo decision %0d of %0d, layer reads %0d", $time,
                   lo_iterations, lo_cap, lo_layers);
        end
      end
      if (ctx_done[PRIO_LO]) begin
        lo_active = 1'b0;
      end
      if (ctx_start[PRIO_LO]) begin
        lo_active = 1'b1;
        lo_iterations = 0;
        lo_layers = 0;
        lo_bg = ctx_task[PRIO_LO].bg;
        lo_rows = ctx_task[PRIO_LO].bg ? dlp_bg_pkg::BG2_ROWS : dlp_bg_pkg::BG1_ROWS;
        if (trace) begin
          $display("TB_INFO cover %0t lo start", $time);
        end
        lo_cap = ctx_task[PRIO_LO].cap < ctx_task[PRIO_LO].max_it ? int'(ctx_task[PRIO_LO].cap) :
            int'(ctx_task[PRIO_LO].max_it);
      end
    end
  end

  // a reset after the first one, with or without jobs in the rings
  always @(negedge rst_n) begin
    if (released) begin
      cov_reg.sample(pending[0] + pending[1] != 0 ? REG_RESET_BUSY : REG_RESET_IDLE);
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      pending[ring]   = 0;
      ring_base[ring] = '0;
      ring_size[ring] = 0;
    end
    started.delete();
    desc_at.delete();
    fetch_failed.delete();
    harq_written.delete();
    harq_bg.delete();
    pack_enable = PACK_ENABLE_RESET;
  end

  // a normal-ring copy held by a high-ring copy in its wait or extension phase
  always @(posedge clk) begin
    if (rst_n) begin
      if (copy_ready[PRIO_HI] && copy_phase[PRIO_LO] == 2'd2) begin
        cov_enc_flow.sample(3);
        copy_held[0]++;
      end
      if (copy_ready[PRIO_HI] && copy_phase[PRIO_LO] == 2'd3) begin
        cov_enc_flow.sample(4);
        copy_held[1]++;
      end
      if (trace) begin
        for (int ring = 0; ring < RINGS; ring++) begin
          if (copy_start[ring]) begin
            $display("TB_INFO cover %0t copy start ring %0d, lo phase %0d busy %b", $time, ring,
                     copy_phase[PRIO_LO], copy_busy);
          end
        end
        if (copy_busy[PRIO_LO] && copy_phase[PRIO_LO] >= 2'd2) begin
          $display("TB_INFO cover %0t lo copy phase %0d, hi ready %b", $time, copy_phase[PRIO_LO],
                   copy_ready[PRIO_HI]);
        end
      end
    end
  end

  // normal-ring packs: close reasons from the load port, sizes and frozen segments from the core
  assign load_valid = tb_top.u_dut.u_core.rrec_core_task_valid_i;
  assign load_ready = tb_top.u_dut.u_core.rrec_core_task_ready_o;
  assign load_task  = tb_top.u_dut.u_core.rrec_core_task_i;

  function automatic int unsigned members_max(input int unsigned z);
    if (z <= 48) return 8;
    if (z <= 54) return 7;
    if (z <= 64) return 6;
    if (z <= 76) return 5;
    if (z <= 96) return 4;
    if (z <= 128) return 3;
    if (z <= 192) return 2;
    return 1;
  endfunction

  function automatic bit packable(input dlp_cb_task_t candidate);
    return candidate.c == 1 && int'(candidate.z) <= PACK_Z_MAX;
  endfunction

  // why a task offered to the load port does not join the forming pack
  function automatic close_e close_reason(input dlp_cb_task_t offered);
    if (!packable(offered) || !packable(forming_task)) return CLOSE_ALONE;
    if (!forming_enable) return CLOSE_PACKING_OFF;
    if (!lo_held) return CLOSE_IDLE_START;
    if (forming_count >= members_max(int'(forming_task.z))) return CLOSE_FULL;
    if (offered.bg != forming_task.bg || offered.z != forming_task.z) return CLOSE_SHAPE;
    if (offered.offset != forming_task.offset) return CLOSE_OFFSET;
    if (offered.cap > forming_task.cap) return CLOSE_CAP;
    return CLOSE_NONE;
  endfunction

  function automatic bit joins(input dlp_cb_task_t offered);
    return forming && close_reason(offered) == CLOSE_NONE;
  endfunction

  logic [1:0][SEGMENTS_W-1:0] core_segments;
  logic [1:0][SEGMENTS_MAX-1:0][ITER_W-1:0] core_caps;
  logic [SEGMENTS_MAX-1:0] core_frozen;
  assign core_segments = tb_top.u_dut.u_core.llrmem_sched_segments;
  assign core_caps = tb_top.u_dut.u_core.llrmem_sched_caps;
  assign core_frozen = tb_top.u_dut.u_core.sched_llrmem_app_wr_frozen_s6;

  always @(posedge clk) begin
    close_e reason;
    if (!rst_n) begin
      offer_open = 1'b0;
      forming = 1'b0;
      lo_held = 1'b0;
      lo_members = 0;
      lo_first_write = 1'b0;
    end else begin
      if (load_valid[PRIO_LO] && !offer_open) begin
        offer_open = 1'b1;
        reason = forming ? close_reason(load_task[PRIO_LO]) : CLOSE_NONE;
        if (reason != CLOSE_NONE && reason != CLOSE_ALONE) begin
          cov_pack_close.sample(reason);
          close_hits[reason]++;
          if (trace) begin
            $display("TB_INFO cover %0t lo task slot %0d does not join, %s", $time,
                     load_task[PRIO_LO].slot, reason.name());
          end
        end
      end
      if (load_valid[PRIO_LO] && load_ready[PRIO_LO]) begin
        offer_open = 1'b0;
        if (joins(load_task[PRIO_LO])) begin
          forming_count++;
        end else begin
          if (forming) begin
            packs_formed[forming_count]++;
          end

          // a pack opened on an idle core starts once loaded, so nothing joins it
          if (!lo_held && packable(load_task[PRIO_LO])) begin
            cov_pack_close.sample(CLOSE_IDLE_START);
            close_hits[CLOSE_IDLE_START]++;
          end
          forming = 1'b1;
          forming_enable = pack_enable;
          forming_count = 1;
          forming_task = load_task[PRIO_LO];
        end
      end
      if (ctx_done[PRIO_LO]) begin
        lo_held = 1'b0;
        lo_members = 0;
      end
      if (ctx_start[PRIO_LO]) begin
        lo_held = 1'b1;
        lo_first_write = 1'b1;
        lo_members = 1;
        if (forming) begin
          packs_formed[forming_count]++;
        end
        if (trace) begin
          $display("TB_INFO cover %0t lo pack start at run cycle %0d, %0d members by the join rule",
                   $time, tb_cycle - tb_top.run_start, forming_count);
        end
        forming = 1'b0;
        lo_members = int'(core_segments[PRIO_LO]);
        for (int member = 0; member < SEGMENTS_MAX; member++) begin
          lo_caps[member] = int'(core_caps[PRIO_LO][member]);
        end
        if (lo_members >= 1 && lo_members <= SEGMENTS_MAX) begin
          cov_pack_size.sample(lo_members);
          packs_seen[lo_members]++;
        end
      end
      if (decide_valid && decide_ctx == 1'(PRIO_LO)) begin
        lo_first_write = 1'b1;
      end
      if (ctx_wr_en && ctx_wr_bank != BANK_H && lo_first_write) begin
        logic        [SEGMENTS_MAX-1:0] members;
        int unsigned                    frozen;
        members = '0;
        for (int member = 0; member < int'(lo_members) && member < SEGMENTS_MAX; member++) begin
          members[member] = 1'b1;
        end
        lo_first_write = 1'b0;
        frozen = $countones(core_frozen & members);
        cov_pack_frozen.sample(frozen);
        frozen_hits[frozen]++;
      end
    end
  end

  final begin
    for (int corner = 0; corner < CORNERS; corner++) begin
      for (int bg = 0; bg < 2; bg++) begin
        if (corner_hits[corner][bg] != 0) begin
          $display("TB_INFO cover %s bg%0d hit %0d times", CORNER_NAME[corner], bg + 1,
                   corner_hits[corner][bg]);
        end
      end
    end
    for (int size = 1; size <= SEGMENTS_MAX; size++) begin
      if (packs_seen[size] + packs_formed[size] != 0) begin
        $display("TB_INFO cover normal-ring packs of %0d: %0d started, %0d formed by the join rule",
                 size, packs_seen[size], packs_formed[size]);
      end
    end
    for (int reason = CLOSE_FULL; reason <= CLOSE_IDLE_START; reason++) begin
      if (close_hits[reason] != 0) begin
        $display("TB_INFO cover pack close reason %s: %0d", CLOSE_NAME[reason], close_hits[reason]);
      end
    end
    for (int frozen = 1; frozen < SEGMENTS_MAX; frozen++) begin
      if (frozen_hits[frozen] != 0) begin
        $display("TB_INFO cover %0d frozen segments at an iteration's first write: %0d", frozen,
                 frozen_hits[frozen]);
      end
    end
    if (pack_preempt_hits[0] != 0) begin
      $display("TB_INFO cover packs preempted %0d times, %0d in a member's capped last layer",
               pack_preempt_hits[0], pack_preempt_hits[1]);
    end
    if (copy_held[0] + copy_held[1] != 0) begin
      $display(
          "TB_INFO cover normal-ring copy held in its wait phase %0d and extension phase %0d cycles",
          copy_held[0], copy_held[1]);
    end
  end

  // registers, error log, interrupt outputs and doorbells
  always @(posedge clk) begin
    logic [2:0] rising;
    if (rst_n) begin
      released = 1'b1;
    end
    if (psel && penable && pready) begin
      if (pslverr) begin
        cov_reg.sample(REG_SLVERR);
      end
      if (!pwrite && paddr == OFFSET_ERR_HEAD0 && prdata[31]) begin
        cov_errlog.sample(int'(prdata[3:0]));
      end
      if (!pwrite && paddr == OFFSET_ERR_STATUS && prdata[8]) begin
        cov_reg.sample(REG_ERR_OVERFLOW);
      end
      if (pwrite && !pslverr && paddr == OFFSET_PACK_CTRL) begin
        pack_enable = pwdata[0];
      end
      if (pwrite && !pslverr) begin
        for (int ring = 0; ring < RINGS; ring++) begin
          logic [11:0] base;
          base = ring == 1 ? REG_Q_HI_BASE : REG_Q_LO_BASE;
          if (paddr == base) begin
            ring_base[ring] = {pwdata[31:6], 6'd0};
          end
          if (paddr == base + OFFSET_RING_SIZE) begin
            ring_size[ring] = int'(pwdata[10:0]);
          end
          if (paddr == base + RING_DB && pwdata[10:0] != '0) begin
            if (pending[ring] != 0) begin
              cov_reg.sample(ring == 1 ? REG_DB_PENDING_HI : REG_DB_PENDING_LO);
            end
            pending[ring] += int'(pwdata[10:0]);
          end
        end
      end
    end
    rising = irq & ~irq_q;
    irq_q  = irq;
    if (rising[0]) begin
      cov_reg.sample(REG_IRQ_HI);
    end
    if (rising[1]) begin
      cov_reg.sample(REG_IRQ_LO);
    end
    if (rising[2]) begin
      cov_reg.sample(REG_IRQ_ERR);
    end
  end

endmodule

bind tb_top dlp_tb_cover u_cover ();
