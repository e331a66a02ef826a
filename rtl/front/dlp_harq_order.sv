module dlp_harq_order
  import dlp_pkg::*;
#(
    parameter  int unsigned DEPTH      = 8,
    localparam int unsigned ID_W       = $clog2(DEPTH),
    localparam int unsigned PTR_W      = ID_W + 1,
    localparam int unsigned ROW_BYTE_W = $clog2(AXI_STRB_W),
    localparam int unsigned ROW_W      = AXI_ADDR_W - ROW_BYTE_W,
    localparam int unsigned LENGTH_W   = NCB_W - ROW_BYTE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // tasks of the ring
    input  logic         accept_i,
    input  dlp_cb_task_t task_i,
    output logic         full_o,

    // HARQ base read of the youngest task
    input  logic rd_start_i,
    output logic rd_clear_o,

    // write-back outcome, in task order
    input logic wb_start_i,
    input logic wb_drop_i,
    input logic wb_done_i
);

  typedef logic [ID_W-1:0] entry_id_t;
  typedef logic [PTR_W-1:0] entry_ptr_t;

  // ranges of the table in 64-byte rows
  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0][ROW_W-1:0] row_q;
  logic [DEPTH-1:0][LENGTH_W-1:0] length_q;

  // entries waiting for their write-back decision, then for their last response
  entry_id_t [DEPTH-1:0] decide_id_q;
  entry_ptr_t decide_wr_q;
  entry_ptr_t decide_rd_q;
  entry_id_t [DEPTH-1:0] write_id_q;
  entry_ptr_t write_wr_q;
  entry_ptr_t write_rd_q;

  // read hold
  logic compare_q;
  logic [ROW_W-1:0] in_row_q;
  logic [LENGTH_W-1:0] in_length_q;
  logic [DEPTH-1:0] older_q;
  logic [DEPTH-1:0] hold_q;

  logic allocate;
  entry_id_t free_id;
  entry_id_t decide_head;
  entry_id_t write_head;
  logic [DEPTH-1:0] allocate_mask;
  logic [DEPTH-1:0] leave_mask;
  logic [DEPTH-1:0] overlap;
  logic [LENGTH_W-1:0] task_length;

  assign allocate = accept_i && task_i.harq_write;
  assign task_length = LENGTH_W'(((NCB_W + 1)'(task_i.ncb) + (NCB_W + 1)'(AXI_STRB_W - 1))
                                 >> ROW_BYTE_W);
  assign decide_head = decide_id_q[decide_rd_q[ID_W-1:0]];
  assign write_head = write_id_q[write_rd_q[ID_W-1:0]];

  // lowest free entry
  always_comb begin
    free_id = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_id = entry_id_t'(entry);
      end
    end
  end

  always_comb begin
    allocate_mask = '0;
    allocate_mask[free_id] = allocate;
    leave_mask = '0;
    if (wb_drop_i) begin
      leave_mask[decide_head] = 1'b1;
    end
    if (wb_done_i) begin
      leave_mask[write_head] = 1'b1;
    end
  end

  // Ranges are compared as intervals on a circle of rows, so a range that wraps past the top of
  // the address space still meets the ranges at the bottom.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [ROW_W-1:0] entry_ahead;
      logic [ROW_W-1:0] read_ahead;
      entry_ahead = row_q[entry] - in_row_q;
      read_ahead = in_row_q - row_q[entry];
      overlap[entry] = (entry_ahead < ROW_W'(in_length_q))
          || (read_ahead < ROW_W'(length_q[entry]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      row_q <= '0;
      length_q <= '0;
      decide_id_q <= '0;
      decide_wr_q <= '0;
      decide_rd_q <= '0;
      write_id_q <= '0;
      write_wr_q <= '0;
      write_rd_q <= '0;
      compare_q <= 1'b0;
      in_row_q <= '0;
      in_length_q <= '0;
      older_q <= '0;
      hold_q <= '0;
    end else begin
      valid_q <= (valid_q & ~leave_mask) | allocate_mask;

      // entry intake
      if (allocate) begin
        row_q[free_id] <= task_i.harq_out_addr[AXI_ADDR_W-1:ROW_BYTE_W];
        length_q[free_id] <= task_length;
        decide_id_q[decide_wr_q[ID_W-1:0]] <= free_id;
        decide_wr_q <= decide_wr_q + 1'b1;
      end

      // write-back decision, then the last response
      if (wb_start_i || wb_drop_i) begin
        decide_rd_q <= decide_rd_q + 1'b1;
      end
      if (wb_start_i) begin
        write_id_q[write_wr_q[ID_W-1:0]] <= decide_head;
        write_wr_q <= write_wr_q + 1'b1;
      end
      if (wb_done_i) begin
        write_rd_q <= write_rd_q + 1'b1;
      end

      // The entries present at the intake are the older ones. They are compared with the read
      // range one cycle later, and each leaves the hold as it leaves the table.
      compare_q <= accept_i && task_i.harq_combine;
      if (accept_i) begin
        in_row_q <= task_i.harq_in_addr[AXI_ADDR_W-1:ROW_BYTE_W];
        in_length_q <= task_length;
        older_q <= valid_q & ~leave_mask;
        hold_q <= '0;
      end else if (compare_q) begin
        hold_q <= older_q & overlap & ~leave_mask;
      end else begin
        hold_q <= hold_q & ~leave_mask;
      end
    end
  end

  assign full_o = &valid_q;
  assign rd_clear_o = !compare_q && (hold_q == '0);

  // the read start is watched by the bound checker only
  logic unused_rd_start;
  assign unused_rd_start = rd_start_i;

endmodule
