module dlp_enc_intake_seg
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  job_start_i,
    input logic                  block_start_i,
    input logic [ CB_BYTE_W-1:0] block_bytes_i,
    input logic                  block_crc_i,
    input logic [CB_CHUNK_W-1:0] block_chunks_i,

    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [CHUNK_W-1:0] in_data_i,

    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [CHUNK_W-1:0] out_data_o
);

  // chunks of b and the byte where the code block's next chunk starts. The third entry lets
  // the window take a chunk in every cycle with a ready that depends on its count only.
  localparam int unsigned WINDOW = 3;

  logic [      WINDOW-1:0][CHUNK_W-1:0] window_q;
  logic [             1:0]              count_q;
  logic [       PAD_W-1:0]              delta_q;
  logic [   CB_BYTE_W-1:0]              rem_q;

  logic [CHUNK_BYTE_W-1:0]              take_bytes;
  logic [  CHUNK_BYTE_W:0]              end_byte;
  logic                                 need_high;
  logic                                 have;
  logic                                 data_valid;
  logic                                 data_ready;
  logic                                 data_fire;
  logic                                 data_last;
  logic                                 pop;
  logic                                 load;
  logic [     CHUNK_W-1:0]              shifted;
  logic [     CHUNK_W-1:0]              data;

  assign take_bytes = (rem_q >= CB_BYTE_W'(CHUNK_BYTES)) ? CHUNK_BYTE_W'(CHUNK_BYTES)
                                                        : CHUNK_BYTE_W'(rem_q);
  assign end_byte = {2'b00, delta_q} + {1'b0, take_bytes};
  assign need_high = end_byte > (CHUNK_BYTE_W + 1)'(CHUNK_BYTES);
  assign have = (count_q != '0) && (!need_high || count_q >= 2'd2);
  assign data_valid = (rem_q != '0) && have;
  assign data_fire = data_valid && data_ready;
  assign data_last = rem_q <= CB_BYTE_W'(CHUNK_BYTES);
  assign pop = data_fire && end_byte >= (CHUNK_BYTE_W + 1)'(CHUNK_BYTES);
  assign in_ready_o = count_q != 2'(WINDOW);
  assign load = in_valid_i && in_ready_o;

  assign shifted = CHUNK_W'({window_q[1], window_q[0]} >> {delta_q, 3'b000});

  always_comb begin
    for (int byte_index = 0; byte_index < CHUNK_BYTES; byte_index++) begin
      data[8*byte_index+:8] = (byte_index < int'(take_bytes)) ? shifted[8*byte_index+:8] : 8'h00;
    end
  end

  // window, refilled in the cycle a chunk leaves it
  logic [1:0] count_after_pop;

  assign count_after_pop = count_q - {1'b0, pop};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      delta_q <= '0;
      rem_q   <= '0;
    end else if (job_start_i) begin
      count_q <= '0;
      delta_q <= '0;
      rem_q   <= '0;
    end else begin
      count_q <= count_after_pop + {1'b0, load};
      if (data_fire) begin
        delta_q <= end_byte[PAD_W-1:0];
      end
      if (block_start_i) begin
        rem_q <= block_bytes_i;
      end else if (data_fire) begin
        rem_q <= rem_q - CB_BYTE_W'(take_bytes);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      window_q[0] <= window_q[1];
      window_q[1] <= window_q[2];
    end
    if (load) begin
      window_q[count_after_pop] <= in_data_i;
    end
  end

  // code-block CRC and fillers
  logic block_idle;

  dlp_enc_intake_app #(
      .COUNT_W (CB_CHUNK_W),
      .DEGREE_A(24),
      .POLY_A  (CRC24B_POLY),
      .HAS_B   (1'b0)
  ) u_app (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (block_start_i),
      .start_crc_i   (block_crc_i),
      .start_sel_b_i (1'b0),
      .start_chunks_i(block_chunks_i),
      .in_valid_i    (data_valid),
      .in_ready_o    (data_ready),
      .in_data_i     (data),
      .in_last_i     (data_last),
      .in_bytes_i    (take_bytes),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_data_o    (out_data_o),
      .idle_o        (block_idle)
  );

  logic unused_idle;
  assign unused_idle = block_idle;

endmodule
