module dlp_enc_parity
  import dlp_pkg::*;
  import dlp_bg_pkg::*;
  import dlp_enc_intake_pkg::*;
  import dlp_enc_parity_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // code blocks whose systematic columns are written, per ring
    input  logic         [1:0]            load_valid_i,
    output logic         [1:0]            load_ready_o,
    input  dlp_enc_blk_t [1:0]            load_blk_i,
    input  logic         [1:0]            load_bg_i,
    input  logic         [1:0][  Z_W-1:0] load_z_i,
    input  logic         [1:0][ILS_W-1:0] load_ils_i,
    output logic         [1:0]            done_valid_o,
    output dlp_enc_blk_t [1:0]            done_blk_o,

    // codeword buffers, read data two cycles after the request
    output logic                 rd_valid_o,
    output logic [ENC_BUF_W-1:0] rd_buffer_o,
    output logic [    COL_W-1:0] rd_col_o,
    input  logic [    LANES-1:0] rd_data_i,
    output logic                 wr_valid_o,
    output logic [ENC_BUF_W-1:0] wr_buffer_o,
    output logic [    COL_W-1:0] wr_col_o,
    output logic [    LANES-1:0] wr_data_o
);

  if (!PAR_LAYOUT_OK) begin : g_layout_check
    $error("dlp_enc_parity: the base graphs do not have the dual-diagonal core it solves");
  end

  localparam int unsigned CTX = 2;

  // contexts, one per ring
  logic            [CTX-1:0]               active_q;
  dlp_enc_blk_t    [CTX-1:0]               blk_q;
  logic            [CTX-1:0]               bg_q;
  logic            [CTX-1:0][     Z_W-1:0] z_q;
  logic            [CTX-1:0][   ILS_W-1:0] ils_q;
  logic            [CTX-1:0][PAR_PC_W-1:0] pc_q;
  dlp_enc_par_op_t [CTX-1:0]               op_q;
  logic            [CTX-1:0]               op_valid_q;
  logic            [CTX-1:0]               issued_all_q;
  logic            [CTX-1:0][   LANES-1:0] acc_q;

  // pipeline: s1 op, s2 raw shift, s3 to s5 modulo ladder with the read issued from s4,
  // s6 rotation in, s8 rotation out and accumulate, s9 write
  logic valid_s1, valid_s2, valid_s3, valid_s4, valid_s5, valid_s6, valid_s7, valid_s8, valid_s9;
  logic ctx_s1, ctx_s2, ctx_s3, ctx_s4, ctx_s5, ctx_s6, ctx_s7, ctx_s8, ctx_s9;
  dlp_enc_par_op_t op_s1;
  dlp_enc_par_kind_e kind_s2, kind_s3, kind_s4, kind_s5;
  logic [COL_W-1:0] col_s2, col_s3, col_s4;
  logic first_s2, first_s3, first_s4, first_s5, first_s6, first_s7, first_s8;
  logic last_s2, last_s3, last_s4, last_s5, last_s6, last_s7, last_s8;
  logic [COL_W-1:0] dest_s2, dest_s3, dest_s4, dest_s5, dest_s6, dest_s7, dest_s8;
  logic a_s2, a_s3, a_s4, a_s5;
  logic [Z_W-1:0] shift_s2, shift_s3, shift_s4, shift_s5;
  logic [Z_W-1:0] amount_s6;
  logic inverse_s6;

  // an op of a context in flight
  logic [CTX-1:0] in_flight;

  always_comb begin
    for (int ctx = 0; ctx < CTX; ctx++) begin
      in_flight[ctx] = (valid_s1 && ctx_s1 == ctx[0]) || (valid_s2 && ctx_s2 == ctx[0])
          || (valid_s3 && ctx_s3 == ctx[0]) || (valid_s4 && ctx_s4 == ctx[0])
          || (valid_s5 && ctx_s5 == ctx[0]) || (valid_s6 && ctx_s6 == ctx[0])
          || (valid_s7 && ctx_s7 == ctx[0]) || (valid_s8 && ctx_s8 == ctx[0])
          || (valid_s9 && ctx_s9 == ctx[0]);
    end
  end

  // issue, high ring first at every circulant
  logic [CTX-1:0] can_issue;
  logic [CTX-1:0] issue;
  logic [CTX-1:0] fetch;
  logic [CTX-1:0] finish;
  logic [CTX-1:0] load;

  always_comb begin
    for (int ctx = 0; ctx < CTX; ctx++) begin
      can_issue[ctx] = active_q[ctx] && op_valid_q[ctx] && !issued_all_q[ctx]
          && (!op_q[ctx].barrier || !in_flight[ctx]);
      finish[ctx] = active_q[ctx] && issued_all_q[ctx] && !in_flight[ctx];
      load[ctx] = load_valid_i[ctx] && !active_q[ctx];
    end
    issue[PRIO_HI] = can_issue[PRIO_HI];
    issue[PRIO_LO] = can_issue[PRIO_LO] && !can_issue[PRIO_HI];
    for (int ctx = 0; ctx < CTX; ctx++) begin
      fetch[ctx] = active_q[ctx] && !issued_all_q[ctx] && !(issue[ctx] && op_q[ctx].fin)
          && (!op_valid_q[ctx] || issue[ctx]);
    end
  end

  assign load_ready_o = ~active_q;
  assign done_valid_o = finish;
  assign done_blk_o   = blk_q;

  function automatic dlp_enc_par_op_t program_op(input logic bg2, input logic [PAR_PC_W-1:0] pc);
    if (bg2) begin
      return (int'(pc) < PAR_LENGTH_BG2) ? PAR_PROG_BG2[pc] : '0;
    end
    return (int'(pc) < PAR_LENGTH_BG1) ? PAR_PROG_BG1[pc] : '0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      pc_q <= '0;
      op_valid_q <= '0;
      issued_all_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CTX; ctx++) begin
        if (load[ctx]) begin
          active_q[ctx] <= 1'b1;
          pc_q[ctx] <= '0;
          op_valid_q[ctx] <= 1'b0;
          issued_all_q[ctx] <= 1'b0;
        end else begin
          if (finish[ctx]) begin
            active_q[ctx] <= 1'b0;
          end
          if (fetch[ctx]) begin
            pc_q[ctx] <= pc_q[ctx] + 1'b1;
            op_valid_q[ctx] <= 1'b1;
          end else if (issue[ctx]) begin
            op_valid_q[ctx] <= 1'b0;
          end
          if (issue[ctx] && op_q[ctx].fin) begin
            issued_all_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int ctx = 0; ctx < CTX; ctx++) begin
      if (load[ctx]) begin
        blk_q[ctx] <= load_blk_i[ctx];
        bg_q[ctx]  <= load_bg_i[ctx];
        z_q[ctx]   <= load_z_i[ctx];
        ils_q[ctx] <= load_ils_i[ctx];
      end
      if (fetch[ctx]) begin
        op_q[ctx] <= program_op(bg_q[ctx], pc_q[ctx]);
      end
    end
  end

  // stage valids
  logic issue_any;
  logic issue_ctx;

  assign issue_any = |issue;
  assign issue_ctx = issue[PRIO_HI];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      valid_s1 <= issue_any;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
      valid_s6 <= valid_s5;
      valid_s7 <= valid_s6;
      valid_s8 <= valid_s7;
      valid_s9 <= valid_s8 && last_s8;
    end
  end

  // shift lookup and reduction
  function automatic logic [Z_W-1:0] table_shift(
      input logic bg2, input logic [BG_ENTRY_W-1:0] entry, input logic [ILS_W-1:0] set);
    if (bg2) begin
      return (int'(entry) < dlp_bg_pkg::BG2_NNZ) ?
          Z_W'(BG2_SHIFT[$clog2(dlp_bg_pkg::BG2_NNZ)'(entry)][set]) : '0;
    end
    return (int'(entry) < dlp_bg_pkg::BG1_NNZ) ? Z_W'(BG1_SHIFT[$clog2(
        dlp_bg_pkg::BG1_NNZ
    )'(entry)][set]) : '0;
  endfunction

  always_ff @(posedge clk_i) begin
    if (issue_any) begin
      ctx_s1 <= issue_ctx;
      op_s1  <= op_q[issue_ctx];
    end
    if (valid_s1) begin
      ctx_s2 <= ctx_s1;
      kind_s2 <= op_s1.kind;
      col_s2 <= op_s1.col;
      first_s2 <= op_s1.first;
      last_s2 <= op_s1.last;
      dest_s2 <= op_s1.dest;
      shift_s2 <= (op_s1.kind == PAR_COPY) ? '0 : table_shift(
          bg_q[ctx_s1], op_s1.entry, ils_q[ctx_s1]
      );
      a_s2 <= bg_q[ctx_s1] ? PAR_A_BG2[ils_q[ctx_s1]] : PAR_A_BG1[ils_q[ctx_s1]];
    end
    if (valid_s2) begin
      ctx_s3   <= ctx_s2;
      kind_s3  <= kind_s2;
      col_s3   <= col_s2;
      first_s3 <= first_s2;
      last_s3  <= last_s2;
      dest_s3  <= dest_s2;
      a_s3     <= a_s2;
      shift_s3 <= mod_z_steps(shift_s2, z_q[ctx_s2], 8, 6);
    end
    if (valid_s3) begin
      ctx_s4   <= ctx_s3;
      kind_s4  <= kind_s3;
      col_s4   <= col_s3;
      first_s4 <= first_s3;
      last_s4  <= last_s3;
      dest_s4  <= dest_s3;
      a_s4     <= a_s3;
      shift_s4 <= mod_z_steps(shift_s3, z_q[ctx_s3], 5, 3);
    end
    if (valid_s4) begin
      ctx_s5   <= ctx_s4;
      kind_s5  <= kind_s4;
      first_s5 <= first_s4;
      last_s5  <= last_s4;
      dest_s5  <= dest_s4;
      a_s5     <= a_s4;
      shift_s5 <= mod_z_steps(shift_s4, z_q[ctx_s4], 2, 0);
    end
    // the core ops rotate back by s - a, with a of 0 or 1
    if (valid_s5) begin
      ctx_s6     <= ctx_s5;
      first_s6   <= first_s5;
      last_s6    <= last_s5;
      dest_s6    <= dest_s5;
      inverse_s6 <= (kind_s5 == PAR_ROT_INV) || (kind_s5 == PAR_CORE);
      if (kind_s5 == PAR_CORE && a_s5) begin
        amount_s6 <= (shift_s5 == '0) ? z_q[ctx_s5] - 1'b1 : shift_s5 - 1'b1;
      end else begin
        amount_s6 <= shift_s5;
      end
    end
    if (valid_s6) begin
      ctx_s7   <= ctx_s6;
      first_s7 <= first_s6;
      last_s7  <= last_s6;
      dest_s7  <= dest_s6;
    end
    if (valid_s7) begin
      ctx_s8   <= ctx_s7;
      first_s8 <= first_s7;
      last_s8  <= last_s7;
      dest_s8  <= dest_s7;
    end
  end

  // column read
  assign rd_valid_o  = valid_s4;
  assign rd_buffer_o = blk_q[ctx_s4].buffer;
  assign rd_col_o    = col_s4;

  // rotation
  logic [LANES-1:0][0:0] rot_in;
  logic [LANES-1:0][0:0] rot_out;
  logic                  rot_valid;

  assign rot_in = rd_data_i;

  dlp_shift #(
      .LANES(LANES),
      .WIDTH(1)
  ) u_shift (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (valid_s6),
      .in_z_i       (z_q[ctx_s6]),
      .in_segments_i(SEGMENTS_W'(1)),
      .in_amount_i  (amount_s6),
      .in_inverse_i (inverse_s6),
      .in_data_i    (rot_in),
      .out_valid_o  (rot_valid),
      .out_data_o   (rot_out)
  );

  // accumulate, and write the row's column after its last circulant
  logic [LANES-1:0] acc_next;
  logic [COL_W-1:0] wr_col_q;
  logic [ENC_BUF_W-1:0] wr_buffer_q;

  assign acc_next = (first_s8 ? '0 : acc_q[ctx_s8]) ^ LANES'(rot_out);

  always_ff @(posedge clk_i) begin
    if (valid_s8) begin
      acc_q[ctx_s8] <= acc_next;
    end
    if (valid_s8 && last_s8) begin
      ctx_s9      <= ctx_s8;
      wr_col_q    <= dest_s8;
      wr_buffer_q <= blk_q[ctx_s8].buffer;
    end
  end

  assign wr_valid_o  = valid_s9;
  assign wr_buffer_o = wr_buffer_q;
  assign wr_col_o    = wr_col_q;
  // the finished row stays in its accumulator through s9
  assign wr_data_o   = acc_q[ctx_s9];

  logic unused_op;
  assign unused_op = ^{rot_valid, op_s1.barrier, op_s1.fin};

endmodule
