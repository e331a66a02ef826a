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

`ifdef DLP_RAM_MACROS
  // arrays up to this size stay in flops
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam bit USE_MACRO = WIDTH * DEPTH > MACRO_MIN_BITS;

  // single-port shapes, area in 0.001 um2
  localparam int unsigned SHAPES = 5;
  localparam int unsigned SHAPE_DEPTH[SHAPES] = '{256, 64, 128, 256, 2048};
  localparam int unsigned SHAPE_WIDTH[SHAPES] = '{256, 256, 64, 32, 39};
  localparam int unsigned SHAPE_AREA[SHAPES] = '{2751883, 1517411, 343985, 343985, 3353857};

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

    logic [TILE_ADDR_W-1:0]            tile_addr;
    logic [      PAD_W-1:0]            tile_wr_data;
    logic [       ROWS-1:0][PAD_W-1:0] tile_rd_data;
    logic [       ROWS-1:0]            tile_en;
    logic [      ROW_W-1:0]            row;
    logic [      ROW_W-1:0]            rd_row_q;

    // address split
    assign tile_addr = TILE_ADDR_W'(addr_i[LOW_W-1:0]);
    assign tile_wr_data = PAD_W'(wr_data_i);

    if (ROWS > 1) begin : gen_rows
      assign row = ROW_W'(addr_i >> TILE_ADDR_W);
    end else begin : gen_one_row
      assign row = '0;
    end

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : gen_row
      assign tile_en[tile_row] = en_i && (row == ROW_W'(tile_row));

      for (genvar col = 0; col < COLS; col++) begin : gen_col
        if (SHAPE == 0) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk(clk_i),
              .ce_in(tile_en[tile_row]),
              .we_in(wr_en_i),
              .addr_in(tile_addr),
              .wd_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rd_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 1) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk(clk_i),
              .ce_in(tile_en[tile_row]),
              .we_in(wr_en_i),
              .addr_in(tile_addr),
              .wd_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rd_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 2) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk(clk_i),
              .ce_in(tile_en[tile_row]),
              .we_in(wr_en_i),
              .addr_in(tile_addr),
              .wd_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rd_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 3) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk(clk_i),
              .ce_in(tile_en[tile_row]),
              .we_in(wr_en_i),
              .addr_in(tile_addr),
              .wd_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rd_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk(clk_i),
              .ce_in(tile_en[tile_row]),
              .we_in(wr_en_i),
              .addr_in(tile_addr),
              .wd_in(tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out(tile_rd_data[tile_row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // row select, held with the macro outputs
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        rd_row_q <= row;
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
  end

endmodule
