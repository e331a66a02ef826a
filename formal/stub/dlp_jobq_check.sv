// Stands in for the field check in the job-queue proofs. The verdict follows the arrival by one
// cycle and its outcome is free.
module dlp_jobq_check
  import dlp_pkg::*;
#(
    parameter int unsigned JOB_W = 2,
    parameter int unsigned DELAY = 29
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  arrive_i,
    input dlp_desc_t             desc_i,
    input logic      [JOB_W-1:0] job_i,

    output logic             verdict_valid_o,
    output logic             verdict_ok_o,
    output logic [JOB_W-1:0] verdict_job_o
);

  // left undriven, so the proof chooses it in every cycle
  logic free_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
      verdict_job_o   <= '0;
    end else begin
      verdict_valid_o <= arrive_i;
      verdict_job_o   <= job_i;
    end
  end

  assign verdict_ok_o = free_ok;

  logic unused_inputs;
  assign unused_inputs = ^desc_i;

endmodule
