package dlp_tb_pkg;

  localparam int unsigned BEAT_BYTES = 64;
  localparam int unsigned BEAT_BITS = 512;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned ERR_LOG_DEPTH = 16;

  // register offsets used by the runner
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [11:0] REG_ERR_STATUS = 12'h048;
  localparam logic [11:0] REG_ERR_HEAD0 = 12'h04C;
  localparam logic [11:0] REG_ERR_HEAD1 = 12'h050;
  localparam logic [11:0] REG_ERR_POP = 12'h054;
  localparam logic [11:0] REG_Q_HI_BASE = 12'h100;
  localparam logic [11:0] REG_Q_LO_BASE = 12'h140;
  localparam logic [11:0] RING_DB = 12'h008;
  localparam logic [11:0] RING_DONE = 12'h014;
  localparam logic [11:0] RING_ABORT = 12'h018;
  localparam logic [11:0] RING_STATUS = 12'h01C;

  // an APB write ends this many cycles after it is started
  localparam int unsigned APB_WRITE_CYCLES = 2;
  localparam logic [31:0] ID_VALUE = 32'h444C_5043;

  int unsigned tb_errors = 0;
  int unsigned tb_error_limit = 50;
  longint unsigned tb_cycle = 0;

  function automatic void tb_fail(input string msg);
    tb_errors++;
    $display("TB_ERROR cycle %0d: %s", tb_cycle, msg);
    if (tb_errors >= tb_error_limit) begin
      $display("TEST FAILED: error limit of %0d reached", tb_error_limit);
      $finish;
    end
  endfunction

  function automatic void tb_info(input string msg);
    $display("TB_INFO cycle %0d: %s", tb_cycle, msg);
  endfunction

  // vector file lines with their numbers
  function automatic bit read_vector_lines(input string path, ref string lines[$],
                                           ref int line_numbers[$]);
    int    fd;
    int    line_no;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open %s", path));
      return 1'b0;
    end
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() < 2 || line[0] == "#") begin
        continue;
      end
      lines.push_back(line);
      line_numbers.push_back(line_no);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // strobe bits to a bit mask
  function automatic logic [BEAT_BITS-1:0] strb_to_mask(input logic [BEAT_BYTES-1:0] strb);
    logic [BEAT_BITS-1:0] mask;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      mask[8*i+:8] = {8{strb[i]}};
    end
    return mask;
  endfunction

  function automatic int unsigned urand_range(input int unsigned low, input int unsigned high);
    if (high <= low) begin
      return low;
    end
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // comma-separated decimal numbers, or "-" for none
  function automatic bit parse_list(input string text, ref int unsigned values[$]);
    int unsigned value;
    bit          digits;
    values.delete();
    if (text == "-") begin
      return 1'b1;
    end
    value  = 0;
    digits = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (!digits) begin
          return 1'b0;
        end
        values.push_back(value);
        value  = 0;
        digits = 1'b0;
      end else if (text[i] >= "0" && text[i] <= "9") begin
        value  = value * 10 + int'(text[i] - "0");
        digits = 1'b1;
      end else begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endpackage
