// Schedules of the reduced base graphs for the formal runs, in the layout of the generated
// dlp_sched_pkg. The read and write orders differ so that layers wait on each other's writes.
// verilog_format: off
package dlp_sched_pkg;

  localparam int unsigned SCHED_ENTRY_W = 9;
  localparam int unsigned SCHED_ROW_W = 6;
  localparam int unsigned SCHED_DEG_W = 5;

  // longest layer, the "one layer" of the start bound
  localparam int unsigned SCHED_DEG_MAX = 4;

  // bg1
  localparam logic [SCHED_ROW_W-1:0] SCHED_BG1_LAYER[dlp_bg_pkg::BG1_ROWS] = '{6'd0, 6'd2, 6'd1};
  localparam logic [SCHED_ENTRY_W-1:0] SCHED_BG1_LSTART[dlp_bg_pkg::BG1_ROWS + 1] = '{
      9'd0, 9'd4, 9'd8, 9'd11
  };
  localparam logic [SCHED_ENTRY_W-1:0] SCHED_BG1_RD[dlp_bg_pkg::BG1_NNZ] = '{
      9'd2, 9'd0, 9'd3, 9'd1, 9'd9, 9'd7, 9'd10, 9'd8, 9'd4, 9'd6, 9'd5
  };
  localparam logic [SCHED_ENTRY_W-1:0] SCHED_BG1_WR[dlp_bg_pkg::BG1_NNZ] = '{
      9'd0, 9'd2, 9'd1, 9'd3, 9'd7, 9'd9, 9'd8, 9'd10, 9'd5, 9'd4, 9'd6
  };
  localparam logic [SCHED_DEG_W-1:0] SCHED_BG1_POS[dlp_bg_pkg::BG1_NNZ] = '{
      5'd1, 5'd3, 5'd0, 5'd2, 5'd0, 5'd2, 5'd1, 5'd1, 5'd3, 5'd0, 5'd2
  };

  // bg2
  localparam logic [SCHED_ROW_W-1:0] SCHED_BG2_LAYER[dlp_bg_pkg::BG2_ROWS] = '{6'd1, 6'd0};
  localparam logic [SCHED_ENTRY_W-1:0] SCHED_BG2_LSTART[dlp_bg_pkg::BG2_ROWS + 1] = '{
      9'd0, 9'd3, 9'd6
  };
  localparam logic [SCHED_ENTRY_W-1:0] SCHED_BG2_RD[dlp_bg_pkg::BG2_NNZ] = '{
      9'd5, 9'd3, 9'd4, 9'd1, 9'd2, 9'd0
  };
  localparam logic [SCHED_ENTRY_W-1:0] SCHED_BG2_WR[dlp_bg_pkg::BG2_NNZ] = '{
      9'd3, 9'd4, 9'd5, 9'd2, 9'd0, 9'd1
  };
  localparam logic [SCHED_DEG_W-1:0] SCHED_BG2_POS[dlp_bg_pkg::BG2_NNZ] = '{
      5'd2, 5'd0, 5'd1, 5'd1, 5'd2, 5'd0
  };

endpackage
