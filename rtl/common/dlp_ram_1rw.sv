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

`ifdef SYNTHESIS
`ifdef DLP_RAM_MACROS
  // macro mapping hook
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // arrays over MACRO_MIN_BITS bits belong on fakeram7_* macros, and until that mapping is
  // written such a build stops here rather than inferring a flop array
  if (WIDTH * DEPTH > MACRO_MIN_BITS) begin : gen_macro
    $error("dlp_ram_1rw: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end
`endif
`endif

  // behavioural model
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_i && wr_en_i) begin
      mem_q[addr_i] <= wr_data_i;
    end
  end

  // read-first, a write returns the word it replaces
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      rd_data_q <= mem_q[addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

endmodule
