module dlp_enc_parity_chk
  import dlp_pkg::*;
  import dlp_bg_pkg::*;
  import dlp_enc_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              [           1:0]               fetch_i,
    input logic              [           1:0][PAR_PC_W-1:0] pc_i,
    input logic              [           1:0]               bg_i,
    input logic                                             valid_s1_i,
    input logic                                             ctx_s1_i,
    input dlp_enc_par_kind_e                                kind_s1_i,
    input logic              [BG_ENTRY_W-1:0]               entry_s1_i,
    input logic                                             valid_s5_i,
    input dlp_enc_par_kind_e                                kind_s5_i,
    input logic                                             a_s5_i,
    input logic              [       Z_W-1:0]               shift_s5_i
);

  function automatic int unsigned program_ops(input logic bg2);
    return bg2 ? PAR_LENGTH_BG2 : PAR_LENGTH_BG1;
  endfunction

  function automatic int unsigned table_entries(input logic bg2);
    return bg2 ? BG2_NNZ : BG1_NNZ;
  endfunction

  // enc_parity, the lookups stay within the program and the shift table
  for (genvar ctx = 0; ctx < 2; ctx++) begin : g_ctx
    a_program_pc :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fetch_i[ctx] |-> int'(pc_i[ctx]) < program_ops(
        bg_i[ctx]
    ));
  end

  a_table_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s1_i && kind_s1_i != PAR_COPY |-> int'(entry_s1_i) < table_entries(
      bg_i[ctx_s1_i]
  ));

  // where rows 0 and 3 of the first core column shift by 1, the odd row does not shift
  a_core_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s5_i && kind_s5_i == PAR_CORE && a_s5_i |-> shift_s5_i == '0);

endmodule

bind dlp_enc_parity dlp_enc_parity_chk u_enc_parity_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fetch_i   (fetch),
    .pc_i      (pc_q),
    .bg_i      (bg_q),
    .valid_s1_i(valid_s1),
    .ctx_s1_i  (ctx_s1),
    .kind_s1_i (op_s1.kind),
    .entry_s1_i(op_s1.entry),
    .valid_s5_i(valid_s5),
    .kind_s5_i (kind_s5),
    .a_s5_i    (a_s5),
    .shift_s5_i(shift_s5)
);
