module dlp_out_queue #(
    parameter  int unsigned BEAT_DEPTH    = 16,
    parameter  int unsigned DONE_DEPTH    = 2,
    localparam int unsigned BEAT_BITS     = dlp_pkg::AXI_DATA_W,
    localparam int unsigned BEAT_BYTES    = dlp_pkg::AXI_STRB_W,
    localparam int unsigned BYTE_OFFSET_W = $clog2(BEAT_BYTES),
    localparam int unsigned BEAT_IDX_W    = dlp_pkg::KP_W - BYTE_OFFSET_W
) (
    input logic clk_i,
    input logic rst_ni,

    // code block
    input logic                                    setup_i,
    input dlp_pkg::dlp_dec_done_t                  cb_i,
    input logic                                    prio_i,
    input logic                   [BEAT_IDX_W-1:0] last_wr_i,

    // slot claims of the active ring
    input logic seq_issue_s0_i,
    input logic seq_claim_s0_i,
    input logic flush_fire_i,
    input logic flush_claim_i,
    input logic record_fire_i,

    // assembled beats, stage 8
    input logic                  beat_push_i,
    input logic [BEAT_IDX_W-1:0] beat_idx_i,
    input logic [ BEAT_BITS-1:0] beat_data_i,
    input logic [BEAT_BYTES-1:0] beat_strb_i,

    // CRC remainders
    input logic cb_crc_zero_i,
    input logic tb_crc_zero_i,

    // free slots per ring
    output logic [1:0] beat_room_o,
    output logic [1:0] done_room_o,

    // AXI write client per ring
    output logic                  [1:0] out_axi_wr_cmd_valid_o,
    input  logic                  [1:0] out_axi_wr_cmd_ready_i,
    output dlp_pkg::dlp_wr_cmd_t  [1:0] out_axi_wr_cmd_o,
    output logic                  [1:0] out_axi_wr_beat_valid_o,
    input  logic                  [1:0] out_axi_wr_beat_ready_i,
    output dlp_pkg::dlp_wr_beat_t [1:0] out_axi_wr_beat_o,

    // code-block completion per ring
    output logic                  [1:0] out_jobq_cb_done_valid_o,
    input  logic                  [1:0] out_jobq_cb_done_ready_i,
    output dlp_pkg::dlp_cb_done_t [1:0] out_jobq_cb_done_o
);

  import dlp_pkg::*;

  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 2);
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_DEPTH + 2);

  typedef struct packed {
    logic record;
    dlp_wr_cmd_t cmd;
  } cmd_entry_t;

  logic cb_multi_q;
  logic [AXI_ADDR_W-1:0] cb_base_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_multi_q <= 1'b0;
      cb_base_addr_q <= '0;
    end else if (setup_i) begin
      cb_multi_q <= cb_i.task_info.c > CB_W'(1);
      cb_base_addr_q <= {cb_i.task_info.out_addr[AXI_ADDR_W-1:BYTE_OFFSET_W], BYTE_OFFSET_W'(0)};
    end
  end

  // AXI byte lanes carry the first stream bit in their msb
  logic [BEAT_BITS-1:0] beat_wdata_s8;

  always_comb begin
    for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        beat_wdata_s8[8*byte_index+7-bit_index] =
            beat_data_i[8*byte_index+bit_index] && beat_strb_i[byte_index];
      end
    end
  end

  // bursts end at a 512-byte boundary or with the last written beat
  logic [AXI_ADDR_W-1:0] burst_addr_q;
  logic [BEAT_LEN_W-1:0] burst_beats_q;
  logic [AXI_ADDR_W-1:0] beat_addr_s8;
  logic [AXI_ADDR_W-1:0] burst_start_s8;
  logic burst_end_s8;

  assign beat_addr_s8   = cb_base_addr_q + AXI_ADDR_W'({beat_idx_i, BYTE_OFFSET_W'(0)});
  assign burst_start_s8 = (burst_beats_q == '0) ? beat_addr_s8 : burst_addr_q;
  assign burst_end_s8   = (beat_addr_s8[8:BYTE_OFFSET_W] == '1) || (beat_idx_i == last_wr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_beats_q <= '0;
    end else if (beat_push_i) begin
      burst_beats_q <= burst_end_s8 ? '0 : burst_beats_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_push_i) begin
      burst_addr_q <= burst_start_s8;
    end
  end

  // code-block record
  dlp_cb_rec_t  record;
  dlp_cb_done_t done_entry;

  always_comb begin
    record = '0;
    record.crc_pass = cb_multi_q && cb_crc_zero_i;
    record.crc_na = !cb_multi_q;
    record.early_term = cb_i.res.early_term;
    record.budget_hit = !cb_i.res.early_term && (cb_i.res.iterations == cb_i.task_info.cap)
        && (cb_i.task_info.cap < cb_i.task_info.max_it);
    record.read_error = cb_i.task_info.read_error;
    record.harq_suppressed = cb_i.task_info.harq_suppressed;
    record.done = 1'b1;
    record.iterations = cb_i.res.iterations;
    record.cap = cb_i.task_info.cap;
  end

  always_comb begin
    done_entry = '0;
    done_entry.prio = prio_i;
    done_entry.job = cb_i.task_info.job;
    done_entry.last_cb = cb_i.task_info.last_cb;
    done_entry.tb_crc_pass = cb_i.task_info.last_cb && tb_crc_zero_i;
    // Write responses mostly return after the completion is offered, so their errors reach
    // the job queue through dlp_axi, tagged with the job, and write_error stays clear here.
    done_entry.write_error = 1'b0;
    done_entry.rec = record;
  end

  // per-ring beat, command and completion queues
  for (genvar prio = 0; prio < 2; prio++) begin : g_ring
    logic ring_active;
    logic beat_in_valid;
    dlp_wr_beat_t beat_in;
    logic cmd_in_valid;
    cmd_entry_t cmd_in;
    cmd_entry_t cmd_head;
    logic [BEAT_COUNT_W-1:0] beat_count;
    logic [BEAT_COUNT_W-1:0] cmd_count;
    logic [BEAT_COUNT_W-1:0] reserved_q;
    logic [DONE_COUNT_W-1:0] done_count;
    logic [1:0] record_issued_q;
    logic beat_pop;
    logic cmd_pop;
    logic claim;
    logic done_valid;
    logic done_pop;
    logic record_taken;

    assign ring_active = prio_i == prio[0];
    assign beat_room_o[prio] = reserved_q < BEAT_COUNT_W'(BEAT_DEPTH);
    assign done_room_o[prio] = done_count <= DONE_COUNT_W'(DONE_DEPTH);

    always_comb begin
      beat_in_valid = ring_active && (beat_push_i || record_fire_i);
      if (record_fire_i) begin
        beat_in.data = {(BEAT_BITS / 32) {record}};
        beat_in.strb = BEAT_BYTES'(4'hf) << {cb_i.task_info.status_addr[BYTE_OFFSET_W-1:2], 2'd0};
        beat_in.last = 1'b1;
      end else begin
        beat_in.data = beat_wdata_s8;
        beat_in.strb = beat_strb_i;
        beat_in.last = burst_end_s8;
      end
    end

    always_comb begin
      cmd_in_valid = ring_active && ((beat_push_i && burst_end_s8) || record_fire_i);
      cmd_in = '0;
      cmd_in.cmd.job = cb_i.task_info.job;
      if (record_fire_i) begin
        cmd_in.record = 1'b1;
        cmd_in.cmd.addr = {
          cb_i.task_info.status_addr[AXI_ADDR_W-1:BYTE_OFFSET_W], BYTE_OFFSET_W'(0)
        };
        cmd_in.cmd.len = '0;
      end else begin
        cmd_in.record   = 1'b0;
        cmd_in.cmd.addr = burst_start_s8;
        cmd_in.cmd.len  = burst_beats_q;
      end
    end

    dlp_fifo #(
        .WIDTH($bits(dlp_wr_beat_t)),
        .DEPTH(BEAT_DEPTH)
    ) u_beat_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(beat_in_valid),
        .in_data_i(beat_in),
        .out_valid_o(out_axi_wr_beat_valid_o[prio]),
        .out_ready_i(out_axi_wr_beat_ready_i[prio]),
        .out_data_o(out_axi_wr_beat_o[prio]),
        .out_count_o(beat_count)
    );

    // A command is queued only after its last beat, and dlp_axi takes beats only after
    // their command, so the command queue never holds more entries than the beat queue.
    dlp_fifo #(
        .WIDTH($bits(cmd_entry_t)),
        .DEPTH(BEAT_DEPTH)
    ) u_cmd_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(cmd_in_valid),
        .in_data_i(cmd_in),
        .out_valid_o(out_axi_wr_cmd_valid_o[prio]),
        .out_ready_i(out_axi_wr_cmd_ready_i[prio]),
        .out_data_o(cmd_head),
        .out_count_o(cmd_count)
    );

    assign out_axi_wr_cmd_o[prio] = cmd_head.cmd;
    assign beat_pop = out_axi_wr_beat_valid_o[prio] && out_axi_wr_beat_ready_i[prio];
    assign cmd_pop = out_axi_wr_cmd_valid_o[prio] && out_axi_wr_cmd_ready_i[prio];

    // slots are claimed when the column that fills a beat is issued
    assign claim = ring_active && ((seq_issue_s0_i && seq_claim_s0_i)
        || (flush_fire_i && flush_claim_i) || record_fire_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserved_q <= '0;
      end else if (claim != beat_pop) begin
        reserved_q <= claim ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
    end

    // completion waits until the record command has been taken
    assign record_taken = cmd_pop && cmd_head.record;
    assign out_jobq_cb_done_valid_o[prio] = done_valid && (record_issued_q != '0);
    assign done_pop = out_jobq_cb_done_valid_o[prio] && out_jobq_cb_done_ready_i[prio];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_issued_q <= '0;
      end else if (record_taken != done_pop) begin
        record_issued_q <= record_taken ? record_issued_q + 1'b1 : record_issued_q - 1'b1;
      end
    end

    dlp_fifo #(
        .WIDTH($bits(dlp_cb_done_t)),
        .DEPTH(DONE_DEPTH)
    ) u_done_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(ring_active && record_fire_i),
        .in_data_i(done_entry),
        .out_valid_o(done_valid),
        .out_ready_i(out_jobq_cb_done_ready_i[prio] && (record_issued_q != '0)),
        .out_data_o(out_jobq_cb_done_o[prio]),
        .out_count_o(done_count)
    );

    logic unused_counts;
    assign unused_counts = ^{beat_count, cmd_count};
  end

endmodule
