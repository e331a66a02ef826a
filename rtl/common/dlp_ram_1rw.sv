module dlp_ram_1rw #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    output logic [        WIDTH-1:0] rd_data_o
);

  // read-first, a write returns the word it replaces
  dlp_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SINGLE_PORT(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (en_i && wr_en_i),
      .wr_addr_i(addr_i),
      .wr_data_i(wr_data_i),
      .rd_en_i  (en_i),
      .rd_addr_i(addr_i),
      .rd_data_o(rd_data_o)
  );

endmodule
