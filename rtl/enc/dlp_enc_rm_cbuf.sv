module dlp_enc_rm_cbuf
  import dlp_enc_rm_pkg::*;
(
    input logic clk_i,

    input logic [CB_SLOT_W-1:0]                     wr_slot_i,
    input logic [ CB_BANKS-1:0]                     wr_en_i,
    input logic [ CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] wr_addr_i,
    input logic [ CB_BANKS-1:0][   CB_ROW_BITS-1:0] wr_data_i,

    input  logic [CB_SLOT_W-1:0]                     rd_slot_i,
    input  logic [ CB_BANKS-1:0]                     rd_en_i,
    input  logic [ CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] rd_addr_i,
    output logic [ CB_BANKS-1:0][   CB_ROW_BITS-1:0] rd_data_o
);

  // The copy writes one slot and the output reads another, so a bank takes at most one write
  // and one read per cycle and never both on one row.
  for (genvar bank = 0; bank < CB_BANKS; bank++) begin : g_bank
    dlp_ram_1r1w #(
        .WIDTH(CB_ROW_BITS),
        .DEPTH(CB_RAM_DEPTH)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i[bank]),
        .wr_addr_i(cb_ram_addr(wr_slot_i, wr_addr_i[bank])),
        .wr_data_i(wr_data_i[bank]),
        .rd_en_i  (rd_en_i[bank]),
        .rd_addr_i(cb_ram_addr(rd_slot_i, rd_addr_i[bank])),
        .rd_data_o(rd_data_o[bank])
    );
  end

endmodule
