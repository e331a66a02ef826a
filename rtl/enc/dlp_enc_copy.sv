module dlp_enc_copy
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // one copy per ring at a time
    input  logic        [1:0]                start_valid_i,
    input  dlp_enc_cb_t [1:0]                start_cb_i,
    input  logic        [1:0][CB_SLOT_W-1:0] start_slot_i,
    output logic        [1:0]                busy_o,

    // circular buffer complete
    output logic                 done_valid_o,
    output logic [CB_SLOT_W-1:0] done_slot_o,

    // codeword buffer
    output logic                 rate_code_rd_valid_o,
    output logic [ENC_BUF_W-1:0] rate_code_rd_buffer_o,
    output logic [    COL_W-1:0] rate_code_rd_col_o,
    input  logic [    LANES-1:0] code_rate_rd_data_i,
    output logic                 rate_code_free_valid_o,
    output logic [ENC_BUF_W-1:0] rate_code_free_buffer_o,

    // circular-buffer writes
    output logic [CB_SLOT_W-1:0]                     cb_wr_slot_o,
    output logic [ CB_BANKS-1:0]                     cb_wr_en_o,
    output logic [ CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] cb_wr_addr_o,
    output logic [ CB_BANKS-1:0][   CB_ROW_BITS-1:0] cb_wr_data_o
);

  localparam int unsigned SHIFT_W = LANES + CB_ROW_BITS;
  localparam int unsigned CHUNK_W = CB_OFF_W + 1;
  localparam int unsigned SPAN_W = Z_W + 1;
  localparam int unsigned FREE_DELAY = 4;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_COLS,
    PH_WAIT,
    PH_EXT
  } phase_e;

  typedef struct packed {
    logic ring;
    logic [CB_SLOT_W-1:0] slot;
    logic [CB_POS_W-1:0] pos;
    logic [Z_W-1:0] count;
    logic first;
    logic ext;
    logic flush;
  } item_t;

  function automatic logic [LANES-1:0] lanes_below(input logic [Z_W-1:0] count);
    logic [LANES-1:0] mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = Z_W'(lane) < count;
    end
    return mask;
  endfunction

  // per-ring copy contexts
  phase_e [1:0] phase_q;
  logic [1:0][CB_SLOT_W-1:0] slot_q;
  logic [1:0][ENC_BUF_W-1:0] buffer_q;
  logic [1:0] bg_q;
  logic [1:0][Z_W-1:0] z_q;
  logic [1:0][COL_W-1:0] col_q;
  logic [1:0] in_tail_q;
  logic [1:0][CB_POS_W-1:0] sys_left_q;
  logic [1:0][CB_POS_W-1:0] tail_left_q;
  logic [1:0][CB_POS_W-1:0] pos_q;
  logic [1:0][CB_POS_W-1:0] ext_end_q;
  logic [1:0][CHUNK_W-1:0] chunk_q;
  logic [1:0] first_q;
  logic [1:0] head_final_q;

  // issue arbitration, high ring first
  logic [1:0] ctx_ready;
  logic [1:0] grant;
  logic issue;
  logic issue_ring;

  always_comb begin
    for (int ring = 0; ring < 2; ring++) begin
      ctx_ready[ring] = (phase_q[ring] == PH_COLS) || (phase_q[ring] == PH_WAIT)
          || (phase_q[ring] == PH_EXT);
    end
  end

  assign grant[PRIO_HI] = ctx_ready[PRIO_HI];
  assign grant[PRIO_LO] = ctx_ready[PRIO_LO] && !ctx_ready[PRIO_HI];
  assign issue_ring = grant[PRIO_HI];

  // item of the granted context
  logic [CB_POS_W-1:0] left;
  logic [Z_W-1:0] span;
  logic [CB_POS_W-1:0] pos_next;
  logic col_issue;
  logic ext_issue;
  logic ext_flush;
  logic cols_end;
  item_t item;

  assign left = in_tail_q[issue_ring] ? tail_left_q[issue_ring] : sys_left_q[issue_ring];
  assign span = (left >= CB_POS_W'(z_q[issue_ring])) ? z_q[issue_ring] : Z_W'(left);
  assign col_issue = (|grant) && (phase_q[issue_ring] == PH_COLS);
  assign ext_issue = (|grant) && (phase_q[issue_ring] == PH_EXT);
  assign ext_flush = (pos_q[issue_ring] + CB_POS_W'(chunk_q[issue_ring])) >= ext_end_q[issue_ring];
  assign cols_end = in_tail_q[issue_ring] ? (tail_left_q[issue_ring] == CB_POS_W'(span))
      : ((sys_left_q[issue_ring] == CB_POS_W'(span)) && (tail_left_q[issue_ring] == '0));
  assign issue = col_issue || ext_issue;
  assign pos_next = pos_q[issue_ring]
      + (ext_issue ? CB_POS_W'(chunk_q[issue_ring]) : CB_POS_W'(span));

  always_comb begin
    item = '0;
    item.ring = issue_ring;
    item.slot = slot_q[issue_ring];
    item.pos = pos_q[issue_ring];
    item.count = ext_issue ? Z_W'(chunk_q[issue_ring]) : span;
    item.first = first_q[issue_ring];
    item.ext = ext_issue;
    item.flush = ext_issue && ext_flush;
  end

  // context update
  logic [1:0] start_take;

  assign start_take = start_valid_i & ~busy_o;

  for (genvar ring = 0; ring < 2; ring++) begin : g_ctx
    logic granted;
    logic [CB_POS_W-1:0] length;
    logic [CB_POS_W-1:0] sys_bits;
    logic [CHUNK_W-1:0] chunk;

    // filler-free length and its systematic part, from the handed-over code block
    assign granted = grant[ring];
    assign length = CB_POS_W'(start_cb_i[ring].ncb) - CB_POS_W'(start_cb_i[ring].fillers);
    assign sys_bits = CB_POS_W'(start_cb_i[ring].kp) - CB_POS_W'({start_cb_i[ring].z, 1'b0});
    assign chunk = (length >= CB_POS_W'(CB_ROW_BITS)) ? CHUNK_W'(CB_ROW_BITS) : CHUNK_W'(length);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[ring] <= PH_IDLE;
        slot_q[ring] <= '0;
        buffer_q[ring] <= '0;
        bg_q[ring] <= 1'b0;
        z_q[ring] <= '0;
        col_q[ring] <= '0;
        in_tail_q[ring] <= 1'b0;
        sys_left_q[ring] <= '0;
        tail_left_q[ring] <= '0;
        pos_q[ring] <= '0;
        ext_end_q[ring] <= '0;
        chunk_q[ring] <= '0;
        first_q[ring] <= 1'b0;
        head_final_q[ring] <= 1'b0;
      end else begin
        unique case (phase_q[ring])
          PH_IDLE: begin
            if (start_take[ring]) begin
              phase_q[ring] <= PH_COLS;
              slot_q[ring] <= start_slot_i[ring];
              buffer_q[ring] <= start_cb_i[ring].buffer;
              bg_q[ring] <= start_cb_i[ring].bg;
              z_q[ring] <= start_cb_i[ring].z;
              col_q[ring] <= COL_W'(2);
              in_tail_q[ring] <= 1'b0;
              sys_left_q[ring] <= sys_bits;
              tail_left_q[ring] <= length - sys_bits;
              ext_end_q[ring] <= length + CB_POS_W'(CB_ROW_BITS);
              chunk_q[ring] <= chunk;
              pos_q[ring] <= '0;
              first_q[ring] <= 1'b1;
              head_final_q[ring] <= 1'b0;
            end
          end
          PH_COLS: begin
            if (granted) begin
              pos_q[ring]   <= pos_next;
              first_q[ring] <= 1'b0;
              if (pos_q[ring] >= CB_POS_W'(CB_ROW_BITS)) begin
                head_final_q[ring] <= 1'b1;
              end
              if (in_tail_q[ring]) begin
                tail_left_q[ring] <= tail_left_q[ring] - CB_POS_W'(span);
              end else begin
                sys_left_q[ring] <= sys_left_q[ring] - CB_POS_W'(span);
              end
              if (cols_end) begin
                // the extension reads the head row, so it waits for the last update of row 0
                phase_q[ring] <= (head_final_q[ring] || pos_q[ring] >= CB_POS_W'(CB_ROW_BITS))
                    ? PH_EXT : PH_WAIT;
              end else if (!in_tail_q[ring] && sys_left_q[ring] == CB_POS_W'(span)) begin
                in_tail_q[ring] <= 1'b1;
                col_q[ring] <= bg_sys_cols(bg_q[ring]);
              end else begin
                col_q[ring] <= col_q[ring] + 1'b1;
              end
            end
          end
          PH_WAIT: begin
            if (granted) begin
              phase_q[ring] <= PH_EXT;
            end
          end
          PH_EXT: begin
            if (granted) begin
              pos_q[ring] <= pos_next;
              if (ext_flush) begin
                phase_q[ring] <= PH_IDLE;
              end
            end
          end
          default: begin
            phase_q[ring] <= PH_IDLE;
          end
        endcase
      end
    end

    assign busy_o[ring] = phase_q[ring] != PH_IDLE;
  end

  // codeword buffer read, registered
  logic rd_valid_q;
  logic [ENC_BUF_W-1:0] rd_buffer_q;
  logic [COL_W-1:0] rd_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= col_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_issue) begin
      rd_buffer_q <= buffer_q[issue_ring];
      rd_col_q <= col_q[issue_ring];
    end
  end

  assign rate_code_rd_valid_o = rd_valid_q;
  assign rate_code_rd_buffer_o = rd_buffer_q;
  assign rate_code_rd_col_o = rd_col_q;

  // The buffer is released once the last column has been captured, three cycles after its
  // request, because the code stage may write it in the cycle it sees the release.
  logic [FREE_DELAY-1:0] free_valid_q;
  logic [FREE_DELAY-1:0][ENC_BUF_W-1:0] free_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= '0;
    end else begin
      free_valid_q <= {free_valid_q[FREE_DELAY-2:0], col_issue && cols_end};
    end
  end

  always_ff @(posedge clk_i) begin
    free_buffer_q <= {free_buffer_q[FREE_DELAY-2:0], buffer_q[issue_ring]};
  end

  assign rate_code_free_valid_o  = free_valid_q[FREE_DELAY-1];
  assign rate_code_free_buffer_o = free_buffer_q[FREE_DELAY-1];

  // item pipeline up to the column data
  logic  [3:1] item_valid_q;
  item_t [3:1] item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= '0;
    end else begin
      item_valid_q <= {item_valid_q[2:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      item_q[1] <= item;
    end
    if (item_valid_q[1]) begin
      item_q[2] <= item_q[1];
    end
    if (item_valid_q[2]) begin
      item_q[3] <= item_q[2];
    end
  end

  // filler-free prefix at its bit offset
  logic [1:0][CB_ROW_BITS-1:0] head_q;
  logic [LANES-1:0] a_data;
  logic [SHIFT_W-1:0] a_shifted;
  logic [SPAN_W-1:0] a_end;

  assign a_data = item_q[3].ext ? LANES'(head_q[item_q[3].ring]) : code_rate_rd_data_i;
  assign a_shifted = SHIFT_W'(a_data & lanes_below(item_q[3].count)) << item_q[3].pos[CB_OFF_W-1:0];
  assign a_end = SPAN_W'(item_q[3].pos[CB_OFF_W-1:0]) + SPAN_W'(item_q[3].count);

  logic a_valid_q;
  logic a_ring_q;
  logic [CB_SLOT_W-1:0] a_slot_q;
  logic [CB_ROW_IDX_W-1:0] a_row_q;
  logic [COPY_ROWS_W-1:0] a_rows_q;
  logic a_partial_q;
  logic a_first_q;
  logic a_flush_q;
  logic [COPY_ROWS-1:0][CB_ROW_BITS-1:0] a_shifted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= item_valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_valid_q[3]) begin
      a_ring_q <= item_q[3].ring;
      a_slot_q <= item_q[3].slot;
      a_row_q <= item_q[3].pos[CB_POS_W-1:CB_OFF_W];
      a_rows_q <= COPY_ROWS_W'(a_end >> CB_OFF_W);
      a_partial_q <= a_end[CB_OFF_W-1:0] != '0;
      a_first_q <= item_q[3].first;
      a_flush_q <= item_q[3].flush;
      a_shifted_q <= a_shifted[COPY_ROWS*CB_ROW_BITS-1:0];
    end
  end

  // merge with the partial row of the ring
  logic [1:0][CB_ROW_BITS-1:0] residual_q;
  logic [COPY_ROWS-1:0][CB_ROW_BITS-1:0] b_rows;
  logic [COPY_ROWS_W-1:0] b_count;

  always_comb begin
    b_rows = a_shifted_q;
    b_rows[0] = a_shifted_q[0] | (a_first_q ? '0 : residual_q[a_ring_q]);
  end

  assign b_count = a_flush_q ? a_rows_q + COPY_ROWS_W'(a_partial_q) : a_rows_q;

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      residual_q[a_ring_q] <= b_rows[a_rows_q];
      if (a_row_q == '0) begin
        head_q[a_ring_q] <= b_rows[0];
      end
    end
  end

  // consecutive rows to consecutive banks, written from the merge
  always_comb begin
    for (int bank = 0; bank < CB_BANKS; bank++) begin
      logic [CB_BANK_W-1:0] index;
      index = CB_BANK_W'(bank) - a_row_q[CB_BANK_W-1:0];
      cb_wr_en_o[bank] = a_valid_q && ({1'b0, index} < {1'b0, b_count});
      cb_wr_addr_o[bank] = CB_BANK_ADDR_W'(a_row_q >> CB_BANK_W)
          + CB_BANK_ADDR_W'(CB_BANK_W'(bank) < a_row_q[CB_BANK_W-1:0]);
      cb_wr_data_o[bank] = (index < CB_BANK_W'(COPY_ROWS)) ? b_rows[index] : '0;
    end
  end

  assign cb_wr_slot_o = a_slot_q;

  // the circular buffer is complete a cycle after its last write
  logic c_done_q;
  logic [CB_SLOT_W-1:0] c_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_done_q <= 1'b0;
    end else begin
      c_done_q <= a_valid_q && a_flush_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      c_slot_q <= a_slot_q;
    end
  end

  assign done_valid_o = c_done_q;
  assign done_slot_o  = c_slot_q;

endmodule
