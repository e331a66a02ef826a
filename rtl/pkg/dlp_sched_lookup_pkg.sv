package dlp_sched_lookup_pkg;
  import dlp_pkg::*;
  import dlp_bg_pkg::*;
  import dlp_sched_pkg::*;

  localparam int unsigned ENTRY_W = SCHED_ENTRY_W;

  // table lookups, out-of-range indices read entry 0
  function automatic logic [ENTRY_W-1:0] lstart(input logic bg, input logic [LAYER_W:0] layer);
    if (bg) begin
      return int'(layer) <= BG2_ROWS ? SCHED_BG2_LSTART[$clog2(BG2_ROWS+1)'(layer)] : '0;
    end
    return int'(layer) <= BG1_ROWS ? SCHED_BG1_LSTART[$clog2(BG1_ROWS+1)'(layer)] : '0;
  endfunction

  function automatic logic [ENTRY_W-1:0] rd_entry(input logic bg, input logic [ENTRY_W-1:0] slot);
    if (bg) begin
      return int'(slot) < BG2_NNZ ? SCHED_BG2_RD[$clog2(BG2_NNZ)'(slot)] : '0;
    end
    return int'(slot) < BG1_NNZ ? SCHED_BG1_RD[$clog2(BG1_NNZ)'(slot)] : '0;
  endfunction

  function automatic logic [ENTRY_W-1:0] wr_entry(input logic bg, input logic [ENTRY_W-1:0] slot);
    if (bg) begin
      return int'(slot) < BG2_NNZ ? SCHED_BG2_WR[$clog2(BG2_NNZ)'(slot)] : '0;
    end
    return int'(slot) < BG1_NNZ ? SCHED_BG1_WR[$clog2(BG1_NNZ)'(slot)] : '0;
  endfunction

  function automatic logic [COL_W-1:0] entry_col(input logic bg, input logic [ENTRY_W-1:0] entry);
    if (bg) begin
      return int'(entry) < BG2_NNZ ? BG2_COL[$clog2(BG2_NNZ)'(entry)] : '0;
    end
    return int'(entry) < BG1_NNZ ? BG1_COL[$clog2(BG1_NNZ)'(entry)] : '0;
  endfunction

  function automatic logic [DEG_W-1:0] entry_pos(input logic bg, input logic [ENTRY_W-1:0] entry);
    if (bg) begin
      return int'(entry) < BG2_NNZ ? SCHED_BG2_POS[$clog2(BG2_NNZ)'(entry)] : '0;
    end
    return int'(entry) < BG1_NNZ ? SCHED_BG1_POS[$clog2(BG1_NNZ)'(entry)] : '0;
  endfunction

  function automatic logic [Z_W-1:0] entry_shift(input logic bg, input logic [ENTRY_W-1:0] entry,
                                                 input logic [ILS_W-1:0] ils);
    if (bg) begin
      return int'(entry) < BG2_NNZ ? BG2_SHIFT[$clog2(BG2_NNZ)'(entry)][ils] : '0;
    end
    return int'(entry) < BG1_NNZ ? BG1_SHIFT[$clog2(BG1_NNZ)'(entry)][ils] : '0;
  endfunction

endpackage
