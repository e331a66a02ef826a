module dlp_enc_wr
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH = 16,
    localparam int unsigned COUNT_W    = $clog2(BEAT_DEPTH + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // job start, end and done
    input  logic                  job_start_i,
    input  logic [AXI_ADDR_W-1:0] job_dst_i,
    input  logic                  flush_i,
    output logic                  done_o,
    input  logic                  done_ack_i,
    output logic                  write_error_o,

    // corner turn
    output logic           [CT_BUFS-1:0] buf_busy_o,
    input  logic                         claim_valid_i,
    input  dlp_enc_group_t               claim_i,
    input  logic                         span_valid_i,
    input  dlp_enc_span_t                span_i,

    // write client
    output logic         wr_cmd_valid_o,
    input  logic         wr_cmd_ready_i,
    output dlp_wr_cmd_t  wr_cmd_o,
    output logic         wr_beat_valid_o,
    input  logic         wr_beat_ready_i,
    output dlp_wr_beat_t wr_beat_o,
    input  logic         wr_resp_valid_i,
    input  logic         wr_resp_err_i,

    // beat reservations and queue levels, for the checker
    output logic [COUNT_W-1:0] reserved_o,
    output logic [COUNT_W-1:0] beat_count_o,
    output logic [COUNT_W-1:0] cmd_count_o
);

  localparam int unsigned BEAT_BITS = AXI_DATA_W;
  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned BEAT_WORDS = BEAT_BITS / WORD_W;
  localparam int unsigned BEAT_POS_W = $clog2(BEAT_BITS);
  localparam int unsigned SLOT_W = $clog2(BEAT_WORDS);
  localparam int unsigned BYTE_W = $clog2(BEAT_BYTES);
  localparam int unsigned CLAIMS = 32;
  localparam int unsigned CLAIM_W = $clog2(CLAIMS);
  localparam int unsigned BUF_GROUPS_W = QM_ROW_W + 1;
  localparam int unsigned PENDING_W = 10;
  localparam int unsigned SRC_W = $clog2(QM_MAX * WORD_W);
  localparam int unsigned SELS = QM_MAX;
  localparam int unsigned SEL_W = QM_ROW_W;
  localparam int unsigned CMD_DEPTH = BEAT_DEPTH / 8 + 2;
  localparam int unsigned BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int unsigned CMD_COUNT_W = $clog2(CMD_DEPTH + 2);

  // source bit in the corner-turn buffer of every output bit, per Qm and word select
  typedef logic [QM_KINDS-1:0][SELS-1:0][WORD_W-1:0][SRC_W:0] src_table_t;

  function automatic src_table_t src_table();
    src_table_t table_value;
    for (int kind = 0; kind < QM_KINDS; kind++) begin
      int qm;
      qm = qm_of_kind(kind);
      for (int sel = 0; sel < SELS; sel++) begin
        int first_row;
        int word;
        first_row = (qm <= 4) ? (sel / qm) * qm : 0;
        word = sel - first_row;
        for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
          int stream;
          stream = WORD_W * word + bit_index;
          if (word < qm) begin
            table_value[kind][sel][bit_index] = {
              1'b1, SRC_W'(WORD_W * (first_row + stream % qm) + stream / qm)
            };
          end else begin
            table_value[kind][sel][bit_index] = '0;
          end
        end
      end
    end
    return table_value;
  endfunction

  localparam src_table_t SRC = src_table();

  function automatic logic [WORD_W-1:0] bits_below(input logic [WORD_BITS_W-1:0] count);
    logic [WORD_W-1:0] mask;
    for (int index = 0; index < WORD_W; index++) begin
      mask[index] = WORD_BITS_W'(index) < count;
    end
    return mask;
  endfunction

  function automatic logic [BEAT_BYTES-1:0] bytes_between(input logic [BYTE_W:0] low,
                                                          input logic [BYTE_W:0] high);
    logic [BEAT_BYTES-1:0] mask;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      mask[index] = ((BYTE_W + 1)'(index) >= low) && ((BYTE_W + 1)'(index) < high);
    end
    return mask;
  endfunction

  // corner turn
  logic [CT_BUFS-1:0][QM_MAX-1:0][WORD_W-1:0] ct_q;

  always_ff @(posedge clk_i) begin
    if (span_valid_i) begin
      ct_q[span_i.buffer][span_i.row] <= span_i.data;
    end
  end

  // claimed groups in output order
  dlp_enc_group_t [CLAIMS-1:0] claim_q;
  logic [CLAIM_W:0] claim_wr_ptr_q;
  logic [CLAIM_W:0] claim_rd_ptr_q;
  logic [CLAIM_W:0] full_q;
  logic [CT_BUFS-1:0][BUF_GROUPS_W-1:0] buf_groups_q;
  dlp_enc_group_t head;
  logic head_valid;
  logic group_pop;
  logic [CLAIM_W:0] claims;

  assign claims = claim_wr_ptr_q - claim_rd_ptr_q;
  assign head = claim_q[claim_rd_ptr_q[CLAIM_W-1:0]];
  assign head_valid = (claims != '0) && (full_q != '0);

  always_ff @(posedge clk_i) begin
    if (claim_valid_i) begin
      claim_q[claim_wr_ptr_q[CLAIM_W-1:0]] <= claim_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_wr_ptr_q <= '0;
      claim_rd_ptr_q <= '0;
      full_q <= '0;
      buf_groups_q <= '0;
    end else begin
      if (claim_valid_i) begin
        claim_wr_ptr_q <= claim_wr_ptr_q + 1'b1;
      end
      if (group_pop) begin
        claim_rd_ptr_q <= claim_rd_ptr_q + 1'b1;
      end
      if ((span_valid_i && span_i.last) != group_pop) begin
        full_q <= group_pop ? full_q - 1'b1 : full_q + 1'b1;
      end
      for (int buffer = 0; buffer < CT_BUFS; buffer++) begin
        logic inc;
        logic dec;
        inc = claim_valid_i && (claim_i.buffer == CT_BUF_W'(buffer));
        dec = group_pop && (head.buffer == CT_BUF_W'(buffer));
        if (inc != dec) begin
          buf_groups_q[buffer] <= inc ? buf_groups_q[buffer] + 1'b1 : buf_groups_q[buffer] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < CT_BUFS; buffer++) begin
      buf_busy_o[buffer] = buf_groups_q[buffer] != '0;
    end
  end

  // interleaved word of the head group
  logic [QM_MAX*WORD_W-1:0] head_bits;
  logic [QM_KINDS-1:0][SELS-1:0][WORD_W-1:0] candidate;
  logic [WORDS_W-1:0] word_q;
  logic [SEL_W-1:0] head_sel;
  logic [WORD_W-1:0] head_word;

  assign head_bits = ct_q[head.buffer];
  assign head_sel  = head.first_row + SEL_W'(word_q);

  for (genvar kind = 0; kind < QM_KINDS; kind++) begin : g_kind
    for (genvar sel = 0; sel < SELS; sel++) begin : g_sel
      for (genvar bit_index = 0; bit_index < WORD_W; bit_index++) begin : g_bit
        if (SRC[kind][sel][bit_index][SRC_W]) begin : g_used
          assign candidate[kind][sel][bit_index] = head_bits[SRC[kind][sel][bit_index][SRC_W-1:0]];
        end else begin : g_unused
          assign candidate[kind][sel][bit_index] = 1'b0;
        end
      end
    end
  end

  assign head_word = candidate[head.qm][head_sel];

  // word issue with its stream position
  logic [BEAT_POS_W-1:0] pos_q;
  logic [AXI_ADDR_W-1:0] beat_addr_q;
  logic [BYTE_W-1:0] dst_off_q;
  logic first_beat_q;
  logic wrote_q;
  logic flush_pending_q;
  logic [COUNT_W-1:0] reserved_q;
  logic room;
  logic last_word;
  logic [WORD_BITS_W-1:0] word_bits;
  logic [BEAT_POS_W:0] pos_sum;
  logic word_fill;
  logic word_issue;
  logic flush_push;
  logic flush_issue;
  logic beat_claim;
  logic beat_pop;

  assign room = reserved_q < COUNT_W'(BEAT_DEPTH);
  assign last_word = word_q == head.words - 1'b1;
  assign word_bits = last_word ? head.last_bits : WORD_BITS_W'(WORD_W);
  assign pos_sum = {1'b0, pos_q} + (BEAT_POS_W + 1)'(word_bits);
  assign word_fill = pos_sum[BEAT_POS_W];
  assign word_issue = head_valid && (!word_fill || room);
  assign group_pop = word_issue && last_word;

  assign flush_push = wrote_q && (pos_q != '0);
  assign flush_issue = flush_pending_q && (claims == '0) && (!flush_push || room);
  assign beat_claim = (word_issue && word_fill) || (flush_issue && flush_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      pos_q <= '0;
      beat_addr_q <= '0;
      dst_off_q <= '0;
      first_beat_q <= 1'b0;
      wrote_q <= 1'b0;
      flush_pending_q <= 1'b0;
      reserved_q <= '0;
    end else begin
      if (job_start_i) begin
        pos_q <= {job_dst_i[BYTE_W-1:0], 3'd0};
        beat_addr_q <= {job_dst_i[AXI_ADDR_W-1:BYTE_W], BYTE_W'(0)};
        dst_off_q <= job_dst_i[BYTE_W-1:0];
        first_beat_q <= 1'b1;
        wrote_q <= 1'b0;
      end else if (word_issue) begin
        word_q  <= last_word ? '0 : word_q + 1'b1;
        pos_q   <= pos_sum[BEAT_POS_W-1:0];
        wrote_q <= 1'b1;
        if (word_fill) begin
          beat_addr_q  <= beat_addr_q + AXI_ADDR_W'(BEAT_BYTES);
          first_beat_q <= 1'b0;
        end
      end
      if (flush_i) begin
        flush_pending_q <= 1'b1;
      end else if (flush_issue) begin
        flush_pending_q <= 1'b0;
      end
      if (beat_claim != beat_pop) begin
        reserved_q <= beat_claim ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
    end
  end

  // packing at the stream offset
  logic e1_valid_q;
  logic e1_flush_q;
  logic e1_push_q;
  logic [WORD_W-1:0] e1_word_q;
  logic [WORD_BITS_W-1:0] e1_bits_q;
  logic [BEAT_POS_W-1:0] e1_pos_q;
  logic [AXI_ADDR_W-1:0] e1_addr_q;
  logic [BYTE_W:0] e1_low_q;
  logic [BYTE_W:0] e1_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_flush_q <= 1'b0;
      e1_push_q  <= 1'b0;
    end else begin
      e1_valid_q <= word_issue || flush_issue;
      e1_flush_q <= flush_issue;
      e1_push_q  <= word_issue ? word_fill : flush_push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_issue || flush_issue) begin
      e1_word_q <= head_word;
      e1_bits_q <= word_bits;
      e1_pos_q <= pos_q;
      e1_addr_q <= beat_addr_q;
      e1_low_q <= first_beat_q ? (BYTE_W + 1)'(dst_off_q) : '0;
      e1_high_q <= word_issue ? (BYTE_W + 1)'(BEAT_BYTES)
                              : (BYTE_W + 1)'(((BEAT_POS_W + 1)'(pos_q) + (BEAT_POS_W + 1)'(7)) >> 3);
    end
  end

  logic [BEAT_WORDS-1:0][WORD_W-1:0] beat_q;
  logic [SLOT_W-1:0] e1_slot;
  logic [CB_OFF_W-1:0] e1_off;
  logic [2*WORD_W-1:0] e1_shifted;
  logic [WORD_W-1:0] e1_merged;
  logic e1_spill;
  logic [BEAT_WORDS-1:0][WORD_W-1:0] e1_beat;

  assign e1_slot = e1_pos_q[BEAT_POS_W-1:CB_OFF_W];
  assign e1_off = e1_pos_q[CB_OFF_W-1:0];
  assign e1_shifted = (2 * WORD_W)'(e1_word_q & bits_below(e1_bits_q)) << e1_off;
  assign e1_merged = (beat_q[e1_slot] & bits_below(WORD_BITS_W'(e1_off))) | e1_shifted[WORD_W-1:0];
  assign e1_spill = ((WORD_BITS_W + 1)'(e1_off) + (WORD_BITS_W + 1)'(e1_bits_q))
      >= (WORD_BITS_W + 1)'(WORD_W);

  always_comb begin
    e1_beat = beat_q;
    if (!e1_flush_q) begin
      e1_beat[e1_slot] = e1_merged;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_q && !e1_flush_q) begin
      beat_q[e1_slot] <= e1_merged;
      if (e1_spill) begin
        beat_q[e1_slot+1'b1] <= e1_shifted[2*WORD_W-1:WORD_W];
      end
    end
  end

  // The newest beat is held until the next one or the flush tells whether a burst ends there.
  // Its data already sits in its queue slot, and only its address and state are held.
  logic held_valid_q;
  logic held_final_q;
  logic [AXI_ADDR_W-1:0] held_addr_q;
  logic ending_q;
  logic new_beat;
  logic push;
  logic push_last;

  assign new_beat = e1_valid_q && e1_push_q;
  assign push = held_valid_q && (new_beat || (e1_valid_q && e1_flush_q) || held_final_q);
  assign push_last = held_final_q || (held_addr_q[8:BYTE_W] == '1)
      || (e1_valid_q && e1_flush_q && !e1_push_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_final_q <= 1'b0;
      ending_q <= 1'b0;
    end else begin
      if (new_beat) begin
        held_valid_q <= 1'b1;
        held_final_q <= e1_flush_q;
      end else if (push) begin
        held_valid_q <= 1'b0;
        held_final_q <= 1'b0;
      end
      if (e1_valid_q && e1_flush_q) begin
        ending_q <= 1'b1;
      end else if (done_ack_i) begin
        ending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (new_beat) begin
      held_addr_q <= e1_addr_q;
    end
  end

  // bursts end at a 512-byte boundary or with the stream
  logic [BEAT_LEN_W-1:0] burst_beats_q;
  logic [AXI_ADDR_W-1:0] burst_addr_q;
  dlp_wr_cmd_t push_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_beats_q <= '0;
    end else if (push) begin
      burst_beats_q <= push_last ? '0 : burst_beats_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && burst_beats_q == '0) begin
      burst_addr_q <= held_addr_q;
    end
  end

  always_comb begin
    push_cmd.addr = (burst_beats_q == '0) ? held_addr_q : burst_addr_q;
    push_cmd.len  = burst_beats_q;
    push_cmd.job  = '0;
  end

  // stream bit g sits in bit 7 - g mod 8 of its byte
  logic [ BEAT_BITS-1:0] new_bits;
  logic [BEAT_BYTES-1:0] new_strb;
  logic [ BEAT_BITS-1:0] new_data;

  assign new_bits = e1_beat;
  assign new_strb = bytes_between(e1_low_q, e1_high_q);

  always_comb begin
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        new_data[8*byte_index+7-bit_index] =
            new_bits[8*byte_index+bit_index] && new_strb[byte_index];
      end
    end
  end

  // Beat queue. A beat is written into the slot after the queued beats when it is formed, and
  // is queued with its last flag when it is pushed. The slot is free, because the reservation
  // counts the held beat.
  logic [BEAT_PTR_W-1:0] beat_wr_ptr_q;
  logic [BEAT_PTR_W-1:0] beat_rd_ptr_q;
  logic [COUNT_W-1:0] beat_stored_q;
  logic [BEAT_DEPTH-1:0] beat_last_q;
  logic beat_head_valid_q;
  logic beat_head_last_q;
  logic [BEAT_PTR_W-1:0] beat_wr_next;
  logic [BEAT_PTR_W-1:0] beat_rd_next;
  logic beat_rd_en;

  assign beat_wr_next = (beat_wr_ptr_q == BEAT_PTR_W'(BEAT_DEPTH - 1)) ? '0 : beat_wr_ptr_q + 1'b1;
  assign beat_rd_next = (beat_rd_ptr_q == BEAT_PTR_W'(BEAT_DEPTH - 1)) ? '0 : beat_rd_ptr_q + 1'b1;
  assign beat_rd_en   = (beat_stored_q != '0) && (!beat_head_valid_q || wr_beat_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_wr_ptr_q <= '0;
      beat_rd_ptr_q <= '0;
      beat_stored_q <= '0;
      beat_head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        beat_wr_ptr_q <= beat_wr_next;
      end
      if (beat_rd_en) begin
        beat_rd_ptr_q <= beat_rd_next;
      end
      if (push != beat_rd_en) begin
        beat_stored_q <= push ? beat_stored_q + 1'b1 : beat_stored_q - 1'b1;
      end
      if (beat_rd_en || beat_pop) begin
        beat_head_valid_q <= beat_rd_en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      beat_last_q[beat_wr_ptr_q] <= push_last;
    end
    if (beat_rd_en) begin
      beat_head_last_q <= beat_last_q[beat_rd_ptr_q];
    end
  end

  dlp_ram_1r1w #(
      .WIDTH(BEAT_BITS + BEAT_BYTES),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_ram (
      .clk_i    (clk_i),
      .wr_en_i  (new_beat),
      .wr_addr_i(push ? beat_wr_next : beat_wr_ptr_q),
      .wr_data_i({new_strb, new_data}),
      .rd_en_i  (beat_rd_en),
      .rd_addr_i(beat_rd_ptr_q),
      .rd_data_o({wr_beat_o.strb, wr_beat_o.data})
  );

  assign wr_beat_valid_o = beat_head_valid_q;
  assign wr_beat_o.last = beat_head_last_q;
  assign beat_count_o = beat_stored_q + COUNT_W'(beat_head_valid_q);

  // A command is queued with its last beat, and beats leave only after their command, so every
  // queued command has all of its beats queued too. A burst ends only at a 512-byte boundary or
  // at the end of the stream, so BEAT_DEPTH beats hold at most BEAT_DEPTH / 8 + 2 bursts.
  logic [CMD_COUNT_W-1:0] cmd_count;

  dlp_fifo #(
      .WIDTH($bits(dlp_wr_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push && push_last),
      .in_data_i  (push_cmd),
      .out_valid_o(wr_cmd_valid_o),
      .out_ready_i(wr_cmd_ready_i),
      .out_data_o (wr_cmd_o),
      .out_count_o(cmd_count)
  );

  assign cmd_count_o = COUNT_W'(cmd_count);

  assign beat_pop = wr_beat_valid_o && wr_beat_ready_i;
  assign reserved_o = reserved_q;

  // responses
  logic [PENDING_W-1:0] pending_q;
  logic write_error_q;
  logic cmd_push;

  assign cmd_push = push && push_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      write_error_q <= 1'b0;
    end else begin
      if (cmd_push != wr_resp_valid_i) begin
        pending_q <= cmd_push ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (done_ack_i) begin
        write_error_q <= 1'b0;
      end else if (wr_resp_valid_i && wr_resp_err_i) begin
        write_error_q <= 1'b1;
      end
    end
  end

  assign write_error_o = write_error_q;
  assign done_o = ending_q && !held_valid_q && (pending_q == '0);

endmodule
