module dlp_jobq_setup
  import dlp_pkg::*;
#(
    parameter logic RING_HI = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input dlp_desc_t                 desc_i,
    input logic      [LATENCY_W-1:0] mem_latency_i,

    output logic              done_o,
    output logic              budget_ok_o,
    output logic [ITER_W-1:0] cap_o,
    output logic [ NCB_W-1:0] ncb_o,
    output logic [ NCB_W-1:0] k0_o,
    output logic [  KP_W-1:0] fillers_o
);

  localparam int unsigned COST_W = 40;
  localparam int unsigned MUL_STEPS = CB_W;
  localparam int unsigned K0_STEPS = 7;
  localparam int unsigned K0_NUM_W = 21;
  localparam int unsigned PASS_BITS_PER_STEP = 2;
  localparam int unsigned PASS_STEPS = E_W / PASS_BITS_PER_STEP;
  localparam int unsigned STEP_W = $clog2(((PASS_STEPS > MUL_STEPS) ? PASS_STEPS : MUL_STEPS) + 1);
  localparam int unsigned BEAT_BYTES_W = 6;
  localparam int unsigned TAIL_KP_SHIFT = 9;
  localparam int unsigned TAIL_FIXED = 2;

  typedef logic signed [COST_W-1:0] cost_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREP1,
    ST_PREP2,
    ST_PASS,
    ST_PREP3,
    ST_PREP4,
    ST_PREP5,
    ST_MUL,
    ST_INIT1,
    ST_INIT2,
    ST_CAP,
    ST_DONE
  } state_e;

  state_e state_q;

  function automatic logic [31:0] ceil_beats(input logic [31:0] bytes);
    return (bytes + 32'((1 << BEAT_BYTES_W) - 1)) >> BEAT_BYTES_W;
  endfunction

  // rate-matching numerator of 38.212 Table 5.4.2.1-2
  function automatic logic [K0_NUM_W-1:0] k0_numerator(input logic bg, input logic [1:0] rv,
                                                       input logic [NCB_W-1:0] ncb);
    logic [K0_NUM_W-1:0] value;
    value = K0_NUM_W'(ncb);
    unique case ({
      bg, rv
    })
      3'b0_01: return (value << 4) + value;
      3'b0_10: return (value << 5) + value;
      3'b0_11: return (value << 6) - (value << 3);
      3'b1_01: return (value << 3) + (value << 2) + value;
      3'b1_10: return (value << 4) + (value << 3) + value;
      3'b1_11: return (value << 5) + (value << 3) + (value << 1) + value;
      default: return '0;
    endcase
  endfunction

  // code geometry
  logic [Z_W-1:0] z;
  logic [NCB_W-1:0] full_n;
  logic [KP_W-1:0] full_k;
  logic e0_used;
  logic e1_used;
  logic [E_W-1:0] e_max;

  logic desc_unused;

  assign desc_unused = ^desc_i;
  assign z = desc_i.z;
  assign full_n = desc_i.bg ? (NCB_W'(z) << 5) + (NCB_W'(z) << 4) + (NCB_W'(z) << 1)
      : (NCB_W'(z) << 6) + (NCB_W'(z) << 1);
  assign full_k = desc_i.bg ? (KP_W'(z) << 3) + (KP_W'(z) << 1)
      : (KP_W'(z) << 4) + (KP_W'(z) << 2) + (KP_W'(z) << 1);
  assign e0_used = desc_i.e0_count != '0;
  assign e1_used = desc_i.e0_count < desc_i.c;
  assign e_max = (e0_used && (!e1_used || desc_i.e0 >= desc_i.e1)) ? desc_i.e0 : desc_i.e1;

  logic op_encode;
  logic packable;

  assign op_encode = desc_i.opcode == OP_ENCODE;
  assign packable  = !RING_HI && !op_encode && desc_i.c == CB_W'(1) && z <= Z_W'(PACK_Z_MAX);

  // cost terms
  logic [LATENCY_W-1:0] latency_q;
  logic [NCB_W-1:0] ncb_q;
  logic [NCB_W-1:0] full_n_q;
  logic [KP_W-1:0] fillers_q;
  logic [E_W-1:0] e_max_q;
  logic [NCB_W-1:0] ceil_ncb_q;
  logic [E_W-1:0] ceil_e_q;
  logic [NCB_W-1:0] ceil_n_q;
  cost_t lat_ncb_q;
  cost_t wb_q;
  logic [E_W-2:0] read_quarter_q;
  cost_t tail_q;
  cost_t fe_a_q;
  cost_t fe_b_q;
  cost_t t_fe1_q;
  cost_t t0_part_q;
  cost_t t_pack_q;
  cost_t t_fe2_q;
  cost_t t0_q;
  cost_t t_swap;
  cost_t cpi;

  // encode static cost
  logic [KP_W-1:0] ceil_k_q;
  cost_t enc_ip_q;
  cost_t enc_yo_q;
  cost_t enc_fixed_q;
  cost_t enc_s_q;
  cost_t enc_lo_cb_q;
  cost_t enc_base_q;
  cost_t enc_tcb_q;
  cost_t enc_rem_q;
  cost_t enc_nnz;
  logic enc_fits;

  assign enc_nnz = desc_i.bg ? cost_t'(dlp_bg_pkg::BG2_NNZ) : cost_t'(dlp_bg_pkg::BG1_NNZ);

  assign t_swap = cost_t'(bg_sys_cols(desc_i.bg)) + cost_t'(CAP_SWAP_OVH);
  assign cpi = desc_i.bg ? cost_t'(dlp_sched_pkg::CPI_BG2) : cost_t'(dlp_sched_pkg::CPI_BG1);

  // shift-and-add products
  logic [STEP_W-1:0] step_q;
  cost_t mul_cpi_q;
  cost_t mul_swap_q;
  cost_t mul_fe2_q;
  cost_t mul_enc_q;
  logic [CB_W-1:0] c_minus_one;

  assign c_minus_one = desc_i.c - 1'b1;

  // k0 quotient search
  logic [K0_NUM_W-1:0] k0_rem_q;
  logic [NCB_W-1:0] k0_q;
  logic [K0_NUM_W-1:0] k0_den;
  logic [2:0] k0_bit;

  assign k0_bit = 3'(K0_STEPS - 1) - 3'(step_q);
  assign k0_den = K0_NUM_W'(full_n_q) << k0_bit;

  // repetition pass count, two quotient bits per step
  logic signed [NCB_W:0] span;
  logic [NCB_W-1:0] span_q;
  logic [E_W-1:0] pass_num_q;
  logic [E_W-1:0] pass_quot_q;
  logic [NCB_W-1:0] pass_rem_q;
  logic [NCB_W:0] pass_try_hi;
  logic [NCB_W:0] pass_try_lo;
  logic pass_bit_hi;
  logic pass_bit_lo;
  logic [NCB_W-1:0] pass_rem_hi;
  logic [NCB_W-1:0] pass_rem_lo;
  cost_t passes_qm;

  assign span = $signed((NCB_W + 1)'(ncb_q)) - $signed((NCB_W + 1)'(fillers_q));
  assign pass_try_hi = {pass_rem_q, pass_num_q[E_W-1]};
  assign pass_bit_hi = pass_try_hi >= (NCB_W + 1)'(span_q);
  assign pass_rem_hi = pass_bit_hi ? NCB_W'(pass_try_hi - (NCB_W + 1)'(span_q))
      : pass_try_hi[NCB_W-1:0];
  assign pass_try_lo = {pass_rem_hi, pass_num_q[E_W-2]};
  assign pass_bit_lo = pass_try_lo >= (NCB_W + 1)'(span_q);
  assign pass_rem_lo = pass_bit_lo ? NCB_W'(pass_try_lo - (NCB_W + 1)'(span_q))
      : pass_try_lo[NCB_W-1:0];
  assign passes_qm = cost_t'(pass_quot_q) + cost_t'(desc_i.qm) + cost_t'(pass_rem_q != '0);

  // cap search
  logic [ITER_W-1:0] cand_q;
  cost_t rem_q;
  cost_t rem_hi_q;
  cost_t b_q;
  logic cand_ok;
  logic budget_ok_q;
  logic [ITER_W-1:0] cap_q;

  assign enc_fits = mul_enc_q <= enc_rem_q;
  assign cand_ok  = RING_HI ? (b_q <= rem_hi_q) : (b_q <= rem_q && mul_fe2_q <= rem_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q <= '0;
      cand_q <= '0;
      budget_ok_q <= 1'b0;
      cap_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_PREP1;
          end
        end
        ST_PREP1: state_q <= ST_PREP2;
        ST_PREP2: begin
          state_q <= ST_PASS;
          step_q  <= '0;
        end
        ST_PASS: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(PASS_STEPS - 1)) begin
            state_q <= ST_PREP3;
          end
        end
        ST_PREP3: state_q <= ST_PREP4;
        ST_PREP4: state_q <= ST_PREP5;
        ST_PREP5: begin
          state_q <= ST_MUL;
          step_q  <= '0;
        end
        ST_MUL: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(MUL_STEPS - 1)) begin
            state_q <= ST_INIT1;
          end
        end
        ST_INIT1: state_q <= ST_INIT2;
        ST_INIT2: begin
          cand_q <= '0;
          cap_q <= '0;
          budget_ok_q <= op_encode && enc_fits;
          state_q <= op_encode ? ST_DONE : ST_CAP;
        end
        ST_CAP: begin
          if (cand_ok) begin
            budget_ok_q <= 1'b1;
            cap_q <= cand_q;
            cand_q <= cand_q + 1'b1;
            if (cand_q == desc_i.max_it) begin
              state_q <= ST_DONE;
            end
          end else begin
            state_q <= ST_DONE;
          end
        end
        ST_DONE:  state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ST_IDLE: begin
        latency_q <= mem_latency_i;
      end
      ST_PREP1: begin
        ncb_q <= (desc_i.ncb == '0) ? full_n : desc_i.ncb;
        full_n_q <= full_n;
        fillers_q <= full_k - desc_i.kp;
        e_max_q <= e_max;
      end
      ST_PREP2: begin
        ceil_ncb_q <= NCB_W'(ceil_beats(32'(ncb_q)));
        ceil_e_q <= E_W'(ceil_beats(32'(e_max_q)));
        ceil_n_q <= NCB_W'(ceil_beats(32'(full_n_q)));
        ceil_k_q <= KP_W'(ceil_beats(32'(full_k)));
        tail_q <= cost_t'(bg_sys_cols(
            desc_i.bg
        )) + (cost_t'(desc_i.kp) >>> TAIL_KP_SHIFT) + (cost_t'(latency_q) << 1) +
            cost_t'(TAIL_FIXED) + cost_t'(CAP_TAIL_OVH);
        k0_rem_q <= k0_numerator(desc_i.bg, desc_i.rv, ncb_q);
        k0_q <= '0;
        // with k' <= 2z the span can be zero or negative; it is taken as 1 to keep the search defined
        span_q <= (span > 0) ? NCB_W'(span) : NCB_W'(1);
        pass_num_q <= e_max_q;
        pass_quot_q <= '0;
        pass_rem_q <= '0;
      end
      ST_PASS: begin
        pass_num_q  <= pass_num_q << PASS_BITS_PER_STEP;
        pass_quot_q <= {pass_quot_q[E_W-PASS_BITS_PER_STEP-1:0], pass_bit_hi, pass_bit_lo};
        pass_rem_q  <= pass_rem_lo;
      end
      ST_PREP3: begin
        lat_ncb_q <= cost_t'(latency_q) + cost_t'(ceil_ncb_q);
        wb_q <= cost_t'(latency_q) + cost_t'(ceil_ncb_q) + cost_t'(ceil_ncb_q[NCB_W-1:2]);
        read_quarter_q <= (E_W - 1)'(((E_W + 1)'(ceil_e_q)
            + (desc_i.harq_combine ? (E_W + 1)'(ceil_ncb_q) : '0)) >> 2);
        fe_a_q <= cost_t'(latency_q) + cost_t'(ceil_e_q) + cost_t'(ceil_n_q);
        fe_b_q <= cost_t'(bg_cols(
            desc_i.bg
        )) + cost_t'(1) + cost_t'(CAP_FE_OVH) + (passes_qm <<< 1) +
            (RING_HI ? cost_t'(0) : cost_t'(FE_STAGE_BEATS));
        t0_part_q <= cost_t'(latency_q) + cost_t'(CAP_DESC_OVH) + cost_t'(CAP_INT_OVH) + tail_q;
        t_pack_q <= packable ? cost_t'(ceil_n_q) + cost_t'(bg_cols(desc_i.bg)) : '0;
        enc_ip_q <= (cost_t'(ceil_k_q) <<< 1) + enc_nnz + cost_t'(ENC_PAR_OVH);
        enc_yo_q <= cost_t'(bg_cols(
            desc_i.bg
        )) - cost_t'(2) + cost_t'(ceil_e_q) + (cost_t'(desc_i.qm) <<< 1);
        enc_fixed_q <= (cost_t'(latency_q) <<< 2) + cost_t'(CAP_DESC_OVH) + cost_t'(CAP_INT_OVH)
            + cost_t'(CAP_TAIL_OVH) + cost_t'(ENC_PRE_OVH);
      end
      ST_PREP4: begin
        t_fe1_q <= fe_a_q + fe_b_q + (desc_i.harq_combine ? lat_ncb_q : '0)
            + cost_t'(read_quarter_q);
        enc_s_q <= enc_ip_q + enc_yo_q + cost_t'(ENC_CB_OVH);
        enc_lo_cb_q <= ((enc_ip_q > enc_yo_q) ? enc_ip_q : enc_yo_q) + cost_t'(ENC_CB_OVH);
      end
      ST_PREP5: begin
        t_fe2_q <= t_fe1_q + ((desc_i.harq_combine && desc_i.harq_write) ? wb_q : '0);
        t0_q <= t0_part_q + t_fe1_q + t_pack_q;
        mul_cpi_q <= '0;
        mul_swap_q <= '0;
        mul_fe2_q <= '0;
        mul_enc_q <= '0;
        enc_base_q <= enc_fixed_q + enc_s_q;
        enc_tcb_q <= RING_HI ? enc_s_q : enc_lo_cb_q;
      end
      ST_MUL: begin
        if (c_minus_one[step_q[STEP_W-2:0]]) begin
          mul_cpi_q  <= mul_cpi_q + (cpi <<< step_q);
          mul_swap_q <= mul_swap_q + (t_swap <<< step_q);
          mul_fe2_q  <= mul_fe2_q + (t_fe2_q <<< step_q);
          mul_enc_q  <= mul_enc_q + (enc_tcb_q <<< step_q);
        end
        if (step_q < STEP_W'(K0_STEPS) && k0_rem_q >= k0_den) begin
          k0_rem_q <= k0_rem_q - k0_den;
          k0_q <= k0_q + (NCB_W'(z) << k0_bit);
        end
      end
      ST_INIT1: begin
        rem_q <= cost_t'(desc_i.budget) - t0_q - t_swap;
        b_q <= mul_swap_q;
        enc_rem_q <= cost_t'(desc_i.budget) - enc_base_q;
      end
      ST_INIT2: begin
        rem_hi_q <= rem_q - mul_fe2_q;
      end
      ST_CAP: begin
        rem_q <= rem_q - cpi;
        rem_hi_q <= rem_hi_q - cpi;
        b_q <= b_q + mul_cpi_q;
      end
      default: ;
    endcase
  end

  assign done_o = state_q == ST_DONE;
  assign budget_ok_o = budget_ok_q;
  assign cap_o = cap_q;
  assign ncb_o = ncb_q;
  assign k0_o = k0_q;
  assign fillers_o = fillers_q;

endmodule
