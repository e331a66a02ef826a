module dlp_apb_bfm
  import dlp_tb_pkg::*;
(
    input  logic        clk_i,
    output logic [11:0] paddr_o,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    input  logic        pready_i,
    input  logic [31:0] prdata_i,
    input  logic        pslverr_i
);

  localparam int unsigned READY_TIMEOUT = 1000;

  longint unsigned transfers = 0;
  longint unsigned wait_states = 0;
  bit              back_to_back = 1'b0;
  bit              closing = 1'b0;

  initial begin
    paddr_o = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // drives on the falling edge and samples on the rising edge, one idle cycle between transfers
  // unless back_to_back is set
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int unsigned waited;
    closing = 1'b0;
    @(negedge clk_i);
    paddr_o = addr;
    pwrite_o = write;
    pwdata_o = write ? wdata : 32'd0;
    pstrb_o = write ? strb : 4'd0;
    pprot_o = 3'd0;
    psel_o = 1'b1;
    penable_o = 1'b0;
    @(negedge clk_i);
    penable_o = 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
      if (waited > READY_TIMEOUT) begin
        tb_fail(
            $sformatf(
            "APB %s %h: no PREADY within %0d cycles", write ? "write" : "read", addr, READY_TIMEOUT
            ));
        break;
      end
    end while (!pready_i);
    wait_states += 64'(waited - 1);
    transfers++;
    rdata = prdata_i;
    err   = pslverr_i;
    if (back_to_back) begin
      // a transfer called before the next falling edge clears closing and keeps PSEL high
      closing = 1'b1;
      fork
        begin
          @(negedge clk_i);
          if (closing) begin
            psel_o = 1'b0;
            penable_o = 1'b0;
            closing = 1'b0;
          end
        end
      join_none
    end else begin
      @(negedge clk_i);
      psel_o = 1'b0;
      penable_o = 1'b0;
    end
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, 4'hF, unused, err);
  endtask

  task automatic apb_write_strb(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output bit err);
    logic [31:0] unused;
    apb_transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
    apb_transfer(1'b0, addr, 32'd0, 4'd0, data, err);
  endtask

endmodule
