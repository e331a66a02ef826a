`include "dlp_enc_intake.svh"

// read beats answer only bursts that the intake has queued and not yet seen end
always_comb begin
  if (gold.u_rd.bursts_q == '0) begin
    assume (!rd_beat_valid_i);
  end
end

// From the end of a stopped job to the next launch, the mutated segmenter window can hold
// other chunks. A last chunk that the beat stage still holds in its tail can then pass the
// CRC stage of b, which is held up behind the window from its merge on. The launch restarts
// both.
logic stopped_q = 1'b0;

always_ff @(posedge clk_i) begin
  if (gold.finish) begin
    stopped_q <= 1'b1;
  end else if (gold.launch) begin
    stopped_q <= 1'b0;
  end
end

always_comb begin
  if (gold.u_tb_crc.state_q != APP_DATA) begin
    assert (!gold.u_tb_crc.first_q);
  end

  if (stopped_q) begin
    assert (gold.state_q == IN_IDLE || gold.state_q == IN_SETUP || gold.state_q == IN_LAUNCH);
    assert (gold.u_rd.bursts_q == '0);
    assert ((gold.u_tb_crc.state_q == APP_DATA) == (gate.u_tb_crc.state_q == APP_DATA));
    if (gold.u_tb_crc.state_q == APP_DATA || gold.u_tb_crc.state_q == APP_WAIT) begin
      assert (gold.u_tb_crc.state_q == gate.u_tb_crc.state_q);
      assert (gold.u_tb_crc.left_q == gate.u_tb_crc.left_q);
    end
    if (gold.u_tb_crc.state_q == APP_DATA) begin
      assert (!gold.u_tb_crc.out_valid_q && !gate.u_tb_crc.out_valid_q);
    end
  end else begin
    assert (gold.u_tb_crc.state_q == gate.u_tb_crc.state_q);
    assert (gold.u_tb_crc.left_q == gate.u_tb_crc.left_q);
    assert (gold.u_tb_crc.out_valid_q == gate.u_tb_crc.out_valid_q);
    if (gold.u_tb_crc.out_valid_q) begin
      assert (gold.u_tb_crc.out_data_q == gate.u_tb_crc.out_data_q);
    end
    if (gold.u_tb_crc.state_q == APP_SPILL) begin
      assert (gold.u_tb_crc.spill_q == gate.u_tb_crc.spill_q);
    end

    if (gold.state_q != IN_STOP) begin
      assert (gold.u_seg.count_q == gate.u_seg.count_q);
      for (int slot = 0; slot < 3; slot++) begin
        if (slot < int'(gold.u_seg.count_q)) begin
          assert (gold.u_seg.window_q[slot] == gate.u_seg.window_q[slot]);
        end
      end
    end
  end
end
