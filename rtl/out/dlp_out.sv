module dlp_out #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   [1:0] core_out_done_valid_i,
    output logic                   [1:0] core_out_done_ready_o,
    input  dlp_pkg::dlp_dec_done_t [1:0] core_out_done_i,

    output logic                          out_core_rd_valid_o,
    output logic [   dlp_pkg::BANK_W-1:0] out_core_rd_bank_o,
    output logic [    dlp_pkg::COL_W-1:0] out_core_rd_col_o,
    output logic [dlp_pkg::SEG_IDX_W-1:0] out_core_rd_segment_o,
    input  logic                          core_out_rd_valid_i,
    input  logic [             LANES-1:0] core_out_rd_data_i,

    output logic                       out_core_release_valid_o,
    output logic [dlp_pkg::BANK_W-1:0] out_core_release_bank_o,

    output logic                  [1:0] out_axi_wr_cmd_valid_o,
    input  logic                  [1:0] out_axi_wr_cmd_ready_i,
    output dlp_pkg::dlp_wr_cmd_t  [1:0] out_axi_wr_cmd_o,
    output logic                  [1:0] out_axi_wr_beat_valid_o,
    input  logic                  [1:0] out_axi_wr_beat_ready_i,
    output dlp_pkg::dlp_wr_beat_t [1:0] out_axi_wr_beat_o,
    input  logic                  [1:0] axi_out_wr_resp_valid_i,
    input  logic                  [1:0] axi_out_wr_resp_err_i,

    output logic                  [1:0] out_jobq_cb_done_valid_o,
    input  logic                  [1:0] out_jobq_cb_done_ready_i,
    output dlp_pkg::dlp_cb_done_t [1:0] out_jobq_cb_done_o
);

  import dlp_pkg::*;

  localparam int unsigned BEAT_BITS = AXI_DATA_W;
  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned BEAT_IDX_W = KP_W - $clog2(BEAT_BYTES);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_READ,
    ST_DRAIN,
    ST_FLUSH,
    ST_CHECK,
    ST_RECORD
  } state_e;

  // code-block registers
  state_e state_q;
  state_e state_d;
  logic [1:0] check_wait_q;
  dlp_dec_done_t cb_q;
  logic cb_prio_q;

  // free slots of the per-ring queues
  logic [1:0] beat_room;
  logic [1:0] done_room;

  // intake, high ring first
  logic take_hi;
  logic take_lo;

  assign take_hi = (state_q == ST_IDLE) && core_out_done_valid_i[PRIO_HI] && done_room[PRIO_HI];
  assign take_lo = (state_q == ST_IDLE) && !take_hi && core_out_done_valid_i[PRIO_LO]
      && done_room[PRIO_LO];

  always_comb begin
    core_out_done_ready_o = '0;
    core_out_done_ready_o[PRIO_HI] = (state_q == ST_IDLE) && done_room[PRIO_HI];
    core_out_done_ready_o[PRIO_LO] = (state_q == ST_IDLE) && done_room[PRIO_LO]
        && !(core_out_done_valid_i[PRIO_HI] && done_room[PRIO_HI]);
  end

  always_ff @(posedge clk_i) begin
    if (take_hi || take_lo) begin
      cb_q <= take_hi ? core_out_done_i[PRIO_HI] : core_out_done_i[PRIO_LO];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_prio_q <= 1'b0;
    end else if (take_hi || take_lo) begin
      cb_prio_q <= take_hi;
    end
  end

  // readout and placement
  logic setup;
  logic seq_issue;
  logic seq_claim;
  logic seq_last;
  logic drain_done;
  logic flush_fire;
  logic flush_claim;
  logic [BEAT_IDX_W-1:0] last_wr;
  logic beat_valid;
  logic beat_push;
  logic beat_first;
  logic [BEAT_IDX_W-1:0] beat_idx;
  logic [BEAT_BITS-1:0] beat_data;
  logic [BEAT_BYTES-1:0] beat_strb;
  logic [BEAT_BYTES-1:0] beat_crc_mask;

  assign setup = state_q == ST_SETUP;

  dlp_out_place #(
      .LANES(LANES)
  ) u_place (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .setup_i                 (setup),
      .read_i                  (state_q == ST_READ),
      .flush_i                 (state_q == ST_FLUSH),
      .cb_i                    (cb_q),
      .beat_room_i             (beat_room[cb_prio_q]),
      .out_core_rd_valid_o     (out_core_rd_valid_o),
      .out_core_rd_bank_o      (out_core_rd_bank_o),
      .out_core_rd_col_o       (out_core_rd_col_o),
      .out_core_rd_segment_o   (out_core_rd_segment_o),
      .core_out_rd_valid_i     (core_out_rd_valid_i),
      .core_out_rd_data_i      (core_out_rd_data_i),
      .out_core_release_valid_o(out_core_release_valid_o),
      .out_core_release_bank_o (out_core_release_bank_o),
      .seq_issue_o             (seq_issue),
      .seq_claim_o             (seq_claim),
      .seq_last_o              (seq_last),
      .drain_done_o            (drain_done),
      .flush_fire_o            (flush_fire),
      .flush_claim_o           (flush_claim),
      .last_wr_o               (last_wr),
      .beat_valid_o            (beat_valid),
      .beat_push_o             (beat_push),
      .beat_first_o            (beat_first),
      .beat_idx_o              (beat_idx),
      .beat_data_o             (beat_data),
      .beat_strb_o             (beat_strb),
      .beat_crc_mask_o         (beat_crc_mask)
  );

  // CRC24B and transport-block CRC
  logic record_fire;
  logic cb_crc_zero;
  logic tb_crc_zero;

  assign record_fire = (state_q == ST_RECORD) && beat_room[cb_prio_q];

  dlp_out_crc u_crc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .setup_i        (setup),
      .cb_i           (cb_q),
      .prio_i         (cb_prio_q),
      .record_i       (record_fire),
      .beat_valid_i   (beat_valid),
      .beat_push_i    (beat_push),
      .beat_first_i   (beat_first),
      .beat_data_i    (beat_data),
      .beat_strb_i    (beat_strb),
      .beat_crc_mask_i(beat_crc_mask),
      .cb_zero_o      (cb_crc_zero),
      .tb_zero_o      (tb_crc_zero)
  );

  // records and per-ring queues
  dlp_out_queue u_queue (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .setup_i                 (setup),
      .cb_i                    (cb_q),
      .prio_i                  (cb_prio_q),
      .last_wr_i               (last_wr),
      .seq_issue_s0_i          (seq_issue),
      .seq_claim_s0_i          (seq_claim),
      .flush_fire_i            (flush_fire),
      .flush_claim_i           (flush_claim),
      .record_fire_i           (record_fire),
      .beat_push_i             (beat_push),
      .beat_idx_i              (beat_idx),
      .beat_data_i             (beat_data),
      .beat_strb_i             (beat_strb),
      .cb_crc_zero_i           (cb_crc_zero),
      .tb_crc_zero_i           (tb_crc_zero),
      .beat_room_o             (beat_room),
      .done_room_o             (done_room),
      .out_axi_wr_cmd_valid_o  (out_axi_wr_cmd_valid_o),
      .out_axi_wr_cmd_ready_i  (out_axi_wr_cmd_ready_i),
      .out_axi_wr_cmd_o        (out_axi_wr_cmd_o),
      .out_axi_wr_beat_valid_o (out_axi_wr_beat_valid_o),
      .out_axi_wr_beat_ready_i (out_axi_wr_beat_ready_i),
      .out_axi_wr_beat_o       (out_axi_wr_beat_o),
      .out_jobq_cb_done_valid_o(out_jobq_cb_done_valid_o),
      .out_jobq_cb_done_ready_i(out_jobq_cb_done_ready_i),
      .out_jobq_cb_done_o      (out_jobq_cb_done_o)
  );

  // state machine
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_IDLE: begin
        if (take_hi || take_lo) begin
          state_d = ST_SETUP;
        end
      end
      ST_SETUP: begin
        state_d = ST_READ;
      end
      ST_READ: begin
        if (seq_issue && seq_last) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drain_done) begin
          state_d = ST_FLUSH;
        end
      end
      ST_FLUSH: begin
        if (flush_fire) begin
          state_d = ST_CHECK;
        end
      end
      ST_CHECK: begin
        if (check_wait_q == '0) begin
          state_d = ST_RECORD;
        end
      end
      ST_RECORD: begin
        if (record_fire) begin
          state_d = ST_IDLE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  // the last CRC update lands two cycles after its beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      check_wait_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == ST_FLUSH) begin
        check_wait_q <= 2'd1;
      end else if (check_wait_q != '0) begin
        check_wait_q <= check_wait_q - 1'b1;
      end
    end
  end

  logic unused_responses;
  assign unused_responses = ^{axi_out_wr_resp_valid_i, axi_out_wr_resp_err_i};

endmodule
