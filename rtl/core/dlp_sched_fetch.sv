module dlp_sched_fetch
  import dlp_pkg::*;
  import dlp_bg_pkg::*;
  import dlp_sched_pkg::*;
  import dlp_sched_lookup_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic              start_i,
    input logic              start_bg_i,
    input logic [   Z_W-1:0] start_z_i,
    input logic [ ILS_W-1:0] start_ils_i,
    input logic [ITER_W-1:0] start_cap_i,
    input logic              flush_i,
    input logic              pop_i,

    output logic               head_valid_o,
    output logic [  COL_W-1:0] head_col_o,
    output logic [    Z_W-1:0] head_delta_o,
    output logic [  DEG_W-1:0] head_pos_o,
    output logic [LAYER_W-1:0] head_layer_o,
    output logic [ ITER_W-1:0] head_iter_o,
    output logic               head_first_o,
    output logic               head_last_o,
    output logic               head_iter_last_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [COL_W-1:0]   col;
    logic [Z_W-1:0]     delta;
    logic [DEG_W-1:0]   pos;
    logic [LAYER_W-1:0] layer;
    logic [ITER_W-1:0]  iter;
    logic               first;
    logic               last;
    logic               iter_last;
  } fetch_rd_t;

  typedef struct packed {
    logic [DEG_W-1:0]   pos;
    logic [LAYER_W-1:0] layer;
    logic [ITER_W-1:0]  iter;
    logic               first;
    logic               last;
    logic               iter_last;
  } fetch_tag_t;




  // split point of the v mod z ladder
  localparam int unsigned LADDER_SPLIT = 4;


  // code-block parameters
  logic              bg_q;
  logic [   Z_W-1:0] z_q;
  logic [ ILS_W-1:0] ils_q;
  logic [ITER_W-1:0] cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_q  <= 1'b0;
      z_q   <= '0;
      ils_q <= '0;
      cap_q <= '0;
    end else if (start_i) begin
      bg_q  <= start_bg_i;
      z_q   <= start_z_i;
      ils_q <= start_ils_i;
      cap_q <= start_cap_i;
    end
  end

  // schedule walk
  logic               run_q;
  logic [ENTRY_W-1:0] slot_q;
  logic [ENTRY_W-1:0] layer_end_q;
  logic [LAYER_W-1:0] layer_q;
  logic [  DEG_W-1:0] pos_q;
  logic [ ITER_W-1:0] iter_q;
  logic               walk_step;
  logic               walk_layer_last;
  logic               walk_iter_last;
  logic [COUNT_W-1:0] fifo_count_q;
  logic               valid_s1;
  logic               valid_s2;
  logic               valid_s3;
  logic               valid_s4;
  logic [COUNT_W-1:0] in_flight;

  assign in_flight = COUNT_W'(valid_s1) + COUNT_W'(valid_s2) + COUNT_W'(valid_s3) +
      COUNT_W'(valid_s4);
  assign walk_step = run_q && !flush_i && (fifo_count_q + in_flight) < COUNT_W'(DEPTH);
  assign walk_layer_last = slot_q + ENTRY_W'(1) == layer_end_q;
  assign walk_iter_last = layer_q == bg_rows(bg_q) - LAYER_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= 1'b0;
      slot_q      <= '0;
      layer_end_q <= '0;
      layer_q     <= '0;
      pos_q       <= '0;
      iter_q      <= '0;
    end else if (start_i) begin
      run_q       <= start_cap_i != '0;
      slot_q      <= '0;
      layer_end_q <= lstart(start_bg_i, (LAYER_W + 1)'(1));
      layer_q     <= '0;
      pos_q       <= '0;
      iter_q      <= '0;
    end else if (flush_i) begin
      run_q <= 1'b0;
    end else if (walk_step) begin
      if (!walk_layer_last) begin
        slot_q <= slot_q + ENTRY_W'(1);
        pos_q  <= pos_q + DEG_W'(1);
      end else if (!walk_iter_last) begin
        slot_q      <= slot_q + ENTRY_W'(1);
        pos_q       <= '0;
        layer_q     <= layer_q + LAYER_W'(1);
        layer_end_q <= lstart(bg_q, {1'b0, layer_q} + (LAYER_W + 1)'(2));
      end else begin
        slot_q      <= '0;
        pos_q       <= '0;
        layer_q     <= '0;
        layer_end_q <= lstart(bg_q, (LAYER_W + 1)'(1));
        iter_q      <= iter_q + ITER_W'(1);
        if (iter_q + ITER_W'(1) == cap_q) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // stage 1: entry, column and table shift
  fetch_tag_t               tag_s1;
  logic       [ENTRY_W-1:0] slot_s1;
  fetch_tag_t               tag_s2;
  logic       [  COL_W-1:0] col_s2;
  logic       [    Z_W-1:0] shift_raw_s2;
  fetch_tag_t               tag_s3;
  logic       [  COL_W-1:0] col_s3;
  logic       [    Z_W-1:0] shift_part_s3;
  fetch_tag_t               tag_s4;
  logic       [  COL_W-1:0] col_s4;
  logic       [    Z_W-1:0] shift_s4;
  logic       [ENTRY_W-1:0] entry_s1;

  assign entry_s1 = rd_entry(bg_q, slot_s1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else if (flush_i || start_i) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= walk_step;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_step) begin
      slot_s1          <= slot_q;
      tag_s1.pos       <= pos_q;
      tag_s1.layer     <= layer_q;
      tag_s1.iter      <= iter_q;
      tag_s1.first     <= pos_q == '0;
      tag_s1.last      <= walk_layer_last;
      tag_s1.iter_last <= walk_iter_last;
    end
    if (valid_s1) begin
      tag_s2       <= tag_s1;
      col_s2       <= entry_col(bg_q, entry_s1);
      shift_raw_s2 <= entry_shift(bg_q, entry_s1, ils_q);
    end

    // stages 2 and 3: shift of this visit, the subtraction ladder split in two
    if (valid_s2) begin
      tag_s3        <= tag_s2;
      col_s3        <= col_s2;
      shift_part_s3 <= mod_z_steps(shift_raw_s2, z_q, Z_W - 1, LADDER_SPLIT);
    end
    if (valid_s3) begin
      tag_s4   <= tag_s3;
      col_s4   <= col_s3;
      shift_s4 <= mod_z_steps(shift_part_s3, z_q, LADDER_SPLIT - 1, 0);
    end
  end

  // stage 4: rotation from the stored shift, which is that of the latest visit
  logic [Z_W-1:0] stored_q  [COLS_MAX];
  logic [Z_W-1:0] stored_s4;
  logic [Z_W-1:0] delta_s4;

  assign stored_s4 = stored_q[col_s4];
  assign delta_s4  = shift_s4 >= stored_s4 ? shift_s4 - stored_s4 : shift_s4 + z_q - stored_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int col = 0; col < COLS_MAX; col++) begin
        stored_q[col] <= '0;
      end
    end else if (start_i) begin
      for (int col = 0; col < COLS_MAX; col++) begin
        stored_q[col] <= '0;
      end
    end else if (valid_s4 && !flush_i) begin
      stored_q[col_s4] <= shift_s4;
    end
  end

  // read queue
  fetch_rd_t             fifo_q   [DEPTH];
  logic      [PTR_W-1:0] rd_ptr_q;
  logic      [PTR_W-1:0] wr_ptr_q;
  fetch_rd_t             fifo_in;
  logic                  push;
  logic                  pop;

  assign push = valid_s4 && !flush_i;
  assign pop  = pop_i && fifo_count_q != '0;

  always_comb begin
    fifo_in.col = col_s4;
    fifo_in.delta = delta_s4;
    fifo_in.pos = tag_s4.pos;
    fifo_in.layer = tag_s4.layer;
    fifo_in.iter = tag_s4.iter;
    fifo_in.first = tag_s4.first;
    fifo_in.last = tag_s4.last;
    fifo_in.iter_last = tag_s4.iter_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      fifo_count_q <= '0;
    end else if (flush_i || start_i) begin
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      fifo_count_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      end
      fifo_count_q <= fifo_count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      fifo_q[wr_ptr_q] <= fifo_in;
    end
  end

  assign head_valid_o = fifo_count_q != '0;
  assign head_col_o = fifo_q[rd_ptr_q].col;
  assign head_delta_o = fifo_q[rd_ptr_q].delta;
  assign head_pos_o = fifo_q[rd_ptr_q].pos;
  assign head_layer_o = fifo_q[rd_ptr_q].layer;
  assign head_iter_o = fifo_q[rd_ptr_q].iter;
  assign head_first_o = fifo_q[rd_ptr_q].first;
  assign head_last_o = fifo_q[rd_ptr_q].last;
  assign head_iter_last_o = fifo_q[rd_ptr_q].iter_last;

endmodule
