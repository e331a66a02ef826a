package dlp_enc_rm_pkg;

  import dlp_pkg::*;

  // circular-buffer RAM, 64-bit rows in the filler-free coordinate
  localparam int unsigned CB_ROW_BITS = 64;
  localparam int unsigned CB_OFF_W = 6;
  localparam int unsigned CB_BANKS = 8;
  localparam int unsigned CB_BANK_W = 3;
  localparam int unsigned CB_BANK_DEPTH = 50;
  localparam int unsigned CB_BANK_ADDR_W = 6;
  localparam int unsigned CB_POS_W = 16;
  localparam int unsigned CB_ROW_IDX_W = CB_POS_W - CB_OFF_W;

  // one circular buffer per normal-ring context pair and one for the high ring
  localparam int unsigned CB_SLOTS = 3;
  localparam int unsigned CB_SLOT_W = 2;
  localparam logic [CB_SLOT_W-1:0] CB_SLOT_HI = 2'd2;

  // the slots share one RAM per bank, slot s at rows 50 s to 50 s + 49
  localparam int unsigned CB_RAM_DEPTH = CB_SLOTS * CB_BANK_DEPTH;
  localparam int unsigned CB_RAM_ADDR_W = $clog2(CB_RAM_DEPTH);

  // copy writes at most seven rows per column
  localparam int unsigned COPY_ROWS = 7;
  localparam int unsigned COPY_ROWS_W = 3;

  // corner turn, three buffers of eight interleaver rows per ring
  localparam int unsigned QM_MAX = 8;
  localparam int unsigned QM_ROW_W = 3;
  localparam int unsigned CT_BUFS = 3;
  localparam int unsigned CT_BUF_W = 2;
  localparam int unsigned GROUP_W = E_W - CB_OFF_W;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORD_BITS_W = 7;
  localparam int unsigned WORDS_W = 4;

  // modulation orders by index
  localparam int unsigned QM_KINDS = 5;
  localparam int unsigned QM_KIND_W = 3;

  typedef logic [QM_KIND_W-1:0] qm_kind_t;

  function automatic logic [CB_RAM_ADDR_W-1:0] cb_ram_addr(input logic [CB_SLOT_W-1:0] slot,
                                                           input logic [CB_BANK_ADDR_W-1:0] row);
    logic [CB_RAM_ADDR_W-1:0] base;
    unique case (slot)
      2'd1: base = CB_RAM_ADDR_W'(CB_BANK_DEPTH);
      2'd2: base = CB_RAM_ADDR_W'(2 * CB_BANK_DEPTH);
      default: base = '0;
    endcase
    return base + CB_RAM_ADDR_W'(row);
  endfunction

  function automatic qm_kind_t qm_kind(input logic [3:0] qm);
    unique case (qm)
      4'd1: return 3'd0;
      4'd2: return 3'd1;
      4'd4: return 3'd2;
      4'd6: return 3'd3;
      default: return 3'd4;
    endcase
  endfunction

  function automatic int unsigned qm_of_kind(input int unsigned kind);
    case (kind)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 6;
      default: return 8;
    endcase
  endfunction

  // output-stage parameters of one code block, set up per circular buffer
  typedef struct packed {
    logic [CB_POS_W-1:0] length;
    logic [CB_POS_W-1:0] step;
    logic [CB_POS_W:0] step_wrap;
    logic [3:0] qm;
    logic [GROUP_W-1:0] groups;
    logic [WORDS_W-1:0] last_words;
    logic [WORD_BITS_W-1:0] last_bits;
  } dlp_enc_rm_par_t;

  // a group of output words claimed in the corner turn
  typedef struct packed {
    logic [CT_BUF_W-1:0] buffer;
    logic [QM_ROW_W-1:0] first_row;
    qm_kind_t qm;
    logic [WORDS_W-1:0] words;
    logic [WORD_BITS_W-1:0] last_bits;
  } dlp_enc_group_t;

  // one row segment of a group, read from the circular buffer
  typedef struct packed {
    logic [CT_BUF_W-1:0] buffer;
    logic [QM_ROW_W-1:0] row;
    logic last;
    logic [CB_ROW_BITS-1:0] data;
  } dlp_enc_span_t;

endpackage
