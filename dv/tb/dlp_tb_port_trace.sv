module dlp_tb_port_trace
  import dlp_tb_pkg::*;
();

  string           path;
  int              fd;
  bit              tracing;
  logic            rst_q;
  logic            awvalid_q;
  logic            awready_q;
  bit              apb_open;
  longint unsigned apb_access;

  initial begin
    fd = 0;
    tracing = $value$plusargs("PORT_TRACE=%s", path);
    if (tracing) begin
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $display("TB_ERROR cannot open the port trace %s", path);
        tracing = 1'b0;
      end
    end
    rst_q = 1'b0;
    awvalid_q = 1'b0;
    awready_q = 1'b0;
    apb_open = 1'b0;
  end

  // every line starts with the cycle the event was seen in, as counted by tb_cycle
  always @(posedge tb_top.clk_i) begin
    if (tracing) begin
      if (tb_top.rst_ni != rst_q) begin
        $fdisplay(fd, "RST %0d %0d", tb_cycle, tb_top.rst_ni);
      end
      rst_q <= tb_top.rst_ni;

      // apb, by the access cycle of the transfer
      if (tb_top.psel && tb_top.penable && !apb_open) begin
        apb_open   = 1'b1;
        apb_access = tb_cycle;
      end
      if (tb_top.psel && tb_top.penable && tb_top.pready) begin
        $fdisplay(fd, "APB %0d %03h %0d %08h %08h %0d", apb_access, tb_top.paddr, tb_top.pwrite,
                  tb_top.pwrite ? tb_top.pwdata : tb_top.prdata, tb_top.pstrb, tb_top.pslverr);
        apb_open = 1'b0;
      end

      // read address and data, descriptor beats with their payload
      if (tb_top.arvalid && tb_top.arready) begin
        $fdisplay(fd, "AR %0d %0d %08h %0d", tb_cycle, tb_top.arid, tb_top.araddr, tb_top.arlen);
      end
      if (tb_top.rvalid && tb_top.rready) begin
        if (tb_top.rid == 4'd0) begin
          $fdisplay(fd, "R %0d %0d %0d %0d %0128h", tb_cycle, tb_top.rid, tb_top.rresp,
                    tb_top.rlast, tb_top.rdata);
        end else begin
          $fdisplay(fd, "R %0d %0d %0d %0d", tb_cycle, tb_top.rid, tb_top.rresp, tb_top.rlast);
        end
      end

      // write address from its first valid cycle, data of record beats, responses
      if (tb_top.awvalid && (!awvalid_q || awready_q)) begin
        $fdisplay(fd, "AWV %0d %0d %08h", tb_cycle, tb_top.awid, tb_top.awaddr);
      end
      awvalid_q <= tb_top.awvalid;
      awready_q <= tb_top.awready;
      if (tb_top.awvalid && tb_top.awready) begin
        $fdisplay(fd, "AW %0d %0d %08h %0d", tb_cycle, tb_top.awid, tb_top.awaddr, tb_top.awlen);
      end
      if (tb_top.wvalid && tb_top.wready) begin
        $fdisplay(fd, "W %0d %0d %016h", tb_cycle, tb_top.wlast, tb_top.wdata[63:0]);
      end
      if (tb_top.bvalid && tb_top.bready) begin
        $fdisplay(fd, "B %0d %0d %0d", tb_cycle, tb_top.bid, tb_top.bresp);
      end
    end
  end

  final begin
    if (tracing) begin
      $fclose(fd);
    end
  end

endmodule

bind tb_top dlp_tb_port_trace u_port_trace ();
