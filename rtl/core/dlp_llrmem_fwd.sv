module dlp_llrmem_fwd #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                           sched_llrmem_app_wr_en_s6_i,
    input logic [dlp_pkg::BANK_W-1:0]                     sched_llrmem_app_wr_bank_s6_i,
    input logic [ dlp_pkg::COL_W-1:0]                     sched_llrmem_app_wr_col_s6_i,
    input logic [          LANES-1:0][dlp_pkg::APP_W-1:0] cnu_llrmem_app_s6_i,

    input  logic [dlp_pkg::BANK_W-1:0]                     app_rd_bank_s1_i,
    input  logic [ dlp_pkg::COL_W-1:0]                     app_rd_col_s1_i,
    input  logic [          LANES-1:0][dlp_pkg::APP_W-1:0] app_rd_data_s1_i,
    output logic [          LANES-1:0][dlp_pkg::APP_W-1:0] llrmem_shift_app_s1_o
);

  import dlp_pkg::*;

  localparam int unsigned WORD_W = LANES * APP_W;

  typedef logic [LANES-1:0][APP_W-1:0] word_t;

  // decode read with forwarding of the two most recent writes
  logic               app_wr_valid_s7;
  logic  [BANK_W-1:0] app_wr_bank_s7;
  logic  [ COL_W-1:0] app_wr_col_s7;
  word_t              app_wr_data_s7;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_wr_valid_s7 <= 1'b0;
      app_wr_bank_s7  <= '0;
      app_wr_col_s7   <= '0;
    end else begin
      app_wr_valid_s7 <= sched_llrmem_app_wr_en_s6_i;
      if (sched_llrmem_app_wr_en_s6_i) begin
        app_wr_bank_s7 <= sched_llrmem_app_wr_bank_s6_i;
        app_wr_col_s7  <= sched_llrmem_app_wr_col_s6_i;
      end
    end
  end

  // The stage 7 word loads every cycle and is used only under app_wr_valid_s7, so it needs no
  // enable, which would cost a multiplexer on each of its 3,840 bits.
  always_ff @(posedge clk_i) begin
    app_wr_data_s7 <= cnu_llrmem_app_s6_i;
  end

  // forward select, one-hot
  logic take_s6;
  logic take_s7;
  logic take_bank;

  always_comb begin
    take_s6 = sched_llrmem_app_wr_en_s6_i && sched_llrmem_app_wr_bank_s6_i == app_rd_bank_s1_i &&
        sched_llrmem_app_wr_col_s6_i == app_rd_col_s1_i;
    take_s7 = !take_s6 && app_wr_valid_s7 && app_wr_bank_s7 == app_rd_bank_s1_i &&
        app_wr_col_s7 == app_rd_col_s1_i;
    take_bank = !take_s6 && !take_s7;
    llrmem_shift_app_s1_o = (cnu_llrmem_app_s6_i & {WORD_W{take_s6}}) |
        (app_wr_data_s7 & {WORD_W{take_s7}}) | (app_rd_data_s1_i & {WORD_W{take_bank}});
  end

endmodule
