module dlp_llrmem_load #(
    parameter int unsigned LANES = dlp_pkg::LANES
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                   [1:0]                      rrec_core_task_valid_i,
    output logic                   [1:0]                      rrec_core_task_ready_o,
    input  dlp_pkg::dlp_cb_task_t  [1:0]                      rrec_core_task_i,
    input  logic                                              rrec_core_beat_valid_i,
    output logic                                              rrec_core_beat_ready_o,
    input  dlp_pkg::dlp_fin_beat_t                            rrec_core_beat_i,
    input  logic                   [1:0]                      task_ok_i,
    input  logic                   [1:0][dlp_pkg::BANK_W-1:0] task_bank_i,
    input  logic                   [1:0][   dlp_pkg::Z_W-1:0] task_base_i,

    output logic [                1:0]                      task_take_o,
    output logic                                            load_done_o,
    output logic [dlp_pkg::BANK_W-1:0]                      load_done_bank_o,
    output logic [                1:0]                      load_busy_o,
    output logic [                1:0][dlp_pkg::BANK_W-1:0] load_bank_o,

    output logic [1:0]                                            load_wr_en_o,
    output logic [1:0][   dlp_pkg::COL_W-1:0]                     load_wr_col_o,
    output logic [1:0][dlp_pkg::FE_LANES-1:0][dlp_pkg::APP_W-1:0] load_wr_data_o,
    output logic [1:0][            LANES-1:0]                     load_wr_mask_o
);

  import dlp_pkg::*;

  localparam int unsigned BEAT_OFFSET_W = $clog2(FE_LANES);
  localparam int unsigned TAKE_W = BEAT_OFFSET_W + 1;

  typedef struct packed {
    logic              busy;
    logic [BANK_W-1:0] bank;
    logic [Z_W-1:0]    z;
    logic [COL_W-1:0]  cols;
    logic [COL_W-1:0]  col;
    logic [Z_W-1:0]    fill;
    logic [Z_W-1:0]    base;
    logic [Z_W-1:0]    start;
  } load_state_t;

  load_state_t                     load_q        [2];
  logic        [BEAT_OFFSET_W-1:0] beat_offset_q;

  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      load_bank_o[prio]   = load_q[prio].bank;
      load_busy_o[prio]   = load_q[prio].busy;
      load_wr_col_o[prio] = load_q[prio].col;
    end
  end

  // task acceptance, closed while in reset
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // each ring takes its own offer once its bank can take it
  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      rrec_core_task_ready_o[prio] = live_q && !load_busy_o[prio] && task_ok_i[prio];
    end
  end

  assign task_take_o = rrec_core_task_valid_i & rrec_core_task_ready_o;

  // beat packing
  logic                                       beat_prio;
  load_state_t                                beat_state;
  logic                                       beat_active;
  logic        [       TAKE_W-1:0]            beat_left;
  logic        [          Z_W-1:0]            word_left;
  logic        [       TAKE_W-1:0]            beat_take;
  logic                                       word_full;
  logic                                       word_last;
  logic                                       beat_consumed;
  logic                                       beat_accept;
  logic        [     FE_LANES-1:0][APP_W-1:0] beat_conv;
  logic        [     FE_LANES-1:0][APP_W-1:0] beat_rotated;
  logic        [     FE_LANES-1:0][APP_W-1:0] beat_step;
  logic        [BEAT_OFFSET_W-1:0]            beat_rotate;
  logic        [        LANES-1:0]            beat_mask;

  assign beat_prio = rrec_core_beat_i.prio;
  assign beat_state = load_q[beat_prio];

  logic unused_base;
  assign unused_base = ^beat_state.base;
  assign beat_active = rrec_core_beat_valid_i && beat_state.busy && beat_state.col >= COL_W'(2) &&
      beat_state.col < beat_state.cols;

  always_comb begin
    beat_left = TAKE_W'(FE_LANES) - TAKE_W'(beat_offset_q);
    word_left = beat_state.z - beat_state.fill;
    word_full = word_left <= Z_W'(beat_left);
    beat_take = word_full ? TAKE_W'(word_left) : beat_left;
    word_last = beat_state.col == beat_state.cols - COL_W'(1);
    beat_consumed = Z_W'(beat_left) <= word_left || (word_full && word_last);
  end

  assign rrec_core_beat_ready_o = beat_active && beat_consumed;
  assign beat_accept = rrec_core_beat_valid_i && rrec_core_beat_ready_o;
  assign load_done_o = beat_accept && rrec_core_beat_i.last;
  assign load_done_bank_o = beat_state.bank;

  // fillers load as the most positive APP value
  always_comb begin
    for (int k = 0; k < FE_LANES; k++) begin
      beat_conv[k] = rrec_core_beat_i.filler[k] ? APP_MAX :
          {{(APP_W - LLR_W) {rrec_core_beat_i.data[k][LLR_W-1]}}, rrec_core_beat_i.data[k]};
    end
  end

  // Lane L of the word takes beat entry L - start + offset, where start is the member's lane base
  // plus fill. That entry stays inside the beat for every lane that takes one, so one rotation of
  // the beat by start - offset within its 64 lanes places every entry at lane L mod 64, and no
  // shift spans the whole word.
  logic [Z_W:0] beat_end;

  assign beat_rotate = BEAT_OFFSET_W'(beat_state.start) - beat_offset_q;

  always_comb begin
    beat_rotated = beat_conv;
    for (int level = 0; level < BEAT_OFFSET_W; level++) begin
      beat_step = beat_rotated;
      for (int lane = 0; lane < FE_LANES; lane++) begin
        beat_rotated[lane] = beat_rotate[level] ?
            beat_step[(lane + FE_LANES - (1 << level)) % FE_LANES] : beat_step[lane];
      end
    end
  end

  // Every beat is written at once with only its own lanes enabled, so no partial word is held
  // here. Lanes outside the member's segment keep what the bank held before.
  always_comb begin
    beat_end = {1'b0, beat_state.start} + (Z_W + 1)'(beat_take);
    for (int lane = 0; lane < LANES; lane++) begin
      beat_mask[lane] = lane >= int'(beat_state.start) && lane < int'(beat_end);
    end
  end

  // Columns 0 and 1 are punctured and load as zero. The whole word is written, because the
  // earlier members of a forming pack hold zero there as well and nothing has decoded the bank.
  logic [1:0] load_zero;

  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      load_zero[prio] = load_q[prio].busy && load_q[prio].col < COL_W'(2);
      load_wr_en_o[prio] = load_zero[prio] || (beat_active && beat_prio == 1'(prio));
      load_wr_data_o[prio] = load_zero[prio] ? '0 : beat_rotated;
      load_wr_mask_o[prio] = load_zero[prio] ? '1 : beat_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_offset_q <= '0;
    end else if (beat_accept) begin
      beat_offset_q <= '0;
    end else if (beat_active) begin
      beat_offset_q <= beat_offset_q + BEAT_OFFSET_W'(beat_take);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int prio = 0; prio < 2; prio++) begin
        load_q[prio] <= '0;
      end
    end else begin
      for (int prio = 0; prio < 2; prio++) begin
        if (task_take_o[prio]) begin
          load_q[prio].busy <= 1'b1;
          load_q[prio].bank <= task_bank_i[prio];
          load_q[prio].z <= rrec_core_task_i[prio].z;
          load_q[prio].cols <= bg_cols(rrec_core_task_i[prio].bg);
          load_q[prio].col <= '0;
          load_q[prio].fill <= '0;
          load_q[prio].base <= task_base_i[prio];
          load_q[prio].start <= task_base_i[prio];
        end else if (load_zero[prio]) begin
          load_q[prio].col <= load_q[prio].col + COL_W'(1);
        end else if (beat_active && beat_prio == 1'(prio)) begin
          if (word_full) begin
            load_q[prio].col   <= load_q[prio].col + COL_W'(1);
            load_q[prio].fill  <= '0;
            load_q[prio].start <= load_q[prio].base;
          end else begin
            load_q[prio].fill  <= load_q[prio].fill + Z_W'(beat_take);
            load_q[prio].start <= load_q[prio].start + Z_W'(beat_take);
          end
          if (beat_accept && rrec_core_beat_i.last) begin
            load_q[prio].busy <= 1'b0;
          end
        end
      end
    end
  end

endmodule
