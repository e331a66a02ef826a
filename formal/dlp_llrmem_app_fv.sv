module dlp_llrmem_app_fv
  import dlp_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic [1:0]                                  load_wr_en_i,
    input logic [1:0][BANK_W-1:0]                      load_bank_i,
    input logic [1:0][ COL_W-1:0]                      load_wr_col_i,
    input logic [1:0][FE_LANES-1:0][APP_W-1:0]         load_wr_data_i,
    input logic [1:0][   LANES-1:0]                    load_wr_mask_i,
    input logic                                        app_rd_en_s0_i,
    input logic [BANK_W-1:0]                           app_rd_bank_s0_i,
    input logic [ COL_W-1:0]                           app_rd_col_s0_i,
    input logic [BANKS-1:0]                            bank_open_i,
    input logic [BANKS-1:0][Z_W-1:0]                   bank_open_z_i,
    input logic                                        app_wr_en_s6_i,
    input logic [BANK_W-1:0]                           app_wr_bank_s6_i,
    input logic [ COL_W-1:0]                           app_wr_col_s6_i,
    input logic [SEGMENTS_MAX-1:0]                     app_wr_frozen_s6_i,
    input logic [LANES-1:0][APP_W-1:0]                 app_s6_i,
    input logic                                        rd_valid_i,
    input logic [BANK_W-1:0]                           rd_bank_i,
    input logic [ COL_W-1:0]                           rd_col_i,
    input logic [SEG_IDX_W-1:0]                        rd_segment_i
);

  localparam int unsigned BOUND_W = Z_W + SEG_IDX_W;

  // reset in the first cycle only
  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  assign rst_ni = !reset_q;

  // device under test, its RAMs cut to free outputs
  logic [BANK_W-1:0]             app_rd_bank_s1;
  logic [ COL_W-1:0]             app_rd_col_s1;
  logic [ LANES-1:0][APP_W-1:0]  app_rd_data_s1;
  logic                          rd_valid_s2;
  logic [ LANES-1:0]             rd_data_s2;

  dlp_llrmem_app #(
      .LANES(LANES)
  ) u_app (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .load_wr_en_i                   (load_wr_en_i),
      .load_bank_i                    (load_bank_i),
      .load_wr_col_i                  (load_wr_col_i),
      .load_wr_data_i                 (load_wr_data_i),
      .load_wr_mask_i                 (load_wr_mask_i),
      .sched_llrmem_app_rd_en_s0_i    (app_rd_en_s0_i),
      .sched_llrmem_app_rd_bank_s0_i  (app_rd_bank_s0_i),
      .sched_llrmem_app_rd_col_s0_i   (app_rd_col_s0_i),
      .app_rd_bank_s1_o               (app_rd_bank_s1),
      .app_rd_col_s1_o                (app_rd_col_s1),
      .app_rd_data_s1_o               (app_rd_data_s1),
      .bank_open_i                    (bank_open_i),
      .bank_open_z_i                  (bank_open_z_i),
      .sched_llrmem_app_wr_en_s6_i    (app_wr_en_s6_i),
      .sched_llrmem_app_wr_bank_s6_i  (app_wr_bank_s6_i),
      .sched_llrmem_app_wr_col_s6_i   (app_wr_col_s6_i),
      .sched_llrmem_app_wr_frozen_s6_i(app_wr_frozen_s6_i),
      .cnu_llrmem_app_s6_i            (app_s6_i),
      .out_core_rd_valid_i            (rd_valid_i),
      .out_core_rd_bank_i             (rd_bank_i),
      .out_core_rd_col_i              (rd_col_i),
      .out_core_rd_segment_i          (rd_segment_i),
      .core_out_rd_valid_o            (rd_valid_s2),
      .core_out_rd_data_o             (rd_data_s2)
  );

  // environment, every lifting size from 1 to the lane count and the three banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_env
    assume property (@(posedge clk_i) !bank_open_i[bank] ||
                     (bank_open_z_i[bank] != '0 && bank_open_z_i[bank] <= Z_W'(LANES)));
  end

  assume property (@(posedge clk_i) app_wr_bank_s6_i < BANK_W'(BANKS));

  // reference Z of every bank
  logic [BANKS-1:0][Z_W-1:0] ref_z_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_z_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_open_i[bank]) begin
          ref_z_q[bank] <= bank_open_z_i[bank];
        end
      end
    end
  end

  // lanes i Z to i Z + Z - 1 of every frozen segment i of the written bank
  logic [BOUND_W-1:0] ref_z;
  logic [  LANES-1:0] frozen_lanes;

  assign ref_z = BOUND_W'(ref_z_q[app_wr_bank_s6_i]);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      frozen_lanes[lane] = 1'b0;
      for (int segment = 0; segment < SEGMENTS_MAX; segment++) begin
        if (app_wr_frozen_s6_i[segment] && BOUND_W'(lane) >= BOUND_W'(segment) * ref_z &&
            BOUND_W'(lane) < BOUND_W'(segment + 1) * ref_z) begin
          frozen_lanes[lane] = 1'b1;
        end
      end
    end
  end

  // no lane of a frozen segment is written
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_frozen
    logic [LANES-1:0] written_lanes;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        written_lanes[lane] = u_app.bank_wr_en[bank] && u_app.bank_wr_mask[bank][lane] != '0;
      end
    end

    a_frozen_lanes_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(app_wr_en_s6_i && app_wr_bank_s6_i == BANK_W'(bank)) ||
                     (written_lanes & frozen_lanes) == '0);
  end

`ifdef FV_LLRMEM_INV
  // the bounds of every bank follow its Z
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_inv
    for (genvar segment = 0; segment < SEGMENTS_MAX; segment++) begin : gen_segment
      a_inv_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       u_app.bank_bound_q[bank][segment] ==
                       BOUND_W'(segment) * BOUND_W'(ref_z_q[bank]));
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{app_rd_bank_s1, app_rd_col_s1, app_rd_data_s1, rd_valid_s2, rd_data_s2};

endmodule
