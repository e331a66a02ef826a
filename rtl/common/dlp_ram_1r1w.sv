module dlp_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o
);

`ifdef SYNTHESIS
`ifdef DLP_RAM_MACROS
  // macro mapping hook
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // arrays over MACRO_MIN_BITS bits belong on fakeregfile_* macros, and until that mapping is
  // written such a build stops here rather than inferring a flop array
  if (WIDTH * DEPTH > MACRO_MIN_BITS) begin : gen_macro
    $error("dlp_ram_1r1w: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end
`endif
`endif

  // behavioural model
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // a read of the address written in the same cycle returns the old word
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

endmodule
