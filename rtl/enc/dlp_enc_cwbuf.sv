module dlp_enc_cwbuf
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // intake writes, per ring
    input logic [1:0]                fill_wr_valid_i,
    input logic [1:0][ENC_BUF_W-1:0] fill_wr_buffer_i,
    input logic [1:0][    COL_W-1:0] fill_wr_col_i,
    input logic [1:0][    LANES-1:0] fill_wr_data_i,

    // parity
    input  logic                 par_wr_valid_i,
    input  logic [ENC_BUF_W-1:0] par_wr_buffer_i,
    input  logic [    COL_W-1:0] par_wr_col_i,
    input  logic [    LANES-1:0] par_wr_data_i,
    input  logic                 par_rd_valid_i,
    input  logic [ENC_BUF_W-1:0] par_rd_buffer_i,
    input  logic [    COL_W-1:0] par_rd_col_i,
    output logic [    LANES-1:0] par_rd_data_o,

    // copy stage
    input  logic                 copy_rd_valid_i,
    input  logic [ENC_BUF_W-1:0] copy_rd_buffer_i,
    input  logic [    COL_W-1:0] copy_rd_col_i,
    output logic [    LANES-1:0] copy_rd_data_o
);

  // The requests are registered ahead of the RAMs instead of registering 384-bit read data
  // after the buffer select, so the data still arrives two cycles after the request.
  logic                 par_rd_q;
  logic [ENC_BUF_W-1:0] par_rd_buffer_q;
  logic [    COL_W-1:0] par_rd_col_q;
  logic                 copy_rd_q;
  logic [ENC_BUF_W-1:0] copy_rd_buffer_q;
  logic [    COL_W-1:0] copy_rd_col_q;
  logic [ENC_BUF_W-1:0] par_data_buffer_q;
  logic [ENC_BUF_W-1:0] copy_data_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      par_rd_q  <= 1'b0;
      copy_rd_q <= 1'b0;
    end else begin
      par_rd_q  <= par_rd_valid_i;
      copy_rd_q <= copy_rd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (par_rd_valid_i) begin
      par_rd_buffer_q <= par_rd_buffer_i;
      par_rd_col_q <= par_rd_col_i;
    end
    if (copy_rd_valid_i) begin
      copy_rd_buffer_q <= copy_rd_buffer_i;
      copy_rd_col_q <= copy_rd_col_i;
    end
    if (par_rd_q) begin
      par_data_buffer_q <= par_rd_buffer_q;
    end
    if (copy_rd_q) begin
      copy_data_buffer_q <= copy_rd_buffer_q;
    end
  end

  // The writes are registered on the falling edge, half a cycle ahead of the RAMs. The macro
  // clock pins sit at the end of long clock wires, and at CTS they see the edge up to about
  // 115 ps after the flops at the fast corner, longer than a rising-edge register holds the
  // write data past it. A write still lands on the rising edge that ends its request cycle.
  logic [          1:0]                fill_wr_valid_q;
  logic [          1:0][ENC_BUF_W-1:0] fill_wr_buffer_q;
  logic [          1:0][    COL_W-1:0] fill_wr_col_q;
  logic [          1:0][    LANES-1:0] fill_wr_data_q;
  logic                                par_wr_valid_q;
  logic [ENC_BUF_W-1:0]                par_wr_buffer_q;
  logic [    COL_W-1:0]                par_wr_col_q;
  logic [    LANES-1:0]                par_wr_data_q;

  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wr_valid_q <= '0;
      par_wr_valid_q  <= 1'b0;
    end else begin
      fill_wr_valid_q <= fill_wr_valid_i;
      par_wr_valid_q  <= par_wr_valid_i;
    end
  end

  always_ff @(negedge clk_i) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (fill_wr_valid_i[ring]) begin
        fill_wr_buffer_q[ring] <= fill_wr_buffer_i[ring];
        fill_wr_col_q[ring] <= fill_wr_col_i[ring];
        fill_wr_data_q[ring] <= fill_wr_data_i[ring];
      end
    end
    if (par_wr_valid_i) begin
      par_wr_buffer_q <= par_wr_buffer_i;
      par_wr_col_q <= par_wr_col_i;
      par_wr_data_q <= par_wr_data_i;
    end
  end

  logic [ENC_BUFS-1:0][LANES-1:0] ram_rd_data;

  // one RAM per buffer, so every stage reads and writes its own buffer
  for (genvar buffer = 0; buffer < ENC_BUFS; buffer++) begin : g_buffer
    logic             par_wr;
    logic [      1:0] fill_wr;
    logic             wr_en;
    logic [COL_W-1:0] wr_addr;
    logic [LANES-1:0] wr_data;
    logic             par_rd;
    logic             copy_rd;
    logic             rd_en;
    logic [COL_W-1:0] rd_addr;

    assign par_wr = par_wr_valid_q && par_wr_buffer_q == ENC_BUF_W'(buffer);
    for (genvar ring = 0; ring < 2; ring++) begin : g_ring
      assign fill_wr[ring] = fill_wr_valid_q[ring] && fill_wr_buffer_q[ring] == ENC_BUF_W'(buffer);
    end
    assign wr_en = par_wr || (|fill_wr);

    always_comb begin
      if (par_wr) begin
        wr_addr = par_wr_col_q;
        wr_data = par_wr_data_q;
      end else if (fill_wr[PRIO_HI]) begin
        wr_addr = fill_wr_col_q[PRIO_HI];
        wr_data = fill_wr_data_q[PRIO_HI];
      end else begin
        wr_addr = fill_wr_col_q[PRIO_LO];
        wr_data = fill_wr_data_q[PRIO_LO];
      end
    end

    assign par_rd  = par_rd_q && par_rd_buffer_q == ENC_BUF_W'(buffer);
    assign copy_rd = copy_rd_q && copy_rd_buffer_q == ENC_BUF_W'(buffer);
    assign rd_en   = par_rd || copy_rd;
    assign rd_addr = par_rd ? par_rd_col_q : copy_rd_col_q;

    dlp_ram_1r1w #(
        .WIDTH(LANES),
        .DEPTH(COLS_MAX)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(ram_rd_data[buffer])
    );
  end

  // the RAM outputs hold until the next read of their buffer
  assign par_rd_data_o  = ram_rd_data[par_data_buffer_q];
  assign copy_rd_data_o = ram_rd_data[copy_data_buffer_q];

endmodule
