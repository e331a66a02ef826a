package dlp_enc_intake_pkg;
  import dlp_pkg::*;

  // stream chunks, bit i of a chunk is the i-th bit of the stream it carries
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned CHUNK_BYTES = CHUNK_W / 8;
  localparam int unsigned CHUNK_BYTE_W = $clog2(CHUNK_BYTES) + 1;
  localparam int unsigned CHUNK_POS_W = $clog2(CHUNK_W);
  localparam int unsigned PAD_W = $clog2(CHUNK_BYTES);

  // read beats
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_POS_W = $clog2(BEAT_BYTES);

  // transport-block counts: bytes, beats and chunks of at most A + 24 bits
  localparam int unsigned TB_BYTE_W = A_W - 1;
  localparam int unsigned TB_BEAT_W = A_W - 7;
  localparam int unsigned TB_CHUNK_W = A_W - 4;

  // code-block counts: data bytes and chunks of at most 22 * 384 bits
  localparam int unsigned CB_BYTE_W = KP_W - 2;
  localparam int unsigned CB_CHUNK_W = 8;

  // column words of CHUNK_W lanes
  localparam int unsigned COL_WORDS = LANES / CHUNK_W;
  localparam int unsigned COL_WORD_W = $clog2(COL_WORDS + 1);

  // CRC remainders, stream order
  localparam int unsigned CRC_MAX_W = 24;
  localparam logic [15:0] CRC16_POLY = 16'h1021;
  localparam logic [23:0] CRC24A_POLY = 24'h864CFB;
  localparam logic [23:0] CRC24B_POLY = 24'h800063;
  localparam int unsigned CRC16_TBS_MAX = 3824;

  // one code block on its way from intake through parity to the rate stage
  typedef struct packed {
    logic no_cb;
    logic job_end;
    logic read_error;
    logic [ENC_BUF_W-1:0] buffer;
    logic [CB_W-1:0] cb_index;
    logic [E_W-1:0] e;
    logic [ENC_BIT_W-1:0] out_bit;
  } dlp_enc_blk_t;

endpackage
