module dlp_llrmem_app #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    // loader writes, index = prio, one beat wide
    input logic [1:0]                                            load_wr_en_i,
    input logic [1:0][  dlp_pkg::BANK_W-1:0]                     load_bank_i,
    input logic [1:0][   dlp_pkg::COL_W-1:0]                     load_wr_col_i,
    input logic [1:0][dlp_pkg::FE_LANES-1:0][dlp_pkg::APP_W-1:0] load_wr_data_i,
    input logic [1:0][            LANES-1:0]                     load_wr_mask_i,

    // decode read, data in stage 1
    input  logic                                           sched_llrmem_app_rd_en_s0_i,
    input  logic [dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_rd_bank_s0_i,
    input  logic [ dlp_pkg::COL_W-1:0]                     sched_llrmem_app_rd_col_s0_i,
    output logic [dlp_pkg::BANK_W-1:0]                     app_rd_bank_s1_o,
    output logic [ dlp_pkg::COL_W-1:0]                     app_rd_col_s1_o,
    output logic [          LANES-1:0][dlp_pkg::APP_W-1:0] app_rd_data_s1_o,

    // lifting size of each bank, taken when its first member opens it
    input logic [dlp_pkg::BANKS-1:0]                   bank_open_i,
    input logic [dlp_pkg::BANKS-1:0][dlp_pkg::Z_W-1:0] bank_open_z_i,

    // decode write
    input logic                                                 sched_llrmem_app_wr_en_s6_i,
    input logic [      dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_wr_bank_s6_i,
    input logic [       dlp_pkg::COL_W-1:0]                     sched_llrmem_app_wr_col_s6_i,
    input logic [dlp_pkg::SEGMENTS_MAX-1:0]                     sched_llrmem_app_wr_frozen_s6_i,
    input logic [                LANES-1:0][dlp_pkg::APP_W-1:0] cnu_llrmem_app_s6_i,

    // readout
    input  logic                          out_core_rd_valid_i,
    input  logic [   dlp_pkg::BANK_W-1:0] out_core_rd_bank_i,
    input  logic [    dlp_pkg::COL_W-1:0] out_core_rd_col_i,
    input  logic [dlp_pkg::SEG_IDX_W-1:0] out_core_rd_segment_i,
    output logic                          core_out_rd_valid_o,
    output logic [             LANES-1:0] core_out_rd_data_o
);

  import dlp_pkg::*;

  localparam int unsigned WORD_W = LANES * APP_W;
  localparam int unsigned BOUND_W = Z_W + SEG_IDX_W;

  typedef logic [LANES-1:0][APP_W-1:0] word_t;

  // segment bounds i Z of every bank, set with its Z
  logic [BANKS-1:0][         Z_W-1:0]              bank_z_q;
  logic [BANKS-1:0][SEGMENTS_MAX-1:0][BOUND_W-1:0] bank_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_z_q     <= '0;
      bank_bound_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_open_i[bank]) begin
          bank_z_q[bank] <= bank_open_z_i[bank];
          for (int segment = 0; segment < SEGMENTS_MAX; segment++) begin
            bank_bound_q[bank][segment] <= BOUND_W'(segment) * BOUND_W'(bank_open_z_i[bank]);
          end
        end
      end
    end
  end

  // lanes of the frozen segments of the written bank, by the segment whose bound they pass last
  logic [SEGMENTS_MAX-1:0][BOUND_W-1:0] wr_bound_s6;
  logic [       LANES-1:0]              wr_frozen_lane_s6;

  assign wr_bound_s6 = bank_bound_q[sched_llrmem_app_wr_bank_s6_i];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      wr_frozen_lane_s6[lane] = sched_llrmem_app_wr_frozen_s6_i[0];
      for (int segment = 1; segment < SEGMENTS_MAX; segment++) begin
        if (BOUND_W'(lane) >= wr_bound_s6[segment]) begin
          wr_frozen_lane_s6[lane] = sched_llrmem_app_wr_frozen_s6_i[segment];
        end
      end
    end
  end

  // bank port selects
  logic  [BANKS-1:0]            bank_rd_en;
  logic  [BANKS-1:0][COL_W-1:0] bank_rd_addr;
  logic  [BANKS-1:0]            bank_wr_en;
  logic  [BANKS-1:0]            bank_wr_decode;
  logic  [BANKS-1:0][COL_W-1:0] bank_wr_addr;
  word_t                        bank_wr_data   [BANKS];
  word_t                        bank_wr_mask   [BANKS];
  word_t                        bank_rd_data   [BANKS];

  // bank H is loaded by the high ring only, banks A and B by the normal ring only
  logic  [BANKS-1:0]            bank_prio;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_prio[bank] = BANK_W'(bank) == BANK_H;
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_rd_en[bank]   = 1'b0;
      bank_rd_addr[bank] = sched_llrmem_app_rd_col_s0_i;
      if (out_core_rd_valid_i && out_core_rd_bank_i == BANK_W'(bank)) begin
        bank_rd_en[bank]   = 1'b1;
        bank_rd_addr[bank] = out_core_rd_col_i;
      end else if (sched_llrmem_app_rd_en_s0_i && sched_llrmem_app_rd_bank_s0_i == BANK_W'(bank)) begin
        bank_rd_en[bank] = 1'b1;
      end

      bank_wr_decode[bank] = sched_llrmem_app_wr_en_s6_i &&
          sched_llrmem_app_wr_bank_s6_i == BANK_W'(bank);
      bank_wr_en[bank] = bank_wr_decode[bank] ||
          (load_wr_en_i[bank_prio[bank]] && load_bank_i[bank_prio[bank]] == BANK_W'(bank));
      bank_wr_addr[bank] = bank_wr_decode[bank] ? sched_llrmem_app_wr_col_s6_i :
          load_wr_col_i[bank_prio[bank]];
      for (int lane = 0; lane < LANES; lane++) begin
        bank_wr_data[bank][lane] = bank_wr_decode[bank] ? cnu_llrmem_app_s6_i[lane] :
            load_wr_data_i[bank_prio[bank]][lane%FE_LANES];
        bank_wr_mask[bank][lane] = {APP_W{bank_wr_decode[bank] ? !wr_frozen_lane_s6[lane] :
            load_wr_mask_i[bank_prio[bank]][lane]}};
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    dlp_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(COLS_MAX)
    ) u_app (
        .clk_i    (clk_i),
        .wr_en_i  (bank_wr_en[bank]),
        .wr_addr_i(bank_wr_addr[bank]),
        .wr_data_i(bank_wr_data[bank]),
        .wr_mask_i(bank_wr_mask[bank]),
        .rd_en_i  (bank_rd_en[bank]),
        .rd_addr_i(bank_rd_addr[bank]),
        .rd_data_o(bank_rd_data[bank])
    );
  end

  // decode read, bank picked by a registered one-hot select
  logic [BANKS-1:0] app_rd_pick_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_rd_bank_s1_o <= '0;
      app_rd_col_s1_o  <= '0;
      app_rd_pick_s1   <= '0;
    end else if (sched_llrmem_app_rd_en_s0_i) begin
      app_rd_bank_s1_o <= sched_llrmem_app_rd_bank_s0_i;
      app_rd_col_s1_o  <= sched_llrmem_app_rd_col_s0_i;
      for (int bank = 0; bank < BANKS; bank++) begin
        app_rd_pick_s1[bank] <= sched_llrmem_app_rd_bank_s0_i == BANK_W'(bank);
      end
    end
  end

  always_comb begin
    app_rd_data_s1_o = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      app_rd_data_s1_o = app_rd_data_s1_o | (bank_rd_data[bank] & {WORD_W{app_rd_pick_s1[bank]}});
    end
  end

  // readout, hard decisions of one segment at lanes 0 to Z - 1, two cycles after the request
  logic               ro_valid_s1;
  logic [ BANK_W-1:0] ro_bank_s1;
  logic [BOUND_W-1:0] ro_base_s1;
  logic               ro_valid_s2;
  logic [  LANES-1:0] ro_hard_s2;
  logic [  LANES-1:0] ro_sign_s1;
  logic [  LANES-1:0] ro_segment_s1;
  logic [  LANES-1:0] ro_hard_s1;
  logic [    Z_W-1:0] ro_z_s1;

  assign ro_z_s1 = bank_z_q[ro_bank_s1];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ro_sign_s1[lane] = bank_rd_data[ro_bank_s1][lane][APP_W-1];
    end
    ro_segment_s1 = ro_sign_s1 >> ro_base_s1;
    for (int lane = 0; lane < LANES; lane++) begin
      ro_hard_s1[lane] = ro_segment_s1[lane] && lane < int'(ro_z_s1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_valid_s1 <= 1'b0;
      ro_bank_s1  <= '0;
      ro_base_s1  <= '0;
      ro_valid_s2 <= 1'b0;
    end else begin
      ro_valid_s1 <= out_core_rd_valid_i;
      ro_valid_s2 <= ro_valid_s1;
      if (out_core_rd_valid_i) begin
        ro_bank_s1 <= out_core_rd_bank_i;
        ro_base_s1 <= bank_bound_q[out_core_rd_bank_i][out_core_rd_segment_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ro_valid_s1) begin
      ro_hard_s2 <= ro_hard_s1;
    end
  end

  assign core_out_rd_valid_o = ro_valid_s2;
  assign core_out_rd_data_o  = ro_hard_s2;

endmodule
