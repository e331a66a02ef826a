module dlp_fifo #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic [  WIDTH-1:0] in_data_i,
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [  WIDTH-1:0] out_data_o,
    output logic [COUNT_W-1:0] out_count_o
);

  // The RAM output register is the head entry, because it holds while no read is issued. The
  // head has left the array, so DEPTH + 1 entries fit.
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic               head_valid_q;
  logic               pop;
  logic               rd_en;

  assign pop   = head_valid_q && out_ready_i;
  assign rd_en = (stored_q != '0) && (!head_valid_q || out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (in_valid_i) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (in_valid_i != rd_en) begin
        stored_q <= in_valid_i ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      if (rd_en || pop) begin
        head_valid_q <= rd_en;
      end
    end
  end

  dlp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i(clk_i),
      .wr_en_i(in_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(in_data_i),
      .rd_en_i(rd_en),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(out_data_o)
  );

  assign out_valid_o = head_valid_q;
  assign out_count_o = stored_q + COUNT_W'(head_valid_q);

endmodule
