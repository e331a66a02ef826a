module dlp_tb_loopback
  import dlp_tb_pkg::*;
(
    input logic        clk_i,
    input logic [ 3:0] arid_i,
    input logic [31:0] araddr_i,
    input logic [ 7:0] arlen_i,
    input logic        arvalid_i,
    input logic        arready_i
);

  localparam int unsigned MISMATCH_PRINT = 8;

  typedef struct {
    logic [31:0]     slot;
    logic [31:0]     out;
    int unsigned     bits;
    logic [31:0]     llr;
    int unsigned     magnitude;
    bit              done;
    longint unsigned cycle;
    int unsigned     differ;
  } loop_t;

  loop_t       loops        [$];
  int unsigned log_seen = 0;

  function automatic logic [7:0] peek_byte(input logic [31:0] addr);
    logic [BEAT_BITS-1:0] beat;
    beat = tb_top.u_mem.peek_beat({addr[31:6], 6'd0});
    return beat[8*addr[5:0]+:8];
  endfunction

  function automatic void poke_byte(input logic [31:0] addr, input logic [7:0] value);
    logic [BEAT_BITS-1:0] beat;
    beat = tb_top.u_mem.peek_beat({addr[31:6], 6'd0});
    beat[8*addr[5:0]+:8] = value;
    tb_top.u_mem.poke_beat({addr[31:6], 6'd0}, beat);
  endfunction

  function automatic void load(input string path);
    string lines[$];
    int    line_numbers[$];
    int    line_no;
    string line;
    loop_t entry;
    if (!read_vector_lines(path, lines, line_numbers)) begin
      return;
    end
    foreach (lines[i]) begin
      line    = lines[i];
      line_no = line_numbers[i];
      if ($sscanf(
              line, "%h %h %d %h %d", entry.slot, entry.out, entry.bits, entry.llr, entry.magnitude
          ) != 5 || entry.magnitude == 0 || entry.magnitude > 127) begin
        tb_fail($sformatf("%s line %0d: cannot parse", path, line_no));
        continue;
      end
      entry.done   = 1'b0;
      entry.cycle  = 0;
      entry.differ = 0;
      loops.push_back(entry);
    end
  endfunction

  initial begin
    string path;
    if ($value$plusargs("LOOPBACK=%s", path)) begin
      load(path);
    end
  end

  // output bit 0 becomes +magnitude and bit 1 -magnitude, one LLR byte per stream bit
  function automatic void convert(input int index);
    logic [7:0] source;
    logic [7:0] value;
    logic [7:0] placed;
    int unsigned differ;
    differ = 0;
    for (int unsigned g = 0; g < loops[index].bits; g++) begin
      if (g % 8 == 0) begin
        source = peek_byte(loops[index].out + g / 8);
      end
      value  = source[7-g%8] ? 8'(-int'(loops[index].magnitude)) : 8'(loops[index].magnitude);
      placed = peek_byte(loops[index].llr + g);
      if (placed != value) begin
        if (differ < MISMATCH_PRINT) begin
          tb_fail($sformatf(
                  "loopback LLR %h (stream bit %0d): the model placed %h, the encoder output gives %h",
                  loops[index].llr + g,
                  g,
                  placed,
                  value
                  ));
        end
        differ++;
      end
      poke_byte(loops[index].llr + g, value);
    end
    loops[index].done   = 1'b1;
    loops[index].cycle  = tb_cycle;
    loops[index].differ = differ;
    if (differ > MISMATCH_PRINT) begin
      tb_fail($sformatf(
              "loopback from slot %h: %0d LLRs differ from the model's in total",
              loops[index].slot,
              differ
              ));
    end
    tb_info($sformatf(
            "loopback: encode at slot %h completed, %0d output bits at %h written as LLRs of magnitude %0d at %h, %0d differ from the model",
            loops[index].slot,
            loops[index].bits,
            loops[index].out,
            loops[index].magnitude,
            loops[index].llr,
            differ
            ));
  endfunction

  // the record's write response completes the encode, so its output is final from there
  always @(negedge clk_i) begin
    if (loops.size() != 0) begin
      if (tb_top.u_mem.slot_log.size() < log_seen) begin
        log_seen = 0;
        foreach (loops[i]) begin
          loops[i].done = 1'b0;
        end
      end
      while (log_seen < tb_top.u_mem.slot_log.size()) begin
        foreach (loops[i]) begin
          if (!loops[i].done && loops[i].slot == tb_top.u_mem.slot_log[log_seen].addr) begin
            convert(i);
          end
        end
        log_seen++;
      end
    end
  end

  always @(posedge clk_i) begin
    if (arvalid_i && arready_i) begin
      foreach (loops[i]) begin
        if (!loops[i].done && araddr_i < loops[i].llr + loops[i].bits
            && araddr_i + (32'(arlen_i) + 1) * BEAT_BYTES > loops[i].llr) begin
          tb_fail($sformatf(
                  "AR id %0d addr %h reads the loopback LLRs at %h before the encode at slot %h completed",
                  arid_i,
                  araddr_i,
                  loops[i].llr,
                  loops[i].slot
                  ));
        end
      end
    end
  end

  function automatic void report();
    foreach (loops[i]) begin
      if (!loops[i].done) begin
        tb_fail($sformatf("loopback: the encode at slot %h never completed", loops[i].slot));
      end
    end
  endfunction

endmodule
