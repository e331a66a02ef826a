module dlp_llrmem_msg #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                         sched_llrmem_msg_rd_en_s2_i,
    input  logic                                         sched_llrmem_msg_rd_ctx_s2_i,
    input  logic                  [dlp_pkg::LAYER_W-1:0] sched_llrmem_msg_rd_layer_s2_i,
    output dlp_pkg::dlp_c2v_rec_t [           LANES-1:0] llrmem_cnu_rec_s3_o,

    input logic                                         sched_llrmem_rec_wr_en_s5_i,
    input logic                                         sched_llrmem_rec_wr_ctx_s5_i,
    input logic                  [dlp_pkg::LAYER_W-1:0] sched_llrmem_rec_wr_layer_s5_i,
    input dlp_pkg::dlp_c2v_rec_t [           LANES-1:0] cnu_llrmem_rec_s5_i
);

  import dlp_pkg::*;

  localparam int unsigned REC_W = LANES * $bits(dlp_c2v_rec_t);

  // message stores, one per context
  dlp_c2v_rec_t [LANES-1:0] msg_rd_data[2];
  logic msg_ctx_s3;

  for (genvar ctx = 0; ctx < 2; ctx++) begin : gen_msg
    dlp_ram_1r1w #(
        .WIDTH(REC_W),
        .DEPTH(LAYERS_MAX)
    ) u_msg (
        .clk_i    (clk_i),
        .wr_en_i  (sched_llrmem_rec_wr_en_s5_i && sched_llrmem_rec_wr_ctx_s5_i == 1'(ctx)),
        .wr_addr_i(sched_llrmem_rec_wr_layer_s5_i),
        .wr_data_i(cnu_llrmem_rec_s5_i),
        .rd_en_i  (sched_llrmem_msg_rd_en_s2_i && sched_llrmem_msg_rd_ctx_s2_i == 1'(ctx)),
        .rd_addr_i(sched_llrmem_msg_rd_layer_s2_i),
        .rd_data_o(msg_rd_data[ctx])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_ctx_s3 <= 1'b0;
    end else if (sched_llrmem_msg_rd_en_s2_i) begin
      msg_ctx_s3 <= sched_llrmem_msg_rd_ctx_s2_i;
    end
  end

  assign llrmem_cnu_rec_s3_o = msg_rd_data[msg_ctx_s3];

endmodule
