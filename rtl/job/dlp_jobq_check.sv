module dlp_jobq_check
  import dlp_pkg::*;
#(
    parameter int unsigned JOB_W = 2,
    // cycles from the arrival to the verdict
    parameter int unsigned DELAY = 29
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  arrive_i,
    input dlp_desc_t             desc_i,
    input logic      [JOB_W-1:0] job_i,

    output logic             verdict_valid_o,
    output logic             verdict_ok_o,
    output logic [JOB_W-1:0] verdict_job_o
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned LINE = DELAY - STAGES;
  localparam int unsigned TB_CRC16_MAX = 3824;
  localparam int unsigned TB_CRC16_BITS = 16;
  localparam int unsigned TB_CRC24_BITS = 24;
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned BEAT_BYTES_W = 6;
  localparam int unsigned DIGIT_SUM_W = 6;
  localparam int unsigned HALF_CB_W = CB_W / 2;
  localparam int unsigned PRODUCT_W = KP_W + CB_W;

  typedef struct packed {
    logic valid;
    logic ok;
    logic [JOB_W-1:0] job;
  } verdict_t;

  // the descriptor fields that the checks read
  typedef struct packed {
    logic [7:0] opcode;
    logic [ITER_W-1:0] max_it;
    logic [CB_W-1:0] c;
    logic [A_W-1:0] tbs;
    logic [KP_W-1:0] kp;
    logic [NCB_W-1:0] ncb;
    logic [CB_W-1:0] e0_count;
    logic [E_W-1:0] e0;
    logic [E_W-1:0] e1;
    logic [3:0] qm;
    logic harq_combine;
    logic harq_write;
    logic [BEAT_BYTES_W-1:0] harq_in_low;
    logic [BEAT_BYTES_W-1:0] harq_out_low;
    logic [1:0] status_low;
  } fields_t;

  // qm divides e, with e mod 3 from the folded base-4 digit sum
  function automatic logic e_fits_qm(input logic [E_W-1:0] e, input logic [DIGIT_SUM_W-1:0] digits,
                                     input logic [3:0] qm);
    logic [3:0] folded;
    folded = 4'(digits[1:0]) + 4'(digits[3:2]) + 4'(digits[5:4]);
    unique case (qm)
      4'd1: return e != '0;
      4'd2: return e != '0 && !e[0];
      4'd4: return e != '0 && e[1:0] == '0;
      4'd8: return e != '0 && e[2:0] == '0;
      4'd6:
      return e != '0 && !e[0] && (folded == 4'd0 || folded == 4'd3 || folded == 4'd6
          || folded == 4'd9);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [DIGIT_SUM_W-1:0] digit_sum(input logic [E_W-1:0] e);
    logic [DIGIT_SUM_W-1:0] sum;
    sum = '0;
    for (int pair = 0; pair < E_W / 2; pair++) begin
      sum = sum + DIGIT_SUM_W'(e[2*pair+:2]);
    end
    return sum;
  endfunction

  // stage 1: code geometry
  logic valid_s1;
  logic [JOB_W-1:0] job_s1;
  fields_t desc_s1;
  logic z_ok_s1;
  logic [NCB_W-1:0] full_n_s1;
  logic [KP_W-1:0] full_k_s1;
  logic [KP_W-1:0] two_z_s1;
  logic [A_W:0] tb_plus_crc_s1;
  logic [DIGIT_SUM_W-1:0] e0_digits_s1;
  logic [DIGIT_SUM_W-1:0] e1_digits_s1;
  logic [Z_W-1:0] z;
  logic desc_unused;

  assign z = desc_i.z;
  assign desc_unused = ^desc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= arrive_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_i) begin
      job_s1 <= job_i;
      desc_s1 <= '{
          opcode: desc_i.opcode,
          max_it: desc_i.max_it,
          c: desc_i.c,
          tbs: desc_i.tbs,
          kp: desc_i.kp,
          ncb: desc_i.ncb,
          e0_count: desc_i.e0_count,
          e0: desc_i.e0,
          e1: desc_i.e1,
          qm: desc_i.qm,
          harq_combine: desc_i.harq_combine,
          harq_write: desc_i.harq_write,
          harq_in_low: desc_i.harq_in_addr[BEAT_BYTES_W-1:0],
          harq_out_low: desc_i.harq_out_addr[BEAT_BYTES_W-1:0],
          status_low: desc_i.status_addr[1:0]
      };
      z_ok_s1 <= z_legal(z);
      full_n_s1 <= desc_i.bg ? (NCB_W'(z) << 5) + (NCB_W'(z) << 4) + (NCB_W'(z) << 1)
          : (NCB_W'(z) << 6) + (NCB_W'(z) << 1);
      full_k_s1 <= desc_i.bg ? (KP_W'(z) << 3) + (KP_W'(z) << 1)
          : (KP_W'(z) << 4) + (KP_W'(z) << 2) + (KP_W'(z) << 1);
      two_z_s1 <= KP_W'(z) << 1;
      tb_plus_crc_s1 <= (A_W + 1)'(desc_i.tbs) + ((desc_i.tbs <= A_W'(TB_CRC16_MAX))
          ? (A_W + 1)'(TB_CRC16_BITS) : (A_W + 1)'(TB_CRC24_BITS));
      e0_digits_s1 <= digit_sum(desc_i.e0);
      e1_digits_s1 <= digit_sum(desc_i.e1);
    end
  end

  // stage 2: field checks and the halves of the segmentation product
  logic op_encode_s1;
  logic e0_used_s1;
  logic e1_used_s1;
  logic op_ok;
  logic code_ok;
  logic ncb_ok;
  logic e_ok;
  logic addr_ok;
  logic seg_one_ok;
  logic seg_many_ok;
  logic [KP_W-1:0] kp_payload_s1;

  assign op_encode_s1 = desc_s1.opcode == OP_ENCODE;
  assign e0_used_s1 = desc_s1.e0_count != '0;
  assign e1_used_s1 = desc_s1.e0_count < desc_s1.c;
  assign op_ok = (desc_s1.opcode == OP_DECODE && desc_s1.max_it != '0) || op_encode_s1;
  assign code_ok = op_ok && z_ok_s1 && desc_s1.c != '0 && desc_s1.tbs != '0
      && desc_s1.tbs[2:0] == '0 && desc_s1.kp <= full_k_s1 && desc_s1.kp > two_z_s1;
  assign ncb_ok = desc_s1.ncb == '0
      || (desc_s1.ncb >= NCB_W'(full_k_s1 - two_z_s1) && desc_s1.ncb <= full_n_s1);
  assign e_ok = desc_s1.e0_count <= desc_s1.c && (!e0_used_s1 || e_fits_qm(
      desc_s1.e0, e0_digits_s1, desc_s1.qm
  )) && (!e1_used_s1 || e_fits_qm(
      desc_s1.e1, e1_digits_s1, desc_s1.qm
  ));
  assign addr_ok = op_encode_s1
      || ((!desc_s1.harq_combine || desc_s1.harq_in_low == '0)
      && (!desc_s1.harq_write || desc_s1.harq_out_low == '0) && desc_s1.status_low == '0);
  assign seg_one_ok = (A_W + 1)'(desc_s1.kp) == tb_plus_crc_s1;
  assign seg_many_ok = desc_s1.kp >= KP_W'(CB_CRC_BITS) && desc_s1.kp[2:0] == '0
      && desc_s1.tbs > A_W'(TB_CRC16_MAX);
  assign kp_payload_s1 = desc_s1.kp - KP_W'(CB_CRC_BITS);

  logic valid_s2;
  logic [JOB_W-1:0] job_s2;
  logic fields_ok_s2;
  logic one_cb_s2;
  logic [A_W:0] tb_plus_crc_s2;
  logic [PRODUCT_W-1:0] product_lo_s2;
  logic [PRODUCT_W-1:0] product_hi_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_s1) begin
      job_s2 <= job_s1;
      fields_ok_s2 <= code_ok && ncb_ok && e_ok && addr_ok
          && (desc_s1.c == CB_W'(1) ? seg_one_ok : seg_many_ok);
      one_cb_s2 <= desc_s1.c == CB_W'(1);
      tb_plus_crc_s2 <= tb_plus_crc_s1;
      product_lo_s2 <= PRODUCT_W'(kp_payload_s1) * PRODUCT_W'(desc_s1.c[HALF_CB_W-1:0]);
      product_hi_s2 <= PRODUCT_W'(kp_payload_s1) * PRODUCT_W'(desc_s1.c[CB_W-1:HALF_CB_W]);
    end
  end

  // stage 3: C (K' - 24) = A + 24 for more than one code block
  logic [PRODUCT_W:0] product;
  verdict_t verdict_s3;

  assign product = (PRODUCT_W + 1)'(product_lo_s2) + ((PRODUCT_W + 1)'(product_hi_s2) << HALF_CB_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_s3 <= '0;
    end else begin
      verdict_s3.valid <= valid_s2;
      if (valid_s2) begin
        verdict_s3.job <= job_s2;
        verdict_s3.ok <= fields_ok_s2 && (one_cb_s2 || product == (PRODUCT_W + 1)'(tb_plus_crc_s2));
      end
    end
  end

  // fixed delay to the verdict
  verdict_t [LINE-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[LINE-2:0], verdict_s3};
    end
  end

  assign verdict_valid_o = line_q[LINE-1].valid;
  assign verdict_ok_o = line_q[LINE-1].ok;
  assign verdict_job_o = line_q[LINE-1].job;

endmodule
