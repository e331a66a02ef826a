module dlp_rrec_ctb
  import dlp_pkg::*;
#(
    parameter int unsigned QM_MAX = 8,
    localparam int unsigned ROW_IDX_W = $clog2(QM_MAX),
    localparam int unsigned LEN_W = $clog2(FE_LANES) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [1:0][3:0] qm_i,

    // aligned beats per priority
    input  logic [1:0]                          in_valid_i,
    output logic [1:0]                          in_ready_o,
    input  logic [1:0][FE_LANES-1:0][LLR_W-1:0] in_data_i,
    input  logic [1:0]                          in_block_end_i,
    input  logic [1:0][   LEN_W-1:0]            in_columns_i,
    input  logic [1:0]                          in_last_i,

    // row beats in emission order
    output logic                            out_valid_o,
    input  logic                            out_ready_i,
    output logic                            out_prio_o,
    output logic [ROW_IDX_W-1:0]            out_row_o,
    output logic [    LEN_W-1:0]            out_columns_o,
    output logic                            out_last_o,
    output logic [ FE_LANES-1:0][LLR_W-1:0] out_data_o
);

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FILL,
    HALF_FULL
  } half_e;

  typedef struct packed {
    logic prio;
    logic [3:0] qm;
    logic [LEN_W-1:0] columns;
    logic last;
  } block_t;

  typedef logic [QM_MAX*FE_LANES-1:0][LLR_W-1:0] flat_t;

  half_e [1:0] state_q;
  block_t [1:0] block_q;
  logic [1:0][ROW_IDX_W-1:0] fill_beat_q;
  flat_t [1:0] store_q;
  logic older_q;
  logic [ROW_IDX_W-1:0] drain_row_q;

  logic [1:0] open_found;
  logic [1:0] open_half;
  logic free_found;
  logic free_half;
  logic [1:0] can_take;
  logic fill_prio;
  logic fill_half;
  logic drain_half;
  logic drain_finish;
  logic fill_take;
  logic drain_take;
  logic last_row;
  flat_t drain_flat;
  logic [3:0] drain_qm;
  logic [FE_LANES-1:0][LLR_W-1:0] row_data;
  logic [FE_LANES-1:0][1:0][LLR_W-1:0] group2;
  logic [FE_LANES-1:0][3:0][LLR_W-1:0] group4;
  logic [FE_LANES-1:0][QM_MAX-1:0][LLR_W-1:0] group6;
  logic [FE_LANES-1:0][QM_MAX-1:0][LLR_W-1:0] group8;

  // Each ring fills its own open block or starts one in a free half, the high ring first. A
  // normal-ring block can wait for reads that are held back while the high ring loads, so the
  // high ring must never queue behind it.
  always_comb begin
    for (int prio = 0; prio < 2; prio++) begin
      open_found[prio] = 1'b0;
      open_half[prio]  = 1'b0;
      for (int half = 0; half < 2; half++) begin
        if (state_q[half] == HALF_FILL && block_q[half].prio == prio[0]) begin
          open_found[prio] = 1'b1;
          open_half[prio]  = half[0];
        end
      end
    end
    free_found = (state_q[0] == HALF_FREE) || (state_q[1] == HALF_FREE);
    free_half  = (state_q[0] == HALF_FREE) ? 1'b0 : 1'b1;
    for (int prio = 0; prio < 2; prio++) begin
      can_take[prio] = open_found[prio] || free_found;
    end
    fill_prio = (in_valid_i[PRIO_HI] && can_take[PRIO_HI]) ? 1'b1 : 1'b0;
    fill_half = open_found[fill_prio] ? open_half[fill_prio] : free_half;
    in_ready_o = '0;
    in_ready_o[fill_prio] = can_take[fill_prio];
  end

  assign fill_take = can_take[fill_prio] && in_valid_i[fill_prio];

  always_ff @(posedge clk_i) begin
    if (fill_take) begin
      store_q[fill_half][fill_beat_q[fill_half]*FE_LANES+:FE_LANES] <= in_data_i[fill_prio];
    end
  end

  // drain side, blocks in the order they completed, one interleaver row per cycle
  assign drain_half = (state_q[0] == HALF_FULL && state_q[1] == HALF_FULL) ? older_q
                    : (state_q[1] == HALF_FULL);
  assign drain_take = (state_q[drain_half] == HALF_FULL) && (!out_valid_o || out_ready_i);
  assign drain_flat = store_q[drain_half];
  assign drain_qm = block_q[drain_half].qm;
  assign last_row = (drain_row_q == ROW_IDX_W'(drain_qm - 1'b1));
  assign drain_finish = drain_take && last_row;

  // each output lane picks one of Qm neighbouring input entries
  always_comb begin
    for (int lane = 0; lane < FE_LANES; lane++) begin
      group2[lane] = drain_flat[2*lane+:2];
      group4[lane] = drain_flat[4*lane+:4];
      group6[lane] = {{(QM_MAX - 6) {LLR_W'(0)}}, drain_flat[6*lane+:6]};
      group8[lane] = drain_flat[8*lane+:8];
      unique case (drain_qm)
        4'd2: row_data[lane] = group2[lane][drain_row_q[0]];
        4'd4: row_data[lane] = group4[lane][drain_row_q[1:0]];
        4'd6: row_data[lane] = group6[lane][drain_row_q];
        4'd8: row_data[lane] = group8[lane][drain_row_q];
        default: row_data[lane] = drain_flat[lane];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {HALF_FREE, HALF_FREE};
      block_q <= '0;
      fill_beat_q <= '0;
      older_q <= 1'b0;
      drain_row_q <= '0;
      out_valid_o <= 1'b0;
      out_prio_o <= 1'b0;
      out_row_o <= '0;
      out_columns_o <= '0;
      out_last_o <= 1'b0;
    end else begin
      if (fill_take) begin
        if (state_q[fill_half] == HALF_FREE) begin
          block_q[fill_half].prio <= fill_prio;
          block_q[fill_half].qm   <= qm_i[fill_prio];
        end
        if (in_block_end_i[fill_prio]) begin
          state_q[fill_half] <= HALF_FULL;
          block_q[fill_half].columns <= in_columns_i[fill_prio];
          block_q[fill_half].last <= in_last_i[fill_prio];
          fill_beat_q[fill_half] <= '0;
          if (state_q[!fill_half] == HALF_FULL && !(drain_finish && drain_half == !fill_half)) begin
            older_q <= !fill_half;
          end else begin
            older_q <= fill_half;
          end
        end else begin
          state_q[fill_half] <= HALF_FILL;
          fill_beat_q[fill_half] <= fill_beat_q[fill_half] + 1'b1;
        end
      end

      if (drain_take) begin
        out_valid_o <= 1'b1;
        out_prio_o <= block_q[drain_half].prio;
        out_row_o <= drain_row_q;
        out_columns_o <= block_q[drain_half].columns;
        out_last_o <= block_q[drain_half].last && last_row;
        if (last_row) begin
          drain_row_q <= '0;
          state_q[drain_half] <= HALF_FREE;
        end else begin
          drain_row_q <= drain_row_q + 1'b1;
        end
      end else if (out_ready_i) begin
        out_valid_o <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_take) begin
      out_data_o <= row_data;
    end
  end

endmodule
