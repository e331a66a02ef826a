module dlp_rrec_issue
  import dlp_pkg::*;
#(
    parameter int unsigned ROWS_W = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // youngest task of the ring
    input  logic         accept_i,
    input  dlp_cb_task_t task_i,
    output logic         idle_o,

    // HARQ base reads
    input  logic                  harq_rd_clear_i,
    output logic                  harq_start_o,
    output logic [AXI_ADDR_W-1:0] harq_addr_o,
    output logic [    ROWS_W-1:0] harq_rows_o,
    input  logic                  harq_issued_i,

    // LLR reads
    output logic                  llr_start_o,
    output logic [AXI_ADDR_W-1:0] llr_addr_o,
    output logic [       E_W-1:0] llr_e_o,
    input  logic                  llr_busy_i,

    output dlp_rd_tag_t tag_o
);

  localparam int unsigned ROW_ENTRIES_W = $clog2(FE_LANES);

  typedef enum logic [2:0] {
    IS_IDLE,
    IS_HARQ_WAIT,
    IS_HARQ,
    IS_LLR_START,
    IS_LLR
  } issue_e;

  issue_e state_q;
  logic [AXI_ADDR_W-1:0] harq_addr_q;
  logic [AXI_ADDR_W-1:0] llr_addr_q;
  logic [E_W-1:0] e_q;
  dlp_rd_tag_t tag_q;
  logic [ROWS_W-1:0] rows_q;

  // the base reads of a code block are all issued before its LLR reads start
  assign harq_start_o = (state_q == IS_HARQ_WAIT) && harq_rd_clear_i;
  assign llr_start_o  = (state_q == IS_LLR_START);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IS_IDLE;
      harq_addr_q <= '0;
      llr_addr_q <= '0;
      e_q <= '0;
      tag_q <= '0;
      rows_q <= '0;
    end else begin
      if (accept_i) begin
        harq_addr_q <= task_i.harq_in_addr;
        llr_addr_q <= task_i.llr_addr;
        e_q <= task_i.e;
        tag_q.ring <= task_i.prio;
        tag_q.slot <= task_i.slot;
        tag_q.cb_index <= task_i.cb_index;
        rows_q <= ROWS_W'(((NCB_W + 1)'(task_i.ncb) + (NCB_W + 1)'(FE_LANES - 1)) >> ROW_ENTRIES_W);
      end
      unique case (state_q)
        IS_IDLE: begin
          if (accept_i) begin
            state_q <= task_i.harq_combine ? IS_HARQ_WAIT : IS_LLR_START;
          end
        end
        IS_HARQ_WAIT: begin
          if (harq_start_o) begin
            state_q <= IS_HARQ;
          end
        end
        IS_HARQ: begin
          if (harq_issued_i) begin
            state_q <= IS_LLR_START;
          end
        end
        IS_LLR_START: state_q <= IS_LLR;
        IS_LLR: begin
          if (!llr_busy_i) begin
            state_q <= IS_IDLE;
          end
        end
        default: state_q <= IS_IDLE;
      endcase
    end
  end

  assign idle_o = (state_q == IS_IDLE);
  assign harq_addr_o = harq_addr_q;
  assign harq_rows_o = rows_q;
  assign llr_addr_o = llr_addr_q;
  assign llr_e_o = e_q;
  assign tag_o = tag_q;

  // the rest of the task stays with the soft buffer
  logic unused_task;
  assign unused_task = ^task_i;

endmodule
