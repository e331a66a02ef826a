module asap7_seq_tb;

  localparam int unsigned CELLS = 33;
  localparam int unsigned WARMUP_CYCLES = 12;
  localparam int unsigned CYCLES = 20000;

  logic             clk;
  logic [    127:0] stim;
  logic [     63:0] state;
  logic [CELLS-1:0] cell_out;
  logic             resetn;
  logic             setn;
  logic             async_turn;

  function automatic logic [63:0] xorshift(input logic [63:0] value);
    logic [63:0] next;
    next = value ^ (value << 13);
    next = next ^ (next >> 7);
    next = next ^ (next << 17);
    return next;
  endfunction

  task automatic draw();
    state = xorshift(state);
    stim[63:0] = state;
    state = xorshift(state);
    stim[127:64] = state;
    if (async_turn) begin
      resetn = stim[9] | stim[10];
    end else begin
      setn = stim[11] | stim[12];
    end
    async_turn = !async_turn;
  endtask

  // the flops of each edge form a chain, so that D changes on the clock edge as in a netlist
  DFFHQNx1_ASAP7_75t_R u_dffhqnx1 (
      .QN (cell_out[0]),
      .D  (stim[0]),
      .CLK(clk)
  );

  DFFHQNx2_ASAP7_75t_R u_dffhqnx2 (
      .QN (cell_out[1]),
      .D  (stim[1] ^ cell_out[0]),
      .CLK(clk)
  );

  DFFHQNx3_ASAP7_75t_R u_dffhqnx3 (
      .QN (cell_out[2]),
      .D  (stim[2] ^ cell_out[1]),
      .CLK(clk)
  );

  DFFHQx4_ASAP7_75t_R u_dffhqx4 (
      .Q  (cell_out[3]),
      .D  (stim[3] ^ cell_out[2]),
      .CLK(clk)
  );

  DFFLQNx1_ASAP7_75t_R u_dfflqnx1 (
      .QN (cell_out[4]),
      .D  (stim[4]),
      .CLK(clk)
  );

  DFFLQNx2_ASAP7_75t_R u_dfflqnx2 (
      .QN (cell_out[5]),
      .D  (stim[5] ^ cell_out[4]),
      .CLK(clk)
  );

  DFFLQNx3_ASAP7_75t_R u_dfflqnx3 (
      .QN (cell_out[6]),
      .D  (stim[6] ^ cell_out[5]),
      .CLK(clk)
  );

  DFFLQx4_ASAP7_75t_R u_dfflqx4 (
      .Q  (cell_out[7]),
      .D  (stim[7] ^ cell_out[6]),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_dffasrhqnx1 (
      .QN    (cell_out[8]),
      .D     (stim[8] ^ cell_out[3]),
      .RESETN(resetn),
      .SETN  (setn),
      .CLK   (clk)
  );

  SDFHx1_ASAP7_75t_R u_sdfhx1 (
      .QN (cell_out[9]),
      .D  (stim[13] ^ cell_out[8]),
      .SE (stim[14]),
      .SI (stim[15]),
      .CLK(clk)
  );

  SDFHx2_ASAP7_75t_R u_sdfhx2 (
      .QN (cell_out[10]),
      .D  (stim[16] ^ cell_out[9]),
      .SE (stim[17]),
      .SI (stim[18]),
      .CLK(clk)
  );

  SDFHx3_ASAP7_75t_R u_sdfhx3 (
      .QN (cell_out[11]),
      .D  (stim[19] ^ cell_out[10]),
      .SE (stim[20]),
      .SI (stim[21]),
      .CLK(clk)
  );

  SDFHx4_ASAP7_75t_R u_sdfhx4 (
      .QN (cell_out[12]),
      .D  (stim[22] ^ cell_out[11]),
      .SE (stim[23]),
      .SI (stim[24]),
      .CLK(clk)
  );

  SDFLx1_ASAP7_75t_R u_sdflx1 (
      .QN (cell_out[13]),
      .D  (stim[25] ^ cell_out[7]),
      .SE (stim[26]),
      .SI (stim[27]),
      .CLK(clk)
  );

  SDFLx2_ASAP7_75t_R u_sdflx2 (
      .QN (cell_out[14]),
      .D  (stim[28] ^ cell_out[13]),
      .SE (stim[29]),
      .SI (stim[30]),
      .CLK(clk)
  );

  SDFLx3_ASAP7_75t_R u_sdflx3 (
      .QN (cell_out[15]),
      .D  (stim[31] ^ cell_out[14]),
      .SE (stim[32]),
      .SI (stim[33]),
      .CLK(clk)
  );

  SDFLx4_ASAP7_75t_R u_sdflx4 (
      .QN (cell_out[16]),
      .D  (stim[34] ^ cell_out[15]),
      .SE (stim[35]),
      .SI (stim[36]),
      .CLK(clk)
  );

  DHLx1_ASAP7_75t_R u_dhlx1 (
      .Q  (cell_out[17]),
      .D  (stim[37]),
      .CLK(clk)
  );

  DHLx2_ASAP7_75t_R u_dhlx2 (
      .Q  (cell_out[18]),
      .D  (stim[38]),
      .CLK(clk)
  );

  DHLx3_ASAP7_75t_R u_dhlx3 (
      .Q  (cell_out[19]),
      .D  (stim[39]),
      .CLK(clk)
  );

  DLLx1_ASAP7_75t_R u_dllx1 (
      .Q  (cell_out[20]),
      .D  (stim[40]),
      .CLK(clk)
  );

  DLLx2_ASAP7_75t_R u_dllx2 (
      .Q  (cell_out[21]),
      .D  (stim[41]),
      .CLK(clk)
  );

  DLLx3_ASAP7_75t_R u_dllx3 (
      .Q  (cell_out[22]),
      .D  (stim[42]),
      .CLK(clk)
  );

  ICGx1_ASAP7_75t_R u_icgx1 (
      .GCLK(cell_out[23]),
      .ENA (stim[43]),
      .SE  (stim[44] & stim[45]),
      .CLK (clk)
  );

  ICGx2_ASAP7_75t_R u_icgx2 (
      .GCLK(cell_out[24]),
      .ENA (stim[46]),
      .SE  (stim[47] & stim[48]),
      .CLK (clk)
  );

  ICGx2p67DC_ASAP7_75t_R u_icgx2p67dc (
      .GCLK(cell_out[25]),
      .ENA (stim[49]),
      .SE  (stim[50] & stim[51]),
      .CLK (clk)
  );

  ICGx3_ASAP7_75t_R u_icgx3 (
      .GCLK(cell_out[26]),
      .ENA (stim[52]),
      .SE  (stim[53] & stim[54]),
      .CLK (clk)
  );

  ICGx4DC_ASAP7_75t_R u_icgx4dc (
      .GCLK(cell_out[27]),
      .ENA (stim[55]),
      .SE  (stim[56] & stim[57]),
      .CLK (clk)
  );

  ICGx4_ASAP7_75t_R u_icgx4 (
      .GCLK(cell_out[28]),
      .ENA (stim[58]),
      .SE  (stim[59] & stim[60]),
      .CLK (clk)
  );

  ICGx5_ASAP7_75t_R u_icgx5 (
      .GCLK(cell_out[29]),
      .ENA (stim[61]),
      .SE  (stim[62] & stim[63]),
      .CLK (clk)
  );

  ICGx5p33DC_ASAP7_75t_R u_icgx5p33dc (
      .GCLK(cell_out[30]),
      .ENA (stim[64]),
      .SE  (stim[65] & stim[66]),
      .CLK (clk)
  );

  ICGx6p67DC_ASAP7_75t_R u_icgx6p67dc (
      .GCLK(cell_out[31]),
      .ENA (stim[67]),
      .SE  (stim[68] & stim[69]),
      .CLK (clk)
  );

  ICGx8DC_ASAP7_75t_R u_icgx8dc (
      .GCLK(cell_out[32]),
      .ENA (stim[70]),
      .SE  (stim[71] & stim[72]),
      .CLK (clk)
  );

  initial begin
    clk = 1'b0;
    forever #10 clk = ~clk;
  end

  // inputs change twice per clock phase and never on an edge, and the set and reset of the
  // DFFASRHQNx1 take turns, because releasing both at once is a race in the cell's own table
  initial begin
    state      = 64'h2545_f491_4f6c_dd1d;
    async_turn = 1'b0;
    resetn     = 1'b1;
    draw();
    for (int unsigned step = 0; step < 4 * CYCLES; step++) begin
      #2;
      if (step >= 4 * WARMUP_CYCLES) begin
        $display("%0d %b", step, cell_out);
      end
      #2;
      draw();
      #1;
    end
    $display("asap7_seq_tb: %0d samples", 4 * (CYCLES - WARMUP_CYCLES));
    $finish;
  end

endmodule
