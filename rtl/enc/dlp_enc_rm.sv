module dlp_enc_rm
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // per-code-block setup, one per ring at a time
    input  logic        [         1:0]                setup_start_i,
    input  dlp_enc_cb_t [         1:0]                setup_cb_i,
    input  logic        [         1:0][CB_SLOT_W-1:0] setup_slot_i,
    output logic        [         1:0]                setup_busy_o,
    output logic        [CB_SLOTS-1:0]                setup_done_o,

    // circular buffers ready for output, and released after their last read
    input  logic [CB_SLOTS-1:0] slot_ready_i,
    output logic [CB_SLOTS-1:0] slot_done_o,

    // copy writes
    input logic [CB_SLOT_W-1:0]                     cb_wr_slot_i,
    input logic [ CB_BANKS-1:0]                     cb_wr_en_i,
    input logic [ CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] cb_wr_addr_i,
    input logic [ CB_BANKS-1:0][   CB_ROW_BITS-1:0] cb_wr_data_i,

    // corner turn of each ring
    input  logic           [1:0][CT_BUFS-1:0] buf_busy_i,
    output logic           [1:0]              claim_valid_o,
    output dlp_enc_group_t [1:0]              claim_o,
    output logic           [1:0]              span_valid_o,
    output dlp_enc_span_t                     span_o
);

  localparam int unsigned ROW_COUNT_W = QM_ROW_W + 1;

  // per-slot parameters and row positions
  dlp_enc_rm_par_t [CB_SLOTS-1:0] par_q;
  logic [CB_SLOTS-1:0][QM_MAX-1:0][CB_POS_W-1:0] pos_q;

  logic [1:0] setup_pos_valid;
  logic [1:0][QM_ROW_W-1:0] setup_pos_row;
  logic [1:0][CB_POS_W-1:0] setup_pos;
  logic [1:0] setup_par_valid;
  dlp_enc_rm_par_t [1:0] setup_par;
  logic [1:0][CB_SLOT_W-1:0] setup_slot_q;

  for (genvar ring = 0; ring < 2; ring++) begin : g_setup
    dlp_enc_rm_setup u_setup (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (setup_start_i[ring]),
        .cb_i       (setup_cb_i[ring]),
        .busy_o     (setup_busy_o[ring]),
        .pos_valid_o(setup_pos_valid[ring]),
        .pos_row_o  (setup_pos_row[ring]),
        .pos_o      (setup_pos[ring]),
        .par_valid_o(setup_par_valid[ring]),
        .par_o      (setup_par[ring])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        setup_slot_q[ring] <= '0;
      end else if (setup_start_i[ring] && !setup_busy_o[ring]) begin
        setup_slot_q[ring] <= setup_slot_i[ring];
      end
    end
  end

  always_comb begin
    setup_done_o = '0;
    for (int ring = 0; ring < 2; ring++) begin
      if (setup_par_valid[ring]) begin
        setup_done_o[setup_slot_q[ring]] = 1'b1;
      end
    end
  end

  // output position of each ring
  logic [1:0][CB_SLOT_W-1:0] out_slot;
  logic out_lo_b_q;
  logic [1:0][GROUP_W-1:0] group_q;
  logic [1:0][QM_ROW_W-1:0] row_q;
  logic [1:0][CT_BUF_W-1:0] place_buf_q;
  logic [1:0][ROW_COUNT_W-1:0] place_row_q;
  logic [1:0][CT_BUF_W-1:0] group_buf_q;
  logic [1:0][QM_ROW_W-1:0] group_row_q;

  assign out_slot[PRIO_LO] = out_lo_b_q ? CB_SLOT_W'(1) : CB_SLOT_W'(0);
  assign out_slot[PRIO_HI] = CB_SLOT_HI;

  // next group placement: the rest of the current corner-turn buffer when the group fits
  // there at a multiple of its Qm, else the next buffer once its last group has left
  logic [1:0] can_issue;
  logic [1:0] group_start;
  logic [1:0][CT_BUF_W-1:0] start_buf;
  logic [1:0][QM_ROW_W-1:0] start_row;

  for (genvar ring = 0; ring < 2; ring++) begin : g_place
    logic [3:0] qm;
    logic [ROW_COUNT_W-1:0] row_end;
    logic aligned;
    logic fits;
    logic [CT_BUF_W-1:0] next_buf;

    assign qm = par_q[out_slot[ring]].qm;
    assign row_end = place_row_q[ring] + ROW_COUNT_W'(qm);

    always_comb begin
      unique case (qm)
        4'd2: aligned = !place_row_q[ring][0];
        4'd4: aligned = place_row_q[ring][1:0] == '0;
        4'd6, 4'd8: aligned = place_row_q[ring] == '0;
        default: aligned = 1'b1;
      endcase
    end

    assign fits = aligned && (row_end <= ROW_COUNT_W'(QM_MAX));
    assign next_buf = (place_buf_q[ring] == CT_BUF_W'(CT_BUFS - 1)) ? '0 : place_buf_q[ring] + 1'b1;
    assign start_buf[ring] = fits ? place_buf_q[ring] : next_buf;
    assign start_row[ring] = fits ? QM_ROW_W'(place_row_q[ring]) : '0;
    assign group_start[ring] = row_q[ring] == '0;
    assign can_issue[ring] = slot_ready_i[out_slot[ring]]
        && (!group_start[ring] || fits || !buf_busy_i[ring][next_buf]);
  end

  // issue, high ring first
  logic issue;
  logic issue_ring;
  logic [CB_SLOT_W-1:0] issue_slot;
  logic [3:0] issue_qm;
  logic [GROUP_W-1:0] issue_groups;
  logic [CB_POS_W-1:0] issue_step;
  logic [CB_POS_W:0] issue_step_wrap;
  logic [QM_ROW_W-1:0] issue_row;
  logic [CB_POS_W-1:0] issue_pos;
  logic [CB_POS_W:0] issue_pos_wrap;
  logic issue_last_row;
  logic issue_last_group;
  logic [CB_ROW_IDX_W-1:0] issue_line;
  logic [CB_ROW_IDX_W-1:0] issue_line_next;

  assign issue = |can_issue;
  assign issue_ring = can_issue[PRIO_HI];
  assign issue_slot = out_slot[issue_ring];
  assign issue_qm = par_q[issue_slot].qm;
  assign issue_groups = par_q[issue_slot].groups;
  assign issue_step = par_q[issue_slot].step;
  assign issue_step_wrap = par_q[issue_slot].step_wrap;
  assign issue_row = row_q[issue_ring];
  assign issue_pos = pos_q[issue_slot][issue_row];
  assign issue_pos_wrap = {1'b0, issue_pos} + issue_step_wrap;
  assign issue_last_row = issue_row == QM_ROW_W'(issue_qm - 1'b1);
  assign issue_last_group = group_q[issue_ring] == issue_groups - 1'b1;
  assign issue_line = issue_pos[CB_POS_W-1:CB_OFF_W];
  assign issue_line_next = issue_line + 1'b1;

  always_comb begin
    slot_done_o = '0;
    slot_done_o[issue_slot] = issue && issue_last_row && issue_last_group;
  end

  // claims
  always_comb begin
    for (int ring = 0; ring < 2; ring++) begin
      logic [CB_SLOT_W-1:0] slot;
      logic last_group;
      slot = out_slot[ring];
      last_group = group_q[ring] == par_q[slot].groups - 1'b1;
      claim_valid_o[ring] = issue && (issue_ring == 1'(ring)) && group_start[ring];
      claim_o[ring].buffer = start_buf[ring];
      claim_o[ring].first_row = start_row[ring];
      claim_o[ring].qm = qm_kind(par_q[slot].qm);
      claim_o[ring].words = last_group ? par_q[slot].last_words : WORDS_W'(par_q[slot].qm);
      claim_o[ring].last_bits = last_group ? par_q[slot].last_bits : WORD_BITS_W'(CB_ROW_BITS);
    end
  end

  // context update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_lo_b_q <= 1'b0;
      group_q <= '0;
      row_q <= '0;
      place_buf_q <= {2{CT_BUF_W'(CT_BUFS - 1)}};
      place_row_q <= {2{ROW_COUNT_W'(QM_MAX)}};
      group_buf_q <= '0;
      group_row_q <= '0;
    end else if (issue) begin
      if (group_start[issue_ring]) begin
        group_buf_q[issue_ring] <= start_buf[issue_ring];
        group_row_q[issue_ring] <= start_row[issue_ring];
        place_buf_q[issue_ring] <= start_buf[issue_ring];
        place_row_q[issue_ring] <= ROW_COUNT_W'(start_row[issue_ring]) + ROW_COUNT_W'(issue_qm);
      end
      if (issue_last_row) begin
        row_q[issue_ring] <= '0;
        if (issue_last_group) begin
          group_q[issue_ring] <= '0;
          if (issue_ring == 1'(PRIO_LO)) begin
            out_lo_b_q <= !out_lo_b_q;
          end
        end else begin
          group_q[issue_ring] <= group_q[issue_ring] + 1'b1;
        end
      end else begin
        row_q[issue_ring] <= issue_row + 1'b1;
      end
    end
  end

  // parameters and positions, written by setup and advanced by 64 per group on issue
  always_ff @(posedge clk_i) begin
    for (int ring = 0; ring < 2; ring++) begin
      if (setup_par_valid[ring]) begin
        par_q[setup_slot_q[ring]] <= setup_par[ring];
      end
      if (setup_pos_valid[ring]) begin
        pos_q[setup_slot_q[ring]][setup_pos_row[ring]] <= setup_pos[ring];
      end
    end
    if (issue) begin
      pos_q[issue_slot][issue_row] <= issue_pos_wrap[CB_POS_W] ?
          issue_pos + issue_step : issue_pos_wrap[CB_POS_W-1:0];
    end
  end

  // circular-buffer reads, two adjacent rows per span
  logic [CB_BANKS-1:0] rd_en;
  logic [CB_BANKS-1:0][CB_BANK_ADDR_W-1:0] rd_addr;
  logic [CB_BANKS-1:0][CB_ROW_BITS-1:0] rd_data;

  always_comb begin
    rd_en   = '0;
    rd_addr = '0;
    for (int bank = 0; bank < CB_BANKS; bank++) begin
      if (issue) begin
        if (issue_line[CB_BANK_W-1:0] == CB_BANK_W'(bank)) begin
          rd_en[bank]   = 1'b1;
          rd_addr[bank] = CB_BANK_ADDR_W'(issue_line >> CB_BANK_W);
        end
        if (issue_line_next[CB_BANK_W-1:0] == CB_BANK_W'(bank)) begin
          rd_en[bank]   = 1'b1;
          rd_addr[bank] = CB_BANK_ADDR_W'(issue_line_next >> CB_BANK_W);
        end
      end
    end
  end

  dlp_enc_rm_cbuf u_cbuf (
      .clk_i    (clk_i),
      .wr_slot_i(cb_wr_slot_i),
      .wr_en_i  (cb_wr_en_i),
      .wr_addr_i(cb_wr_addr_i),
      .wr_data_i(cb_wr_data_i),
      .rd_slot_i(issue_slot),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // span meta, aligned with the RAM output
  logic m1_valid_q;
  logic m1_ring_q;
  logic [CB_BANK_W-1:0] m1_bank_q;
  logic [CB_OFF_W-1:0] m1_off_q;
  logic [CT_BUF_W-1:0] m1_buf_q;
  logic [QM_ROW_W-1:0] m1_row_q;
  logic m1_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      m1_ring_q <= issue_ring;
      m1_bank_q <= issue_line[CB_BANK_W-1:0];
      m1_off_q <= issue_pos[CB_OFF_W-1:0];
      m1_buf_q <= group_start[issue_ring] ? start_buf[issue_ring] : group_buf_q[issue_ring];
      m1_row_q <= (group_start[issue_ring] ? start_row[issue_ring] : group_row_q[issue_ring])
          + issue_row;
      m1_last_q <= issue_last_row;
    end
  end

  // the RAM output goes through bank select and the span shift into the corner turn
  logic [2*CB_ROW_BITS-1:0] m1_pair;

  assign m1_pair = {rd_data[m1_bank_q+1'b1], rd_data[m1_bank_q]};

  always_comb begin
    span_o.buffer = m1_buf_q;
    span_o.row = m1_row_q;
    span_o.last = m1_last_q;
    span_o.data = CB_ROW_BITS'(m1_pair >> m1_off_q);
  end

  assign span_valid_o[PRIO_LO] = m1_valid_q && (m1_ring_q == 1'(PRIO_LO));
  assign span_valid_o[PRIO_HI] = m1_valid_q && (m1_ring_q == 1'(PRIO_HI));

endmodule
