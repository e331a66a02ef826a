`include "dlp_enc_intake.svh"

// b position of the byte after a CRC16, where the mutated remainder puts its ones
logic        crc16;
logic [23:0] ones_byte;
logic [23:0] tb_sent;
logic        active;
logic [23:0] limit;

assign crc16 = !gold.u_tb_crc.sel_b_q;
assign ones_byte = 24'(job.tbs >> 3) + 24'd2;
assign tb_sent = 24'(gold.stream_chunks_q) - 24'(gold.u_tb_crc.left_q);
assign active = gold.state_q == IN_WAIT || gold.state_q == IN_RUN;
assign limit = crc16 ? ones_byte : '1;

function automatic logic bytes_match(input logic [63:0] gold_chunk, input logic [63:0] gate_chunk,
                                     input logic [23:0] first_byte, input logic [23:0] bound);
  logic match;
  match = 1'b1;
  for (int index = 0; index < 8; index++) begin
    if (first_byte + 24'(index) < bound
        && gold_chunk[8*index+:8] != gate_chunk[8*index+:8]) begin
      match = 1'b0;
    end
  end
  return match;
endfunction

// chunks of b popped by the segmenter since the job start
logic [23:0] seg_pops_q = '0;

always_ff @(posedge clk_i) begin
  if (gold.launch) begin
    seg_pops_q <= '0;
  end else if (gold.u_seg.pop) begin
    seg_pops_q <= seg_pops_q + 24'd1;
  end
end

// remainder
always_comb begin
  assert (gold.u_tb_crc.crc_q[15:0] == gate.u_tb_crc.crc_q[15:0]);
  assert (gold.u_tb_crc.crc_q[23:16] == gate.u_tb_crc.crc_q[23:16]
          || (gold.u_tb_crc.crc_q[23:16] == '0 && gate.u_tb_crc.crc_q[23:16] == '1));
  if (gold.u_tb_crc.state_q == APP_MERGE && !crc16) begin
    assert (gold.u_tb_crc.crc_q == gate.u_tb_crc.crc_q);
  end
end

// transport-block stages
always_comb begin
  if (active) begin
    assert (gold.u_tb_crc.sel_b_q == gold.crc24a_q);
    assert (gold.crc24a_q == (job.tbs > 21'd3824));
    assert (gold.cb_q < job.c);
    assert (24'(gold.tb_chunks_q) == ((24'(job.tbs >> 3) + 24'd7) >> 3));
    assert (24'(gold.stream_chunks_q)
            == (((job.c > 8'd1) ? 24'(job.tbs) + 24'd24 : 24'(job.kp)) + 24'd63) >> 6);
    assert ((24'(gold.tb_chunks_q) << 3) + 24'(gold.tb_last_bytes_q) == 24'(job.tbs >> 3) + 24'd8);
    assert (gold.u_beat.last_bytes_q == gold.tb_last_bytes_q);
    if (gold.u_beat.chunk_valid_q) begin
      assert (gold.u_beat.chunk_last_q == (gold.u_beat.chunks_left_q == '0));
      assert (gold.u_beat.chunk_bytes_q
              == (gold.u_beat.chunk_last_q ? gold.tb_last_bytes_q : 4'd8));
    end

    case (gold.u_tb_crc.state_q)
      APP_DATA: begin
        assert (tb_sent + 24'(gold.u_beat.chunks_left_q) + 24'(gold.u_beat.chunk_valid_q)
                == 24'(gold.tb_chunks_q));
        assert (gold.u_beat.chunks_left_q != '0 || gold.u_beat.chunk_valid_q);
      end
      APP_WAIT, APP_MERGE: begin
        assert ((tb_sent << 3) + 24'(gold.u_tb_crc.hold_bytes_q) == 24'(job.tbs >> 3));
      end
      APP_SPILL: begin
        assert ((24'(gold.u_tb_crc.hold_bytes_q) << 3) + (crc16 ? 24'd16 : 24'd24) > 24'd64);
        assert (((tb_sent - 24'd1) << 3) + 24'(gold.u_tb_crc.hold_bytes_q) == 24'(job.tbs >> 3));
        assert (bytes_match(gold.u_tb_crc.spill_q, gate.u_tb_crc.spill_q, tb_sent << 3, limit));
      end
      default: ;
    endcase
    if (gold.u_tb_crc.out_valid_q) begin
      assert (bytes_match(gold.u_tb_crc.out_data_q, gate.u_tb_crc.out_data_q,
                          (tb_sent - 24'd1) << 3, limit));
    end
  end
end

// The segmenter takes b up to its block bytes, which end where the ones start.
always_comb begin
  if (active) begin
    assert (24'(gold.u_tb_crc.left_q) <= 24'(gold.stream_chunks_q));
    assert (seg_pops_q <= tb_sent);
    assert (seg_pops_q + 24'(gold.u_seg.count_q) + 24'(gold.u_tb_crc.out_valid_q) == tb_sent);
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < int'(gold.u_seg.count_q)) begin
        assert (bytes_match(gold.u_seg.window_q[slot], gate.u_seg.window_q[slot],
                            (seg_pops_q + 24'(slot)) << 3, limit));
      end
    end
    if (crc16) begin
      assert (job.c == 8'd1);
      if (gold.state_q == IN_RUN) begin
        assert (gold.u_seg.rem_q <= gold.block_bytes_q);
        assert ((seg_pops_q << 3) + 24'(gold.u_seg.delta_q) + 24'(gold.u_seg.rem_q) == ones_byte);
      end else begin
        assert (seg_pops_q == '0 && gold.u_seg.delta_q == '0);
      end
    end
  end
end
