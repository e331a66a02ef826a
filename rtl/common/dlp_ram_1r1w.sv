module dlp_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // single-port SRAM macros, set only by dlp_ram_1rw, which drives one address into both ports
    parameter bit SINGLE_PORT = 1'b0
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic [        WIDTH-1:0] wr_mask_i = '1,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o
);

`ifdef DLP_RAM_MACROS
  // arrays up to this size stay in flops
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_MIN_BITS;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } shape_t;

  // register files, then single-port SRAMs, area in 0.001 um2
  localparam int unsigned SHAPES = 8;
  localparam int unsigned REGFILE_SHAPES = 3;
  localparam shape_t SHAPE_TABLE[SHAPES] = '{
      '{depth: 128, width: 64, area: 275188},
      '{depth: 64, width: 64, area: 229324},
      '{depth: 32, width: 46, area: 82413},
      '{depth: 256, width: 256, area: 2751883},
      '{depth: 64, width: 256, area: 1517411},
      '{depth: 128, width: 64, area: 343985},
      '{depth: 256, width: 32, area: 343985},
      '{depth: 2048, width: 39, area: 3353857}
  };
  localparam int unsigned SHAPE_W = $clog2(SHAPES);
  localparam int unsigned FIRST_SHAPE = SINGLE_PORT ? REGFILE_SHAPES : 0;
  localparam int unsigned LAST_SHAPE = SINGLE_PORT ? SHAPES : REGFILE_SHAPES;

  function automatic int unsigned tile_area(logic [SHAPE_W-1:0] shape);
    return ((DEPTH + SHAPE_TABLE[shape].depth - 1) / SHAPE_TABLE[shape].depth) *
        ((WIDTH + SHAPE_TABLE[shape].width - 1) / SHAPE_TABLE[shape].width) *
        SHAPE_TABLE[shape].area;
  endfunction

  // the first of equal areas wins
  function automatic int unsigned smallest_shape();
    int unsigned best;
    best = FIRST_SHAPE;
    for (int unsigned shape = FIRST_SHAPE + 1; shape < LAST_SHAPE; shape++) begin
      if (tile_area(SHAPE_W'(shape)) < tile_area(SHAPE_W'(best))) begin
        best = shape;
      end
    end
    return best;
  endfunction

  if (USE_MACRO) begin : gen_macro
    localparam int unsigned SHAPE = smallest_shape();
    localparam int unsigned TILE_DEPTH = SHAPE_TABLE[SHAPE].depth;
    localparam int unsigned TILE_WIDTH = SHAPE_TABLE[SHAPE].width;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;
    localparam int unsigned LOW_W = ADDR_W < TILE_ADDR_W ? ADDR_W : TILE_ADDR_W;

    logic [TILE_ADDR_W-1:0]            tile_wr_addr;
    logic [TILE_ADDR_W-1:0]            tile_rd_addr;
    logic [      PAD_W-1:0]            tile_wr_data;
    logic [      PAD_W-1:0]            tile_wr_mask;
    logic [       ROWS-1:0][PAD_W-1:0] tile_rd_data;
    logic [       ROWS-1:0]            tile_wr_en;
    logic [       ROWS-1:0]            tile_rd_en;
    logic [      ROW_W-1:0]            wr_row;
    logic [      ROW_W-1:0]            rd_row;
    logic [      ROW_W-1:0]            rd_row_q;

    // address split
    assign tile_wr_addr = TILE_ADDR_W'(wr_addr_i[LOW_W-1:0]);
    assign tile_rd_addr = TILE_ADDR_W'(rd_addr_i[LOW_W-1:0]);
    assign tile_wr_data = PAD_W'(wr_data_i);
    assign tile_wr_mask = PAD_W'(wr_mask_i);

    if (ROWS > 1) begin : gen_rows
      assign wr_row = ROW_W'(wr_addr_i >> TILE_ADDR_W);
      assign rd_row = ROW_W'(rd_addr_i >> TILE_ADDR_W);
    end else begin : gen_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    // Every shape of a family has the same pins, so one pin list serves all of them. A
    // single-port tile is enabled by the read enable, which its caller holds high for writes.
    `define DLP_RAM_REGFILE(name) \
    name u_macro ( \
        .rclk     (clk_i), \
        .wclk     (clk_i), \
        .ren_in   (tile_rd_en[row]), \
        .wen_in   (tile_wr_en[row]), \
        .raddr_in (tile_rd_addr), \
        .waddr_in (tile_wr_addr), \
        .wdata_in (tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]), \
        .wmask_in (tile_wr_mask[col*TILE_WIDTH+:TILE_WIDTH]), \
        .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]) \
    )
    `define DLP_RAM_SRAM(name) \
    name u_macro ( \
        .clk    (clk_i), \
        .ce_in  (tile_rd_en[row]), \
        .we_in  (wr_en_i), \
        .addr_in(tile_rd_addr), \
        .wd_in  (tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]), \
        .rd_out (tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH]) \
    )

    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      assign tile_wr_en[row] = wr_en_i && (wr_row == ROW_W'(row));
      assign tile_rd_en[row] = rd_en_i && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : gen_col
        if (SHAPE == 0) begin : gen_128x64
          `DLP_RAM_REGFILE(fakeregfile_128x64);
        end else if (SHAPE == 1) begin : gen_64x64
          `DLP_RAM_REGFILE(fakeregfile_64x64);
        end else if (SHAPE == 2) begin : gen_32x46
          `DLP_RAM_REGFILE(fakeregfile_32x46);
        end else if (SHAPE == 3) begin : gen_sram_256x256
          `DLP_RAM_SRAM(fakeram7_256x256);
        end else if (SHAPE == 4) begin : gen_sram_64x256
          `DLP_RAM_SRAM(fakeram7_64x256);
        end else if (SHAPE == 5) begin : gen_sram_128x64
          `DLP_RAM_SRAM(fakeram7_128x64);
        end else if (SHAPE == 6) begin : gen_sram_256x32
          `DLP_RAM_SRAM(fakeram7_256x32);
        end else begin : gen_sram_2048x39
          `DLP_RAM_SRAM(fakeram7_2048x39);
        end
      end
    end

    `undef DLP_RAM_REGFILE
    `undef DLP_RAM_SRAM

    // row select, held with the macro outputs
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = tile_rd_data[rd_row_q][WIDTH-1:0];
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : gen_model
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

endmodule
