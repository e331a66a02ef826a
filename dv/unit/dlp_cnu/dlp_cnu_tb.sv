module dlp_cnu_tb;

  localparam int unsigned LANES = dlp_pkg::LANES;
  localparam int unsigned APP_W = dlp_pkg::APP_W;
  localparam int unsigned DEG_W = dlp_pkg::DEG_W;
  localparam int unsigned OFFSET_W = dlp_pkg::OFFSET_W;
  localparam int unsigned REC_W = $bits(dlp_pkg::dlp_c2v_rec_t);
  localparam int unsigned WORDS_MAX = 8192;
  localparam int unsigned RECS_MAX = 1024;
  localparam int unsigned WATCHDOG_CYCLES = 50000;
  localparam int unsigned REPORT_MAX = 10;
  localparam int unsigned HEADER_FIELDS = 9;
  localparam int unsigned LINE_FIELDS = 19;

  typedef logic [LANES-1:0][APP_W-1:0] app_word_t;
  typedef dlp_pkg::dlp_c2v_rec_t [LANES-1:0] rec_word_t;

  logic clk;
  logic rst_n;
  logic rd_valid;
  logic rd_first;
  logic rd_last;
  logic [DEG_W-1:0] rd_pos;
  logic rd_msg_zero;
  logic [OFFSET_W-1:0] rd_offset;
  rec_word_t rd_rec;
  app_word_t rd_app;
  app_word_t rd_v2c;
  logic acc_rec_valid;
  rec_word_t acc_rec;
  logic wr_valid;
  logic [DEG_W-1:0] wr_pos;
  logic [OFFSET_W-1:0] wr_offset;
  rec_word_t wr_rec;
  app_word_t wr_v2c;
  logic wr_valid_out;
  app_word_t wr_app;

  dlp_cnu #(
      .LANES(LANES)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rd_valid_s3_i(rd_valid),
      .rd_first_s3_i(rd_first),
      .rd_last_s3_i(rd_last),
      .rd_pos_s3_i(rd_pos),
      .rd_msg_zero_s3_i(rd_msg_zero),
      .rd_offset_s3_i(rd_offset),
      .rd_rec_s3_i(rd_rec),
      .rd_app_s3_i(rd_app),
      .rd_v2c_s3_o(rd_v2c),
      .acc_rec_valid_s5_o(acc_rec_valid),
      .acc_rec_s5_o(acc_rec),
      .wr_valid_s5_i(wr_valid),
      .wr_pos_s5_i(wr_pos),
      .wr_offset_s5_i(wr_offset),
      .wr_rec_s5_i(wr_rec),
      .wr_v2c_s5_i(wr_v2c),
      .wr_valid_s6_o(wr_valid_out),
      .wr_app_s6_o(wr_app)
  );

  bind dlp_cnu dlp_cnu_chk #(
      .LANES(LANES)
  ) u_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_valid_s3_i(rd_valid_s3_i),
      .rd_first_s3_i(rd_first_s3_i),
      .rd_last_s3_i(rd_last_s3_i),
      .rd_pos_s3_i(rd_pos_s3_i),
      .rd_msg_zero_s3_i(rd_msg_zero_s3_i),
      .rd_offset_s3_i(rd_offset_s3_i),
      .rd_rec_s3_i(rd_rec_s3_i),
      .rd_app_s3_i(rd_app_s3_i),
      .rd_v2c_s3_o(rd_v2c_s3_o),
      .acc_rec_valid_s5_o(acc_rec_valid_s5_o),
      .acc_rec_s5_o(acc_rec_s5_o),
      .wr_valid_s5_i(wr_valid_s5_i),
      .wr_pos_s5_i(wr_pos_s5_i),
      .wr_offset_s5_i(wr_offset_s5_i),
      .wr_rec_s5_i(wr_rec_s5_i),
      .wr_v2c_s5_i(wr_v2c_s5_i),
      .wr_valid_s6_o(wr_valid_s6_o),
      .wr_app_s6_o(wr_app_s6_o)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // vector memories written by gen_vectors.py
  app_word_t app_mem[WORDS_MAX];
  app_word_t v2c_mem[WORDS_MAX];
  app_word_t app_new_mem[WORDS_MAX];
  rec_word_t rec_mem[RECS_MAX];

  int errors;
  int checks_v2c;
  int checks_rec;
  int checks_app;

  function automatic app_word_t random_app();
    app_word_t word;
    for (int lane = 0; lane < LANES; lane++) begin
      word[lane] = APP_W'($urandom);
    end
    return word;
  endfunction

  function automatic rec_word_t random_rec();
    rec_word_t word;
    for (int lane = 0; lane < LANES; lane++) begin
      word[lane] = REC_W'({$urandom, $urandom});
    end
    return word;
  endfunction

  task automatic give_up(input string message);
    $display("ERROR %s", message);
    $display("FAIL");
    $fatal(1);
  endtask

  task automatic report_app(input int cycle, input string what, input app_word_t got,
                            input app_word_t expected);
    errors++;
    if (errors > REPORT_MAX) return;
    for (int lane = 0; lane < LANES; lane++) begin
      if (got[lane] !== expected[lane]) begin
        logic signed [APP_W-1:0] expected_value;
        logic signed [APP_W-1:0] got_value;
        expected_value = expected[lane];
        got_value = got[lane];
        $display("ERROR cycle %0d %s: lane %0d expected %0d got %0d", cycle, what, lane,
                 expected_value, got_value);
        return;
      end
    end
  endtask

  task automatic report_rec(input int cycle, input rec_word_t got, input rec_word_t expected);
    errors++;
    if (errors > REPORT_MAX) return;
    for (int lane = 0; lane < LANES; lane++) begin
      if (got[lane] !== expected[lane]) begin
        $display(
            "ERROR cycle %0d record: lane %0d expected min1 %0d min2 %0d idx %0d signs %05h, got min1 %0d min2 %0d idx %0d signs %05h",
            cycle, lane, expected[lane].min1, expected[lane].min2, expected[lane].idx,
            expected[lane].signs, got[lane].min1, got[lane].min2, got[lane].idx, got[lane].signs);
        return;
      end
    end
  endtask

  initial begin
    string dir;
    int file;
    int total;
    int app_count;
    int v2c_count;
    int app_new_count;
    int rec_count;
    int header[HEADER_FIELDS];
    int header_fields;
    int cycle;

    errors = 0;
    checks_v2c = 0;
    checks_rec = 0;
    checks_app = 0;
    if (!$value$plusargs("vectors=%s", dir)) begin
      give_up("no +vectors=<dir> given");
    end
    file = $fopen({dir, "/cycles.txt"}, "r");
    if (file == 0) begin
      give_up($sformatf("cannot open %s/cycles.txt", dir));
    end
    header_fields = 0;
    foreach (header[field]) header_fields += $fscanf(file, "%d", header[field]);
    total = header[0];
    app_count = header[1];
    v2c_count = header[2];
    app_new_count = header[3];
    rec_count = header[4];
    if (header_fields != HEADER_FIELDS || header[5] != LANES || app_count > WORDS_MAX || v2c_count > WORDS_MAX
        || app_new_count > WORDS_MAX || rec_count > RECS_MAX || total > WATCHDOG_CYCLES) begin
      give_up("vector header does not fit this bench");
    end
    $readmemh({dir, "/app.hex"}, app_mem, 0, app_count - 1);
    $readmemh({dir, "/v2c.hex"}, v2c_mem, 0, v2c_count - 1);
    $readmemh({dir, "/app_new.hex"}, app_new_mem, 0, app_new_count - 1);
    $readmemh({dir, "/rec.hex"}, rec_mem, 0, rec_count - 1);

    rst_n = 1'b0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (cycle = 0; cycle < total; cycle++) begin
      int reset;
      int rd_fields[9];
      int wr_fields[5];
      int acc_expected;
      int acc_index;
      int out_expected;
      int out_index;
      int scanned;

      @(negedge clk);
      scanned = $fscanf(file, "%d", reset);
      foreach (rd_fields[field]) scanned += $fscanf(file, "%d", rd_fields[field]);
      foreach (wr_fields[field]) scanned += $fscanf(file, "%d", wr_fields[field]);
      scanned += $fscanf(file, "%d %d %d %d", acc_expected, acc_index, out_expected, out_index);
      if (scanned != LINE_FIELDS) begin
        $display("ERROR cycle %0d: short vector line", cycle);
        errors++;
        break;
      end

      rst_n = reset == 0;

      // stage 3 inputs, random data when idle
      rd_valid = rd_fields[0] != 0;
      rd_first = rd_fields[1] != 0;
      rd_last = rd_fields[2] != 0;
      rd_pos = DEG_W'(rd_fields[3]);
      rd_msg_zero = rd_fields[4] != 0;
      rd_offset = OFFSET_W'(rd_fields[5]);
      rd_app = rd_valid ? app_mem[rd_fields[6]] : random_app();
      rd_rec = rd_valid ? rec_mem[rd_fields[7]] : random_rec();

      // stage 5 inputs
      wr_valid = wr_fields[0] != 0;
      wr_pos = DEG_W'(wr_fields[1]);
      wr_offset = OFFSET_W'(wr_fields[2]);
      wr_rec = wr_valid ? rec_mem[wr_fields[3]] : random_rec();
      wr_v2c = wr_valid ? v2c_mem[wr_fields[4]] : random_app();

      #1;
      if (rd_valid) begin
        checks_v2c++;
        if (rd_v2c !== v2c_mem[rd_fields[8]]) begin
          report_app(cycle, "v2c", rd_v2c, v2c_mem[rd_fields[8]]);
        end
      end
      if (acc_rec_valid !== (acc_expected != 0)) begin
        $display("ERROR cycle %0d: acc_rec_valid %0b, expected %0d", cycle, acc_rec_valid,
                 acc_expected);
        errors++;
      end else if (acc_rec_valid) begin
        checks_rec++;
        if (acc_rec !== rec_mem[acc_index]) begin
          report_rec(cycle, acc_rec, rec_mem[acc_index]);
        end
      end
      if (wr_valid_out !== (out_expected != 0)) begin
        $display("ERROR cycle %0d: wr_valid_s6 %0b, expected %0d", cycle, wr_valid_out,
                 out_expected);
        errors++;
      end else if (wr_valid_out) begin
        checks_app++;
        if (wr_app !== app_new_mem[out_index]) begin
          report_app(cycle, "app update", wr_app, app_new_mem[out_index]);
        end
      end
    end
    $fclose(file);

    if (checks_v2c != header[6] || checks_rec != header[7] || checks_app != header[8]) begin
      $display("ERROR checked %0d v2c, %0d records, %0d updates against %0d, %0d, %0d expected",
               checks_v2c, checks_rec, checks_app, header[6], header[7], header[8]);
      errors++;
    end
    $display("dlp_cnu: %0d cycles, %0d v2c, %0d records, %0d updates checked, %0d errors", total,
             checks_v2c, checks_rec, checks_app, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

  // watchdog
  initial begin
    repeat (WATCHDOG_CYCLES + 10) @(posedge clk);
    give_up("watchdog");
  end

endmodule
