// Reduced base graphs for the formal runs, in the layout of the generated dlp_bg_pkg.
// verilog_format: off
package dlp_bg_pkg;

  localparam int unsigned LIFTING_SETS = 8;
  localparam int unsigned BG_SHIFT_W = 9;
  localparam int unsigned BG_ENTRY_W = 9;
  localparam int unsigned BG_ROW_W = 6;
  localparam int unsigned BG_COL_W = 7;
  localparam int unsigned BG_DEG_W = 5;

  // bg1
  localparam int unsigned BG1_ROWS = 3;
  localparam int unsigned BG1_COLS = 6;
  localparam int unsigned BG1_NNZ = 11;

  localparam logic [BG_ROW_W-1:0] BG1_ROW[BG1_NNZ] = '{
      6'd0, 6'd0, 6'd0, 6'd0, 6'd1, 6'd1, 6'd1, 6'd2, 6'd2, 6'd2, 6'd2
  };
  localparam logic [BG_COL_W-1:0] BG1_COL[BG1_NNZ] = '{
      7'd0, 7'd1, 7'd2, 7'd3, 7'd0, 7'd2, 7'd4, 7'd1, 7'd3, 7'd4, 7'd5
  };
  localparam logic [BG_SHIFT_W-1:0] BG1_SHIFT[BG1_NNZ][LIFTING_SETS] = '{
      '{9'd0, 9'd3, 9'd7, 9'd12, 9'd1, 9'd9, 9'd14, 9'd5},
      '{9'd6, 9'd0, 9'd11, 9'd2, 9'd13, 9'd4, 9'd8, 9'd15},
      '{9'd10, 9'd14, 9'd0, 9'd7, 9'd3, 9'd12, 9'd1, 9'd6},
      '{9'd13, 9'd5, 9'd9, 9'd0, 9'd15, 9'd2, 9'd11, 9'd4},
      '{9'd4, 9'd12, 9'd2, 9'd8, 9'd0, 9'd14, 9'd6, 9'd10},
      '{9'd15, 9'd1, 9'd13, 9'd5, 9'd10, 9'd0, 9'd3, 9'd9},
      '{9'd2, 9'd8, 9'd4, 9'd14, 9'd6, 9'd11, 9'd0, 9'd13},
      '{9'd9, 9'd6, 9'd15, 9'd3, 9'd12, 9'd7, 9'd10, 9'd0},
      '{9'd7, 9'd11, 9'd5, 9'd13, 9'd2, 9'd15, 9'd9, 9'd1},
      '{9'd12, 9'd2, 9'd8, 9'd10, 9'd14, 9'd5, 9'd13, 9'd3},
      '{9'd1, 9'd15, 9'd6, 9'd11, 9'd7, 9'd3, 9'd12, 9'd8}
  };
  localparam logic [BG_ENTRY_W-1:0] BG1_ROW_START[BG1_ROWS + 1] = '{9'd0, 9'd4, 9'd7, 9'd11};
  localparam logic [BG_DEG_W-1:0] BG1_ROW_DEG[BG1_ROWS] = '{5'd4, 5'd3, 5'd4};

  // bg2
  localparam int unsigned BG2_ROWS = 2;
  localparam int unsigned BG2_COLS = 4;
  localparam int unsigned BG2_NNZ = 6;

  localparam logic [BG_ROW_W-1:0] BG2_ROW[BG2_NNZ] = '{6'd0, 6'd0, 6'd0, 6'd1, 6'd1, 6'd1};
  localparam logic [BG_COL_W-1:0] BG2_COL[BG2_NNZ] = '{7'd0, 7'd1, 7'd2, 7'd1, 7'd2, 7'd3};
  localparam logic [BG_SHIFT_W-1:0] BG2_SHIFT[BG2_NNZ][LIFTING_SETS] = '{
      '{9'd5, 9'd0, 9'd9, 9'd14, 9'd3, 9'd11, 9'd7, 9'd2},
      '{9'd11, 9'd7, 9'd0, 9'd4, 9'd15, 9'd1, 9'd13, 9'd9},
      '{9'd3, 9'd13, 9'd6, 9'd0, 9'd8, 9'd15, 9'd2, 9'd12},
      '{9'd14, 9'd4, 9'd12, 9'd9, 9'd0, 9'd6, 9'd10, 9'd1},
      '{9'd8, 9'd10, 9'd1, 9'd15, 9'd5, 9'd0, 9'd4, 9'd14},
      '{9'd0, 9'd2, 9'd14, 9'd6, 9'd11, 9'd9, 9'd0, 9'd7}
  };
  localparam logic [BG_ENTRY_W-1:0] BG2_ROW_START[BG2_ROWS + 1] = '{9'd0, 9'd3, 9'd6};
  localparam logic [BG_DEG_W-1:0] BG2_ROW_DEG[BG2_ROWS] = '{5'd3, 5'd3};

endpackage
