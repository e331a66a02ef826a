module dlp_tb_watchdog
  import dlp_tb_pkg::*;
(
    input logic clk_i
);

  longint unsigned limit = 2_000_000;

  always @(posedge clk_i) begin
    if (tb_cycle > limit) begin
      $display("TB_ERROR cycle %0d: watchdog, the test ran past %0d cycles", tb_cycle, limit);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
