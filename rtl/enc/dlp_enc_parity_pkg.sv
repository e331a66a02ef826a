package dlp_enc_parity_pkg;
  import dlp_pkg::*;
  import dlp_bg_pkg::*;

  // rotation applied to the column an op reads
  typedef enum logic [1:0] {
    PAR_ROT     = 2'd0,
    PAR_ROT_INV = 2'd1,
    PAR_CORE    = 2'd2,
    PAR_COPY    = 2'd3
  } dlp_enc_par_kind_e;

  // one circulant: rotate a column into the accumulator, and on the last op of a group write
  // the accumulator to column dest. A barrier op waits until the earlier ops have written.
  typedef struct packed {
    logic [COL_W-1:0]      col;
    logic [BG_ENTRY_W-1:0] entry;
    dlp_enc_par_kind_e     kind;
    logic                  first;
    logic                  last;
    logic [COL_W-1:0]      dest;
    logic                  barrier;
    logic                  fin;
  } dlp_enc_par_op_t;

  localparam int unsigned PAR_OPS_MAX = 512;
  localparam int unsigned PAR_PC_W = $clog2(PAR_OPS_MAX);
  localparam int unsigned CORE_COLS = 4;

  typedef dlp_enc_par_op_t [PAR_OPS_MAX-1:0] dlp_enc_par_prog_t;

  // base-graph tables by base graph
  function automatic int unsigned tbl_rows(input bit bg2);
    return bg2 ? BG2_ROWS : BG1_ROWS;
  endfunction

  function automatic int unsigned tbl_sys(input bit bg2);
    return bg2 ? 10 : 22;
  endfunction

  function automatic int unsigned tbl_start(input bit bg2, input int unsigned row);
    if (bg2) begin
      return (row <= BG2_ROWS) ? int'(BG2_ROW_START[row]) : dlp_bg_pkg::BG2_NNZ;
    end
    return (row <= BG1_ROWS) ? int'(BG1_ROW_START[row]) : dlp_bg_pkg::BG1_NNZ;
  endfunction

  function automatic int unsigned tbl_col(input bit bg2, input int unsigned entry);
    if (bg2) begin
      return (entry < dlp_bg_pkg::BG2_NNZ) ? int'(BG2_COL[entry]) : 0;
    end
    return (entry < dlp_bg_pkg::BG1_NNZ) ? int'(BG1_COL[entry]) : 0;
  endfunction

  function automatic int unsigned tbl_shift(input bit bg2, input int unsigned entry,
                                            input int unsigned set);
    if (set >= LIFTING_SETS) begin
      return 0;
    end
    if (bg2) begin
      return (entry < dlp_bg_pkg::BG2_NNZ) ? int'(BG2_SHIFT[entry][set]) : 0;
    end
    return (entry < dlp_bg_pkg::BG1_NNZ) ? int'(BG1_SHIFT[entry][set]) : 0;
  endfunction

  // entry of a row in a given column, 0 when there is none
  function automatic int unsigned tbl_find(input bit bg2, input int unsigned row,
                                           input int unsigned col);
    for (int unsigned entry = tbl_start(bg2, row); entry < tbl_start(bg2, row + 1); entry++) begin
      if (tbl_col(bg2, entry) == col) begin
        return entry;
      end
    end
    return 0;
  endfunction

  // the core row whose first-column shift is left when the four core rows are added
  function automatic int unsigned core_odd_row(input bit bg2);
    return bg2 ? 2 : 1;
  endfunction

  // the dual-diagonal core the program relies on: rows 0 and 3 share a first-column shift of
  // 0 or 1, every other core and extension circulant is the identity
  function automatic bit core_layout_ok(input bit bg2);
    int unsigned kb;
    logic [CORE_COLS-1:0] expected[CORE_COLS];
    logic [CORE_COLS-1:0] seen;
    bit ok;
    kb = tbl_sys(bg2);
    expected[0] = 4'b0011;
    expected[1] = bg2 ? 4'b0110 : 4'b0111;
    expected[2] = bg2 ? 4'b1101 : 4'b1100;
    expected[3] = 4'b1001;
    ok = 1'b1;
    for (int unsigned row = 0; row < tbl_rows(bg2); row++) begin
      seen = '0;
      for (int unsigned entry = tbl_start(bg2, row); entry < tbl_start(bg2, row + 1); entry++) begin
        int unsigned col;
        col = tbl_col(bg2, entry);
        if (row < CORE_COLS) begin
          if (col >= kb + CORE_COLS) begin
            ok = 1'b0;
          end else if (col >= kb) begin
            seen[col-kb] = 1'b1;
            for (int unsigned set = 0; set < LIFTING_SETS; set++) begin
              if (col > kb && tbl_shift(bg2, entry, set) != 0) begin
                ok = 1'b0;
              end
              if (col == kb && row != core_odd_row(bg2) && tbl_shift(bg2, entry, set) > 1) begin
                ok = 1'b0;
              end
            end
          end
        end else if (col == kb + row) begin
          if (entry != tbl_start(bg2, row + 1) - 1) begin
            ok = 1'b0;
          end
          for (int unsigned set = 0; set < LIFTING_SETS; set++) begin
            if (tbl_shift(bg2, entry, set) != 0) begin
              ok = 1'b0;
            end
          end
        end else if (col >= kb + CORE_COLS) begin
          ok = 1'b0;
        end
      end
      if (row < CORE_COLS && seen != expected[row]) begin
        ok = 1'b0;
      end
    end
    for (int unsigned set = 0; set < LIFTING_SETS; set++) begin
      if (tbl_shift(
              bg2, tbl_find(bg2, 0, kb), set
          ) != tbl_shift(
              bg2, tbl_find(bg2, 3, kb), set
          )) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic dlp_enc_par_op_t make_op(
      input int unsigned col, input int unsigned entry, input dlp_enc_par_kind_e kind,
      input bit first, input bit last, input int unsigned dest, input bit barrier);
    dlp_enc_par_op_t op;
    if (col >= COLS_MAX || dest >= COLS_MAX || entry >= 2 ** BG_ENTRY_W) begin
      return '0;
    end
    op.col = COL_W'(col);
    op.entry = BG_ENTRY_W'(entry);
    op.kind = kind;
    op.first = first;
    op.last = last;
    op.dest = COL_W'(dest);
    op.barrier = barrier;
    op.fin = 1'b0;
    return op;
  endfunction

  // lambda_r of core row r goes to column kb + 4 + r until extension row r + 4 overwrites it.
  // p0 = rot^-1(sum of lambda, s) with s the shift left over in the sum, and with a the shift of
  // rows 0 and 3, q = rot(p0, a) = rot^-1(sum of lambda, s - a) gives p1 = lambda_0 + q,
  // p3 = lambda_3 + q and p2 from row 2 (base graph 1) or row 1 (base graph 2).
  function automatic dlp_enc_par_prog_t build_program(input bit bg2);
    dlp_enc_par_prog_t prog;
    int unsigned n;
    int unsigned kb;
    int unsigned lambda;
    int unsigned odd_entry;
    int unsigned last_entry;
    bit first;
    for (int unsigned index = 0; index < PAR_OPS_MAX; index++) begin
      prog[index] = '0;
    end
    n = 0;
    kb = tbl_sys(bg2);
    lambda = kb + CORE_COLS;
    odd_entry = tbl_find(bg2, core_odd_row(bg2), kb);

    // core rows over the systematic columns
    for (int unsigned row = 0; row < CORE_COLS; row++) begin
      last_entry = 0;
      for (int unsigned entry = tbl_start(bg2, row); entry < tbl_start(bg2, row + 1); entry++) begin
        if (tbl_col(bg2, entry) < kb) begin
          last_entry = entry;
        end
      end
      first = 1'b1;
      for (int unsigned entry = tbl_start(bg2, row); entry < tbl_start(bg2, row + 1); entry++) begin
        if (tbl_col(bg2, entry) < kb) begin
          prog[n] = make_op(tbl_col(bg2, entry), entry, PAR_ROT, first, entry == last_entry,
                            lambda + row, 1'b0);
          first = 1'b0;
          n++;
        end
      end
    end

    // core solve
    for (int unsigned row = 0; row < CORE_COLS; row++) begin
      prog[n] = make_op(lambda + row, odd_entry, PAR_ROT_INV, row == 0, row == CORE_COLS - 1, kb,
                        row == 0);
      n++;
    end
    for (int unsigned target = 1; target < CORE_COLS; target++) begin
      int unsigned dest;
      dest = (target == 1) ? kb + 1 : (target == 2) ? kb + 3 : kb + 2;
      if (target == 1) begin
        prog[n] = make_op(lambda, 0, PAR_COPY, 1'b1, 1'b0, dest, 1'b0);
        n++;
      end else if (target == 2) begin
        prog[n] = make_op(lambda + 3, 0, PAR_COPY, 1'b1, 1'b0, dest, 1'b0);
        n++;
      end else begin
        prog[n] = make_op(bg2 ? lambda + 1 : lambda + 2, 0, PAR_COPY, 1'b1, 1'b0, dest, 1'b0);
        n++;
        prog[n] = make_op(bg2 ? lambda : lambda + 3, 0, PAR_COPY, 1'b0, 1'b0, dest, 1'b0);
        n++;
      end
      for (int unsigned row = 0; row < CORE_COLS; row++) begin
        prog[n] =
            make_op(lambda + row, odd_entry, PAR_CORE, 1'b0, row == CORE_COLS - 1, dest, 1'b0);
        n++;
      end
    end

    // extension rows, each ending on its own identity column
    for (int unsigned row = CORE_COLS; row < tbl_rows(bg2); row++) begin
      first = 1'b1;
      for (
          int unsigned entry = tbl_start(bg2, row); entry < tbl_start(bg2, row + 1) - 1; entry++
      ) begin
        prog[n] = make_op(
            tbl_col(
                bg2, entry
            ),
            entry,
            PAR_ROT,
            first,
            entry == tbl_start(
                bg2, row + 1
            ) - 2,
            kb + row,
            first && row == CORE_COLS
        );
        first = 1'b0;
        n++;
      end
    end
    prog[n-1].fin = 1'b1;
    return prog;
  endfunction

  function automatic int unsigned program_length(input dlp_enc_par_prog_t prog);
    for (int unsigned index = 0; index < PAR_OPS_MAX; index++) begin
      if (prog[index].fin) begin
        return index + 1;
      end
    end
    return 0;
  endfunction

  localparam dlp_enc_par_prog_t PAR_PROG_BG1 = build_program(1'b0);
  localparam dlp_enc_par_prog_t PAR_PROG_BG2 = build_program(1'b1);
  localparam int unsigned PAR_LENGTH_BG1 = program_length(PAR_PROG_BG1);
  localparam int unsigned PAR_LENGTH_BG2 = program_length(PAR_PROG_BG2);
  localparam bit PAR_LAYOUT_OK = core_layout_ok(1'b0) && core_layout_ok(1'b1);

  // shift of rows 0 and 3 in the first core column, 0 or 1 in every lifting set
  function automatic logic [LIFTING_SETS-1:0] core_row0_shifts(input bit bg2);
    logic [LIFTING_SETS-1:0] shifts;
    for (int unsigned set = 0; set < LIFTING_SETS; set++) begin
      shifts[set] = tbl_shift(bg2, tbl_find(bg2, 0, tbl_sys(bg2)), set) != 0;
    end
    return shifts;
  endfunction

  localparam logic [LIFTING_SETS-1:0] PAR_A_BG1 = core_row0_shifts(1'b0);
  localparam logic [LIFTING_SETS-1:0] PAR_A_BG2 = core_row0_shifts(1'b1);

endpackage
