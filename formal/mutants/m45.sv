`include "dlp_enc_intake.svh"

// the mutated start value waits for the block start with the segmenter's CRC stage idle
always_comb begin
  if (gold.u_seg.rem_q != gate.u_seg.rem_q) begin
    assert (gold.state_q != IN_RUN);
    assert (gold.u_seg.rem_q == '0 && gate.u_seg.rem_q == '1);
  end
end
