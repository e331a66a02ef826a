module dlp_enc_parity_fv
  import dlp_pkg::*;
  import dlp_bg_pkg::*;
  import dlp_enc_intake_pkg::*;
  import dlp_enc_parity_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic         [      1:0]            load_valid_i,
    input dlp_enc_blk_t [      1:0]            load_blk_i,
    input logic         [      1:0]            load_bg_i,
    input logic         [      1:0][  Z_W-1:0] load_z_i,
    input logic         [      1:0][ILS_W-1:0] load_ils_i,
    input logic         [LANES-1:0]            rd_data_i
);

  localparam int unsigned ODD_BG1 = tbl_find(1'b0, core_odd_row(1'b0), tbl_sys(1'b0));
  localparam int unsigned ODD_BG2 = tbl_find(1'b1, core_odd_row(1'b1), tbl_sys(1'b1));

  // reset in the first cycle only
  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  assign rst_ni = !reset_q;

  dlp_enc_parity u_par (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_valid_i(load_valid_i),
      .load_ready_o(),
      .load_blk_i  (load_blk_i),
      .load_bg_i   (load_bg_i),
      .load_z_i    (load_z_i),
      .load_ils_i  (load_ils_i),
      .done_valid_o(),
      .done_blk_o  (),
      .rd_valid_o  (),
      .rd_buffer_o (),
      .rd_col_o    (),
      .rd_data_i   (rd_data_i),
      .wr_valid_o  (),
      .wr_buffer_o (),
      .wr_col_o    (),
      .wr_data_o   ()
  );

  function automatic int unsigned table_entries(input logic bg2);
    return bg2 ? BG2_NNZ : BG1_NNZ;
  endfunction

  function automatic int unsigned program_ops(input logic bg2);
    return bg2 ? PAR_LENGTH_BG2 : PAR_LENGTH_BG1;
  endfunction

  function automatic dlp_enc_par_op_t program_entry(input logic bg2, input int unsigned pc);
    if (pc >= program_ops(bg2)) begin
      return '0;
    end
    return bg2 ? PAR_PROG_BG2[pc] : PAR_PROG_BG1[pc];
  endfunction

  // an op reads a table entry of its base graph, and a core op the odd entry of the core
  function automatic logic op_ok(input logic bg2, input dlp_enc_par_op_t op);
    return int'(op.entry) < table_entries(bg2)
        && (op.kind != PAR_CORE || int'(op.entry) == (bg2 ? ODD_BG2 : ODD_BG1));
  endfunction

  logic [1:0] fetch;

  assign fetch = u_par.fetch;

  // the lookups stay within the program and the shift table, and where rows 0 and 3 of the
  // first core column shift by 1 the odd row does not shift
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    a_program_pc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !fetch[ctx] || int'(u_par.pc_q[ctx]) < program_ops(u_par.bg_q[ctx]));
  end

  a_table_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_par.valid_s1 || u_par.op_s1.kind == PAR_COPY
      || int'(u_par.op_s1.entry) < table_entries(u_par.bg_q[u_par.ctx_s1]));
  a_core_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_par.valid_s5 && u_par.kind_s5 == PAR_CORE && u_par.a_s5) || u_par.shift_s5 == '0);

`ifdef FV_PAR_INV

  // induction invariants, with every op in flight taken from the program of its context
  logic [8:0] stage_valid;
  logic [8:0] stage_ctx;

  assign stage_valid = {
    u_par.valid_s9,
    u_par.valid_s8,
    u_par.valid_s7,
    u_par.valid_s6,
    u_par.valid_s5,
    u_par.valid_s4,
    u_par.valid_s3,
    u_par.valid_s2,
    u_par.valid_s1
  };
  assign stage_ctx = {
    u_par.ctx_s9,
    u_par.ctx_s8,
    u_par.ctx_s7,
    u_par.ctx_s6,
    u_par.ctx_s5,
    u_par.ctx_s4,
    u_par.ctx_s3,
    u_par.ctx_s2,
    u_par.ctx_s1
  };

  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_inv_ctx
    a_inv_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_par.active_q[ctx] || u_par.issued_all_q[ctx] || (u_par.op_valid_q[ctx]
        ? (u_par.pc_q[ctx] != '0 && int'(u_par.pc_q[ctx]) <= program_ops(u_par.bg_q[ctx])
        && u_par.op_q[ctx] == program_entry(u_par.bg_q[ctx], int'(u_par.pc_q[ctx]) - 1))
        : u_par.pc_q[ctx] == '0));
  end

  for (genvar stage = 0; stage < 9; stage++) begin : g_inv_stage
    a_inv_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !stage_valid[stage] || u_par.active_q[stage_ctx[stage]]);
  end

  a_inv_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_par.valid_s1 || op_ok(u_par.bg_q[u_par.ctx_s1], u_par.op_s1));
  a_inv_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_par.valid_s2 && u_par.kind_s2 == PAR_CORE && u_par.a_s2 && u_par.shift_s2 != '0)
      && !(u_par.valid_s3 && u_par.kind_s3 == PAR_CORE && u_par.a_s3 && u_par.shift_s3 != '0)
      && !(u_par.valid_s4 && u_par.kind_s4 == PAR_CORE && u_par.a_s4 && u_par.shift_s4 != '0));

`endif

endmodule
