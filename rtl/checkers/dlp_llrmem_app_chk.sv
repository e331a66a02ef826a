module dlp_llrmem_app_chk
  import dlp_pkg::*;
#(
    parameter int unsigned LANE_COUNT = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [BANKS-1:0]          bank_open_i,
    input logic [BANKS-1:0][Z_W-1:0] bank_open_z_i,

    input logic sched_llrmem_app_wr_en_s6_i,
    input logic [BANK_W-1:0] sched_llrmem_app_wr_bank_s6_i,
    input logic [SEGMENTS_MAX-1:0] sched_llrmem_app_wr_frozen_s6_i,
    input logic [BANKS-1:0] bank_wr_en,
    input logic [LANE_COUNT-1:0][APP_W-1:0] bank_wr_mask[BANKS],
    input logic [BANKS-1:0][SEGMENTS_MAX-1:0][Z_W+SEG_IDX_W-1:0] bank_bound_q,

    input logic                 out_core_rd_valid_i,
    input logic [SEG_IDX_W-1:0] out_core_rd_segment_i
);

  // Z of every bank as loaded
  logic [BANKS-1:0][Z_W-1:0] z_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_open_i[bank]) begin
          z_q[bank] <= bank_open_z_i[bank];
        end
      end
    end
  end

  // lanes i Z to i Z + Z - 1 of every frozen segment i of the written bank
  logic        [LANE_COUNT-1:0] frozen_lanes;
  logic        [LANE_COUNT-1:0] written_lanes;
  int unsigned                  wr_z;

  assign wr_z = int'(z_q[sched_llrmem_app_wr_bank_s6_i]);

  // two blocks, to stay within the elaboration's unroll limit
  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      frozen_lanes[lane] = 1'b0;
      for (int segment = 0; segment < SEGMENTS_MAX; segment++) begin
        if (sched_llrmem_app_wr_frozen_s6_i[segment] && lane >= segment * wr_z &&
            lane < (segment + 1) * wr_z) begin
          frozen_lanes[lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANE_COUNT; lane++) begin
      written_lanes[lane] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_wr_en[bank] && sched_llrmem_app_wr_bank_s6_i == BANK_W'(bank) &&
            bank_wr_mask[bank][lane] != '0) begin
          written_lanes[lane] = 1'b1;
        end
      end
    end
  end

  a_frozen_lanes_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_wr_en_s6_i |->
                   (frozen_lanes & written_lanes) == '0);

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bound
    for (genvar segment = 0; segment < SEGMENTS_MAX; segment++) begin : gen_segment
      a_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) int'(bank_bound_q[bank][segment]) ==
                       segment * int'(z_q[bank]));
    end
  end

  a_frozen_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_llrmem_app_wr_en_s6_i |->
                   !$isunknown(
      sched_llrmem_app_wr_frozen_s6_i
  ));

  a_readout_segment_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_core_rd_valid_i |-> !$isunknown(
      out_core_rd_segment_i
  ));

endmodule

bind dlp_llrmem_app dlp_llrmem_app_chk #(
    .LANE_COUNT(LANES)
) u_llrmem_app_chk (
    .clk_i                          (clk_i),
    .rst_ni                         (rst_ni),
    .bank_open_i                    (bank_open_i),
    .bank_open_z_i                  (bank_open_z_i),
    .sched_llrmem_app_wr_en_s6_i    (sched_llrmem_app_wr_en_s6_i),
    .sched_llrmem_app_wr_bank_s6_i  (sched_llrmem_app_wr_bank_s6_i),
    .sched_llrmem_app_wr_frozen_s6_i(sched_llrmem_app_wr_frozen_s6_i),
    .bank_wr_en                     (bank_wr_en),
    .bank_wr_mask                   (bank_wr_mask),
    .bank_bound_q                   (bank_bound_q),
    .out_core_rd_valid_i            (out_core_rd_valid_i),
    .out_core_rd_segment_i          (out_core_rd_segment_i)
);
