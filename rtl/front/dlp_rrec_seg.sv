module dlp_rrec_seg
  import dlp_pkg::*;
#(
    parameter int unsigned QM_MAX = 8,
    localparam int unsigned ROW_IDX_W = $clog2(QM_MAX),
    localparam int unsigned LEN_W = $clog2(FE_LANES) + 1,
    localparam int unsigned LANE_W = $clog2(FE_LANES)
) (
    input logic clk_i,
    input logic rst_ni,

    // code parameters per priority
    input logic [1:0][NCB_W-1:0] free_length_i,
    input logic [1:0][NCB_W-1:0] filler_start_i,
    input logic [1:0][NCB_W-1:0] fillers_i,
    input logic [1:0] rows_load_i,
    input logic [1:0][QM_MAX-1:0][NCB_W-1:0] row_pos_i,
    input logic [1:0][QM_MAX-1:0][NCB_W-1:0] row_wrap_i,
    input logic [1:0][QM_MAX-1:0][NCB_W-1:0] row_fill_i,
    input logic [1:0][QM_MAX-1:0] row_ahead_i,

    // de-interleaved row beats
    input  logic                            in_valid_i,
    output logic                            in_ready_o,
    input  logic                            in_prio_i,
    input  logic [ROW_IDX_W-1:0]            in_row_i,
    input  logic [    LEN_W-1:0]            in_columns_i,
    input  logic                            in_last_i,
    input  logic [ FE_LANES-1:0][LLR_W-1:0] in_data_i,

    // segments that touch at most two adjacent buffer rows
    output logic                           seg_valid_o,
    output logic                           seg_prio_o,
    output logic [   NCB_W-1:0]            seg_pos_o,
    output logic [   LEN_W-1:0]            seg_len_o,
    output logic [  LANE_W-1:0]            seg_offset_o,
    output logic                           seg_last_o,
    output logic [FE_LANES-1:0][LLR_W-1:0] seg_data_o
);

  typedef struct packed {
    logic [NCB_W-1:0] pos;
    logic [NCB_W-1:0] wrap;
    logic [NCB_W-1:0] fill;
    logic ahead;
  } walk_t;

  walk_t [1:0][QM_MAX-1:0] table_q;
  walk_t cur_q;
  logic mid_q;
  logic [LEN_W-1:0] rem_q;
  logic [LANE_W-1:0] offset_q;

  walk_t walk;
  walk_t walk_next;
  logic [LEN_W-1:0] rem;
  logic [LANE_W-1:0] offset;
  logic wrap_hit;
  logic fill_hit;
  logic [LEN_W-1:0] len;
  logic beat_done;

  // A finished beat writes its row back at the clock edge, so the next beat of the same row
  // reads the table directly.
  always_comb begin
    if (mid_q) begin
      walk = cur_q;
      rem = rem_q;
      offset = offset_q;
    end else begin
      walk = table_q[in_prio_i][in_row_i];
      rem = in_columns_i;
      offset = '0;
    end

    // stop at the wrap and at the start of the filler span, the wrap first on a tie
    wrap_hit  = (walk.wrap <= NCB_W'(rem)) && (!walk.ahead || (walk.wrap <= walk.fill));
    fill_hit  = walk.ahead && (walk.fill <= NCB_W'(rem)) && (walk.fill < walk.wrap);
    beat_done = (NCB_W'(rem) <= walk.wrap) && (!walk.ahead || (NCB_W'(rem) <= walk.fill));
    if (wrap_hit) begin
      len = LEN_W'(walk.wrap);
    end else if (fill_hit) begin
      len = LEN_W'(walk.fill);
    end else begin
      len = rem;
    end

    if (wrap_hit) begin
      walk_next.pos   = '0;
      walk_next.wrap  = free_length_i[in_prio_i];
      walk_next.fill  = filler_start_i[in_prio_i];
      walk_next.ahead = (fillers_i[in_prio_i] != '0) && (filler_start_i[in_prio_i] != '0);
    end else if (fill_hit) begin
      walk_next.pos   = filler_start_i[in_prio_i];
      walk_next.wrap  = free_length_i[in_prio_i] - filler_start_i[in_prio_i];
      walk_next.fill  = '0;
      walk_next.ahead = 1'b0;
    end else begin
      walk_next.pos   = walk.pos + NCB_W'(rem);
      walk_next.wrap  = walk.wrap - NCB_W'(rem);
      walk_next.fill  = walk.fill - NCB_W'(rem);
      walk_next.ahead = walk.ahead;
    end
  end

  assign in_ready_o = in_valid_i && beat_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
      cur_q <= '0;
      mid_q <= 1'b0;
      rem_q <= '0;
      offset_q <= '0;
    end else begin
      if (in_valid_i) begin
        cur_q <= walk_next;
        mid_q <= !beat_done;
        rem_q <= rem - len;
        offset_q <= offset + LANE_W'(len);
        if (beat_done) begin
          table_q[in_prio_i][in_row_i] <= walk_next;
        end
      end
      for (int prio = 0; prio < 2; prio++) begin
        if (rows_load_i[prio]) begin
          for (int row = 0; row < QM_MAX; row++) begin
            table_q[prio][row] <= '{
                pos: row_pos_i[prio][row],
                wrap: row_wrap_i[prio][row],
                fill: row_fill_i[prio][row],
                ahead: row_ahead_i[prio][row]
            };
          end
        end
      end
    end
  end

  // segment register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_o <= 1'b0;
      seg_prio_o <= 1'b0;
      seg_pos_o <= '0;
      seg_len_o <= '0;
      seg_offset_o <= '0;
      seg_last_o <= 1'b0;
    end else begin
      seg_valid_o <= in_valid_i;
      if (in_valid_i) begin
        seg_prio_o <= in_prio_i;
        seg_pos_o <= walk.ahead ? walk.pos : walk.pos + fillers_i[in_prio_i];
        seg_len_o <= len;
        seg_offset_o <= offset;
        seg_last_o <= in_last_i && beat_done;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      seg_data_o <= in_data_i;
    end
  end

endmodule
