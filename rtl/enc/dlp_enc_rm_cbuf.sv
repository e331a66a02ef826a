module dlp_enc_rm_cbuf
  import dlp_enc_rm_pkg::*;
(
    input logic clk_i,

    input logic [CB_BANKS-1:0]                     wr_en_i,
    input logic [CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] wr_addr_i,
    input logic [CB_BANKS-1:0][   CB_ROW_BITS-1:0] wr_data_i,

    input  logic [CB_BANKS-1:0]                     rd_en_i,
    input  logic [CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] rd_addr_i,
    output logic [CB_BANKS-1:0][   CB_ROW_BITS-1:0] rd_data_o
);

  // copy and output never use one circular buffer in the same cycle
  for (genvar bank = 0; bank < CB_BANKS; bank++) begin : g_bank
    dlp_ram_1rw #(
        .WIDTH(CB_ROW_BITS),
        .DEPTH(CB_BANK_DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .en_i     (wr_en_i[bank] || rd_en_i[bank]),
        .wr_en_i  (wr_en_i[bank]),
        .addr_i   (wr_en_i[bank] ? wr_addr_i[bank] : rd_addr_i[bank]),
        .wr_data_i(wr_data_i[bank]),
        .rd_data_o(rd_data_o[bank])
    );
  end

endmodule
