module dlp_enc_rm_setup
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        start_i,
    input  dlp_enc_cb_t cb_i,
    output logic        busy_o,

    // start position of each interleaver row, row 0 first
    output logic                pos_valid_o,
    output logic [QM_ROW_W-1:0] pos_row_o,
    output logic [CB_POS_W-1:0] pos_o,

    output logic            par_valid_o,
    output dlp_enc_rm_par_t par_o
);

  localparam int unsigned STEP_W = $clog2(E_W + 1);
  localparam int unsigned REM_W = CB_POS_W + 1;
  localparam int unsigned STEP64_BITS = CB_OFF_W + 1;
  localparam int unsigned BITS_W = WORD_BITS_W + 3;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_FILLER,
    ST_K0,
    ST_WRAP,
    ST_DIV,
    ST_MOD,
    ST_GROUPS,
    ST_WORDS,
    ST_POS,
    ST_DONE
  } state_e;

  state_e state_q;
  logic [E_W-1:0] e_q;
  logic [3:0] qm_q;
  logic [NCB_W-1:0] k0_q;
  logic [KP_W-1:0] kp_q;
  logic [KP_W-1:0] fillers_q;
  logic [NCB_W-1:0] ncb_q;
  logic [Z_W-1:0] z_q;

  logic [CB_POS_W-1:0] length_q;
  logic [CB_POS_W-1:0] sys_end_q;
  logic [CB_POS_W-1:0] fill_end_q;
  logic [CB_POS_W-1:0] k0_minus_q;
  logic [CB_POS_W-1:0] k0_q2;
  logic [E_W-1:0] dividend_q;
  logic [E_W-1:0] rows_q;
  logic [1:0] rem3_q;
  logic [REM_W-1:0] rem_q;
  logic [REM_W-1:0] rem64_q;
  logic [STEP_W-1:0] step_q;
  logic [WORD_BITS_W-1:0] rlast_q;
  logic [BITS_W-1:0] last_group_bits_q;
  logic [QM_ROW_W:0] row_q;
  logic [CB_POS_W-1:0] pos_q;
  dlp_enc_rm_par_t par_q;

  // one quotient bit of the division by 3
  logic [2:0] div_try;
  logic div_bit;

  assign div_try = {rem3_q, dividend_q[E_W-1]};
  assign div_bit = div_try >= 3'd3;

  // one remainder step of rows mod length and of 64 mod length
  logic [REM_W-1:0] mod_try;
  logic [REM_W-1:0] mod64_try;

  // 64 is a one followed by six zeros
  assign mod_try   = {rem_q[REM_W-2:0], rows_q[E_W-1]};
  assign mod64_try = {rem64_q[REM_W-2:0], step_q == '0};

  // next row start, wrapped at the circular-buffer length
  logic [CB_POS_W:0] pos_sum;
  logic [CB_POS_W:0] pos_wrapped;

  assign pos_sum = {1'b0, pos_q} + {1'b0, rem_q[CB_POS_W-1:0]};
  assign pos_wrapped = pos_sum - {1'b0, length_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q  <= '0;
      row_q   <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_q <= ST_FILLER;
        end
        ST_FILLER: begin
          state_q <= ST_K0;
        end
        ST_K0: begin
          state_q <= ST_WRAP;
        end
        ST_WRAP: begin
          state_q <= (qm_q == 4'd6) ? ST_DIV : ST_MOD;
          step_q  <= '0;
        end
        ST_DIV: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(E_W - 1)) begin
            state_q <= ST_MOD;
            step_q  <= '0;
          end
        end
        ST_MOD: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(E_W - 1)) begin
            state_q <= ST_GROUPS;
          end
        end
        ST_GROUPS: begin
          state_q <= ST_WORDS;
        end
        ST_WORDS: begin
          state_q <= ST_POS;
          row_q   <= '0;
        end
        ST_POS: begin
          row_q <= row_q + 1'b1;
          if (row_q == (QM_ROW_W + 1)'(qm_q - 1'b1)) begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE: begin
          state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ST_IDLE: begin
        if (start_i) begin
          e_q <= cb_i.e;
          qm_q <= cb_i.qm;
          k0_q <= cb_i.k0;
          kp_q <= cb_i.kp;
          fillers_q <= cb_i.fillers;
          ncb_q <= cb_i.ncb;
          z_q <= cb_i.z;
        end
      end
      ST_LOAD: begin
        length_q  <= CB_POS_W'(ncb_q) - CB_POS_W'(fillers_q);
        sys_end_q <= CB_POS_W'(kp_q) - CB_POS_W'({z_q, 1'b0});
        unique case (qm_q)
          4'd1: dividend_q <= e_q;
          4'd2, 4'd6: dividend_q <= e_q >> 1;
          4'd4: dividend_q <= e_q >> 2;
          default: dividend_q <= e_q >> 3;
        endcase
      end
      ST_FILLER: begin
        fill_end_q <= sys_end_q + CB_POS_W'(fillers_q);
        k0_minus_q <= CB_POS_W'(k0_q) - CB_POS_W'(fillers_q);
      end
      ST_K0: begin
        // k0 in the filler-free coordinate, the first position after the span when inside it
        if (CB_POS_W'(k0_q) < sys_end_q) begin
          k0_q2 <= CB_POS_W'(k0_q);
        end else if (CB_POS_W'(k0_q) < fill_end_q) begin
          k0_q2 <= sys_end_q;
        end else begin
          k0_q2 <= k0_minus_q;
        end
      end
      ST_WRAP: begin
        if (k0_q2 >= length_q) begin
          k0_q2 <= k0_q2 - length_q;
        end
        rows_q  <= dividend_q;
        rem3_q  <= '0;
        rem_q   <= '0;
        rem64_q <= '0;
      end
      ST_DIV: begin
        rem3_q <= div_bit ? 2'(div_try - 3'd3) : div_try[1:0];
        dividend_q <= dividend_q << 1;
        rows_q <= {rows_q[E_W-2:0], div_bit};
      end
      ST_MOD: begin
        rows_q <= {rows_q[E_W-2:0], rows_q[E_W-1]};
        rem_q  <= (mod_try >= REM_W'(length_q)) ? mod_try - REM_W'(length_q) : mod_try;
        if (step_q < STEP_W'(STEP64_BITS)) begin
          rem64_q <= (mod64_try >= REM_W'(length_q)) ? mod64_try - REM_W'(length_q) : mod64_try;
        end
      end
      ST_GROUPS: begin
        par_q.groups <= GROUP_W'((rows_q + E_W'(CB_ROW_BITS - 1)) >> CB_OFF_W);
        rlast_q <= WORD_BITS_W'({1'b0, rows_q[CB_OFF_W-1:0] - 1'b1}) + 1'b1;
        par_q.length <= length_q;
        par_q.step <= rem64_q[CB_POS_W-1:0];
        par_q.step_wrap <= {1'b0, rem64_q[CB_POS_W-1:0]} - {1'b0, length_q};
        par_q.qm <= qm_q;
        pos_q <= k0_q2;
      end
      ST_WORDS: begin
        unique case (qm_q)
          4'd1: last_group_bits_q <= BITS_W'(rlast_q);
          4'd2: last_group_bits_q <= BITS_W'(rlast_q) << 1;
          4'd4: last_group_bits_q <= BITS_W'(rlast_q) << 2;
          4'd6: last_group_bits_q <= (BITS_W'(rlast_q) << 2) + (BITS_W'(rlast_q) << 1);
          default: last_group_bits_q <= BITS_W'(rlast_q) << 3;
        endcase
      end
      ST_POS: begin
        pos_q <= pos_wrapped[CB_POS_W] ? pos_sum[CB_POS_W-1:0] : pos_wrapped[CB_POS_W-1:0];
        par_q.last_words <= WORDS_W'((last_group_bits_q + BITS_W'(CB_ROW_BITS - 1)) >> CB_OFF_W);
        par_q.last_bits <= WORD_BITS_W'({1'b0, last_group_bits_q[CB_OFF_W-1:0] - 1'b1}) + 1'b1;
      end
      default: begin
      end
    endcase
  end

  logic unused_setup;
  assign unused_setup = ^{
    cb_i.prio,
    cb_i.slot,
    cb_i.no_cb,
    cb_i.job_end,
    cb_i.read_error,
    cb_i.buffer,
    cb_i.cb_index,
    cb_i.bg,
    cb_i.dst_addr,
    cb_i.out_bit,
    rem_q[REM_W-1],
    rem64_q[REM_W-1]
  };

  assign busy_o = state_q != ST_IDLE;
  assign pos_valid_o = state_q == ST_POS;
  assign pos_row_o = row_q[QM_ROW_W-1:0];
  assign pos_o = pos_q;
  assign par_valid_o = state_q == ST_DONE;
  assign par_o = par_q;

endmodule
