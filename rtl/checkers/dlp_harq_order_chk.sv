module dlp_harq_order_chk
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

    input logic         accept_i,
    input dlp_cb_task_t task_i,
    input logic         full_o,
    input logic         rd_start_i,
    input logic         rd_clear_o,
    input logic         wb_start_i,
    input logic         wb_drop_i,
    input logic         wb_done_i,
    input logic         compare_q,

    input logic [DEPTH-1:0]               valid_q,
    input logic [DEPTH-1:0][   ROW_W-1:0] row_q,
    input logic [DEPTH-1:0][LENGTH_W-1:0] length_q,
    input logic [DEPTH-1:0][    ID_W-1:0] decide_id_q,
    input logic [PTR_W-1:0]               decide_wr_q,
    input logic [PTR_W-1:0]               decide_rd_q,
    input logic [DEPTH-1:0][    ID_W-1:0] write_id_q,
    input logic [PTR_W-1:0]               write_wr_q,
    input logic [PTR_W-1:0]               write_rd_q,
    input logic [DEPTH-1:0]               leave_mask,
    input logic [DEPTH-1:0]               allocate_mask
);

  localparam int unsigned COUNT_W = PTR_W + 1;

  logic [  PTR_W-1:0] decide_count;
  logic [  PTR_W-1:0] write_count;
  logic [COUNT_W-1:0] valid_count;

  assign decide_count = decide_wr_q - decide_rd_q;
  assign write_count  = write_wr_q - write_rd_q;

  always_comb begin
    valid_count = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      valid_count = valid_count + COUNT_W'(valid_q[entry]);
    end
  end

  // the table never overflows
  a_accept_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !full_o);

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (decide_count <= PTR_W'(DEPTH)) && (write_count <= PTR_W'(DEPTH)));

  // no entry lost or duplicated: each present entry waits in exactly one of the two queues
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic [COUNT_W-1:0] listed;

    always_comb begin
      listed = '0;
      for (int index = 0; index < DEPTH; index++) begin
        if ((PTR_W'(index) < decide_count)
            && (decide_id_q[ID_W'(decide_rd_q + PTR_W'(index))] == ID_W'(entry))) begin
          listed = listed + 1'b1;
        end
        if ((PTR_W'(index) < write_count)
            && (write_id_q[ID_W'(write_rd_q + PTR_W'(index))] == ID_W'(entry))) begin
          listed = listed + 1'b1;
        end
      end
    end

    a_listed_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) listed == COUNT_W'(valid_q[entry]));
  end

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_count == COUNT_W'(decide_count) + COUNT_W'(write_count));

  // an entry leaves exactly once, and only after its own intake
  a_leave_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (leave_mask & ~valid_q) == '0);

  a_allocate_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (allocate_mask & valid_q) == '0);

  a_decide_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_start_i || wb_drop_i |-> decide_count != '0);

  a_decide_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wb_start_i && wb_drop_i));

  a_done_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_done_i |-> write_count != '0);

  // a drop and a last response in one cycle free two different entries
  logic [COUNT_W-1:0] leave_count;

  assign leave_count = COUNT_W'($countones(leave_mask));

  a_two_leave :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_drop_i && wb_done_i |-> leave_count == COUNT_W'(2));

  // A shadow of the read range and of the entries older than it, as byte ranges. A range that
  // passes the top of the address space is also compared one address space higher, which covers
  // its bytes at the bottom.
  localparam int unsigned SPAN_W = AXI_ADDR_W + 2;
  localparam logic [SPAN_W-1:0] SPACE = SPAN_W'(1) << AXI_ADDR_W;

  function automatic logic meets(input logic [SPAN_W-1:0] a_start, input logic [SPAN_W-1:0] a_end,
                                 input logic [SPAN_W-1:0] b_start, input logic [SPAN_W-1:0] b_end);
    return (a_start < b_end) && (b_start < a_end);
  endfunction

  logic read_wait_q;
  logic [SPAN_W-1:0] in_start_q;
  logic [SPAN_W-1:0] in_end_q;
  logic [DEPTH-1:0] older_q;
  logic [DEPTH-1:0] overlap;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [SPAN_W-1:0] out_start;
      logic [SPAN_W-1:0] out_end;
      out_start = {2'b00, row_q[entry], ROW_BYTE_W'(0)};
      out_end = out_start + (SPAN_W'(length_q[entry]) << ROW_BYTE_W);
      overlap[entry] = meets(in_start_q, in_end_q, out_start, out_end) ||
          meets(in_start_q + SPACE, in_end_q + SPACE, out_start, out_end) ||
          meets(in_start_q, in_end_q, out_start + SPACE, out_end + SPACE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      in_start_q <= '0;
      in_end_q <= '0;
      older_q <= '0;
    end else begin
      if (accept_i) begin
        read_wait_q <= task_i.harq_combine;
        in_start_q <= SPAN_W'(task_i.harq_in_addr);
        in_end_q <= SPAN_W'(task_i.harq_in_addr) + SPAN_W'(task_i.ncb);
        older_q <= valid_q & ~leave_mask;
      end else begin
        if (rd_start_i) begin
          read_wait_q <= 1'b0;
        end
        older_q <= older_q & ~leave_mask;
      end
    end
  end

  a_read_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_start_i |-> read_wait_q && ((older_q & valid_q & overlap) == '0));

  // Reads that no older entry overlaps are not held once the compare is done. Both ranges start
  // on a row, so the compare on rows is exact.
  a_read_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_wait_q && !compare_q && ((older_q & valid_q & overlap) == '0) |-> rd_clear_o);

  a_read_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_start_i |-> rd_clear_o);

  // one read waits at a time, so the hold belongs to the youngest task
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !read_wait_q);

  a_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (2 ** ID_W) == DEPTH);

  logic unused_chk;
  assign unused_chk = ^task_i;

endmodule

bind dlp_harq_order dlp_harq_order_chk #(
    .DEPTH(DEPTH)
) u_harq_order_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .accept_i     (accept_i),
    .task_i       (task_i),
    .full_o       (full_o),
    .rd_start_i   (rd_start_i),
    .rd_clear_o   (rd_clear_o),
    .wb_start_i   (wb_start_i),
    .wb_drop_i    (wb_drop_i),
    .wb_done_i    (wb_done_i),
    .compare_q    (compare_q),
    .valid_q      (valid_q),
    .row_q        (row_q),
    .length_q     (length_q),
    .decide_id_q  (decide_id_q),
    .decide_wr_q  (decide_wr_q),
    .decide_rd_q  (decide_rd_q),
    .write_id_q   (write_id_q),
    .write_wr_q   (write_wr_q),
    .write_rd_q   (write_rd_q),
    .leave_mask   (leave_mask),
    .allocate_mask(allocate_mask)
);
