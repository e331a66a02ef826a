module dlp_enc_intake_beat
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                    start_i,
    input logic [  BEAT_POS_W-1:0] start_offset_i,
    input logic [  TB_CHUNK_W-1:0] start_chunks_i,
    input logic [CHUNK_BYTE_W-1:0] start_last_bytes_i,
    input logic                    drain_i,

    input  logic         beat_valid_i,
    output logic         beat_ready_o,
    input  dlp_rd_beat_t beat_i,
    output logic         beat_err_o,
    output logic         burst_end_o,

    output logic                    chunk_valid_o,
    input  logic                    chunk_ready_i,
    output logic [     CHUNK_W-1:0] chunk_data_o,
    output logic                    chunk_last_o,
    output logic [CHUNK_BYTE_W-1:0] chunk_bytes_o
);

  // bytes of a beat that a chunk starting at the beat's last byte positions still needs
  localparam int unsigned TAIL_BYTES = CHUNK_BYTES - 1;
  localparam int unsigned TAIL_START = BEAT_BYTES - TAIL_BYTES;
  localparam logic [BEAT_POS_W-1:0] TAKE_AFTER = BEAT_POS_W'(BEAT_BYTES - 2 * CHUNK_BYTES);

  logic [  BEAT_POS_W-1:0] pos_q;
  logic [  TB_CHUNK_W-1:0] chunks_left_q;
  logic [CHUNK_BYTE_W-1:0] last_bytes_q;
  logic [8*TAIL_BYTES-1:0] tail_q;
  logic                    tail_first_q;
  logic                    chunk_valid_q;
  logic [     CHUNK_W-1:0] chunk_data_q;
  logic                    chunk_last_q;
  logic [CHUNK_BYTE_W-1:0] chunk_bytes_q;

  logic                    running;
  logic                    last_chunk;
  logic [CHUNK_BYTE_W-1:0] cur_bytes;
  logic                    straddle;
  logic                    need_port;
  logic                    out_free;
  logic                    capture_first;
  logic                    extract;
  logic                    take_on_extract;
  logic                    beat_fire;

  assign running = (chunks_left_q != '0) && !drain_i;
  assign last_chunk = chunks_left_q == TB_CHUNK_W'(1);
  assign cur_bytes = last_chunk ? last_bytes_q : CHUNK_BYTE_W'(CHUNK_BYTES);

  // a chunk that starts in the last seven bytes of a beat takes the rest from the next beat,
  // unless the transport block ends first
  assign straddle = pos_q >= BEAT_POS_W'(TAIL_START);
  assign need_port = !straddle || ({3'b000, cur_bytes} > (7'(BEAT_BYTES) - {1'b0, pos_q}));
  assign out_free = !chunk_valid_q || chunk_ready_i;

  assign capture_first = running && tail_first_q && beat_valid_i;
  assign extract = running && !tail_first_q && out_free && (!need_port || beat_valid_i);

  // a beat is taken once no later chunk starts inside it
  assign take_on_extract = last_chunk ? need_port : (!straddle && pos_q > TAKE_AFTER);

  assign beat_ready_o = drain_i || capture_first || (extract && take_on_extract);
  assign beat_fire = beat_valid_i && beat_ready_o;
  assign beat_err_o = beat_fire && beat_i.err;
  assign burst_end_o = beat_fire && beat_i.last;

  // byte select from the saved tail and the beat on the port
  logic [8*(TAIL_BYTES+BEAT_BYTES)-1:0] window;
  logic [               BEAT_POS_W-1:0] window_base;
  logic [                  CHUNK_W-1:0] window_bytes;
  logic [                  CHUNK_W-1:0] chunk_next;

  assign window = {beat_i.data, tail_q};
  assign window_base = pos_q + BEAT_POS_W'(TAIL_BYTES);

  // Shift by the largest step first, so that every later step only carries the bytes the chunk
  // can still come from. A shifter that starts with the smallest step keeps the whole window
  // in every step and takes about five times the multiplexers.
  always_comb begin
    logic [8*(TAIL_BYTES+BEAT_BYTES)-1:0] shifted;
    shifted = window;
    for (int step = BEAT_POS_W - 1; step >= 0; step--) begin
      if (window_base[step]) begin
        shifted = shifted >> (8 << step);
      end
    end
    window_bytes = shifted[CHUNK_W-1:0];
  end

  // bytes are sent most significant bit first
  always_comb begin
    for (int byte_index = 0; byte_index < CHUNK_BYTES; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        chunk_next[8*byte_index+bit_index] = (byte_index < int'(cur_bytes))
            && window_bytes[8*byte_index+7-bit_index];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      chunks_left_q <= '0;
      last_bytes_q <= '0;
      tail_first_q <= 1'b0;
      chunk_valid_q <= 1'b0;
    end else if (start_i) begin
      pos_q <= start_offset_i;
      chunks_left_q <= start_chunks_i;
      last_bytes_q <= start_last_bytes_i;
      tail_first_q <= start_offset_i >= BEAT_POS_W'(TAIL_START);
      chunk_valid_q <= 1'b0;
    end else begin
      if (capture_first) begin
        tail_first_q <= 1'b0;
      end
      if (extract) begin
        pos_q <= pos_q + BEAT_POS_W'(CHUNK_BYTES);
        chunks_left_q <= chunks_left_q - 1'b1;
        chunk_valid_q <= 1'b1;
      end else if (chunk_ready_i) begin
        chunk_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire && !drain_i) begin
      tail_q <= beat_i.data[8*TAIL_START+:8*TAIL_BYTES];
    end
    if (extract) begin
      chunk_data_q  <= chunk_next;
      chunk_last_q  <= last_chunk;
      chunk_bytes_q <= cur_bytes;
    end
  end

  assign chunk_valid_o = chunk_valid_q;
  assign chunk_data_o  = chunk_data_q;
  assign chunk_last_o  = chunk_last_q;
  assign chunk_bytes_o = chunk_bytes_q;

endmodule
