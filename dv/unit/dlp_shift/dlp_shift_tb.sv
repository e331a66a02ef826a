module dlp_shift_tb;

  localparam int unsigned LANES = dlp_pkg::LANES;
`ifdef SHIFT_WIDTH
  localparam int unsigned WIDTH = `SHIFT_WIDTH;
`else
  localparam int unsigned WIDTH = dlp_pkg::APP_W;
`endif
`ifdef SHIFT_SEGMENTED
  localparam int unsigned SEGMENTS_MAX = dlp_pkg::SEGMENTS_MAX;
`else
  localparam int unsigned SEGMENTS_MAX = 1;
`endif
  localparam int unsigned Z_W = dlp_pkg::Z_W;
  localparam int unsigned SEGMENTS_W = dlp_pkg::SEGMENTS_W;
  localparam int unsigned RANDOM_VECTORS = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 60000;

  typedef logic [LANES-1:0][WIDTH-1:0] word_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [Z_W-1:0] in_z;
  logic [SEGMENTS_W-1:0] in_segments;
  logic [Z_W-1:0] in_amount;
  logic in_inverse;
  word_t in_data;
  logic out_valid;
  word_t out_data;

  dlp_shift #(
      .LANES(LANES),
      .WIDTH(WIDTH),
      .SEGMENTS_MAX(SEGMENTS_MAX)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .in_valid_i(in_valid),
      .in_z_i(in_z),
      .in_segments_i(in_segments),
      .in_amount_i(in_amount),
      .in_inverse_i(in_inverse),
      .in_data_i(in_data),
      .out_valid_o(out_valid),
      .out_data_o(out_data)
  );

  bind dlp_shift dlp_shift_chk #(
      .LANES(LANES),
      .WIDTH(WIDTH),
      .SEGMENTS_MAX(SEGMENTS_MAX)
  ) u_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_z_i(in_z_i),
      .in_segments_i(in_segments_i),
      .in_amount_i(in_amount_i),
      .in_inverse_i(in_inverse_i),
      .in_data_i(in_data_i),
      .out_valid_o(out_valid_o),
      .out_data_o(out_data_o)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // reference rotation, straight from the lane index formula, segment by segment
  // lanes at or above segments z carry zero
  function automatic word_t rotate_ref(input word_t data, input int z, input int segments,
                                       input int amount, input logic inverse);
    word_t result;
    result = '0;
    for (int segment = 0; segment < segments; segment++) begin
      for (int offset = 0; offset < z; offset++) begin
        if (inverse) begin
          result[segment*z+offset] = data[segment*z+(offset-amount+z)%z];
        end else begin
          result[segment*z+offset] = data[segment*z+(offset+amount)%z];
        end
      end
    end
    return result;
  endfunction

  // largest segment count of a lifting size
  function automatic int segments_max(input int z);
    int segments;
    segments = int'(LANES) / z;
    return segments > int'(SEGMENTS_MAX) ? int'(SEGMENTS_MAX) : segments;
  endfunction

  function automatic word_t random_word();
    word_t data;
    for (int lane = 0; lane < LANES; lane++) begin
      data[lane] = WIDTH'($urandom);
    end
    return data;
  endfunction

  // legal lifting sizes
  int z_list[$];

  task automatic build_z_list();
    int base[8] = '{2, 3, 5, 7, 9, 11, 13, 15};
    for (int set = 0; set < 8; set++) begin
      for (int power = 0; power < 8; power++) begin
        if ((base[set] << power) <= 384) begin
          z_list.push_back(base[set] << power);
        end
      end
    end
    z_list.sort();
  endtask

  // scoreboard
  word_t expected_q[$];
  string label_q[$];
  int checked;
  int exhaustive;
  int segmented;
  int driven;
  int errors;
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && out_valid) begin
      $display("ERROR cycle %0d: output valid during reset", cycle);
      errors++;
    end
    if (rst_n && out_valid) begin
      if (expected_q.size() == 0) begin
        $display("ERROR cycle %0d: output without a pending input", cycle);
        errors++;
      end else begin
        word_t expected;
        string label;
        expected = expected_q.pop_front();
        label = label_q.pop_front();
        checked++;
        if (out_data !== expected) begin
          errors++;
          if (errors <= 10) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (out_data[lane] !== expected[lane]) begin
                $display("ERROR cycle %0d %s: lane %0d expected %0h got %0h", cycle, label, lane,
                         expected[lane], out_data[lane]);
                break;
              end
            end
          end
        end
      end
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("FAIL");
      $fatal(1);
    end
  end

  task automatic drive(input int z, input int segments, input int amount, input logic inverse);
    word_t data;
    data = random_word();
    in_valid <= 1'b1;
    in_z <= Z_W'(z);
    in_segments <= SEGMENTS_W'(segments);
    in_amount <= Z_W'(amount);
    in_inverse <= inverse;
    in_data <= data;
    expected_q.push_back(rotate_ref(data, z, segments, amount, inverse));
    driven++;
    label_q.push_back($sformatf(
                      "z=%0d segments=%0d amount=%0d inverse=%0b", z, segments, amount, inverse));
    @(posedge clk);
  endtask

  // inputs keep arriving while reset is low. what was in flight is dropped, and the first
  // cycle after the release carries a new input.
  task automatic reset_in_traffic(input int cycles);
    // let the scoreboard take the output of this edge first
    #1;
    rst_n <= 1'b0;
    driven -= expected_q.size();
    expected_q.delete();
    label_q.delete();
    repeat (cycles) begin
      int z;
      z = z_list[$urandom_range(z_list.size()-1)];
      in_valid <= 1'b1;
      in_z <= Z_W'(z);
      in_segments <= SEGMENTS_W'($urandom_range(segments_max(z), 1));
      in_amount <= '0;
      in_inverse <= 1'($urandom);
      in_data <= random_word();
      @(posedge clk);
    end
    rst_n <= 1'b1;
  endtask

  task automatic idle(input int cycles);
    in_valid <= 1'b0;
    in_z <= Z_W'($urandom);
    in_segments <= SEGMENTS_W'($urandom);
    in_amount <= Z_W'($urandom);
    in_inverse <= 1'($urandom);
    in_data <= random_word();
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    cycle = 0;
    checked = 0;
    exhaustive = 0;
    segmented = 0;
    driven = 0;
    errors = 0;
    rst_n = 1'b1;
    in_valid = 1'b0;
    in_z = '0;
    in_segments = '0;
    in_amount = '0;
    in_inverse = 1'b0;
    in_data = '0;
    build_z_list();
    if (z_list.size() != 51) begin
      $display("ERROR %0d lifting sizes", z_list.size());
      errors++;
    end
    // the reset falls after time 0, so that the flops see its edge whatever their start value
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // one segment, every z and every amount in both directions, back to back
    foreach (z_list[index]) begin
      for (int amount = 0; amount < z_list[index]; amount++) begin
        drive(z_list[index], 1, amount, 1'b0);
        drive(z_list[index], 1, amount, 1'b1);
        exhaustive += 2;
      end
    end

    // every further segment count of each z, every amount in both directions
    foreach (z_list[index]) begin
      for (int segments = 2; segments <= segments_max(z_list[index]); segments++) begin
        for (int amount = 0; amount < z_list[index]; amount++) begin
          drive(z_list[index], segments, amount, 1'b0);
          drive(z_list[index], segments, amount, 1'b1);
          segmented += 2;
        end
      end
    end

    // random z and segment count per cycle with bubbles
    for (int vector = 0; vector < RANDOM_VECTORS; vector++) begin
      int z;
      z = z_list[$urandom_range(z_list.size()-1)];
      if (vector % 1000 == 500) begin
        reset_in_traffic(int'($urandom_range(3, 1)));
      end else if ($urandom_range(7) == 0) begin
        idle(int'($urandom_range(3, 1)));
      end
      drive(z, int'($urandom_range(segments_max(z), 1)), int'($urandom_range(z - 1)), 1'($urandom));
    end

    idle(4);
    if (expected_q.size() != 0 || checked != driven
        || checked < exhaustive + segmented + RANDOM_VECTORS / 2) begin
      $display("ERROR %0d outputs checked, %0d inputs driven", checked, driven);
      errors++;
    end
    if ((SEGMENTS_MAX > 1) != (segmented > 0)) begin
      $display("ERROR %0d rotations with several segments in a build of up to %0d", segmented,
               SEGMENTS_MAX);
      errors++;
    end
    $display(
        "dlp_shift width %0d, SEGMENTS_MAX %0d: %0d rotations checked, %0d segmented, %0d errors",
        WIDTH, SEGMENTS_MAX, checked, segmented, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
