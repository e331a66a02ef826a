module dlp_rrec_ram_fifo #(
    parameter  int unsigned WIDTH   = 512,
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_i,
    input logic [WIDTH-1:0] push_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,

    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned STAGE_DEPTH = 2;

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] ram_count_q;
  logic read_pending_q;
  logic [COUNT_W-1:0] count_q;
  logic [WIDTH-1:0] ram_read_data;
  logic ram_read;
  logic pop;
  logic stage_push;
  logic [1:0] stage_count;

  assign pop = out_valid_o && out_ready_i;

  // prefetch two entries so the output can stream one per cycle
  assign ram_read = (ram_count_q != '0)
      && ((stage_count + 2'(read_pending_q) - 2'(pop)) < 2'(STAGE_DEPTH));
  assign stage_push = read_pending_q;

  dlp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_i),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(ram_read_data)
  );

  dlp_rrec_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (stage_push),
      .push_data_i(ram_read_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (stage_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_i != ram_read) begin
        ram_count_q <= push_i ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
      end
      read_pending_q <= ram_read;
      if (push_i != pop) begin
        count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  assign count_o = count_q;

endmodule
