module dlp_enc_job_chk
  import dlp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0] jobq_enc_job_valid_i,
    input logic [1:0] enc_jobq_job_ready_o,
    input logic [1:0] enc_jobq_done_valid_o,
    input logic [1:0] jobq_enc_done_ready_i
);

  // a ring's job from its handshake to its done
  logic [1:0] job_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_in_q <= '0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (jobq_enc_job_valid_i[ring] && enc_jobq_job_ready_o[ring]) begin
          job_in_q[ring] <= 1'b1;
        end else if (enc_jobq_done_valid_o[ring] && jobq_enc_done_ready_i[ring]) begin
          job_in_q[ring] <= 1'b0;
        end
      end
    end
  end

  // enc_offer, with its assumption that a ring offers only while it has no job inside
  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    a_offer_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        jobq_enc_job_valid_i[ring] |-> !job_in_q[ring]);

    a_offer_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        jobq_enc_job_valid_i[ring] && !job_in_q[ring] |-> enc_jobq_job_ready_o[ring]);

    a_done_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enc_jobq_done_valid_o[ring] |-> job_in_q[ring]);
  end

endmodule

bind dlp_enc dlp_enc_job_chk u_enc_job_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .jobq_enc_job_valid_i (jobq_enc_job_valid_i),
    .enc_jobq_job_ready_o (enc_jobq_job_ready_o),
    .enc_jobq_done_valid_o(enc_jobq_done_valid_o),
    .jobq_enc_done_ready_i(jobq_enc_done_ready_i)
);
