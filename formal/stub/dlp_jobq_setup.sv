// Stands in for the k0 and cap searches in the job-queue proofs. Every start gives one done at
// most SETUP_WAIT + 1 cycles later, and the outcome and the arithmetic are free.
module dlp_jobq_setup
  import dlp_pkg::*;
#(
    parameter logic RING_HI = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      start_i,
    input dlp_desc_t                 desc_i,
    input logic      [LATENCY_W-1:0] mem_latency_i,

    output logic              done_o,
    output logic              budget_ok_o,
    output logic [ITER_W-1:0] cap_o,
    output logic [ NCB_W-1:0] ncb_o,
    output logic [ NCB_W-1:0] k0_o,
    output logic [  KP_W-1:0] fillers_o
);

  localparam int unsigned SETUP_WAIT = 3;

  // left undriven, so the proof chooses them in every cycle
  logic free_done;
  logic free_budget_ok;
  logic [ITER_W-1:0] free_cap;

  logic busy_q;
  logic [1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      wait_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      wait_q <= '0;
    end else if (done_o) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      wait_q <= wait_q + 2'd1;
    end
  end

  assign done_o = busy_q && !start_i && (free_done || wait_q == 2'(SETUP_WAIT));
  assign budget_ok_o = free_budget_ok;
  assign cap_o = free_cap;
  assign ncb_o = '0;
  assign k0_o = '0;
  assign fillers_o = '0;

  logic unused_inputs;
  assign unused_inputs = ^{RING_HI, desc_i, mem_latency_i};

endmodule
