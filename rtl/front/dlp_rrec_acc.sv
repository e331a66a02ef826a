module dlp_rrec_acc
  import dlp_pkg::*;
#(
    parameter int unsigned ROWS = 396,
    localparam int unsigned ROWS_W = $clog2(ROWS),
    localparam int unsigned BANK_DEPTH = ROWS / 2,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH),
    localparam int unsigned LEN_W = $clog2(FE_LANES) + 1,
    localparam int unsigned LANE_W = $clog2(FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // soft buffer start of a code block
    input logic [1:0] clear_i,

    // segments
    input  logic                           seg_valid_i,
    input  logic                           seg_prio_i,
    input  logic [   NCB_W-1:0]            seg_pos_i,
    input  logic [   LEN_W-1:0]            seg_len_i,
    input  logic [  LANE_W-1:0]            seg_offset_i,
    input  logic                           seg_last_i,
    input  logic [FE_LANES-1:0][LLR_W-1:0] seg_data_i,
    output logic [         1:0]            acc_done_o,

    // HARQ base rows
    input logic [1:0]                          base_valid_i,
    input logic [1:0][  ROWS_W-1:0]            base_row_i,
    input logic [1:0][FE_LANES-1:0][LLR_W-1:0] base_data_i,

    // finalize reads, data the cycle after the request
    input  logic                           fin_rd_valid_i,
    input  logic                           fin_rd_prio_i,
    input  logic [  ROWS_W-1:0]            fin_rd_row_i,
    output logic [FE_LANES-1:0][LLR_W-1:0] fin_rd_data_o,
    output logic                           fin_rd_row_valid_o
);

  localparam int unsigned ROW_BITS = FE_LANES * LLR_W;

  typedef logic [FE_LANES-1:0][LLR_W-1:0] row_t;

  // row written recently, still invisible to a read issued now
  typedef struct packed {
    logic valid;
    logic prio;
    logic [1:0] we;
    logic [1:0][BANK_ADDR_W-1:0] addr;
  } wr_rec_t;

  logic [1:0][ROWS-1:0] row_valid_q;

  // s0: row split, rotation and masks
  logic [ROWS_W-1:0] s0_row_lo;
  logic [ROWS_W-1:0] s0_row_hi;
  logic [LANE_W:0] s0_end;
  logic [LANE_W-1:0] s0_rot;
  logic [FE_LANES-1:0] s0_mask_lo;
  logic [FE_LANES-1:0] s0_mask_hi;
  logic [1:0][FE_LANES-1:0] s0_mask;
  logic [1:0][BANK_ADDR_W-1:0] s0_addr;
  logic [1:0] s0_re;
  row_t s0_rotated;

  // s1: merge with the old row
  logic s1_valid_q;
  logic s1_prio_q;
  logic s1_last_q;
  logic [1:0] s1_re_q;
  logic [1:0][BANK_ADDR_W-1:0] s1_addr_q;
  logic [1:0][FE_LANES-1:0] s1_mask_q;
  logic [1:0] s1_row_valid_q;
  row_t s1_data_q;
  row_t [1:0] s1_old;
  row_t [1:0] s1_new;

  // s2: write, then one cycle of history
  wr_rec_t s2_q;
  wr_rec_t s3_q;
  row_t [1:0] s2_data_q;
  row_t [1:0] s3_data_q;

  // RAM ports
  logic [1:0][1:0] ram_rd_en;
  logic [1:0][1:0][BANK_ADDR_W-1:0] ram_rd_addr;
  logic [1:0][1:0] ram_wr_en;
  logic [1:0][1:0][BANK_ADDR_W-1:0] ram_wr_addr;
  logic [1:0][1:0][ROW_BITS-1:0] ram_wr_data;
  logic [1:0][1:0][ROW_BITS-1:0] ram_rd_data;

  logic fin_prio_q;
  logic fin_bank_q;
  logic fin_row_valid_q;

  function automatic logic [LLR_W-1:0] sat_add(input logic [LLR_W-1:0] a,
                                               input logic [LLR_W-1:0] b);
    logic signed [LLR_W:0] sum;
    sum = $signed({a[LLR_W-1], a}) + $signed({b[LLR_W-1], b});
    if (sum > $signed((LLR_W + 1)'(LLR_MAX))) begin
      return LLR_MAX;
    end else if (sum < -$signed((LLR_W + 1)'(LLR_MAX))) begin
      return -LLR_MAX;
    end
    return sum[LLR_W-1:0];
  endfunction

  // s0
  assign s0_row_lo = seg_pos_i[NCB_W-1:LANE_W];
  assign s0_row_hi = s0_row_lo + 1'b1;
  assign s0_end = {1'b0, seg_pos_i[LANE_W-1:0]} + LEN_W'(seg_len_i);
  assign s0_rot = seg_pos_i[LANE_W-1:0] - seg_offset_i;

  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      s0_mask_lo[lane] = (lane >= int'(seg_pos_i[LANE_W-1:0])) && (lane < int'(s0_end));
      s0_mask_hi[lane] = (lane + FE_LANES) < int'(s0_end);
      s0_rotated[lane] = seg_data_i[LANE_W'(lane)-s0_rot];
    end
    if (!s0_row_lo[0]) begin
      s0_mask[0] = s0_mask_lo;
      s0_mask[1] = s0_mask_hi;
      s0_addr[0] = BANK_ADDR_W'(s0_row_lo >> 1);
      s0_addr[1] = BANK_ADDR_W'(s0_row_hi >> 1);
    end else begin
      s0_mask[0] = s0_mask_hi;
      s0_mask[1] = s0_mask_lo;
      s0_addr[0] = BANK_ADDR_W'(s0_row_hi >> 1);
      s0_addr[1] = BANK_ADDR_W'(s0_row_lo >> 1);
    end
    s0_re[0] = seg_valid_i && (s0_mask[0] != '0);
    s0_re[1] = seg_valid_i && (s0_mask[1] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_prio_q <= 1'b0;
      s1_last_q <= 1'b0;
      s1_re_q <= '0;
      s1_addr_q <= '0;
      s1_mask_q <= '0;
      s1_row_valid_q <= '0;
    end else begin
      s1_valid_q <= seg_valid_i;
      s1_re_q <= s0_re;
      if (seg_valid_i) begin
        s1_prio_q <= seg_prio_i;
        s1_last_q <= seg_last_i;
        s1_addr_q <= s0_addr;
        s1_mask_q <= s0_mask;
        for (int bank = 0; bank < 2; bank++) begin
          s1_row_valid_q[bank] <= s0_re[bank] && row_valid_q[seg_prio_i][{s0_addr[bank], bank[0]}];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_valid_i) begin
      s1_data_q <= s0_rotated;
    end
  end

  // A row written in either of the last two cycles is not yet in the RAM read data, so its
  // write data is forwarded instead.
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (s2_q.valid && s2_q.we[bank] && (s2_q.prio == s1_prio_q)
          && (s2_q.addr[bank] == s1_addr_q[bank])) begin
        s1_old[bank] = s2_data_q[bank];
      end else if (s3_q.valid && s3_q.we[bank] && (s3_q.prio == s1_prio_q)
          && (s3_q.addr[bank] == s1_addr_q[bank])) begin
        s1_old[bank] = s3_data_q[bank];
      end else if (s1_row_valid_q[bank]) begin
        s1_old[bank] = ram_rd_data[s1_prio_q][bank];
      end else begin
        s1_old[bank] = '0;
      end
      for (int lane = 0; lane < FE_LANES; lane++) begin
        s1_new[bank][lane] = s1_mask_q[bank][lane] ? sat_add(s1_old[bank][lane], s1_data_q[lane]) :
            s1_old[bank][lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s3_q <= '0;
      acc_done_o <= '0;
    end else begin
      s2_q.valid <= s1_valid_q;
      s2_q.we <= s1_valid_q ? s1_re_q : 2'b00;
      if (s1_valid_q) begin
        s2_q.prio <= s1_prio_q;
        s2_q.addr <= s1_addr_q;
      end
      s3_q <= s2_q;
      acc_done_o <= '0;
      if (s1_valid_q && s1_last_q) begin
        acc_done_o[s1_prio_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_data_q <= s1_new;
    end
    s3_data_q <= s2_data_q;
  end

  // row valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
    end else begin
      for (int prio = 0; prio < 2; prio++) begin
        if (clear_i[prio]) begin
          row_valid_q[prio] <= '0;
        end else begin
          if (base_valid_i[prio]) begin
            row_valid_q[prio][base_row_i[prio]] <= 1'b1;
          end
          for (int bank = 0; bank < 2; bank++) begin
            if (s2_q.we[bank] && (s2_q.prio == prio[0])) begin
              row_valid_q[prio][{s2_q.addr[bank], bank[0]}] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // soft buffer banks, one even-row and one odd-row bank per priority
  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (seg_valid_i && (seg_prio_i == prio[0])) begin
          ram_rd_en[prio][bank]   = s0_re[bank];
          ram_rd_addr[prio][bank] = s0_addr[bank];
        end else begin
          ram_rd_en[prio][bank] = fin_rd_valid_i && (fin_rd_prio_i == prio[0])
              && (fin_rd_row_i[0] == bank[0]);
          ram_rd_addr[prio][bank] = BANK_ADDR_W'(fin_rd_row_i >> 1);
        end
        if (s2_q.we[bank] && (s2_q.prio == prio[0])) begin
          ram_wr_en[prio][bank]   = 1'b1;
          ram_wr_addr[prio][bank] = s2_q.addr[bank];
          ram_wr_data[prio][bank] = s2_data_q[bank];
        end else begin
          ram_wr_en[prio][bank]   = base_valid_i[prio] && (base_row_i[prio][0] == bank[0]);
          ram_wr_addr[prio][bank] = BANK_ADDR_W'(base_row_i[prio] >> 1);
          ram_wr_data[prio][bank] = base_data_i[prio];
        end
      end
    end
  end

  for (genvar prio = 0; prio < 2; prio++) begin : g_prio
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      dlp_ram_1r1w #(
          .WIDTH(ROW_BITS),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (ram_wr_en[prio][bank]),
          .wr_addr_i(ram_wr_addr[prio][bank]),
          .wr_data_i(ram_wr_data[prio][bank]),
          .rd_en_i  (ram_rd_en[prio][bank]),
          .rd_addr_i(ram_rd_addr[prio][bank]),
          .rd_data_o(ram_rd_data[prio][bank])
      );
    end
  end

  // finalize read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_prio_q <= 1'b0;
      fin_bank_q <= 1'b0;
      fin_row_valid_q <= 1'b0;
    end else if (fin_rd_valid_i) begin
      fin_prio_q <= fin_rd_prio_i;
      fin_bank_q <= fin_rd_row_i[0];
      fin_row_valid_q <= row_valid_q[fin_rd_prio_i][fin_rd_row_i];
    end
  end

  assign fin_rd_data_o = ram_rd_data[fin_prio_q][fin_bank_q];
  assign fin_rd_row_valid_o = fin_row_valid_q;

endmodule
