module dlp_ram_1r1w_mask #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk_i,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic [        WIDTH-1:0] wr_mask_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o
);

`ifdef DLP_RAM_MACROS
  // arrays up to this size stay in flops
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_MIN_BITS;

  // register file shapes, area in 0.001 um2
  localparam int unsigned SHAPES = 3;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{128, 64, 32};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{64, 64, 46};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{275188, 229324, 82413};

  function automatic int unsigned tile_area(int unsigned tile_depth, int unsigned tile_width,
                                            int unsigned macro_area);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width) *
        macro_area;
  endfunction

  function automatic int unsigned smallest_shape();
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = tile_area(SHAPE_DEPTH[0], SHAPE_WIDTH[0], SHAPE_AREA[0]);
    for (int unsigned shape = 1; shape < SHAPES; shape++) begin
      area = tile_area(SHAPE_DEPTH[shape], SHAPE_WIDTH[shape], SHAPE_AREA[shape]);
      if (area < best_area) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (USE_MACRO) begin : gen_macro
    localparam int unsigned SHAPE = smallest_shape();
    localparam int unsigned TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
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

    for (genvar row = 0; row < ROWS; row++) begin : gen_row
      assign tile_wr_en[row] = wr_en_i && (wr_row == ROW_W'(row));
      assign tile_rd_en[row] = rd_en_i && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : gen_col
        if (SHAPE == 0) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(tile_rd_en[row]),
              .wen_in(tile_wr_en[row]),
              .raddr_in(tile_rd_addr),
              .waddr_in(tile_wr_addr),
              .wdata_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in(tile_wr_mask[col*TILE_WIDTH+:TILE_WIDTH]),
              .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(tile_rd_en[row]),
              .wen_in(tile_wr_en[row]),
              .raddr_in(tile_rd_addr),
              .waddr_in(tile_wr_addr),
              .wdata_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in(tile_wr_mask[col*TILE_WIDTH+:TILE_WIDTH]),
              .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk_i),
              .wclk(clk_i),
              .ren_in(tile_rd_en[row]),
              .wen_in(tile_wr_en[row]),
              .raddr_in(tile_rd_addr),
              .waddr_in(tile_wr_addr),
              .wdata_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in(tile_wr_mask[col*TILE_WIDTH+:TILE_WIDTH]),
              .rdata_out(tile_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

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
