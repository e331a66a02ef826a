module dlp_regs
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,

    // interrupts
    output logic irq_hi_o,
    output logic irq_lo_o,
    output logic irq_err_o,

    // packed decode
    output logic regs_core_pack_en_o,

    // ring control, indexed by priority
    output logic [           1:0][AXI_ADDR_W-1:0] regs_jobq_ring_base_o,
    output logic [           1:0][RING_IDX_W-1:0] regs_jobq_ring_size_o,
    output logic [           1:0]                 regs_jobq_ring_clear_o,
    output logic [           1:0]                 regs_jobq_db_valid_o,
    output logic [RING_IDX_W-1:0]                 regs_jobq_db_count_o,
    output logic [           1:0]                 regs_jobq_abort_valid_o,
    output logic [     TAG_W-1:0]                 regs_jobq_abort_tag_o,
    output logic [           1:0][  OFFSET_W-1:0] regs_jobq_oms_offset_o,
    output logic [ LATENCY_W-1:0]                 regs_jobq_mem_latency_o,

    input logic [1:0][RING_IDX_W-1:0] jobq_regs_fetch_idx_i,
    input logic [1:0][RING_IDX_W-1:0] jobq_regs_done_idx_i,
    input logic [1:0]                 jobq_regs_done_adv_i,
    input logic [1:0]                 jobq_regs_running_i,

    // error events
    input logic           jobq_regs_err_valid_i,
    input dlp_err_entry_t jobq_regs_err_i,
    input logic           jobq_regs_err_lost_i
);

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h444C_5043;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = 32'h0120_0180;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONFIG = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_OMS_OFFSET_BG1 = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_OMS_OFFSET_BG2 = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_MEM_LATENCY = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_CPI_BG1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CPI_BG2 = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_PACK_CTRL = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_HEAD0 = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_HEAD1 = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_POP = 12'h054;

  // ring register blocks
  localparam int unsigned RING_BLOCK_LSB = 6;
  localparam int unsigned RING_OFFSET_W = 5;
  localparam logic [APB_ADDR_W-1:RING_BLOCK_LSB] RING_HI_BLOCK = 6'h04;
  localparam logic [APB_ADDR_W-1:RING_BLOCK_LSB] RING_LO_BLOCK = 6'h05;
  localparam logic [RING_OFFSET_W-1:0] Q_BASE = 5'h00;
  localparam logic [RING_OFFSET_W-1:0] Q_SIZE = 5'h04;
  localparam logic [RING_OFFSET_W-1:0] Q_DB = 5'h08;
  localparam logic [RING_OFFSET_W-1:0] Q_PROD = 5'h0C;
  localparam logic [RING_OFFSET_W-1:0] Q_FETCH = 5'h10;
  localparam logic [RING_OFFSET_W-1:0] Q_DONE = 5'h14;
  localparam logic [RING_OFFSET_W-1:0] Q_ABORT = 5'h18;
  localparam logic [RING_OFFSET_W-1:0] Q_STATUS = 5'h1C;

  // register fields
  localparam int unsigned IRQ_HI = 0;
  localparam int unsigned IRQ_LO = 1;
  localparam int unsigned IRQ_ERR = 2;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned PACK_CTRL_EN = 0;
  localparam int unsigned Q_STATUS_RUNNING = 16;
  localparam int unsigned ERR_STATUS_OVERFLOW = 8;
  localparam int unsigned ERR_HEAD0_VALID = 31;
  localparam int unsigned ERR_HEAD0_FIELDS_W = $bits(dlp_err_entry_t) - AXI_ADDR_W;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_W = $clog2(LOG_DEPTH);
  localparam int unsigned RING_BASE_LSB = 6;
  localparam int unsigned COUNT_W = RING_IDX_W + 1;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [COUNT_W-1:0] ring_count_t;

  // register state
  logic [1:0][OFFSET_W-1:0] oms_offset_q;
  logic [LATENCY_W-1:0] mem_latency_q;
  logic pack_en_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [1:0][AXI_ADDR_W-1:RING_BASE_LSB] ring_base_q;
  ring_idx_t [1:0] ring_size_q;
  ring_idx_t [1:0] ring_prod_q;
  ring_idx_t [1:0] ring_pending_q;

  // APB access, executed in the first access cycle and answered in the second
  logic access;
  logic pready_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic pslverr_q;
  logic [2:0] prot_unused;

  assign access = psel_i && penable_i && !pready_q;
  assign prot_unused = pprot_i;

  // address decode
  logic ring_access;
  logic ring_sel;
  logic [RING_OFFSET_W-1:0] ring_offset;
  logic reg_mapped;
  logic reg_writable;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic log_empty;
  dlp_err_entry_t log_head;
  logic [LOG_W:0] log_count_q;
  logic log_overflow_q;

  assign ring_access = paddr_i[APB_ADDR_W-1:RING_BLOCK_LSB] == RING_HI_BLOCK
      || paddr_i[APB_ADDR_W-1:RING_BLOCK_LSB] == RING_LO_BLOCK;
  assign ring_sel = paddr_i[APB_ADDR_W-1:RING_BLOCK_LSB] == RING_HI_BLOCK;
  assign ring_offset = paddr_i[RING_OFFSET_W-1:0];

  always_comb begin
    reg_mapped = 1'b1;
    reg_writable = 1'b0;
    reg_rdata = '0;
    if (paddr_i[1:0] != 2'b00) begin
      reg_mapped = 1'b0;
    end else if (ring_access) begin
      if (paddr_i[RING_BLOCK_LSB-1:RING_OFFSET_W] != '0) begin
        reg_mapped = 1'b0;
      end else begin
        unique case (ring_offset)
          Q_BASE: begin
            reg_writable = 1'b1;
            reg_rdata = {ring_base_q[ring_sel], RING_BASE_LSB'(0)};
          end
          Q_SIZE: begin
            reg_writable = 1'b1;
            reg_rdata = APB_DATA_W'(ring_size_q[ring_sel]);
          end
          Q_DB, Q_ABORT: reg_writable = 1'b1;
          Q_PROD: reg_rdata = APB_DATA_W'(ring_prod_q[ring_sel]);
          Q_FETCH: reg_rdata = APB_DATA_W'(jobq_regs_fetch_idx_i[ring_sel]);
          Q_DONE: reg_rdata = APB_DATA_W'(jobq_regs_done_idx_i[ring_sel]);
          Q_STATUS: begin
            reg_rdata = APB_DATA_W'(ring_pending_q[ring_sel]);
            reg_rdata[Q_STATUS_RUNNING] = jobq_regs_running_i[ring_sel];
          end
          default: reg_mapped = 1'b0;
        endcase
      end
    end else begin
      unique case (paddr_i)
        REG_ID: reg_rdata = ID_VALUE;
        REG_VERSION: reg_rdata = VERSION_VALUE;
        REG_CONFIG: reg_rdata = CONFIG_VALUE;
        REG_OMS_OFFSET_BG1: begin
          reg_writable = 1'b1;
          reg_rdata = APB_DATA_W'(oms_offset_q[0]);
        end
        REG_OMS_OFFSET_BG2: begin
          reg_writable = 1'b1;
          reg_rdata = APB_DATA_W'(oms_offset_q[1]);
        end
        REG_MEM_LATENCY: begin
          reg_writable = 1'b1;
          reg_rdata = APB_DATA_W'(mem_latency_q);
        end
        REG_CPI_BG1: reg_rdata = APB_DATA_W'(dlp_sched_pkg::CPI_BG1);
        REG_CPI_BG2: reg_rdata = APB_DATA_W'(dlp_sched_pkg::CPI_BG2);
        REG_PACK_CTRL: begin
          reg_writable = 1'b1;
          reg_rdata[PACK_CTRL_EN] = pack_en_q;
        end
        REG_IRQ_STATUS: begin
          reg_writable = 1'b1;
          reg_rdata = APB_DATA_W'(irq_status_q);
        end
        REG_IRQ_ENABLE: begin
          reg_writable = 1'b1;
          reg_rdata = APB_DATA_W'(irq_enable_q);
        end
        REG_ERR_STATUS: begin
          reg_writable = 1'b1;
          reg_rdata = APB_DATA_W'(log_count_q);
          reg_rdata[ERR_STATUS_OVERFLOW] = log_overflow_q;
        end
        REG_ERR_HEAD0: begin
          if (!log_empty) begin
            reg_rdata = APB_DATA_W'(log_head[ERR_HEAD0_FIELDS_W-1:0]);
            reg_rdata[ERR_HEAD0_VALID] = 1'b1;
          end
        end
        REG_ERR_HEAD1: begin
          if (!log_empty) begin
            reg_rdata = log_head.addr;
          end
        end
        REG_ERR_POP: reg_writable = 1'b1;
        default: reg_mapped = 1'b0;
      endcase
    end
  end

  // write checks
  logic write_ok;
  logic ring_busy;
  ring_idx_t wr_count;
  ring_count_t db_total;
  ring_count_t db_sum;
  logic size_legal;
  logic db_reject;
  logic ring_reject;
  logic access_err;
  logic log_unmapped;

  assign wr_count = pwdata_i[RING_IDX_W-1:0];
  assign ring_busy = ring_pending_q[ring_sel] != '0;
  assign db_total = ring_count_t'(ring_pending_q[ring_sel]) + ring_count_t'(wr_count);
  assign db_sum = ring_count_t'(ring_prod_q[ring_sel]) + ring_count_t'(wr_count);
  assign size_legal = wr_count <= ring_idx_t'(RING_SIZE_MAX);
  assign db_reject = ring_offset == Q_DB && wr_count != '0
      && (ring_size_q[ring_sel] == '0 || db_total > ring_count_t'(ring_size_q[ring_sel]));
  assign ring_reject = (ring_offset == Q_BASE || ring_offset == Q_SIZE) && ring_busy;

  always_comb begin
    write_ok = 1'b0;
    access_err = 1'b0;
    log_unmapped = 1'b0;
    if (!reg_mapped) begin
      access_err   = 1'b1;
      log_unmapped = 1'b1;
    end else if (pwrite_i) begin
      if (!reg_writable || pstrb_i != '1) begin
        access_err = 1'b1;
      end else if (ring_access && (db_reject || ring_reject)) begin
        access_err = 1'b1;
      end else if (ring_access && ring_offset == Q_SIZE && !size_legal) begin
        access_err = 1'b1;
      end else begin
        write_ok = 1'b1;
      end
    end
  end

  logic apb_log_push;
  dlp_err_entry_t apb_log_entry;

  always_comb begin
    apb_log_push = access && (log_unmapped || (pwrite_i && reg_mapped && reg_writable
        && pstrb_i == '1 && ring_access && (db_reject || ring_reject)));
    apb_log_entry = '0;
    apb_log_entry.addr = AXI_ADDR_W'(paddr_i);
    if (log_unmapped) begin
      apb_log_entry.code = ERR_APB_UNMAPPED;
    end else begin
      apb_log_entry.code = db_reject ? ERR_RING_OVERFLOW : ERR_RING_BUSY;
      apb_log_entry.ring = ring_sel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= access;
      if (access) begin
        pslverr_q <= access_err;
        prdata_q  <= (pwrite_i || access_err) ? '0 : reg_rdata;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pready_q && pslverr_q;

  // register writes
  logic do_write;
  logic [IRQ_W-1:0] irq_clear;
  logic log_pop;
  logic overflow_clear;

  assign do_write = access && write_ok;
  assign irq_clear = (do_write && !ring_access && paddr_i == REG_IRQ_STATUS) ? pwdata_i[IRQ_W-1:0] : '0;
  assign log_pop = do_write && !ring_access && paddr_i == REG_ERR_POP;
  assign overflow_clear = do_write && !ring_access && paddr_i == REG_ERR_STATUS && pwdata_i[ERR_STATUS_OVERFLOW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oms_offset_q  <= {OMS_OFFSET_RESET, OMS_OFFSET_RESET};
      mem_latency_q <= MEM_LATENCY_RESET;
      pack_en_q     <= PACK_ENABLE_RESET;
      irq_enable_q  <= '0;
    end else if (do_write && !ring_access) begin
      unique case (paddr_i)
        REG_OMS_OFFSET_BG1: oms_offset_q[0] <= pwdata_i[OFFSET_W-1:0];
        REG_OMS_OFFSET_BG2: oms_offset_q[1] <= pwdata_i[OFFSET_W-1:0];
        REG_MEM_LATENCY: mem_latency_q <= pwdata_i[LATENCY_W-1:0];
        REG_PACK_CTRL: pack_en_q <= pwdata_i[PACK_CTRL_EN];
        REG_IRQ_ENABLE: irq_enable_q <= pwdata_i[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  assign regs_jobq_oms_offset_o  = oms_offset_q;
  assign regs_jobq_mem_latency_o = mem_latency_q;
  assign regs_core_pack_en_o     = pack_en_q;

  // rings
  logic ring_write;

  assign ring_write = do_write && ring_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_prod_q <= '0;
      ring_pending_q <= '0;
      regs_jobq_ring_clear_o <= '0;
      regs_jobq_db_valid_o <= '0;
      regs_jobq_abort_valid_o <= '0;
      regs_jobq_db_count_o <= '0;
      regs_jobq_abort_tag_o <= '0;
    end else begin
      regs_jobq_ring_clear_o <= '0;
      regs_jobq_db_valid_o <= '0;
      regs_jobq_abort_valid_o <= '0;
      for (int unsigned ring = 0; ring < 2; ring++) begin
        logic sel;
        logic db;
        sel = ring_write && ring_sel == ring[0];
        db  = sel && ring_offset == Q_DB && wr_count != '0;
        if (sel && ring_offset == Q_BASE) begin
          ring_base_q[ring] <= pwdata_i[AXI_ADDR_W-1:RING_BASE_LSB];
        end
        if (sel && ring_offset == Q_SIZE) begin
          ring_size_q[ring] <= wr_count;
          ring_prod_q[ring] <= '0;
          regs_jobq_ring_clear_o[ring] <= 1'b1;
        end
        if (db) begin
          ring_prod_q[ring] <= (db_sum >= ring_count_t'(ring_size_q[ring]))
              ? ring_idx_t'(db_sum - ring_count_t'(ring_size_q[ring])) : ring_idx_t'(db_sum);
          regs_jobq_db_valid_o[ring] <= 1'b1;
        end
        if (db || jobq_regs_done_adv_i[ring]) begin
          ring_pending_q[ring] <= ring_pending_q[ring] + (db ? wr_count : '0)
              - ring_idx_t'(jobq_regs_done_adv_i[ring]);
        end
        if (sel && ring_offset == Q_ABORT) begin
          regs_jobq_abort_valid_o[ring] <= 1'b1;
        end
      end
      if (ring_write) begin
        regs_jobq_db_count_o  <= wr_count;
        regs_jobq_abort_tag_o <= pwdata_i[TAG_W-1:0];
      end
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < 2; ring++) begin
      regs_jobq_ring_base_o[ring] = {ring_base_q[ring], RING_BASE_LSB'(0)};
    end
  end

  assign regs_jobq_ring_size_o = ring_size_q;

  // error log
  dlp_err_entry_t [LOG_DEPTH-1:0] log_q;
  logic [LOG_W-1:0] log_wr_ptr_q;
  logic [LOG_W-1:0] log_rd_ptr_q;
  logic [LOG_W:0] log_room;
  logic [1:0] push_req;
  logic [1:0] push_ok;
  logic push_lost;
  logic log_pop_ok;

  assign log_empty  = log_count_q == '0;
  assign log_head   = log_q[log_rd_ptr_q];
  assign log_pop_ok = log_pop && !log_empty;
  assign log_room   = (LOG_W + 1)'(LOG_DEPTH) - log_count_q + (LOG_W + 1)'(log_pop_ok);
  assign push_req   = {jobq_regs_err_valid_i, apb_log_push};

  // the register-side event is placed ahead of the job-side one
  always_comb begin
    push_ok = push_req;
    if (push_req == 2'b11 && log_room < 2) begin
      push_ok = (log_room == 1) ? 2'b01 : 2'b00;
    end else if (push_req != 2'b00 && log_room == 0) begin
      push_ok = 2'b00;
    end
    push_lost = push_ok != push_req;
  end

  always_ff @(posedge clk_i) begin
    if (push_ok[0]) begin
      log_q[log_wr_ptr_q] <= apb_log_entry;
    end
    if (push_ok[1]) begin
      log_q[log_wr_ptr_q+LOG_W'(push_ok[0])] <= jobq_regs_err_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_wr_ptr_q <= '0;
      log_rd_ptr_q <= '0;
      log_count_q <= '0;
      log_overflow_q <= 1'b0;
    end else begin
      if (push_ok != 2'b00 || log_pop_ok) begin
        log_wr_ptr_q <= log_wr_ptr_q + LOG_W'(push_ok[0]) + LOG_W'(push_ok[1]);
        log_rd_ptr_q <= log_rd_ptr_q + LOG_W'(log_pop_ok);
        log_count_q <= log_count_q + (LOG_W + 1)'(push_ok[0]) + (LOG_W + 1)'(push_ok[1])
            - (LOG_W + 1)'(log_pop_ok);
      end
      if (push_lost || jobq_regs_err_lost_i) begin
        log_overflow_q <= 1'b1;
      end else if (overflow_clear) begin
        log_overflow_q <= 1'b0;
      end
    end
  end

  // interrupts
  logic [IRQ_W-1:0] irq_set;

  assign irq_set[IRQ_HI]  = jobq_regs_done_adv_i[PRIO_HI];
  assign irq_set[IRQ_LO]  = jobq_regs_done_adv_i[PRIO_LO];
  assign irq_set[IRQ_ERR] = push_req != 2'b00 || jobq_regs_err_lost_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (irq_set != '0 || irq_clear != '0) begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_hi_o  = irq_status_q[IRQ_HI] && irq_enable_q[IRQ_HI];
  assign irq_lo_o  = irq_status_q[IRQ_LO] && irq_enable_q[IRQ_LO];
  assign irq_err_o = irq_status_q[IRQ_ERR] && irq_enable_q[IRQ_ERR];

endmodule
