module dlp_enc_intake_app
  import dlp_enc_intake_pkg::*;
#(
    parameter int unsigned COUNT_W = TB_CHUNK_W,
    parameter int unsigned DEGREE_A = 24,
    parameter logic [DEGREE_A-1:0] POLY_A = CRC24B_POLY,
    parameter bit HAS_B = 1'b0,
    parameter int unsigned DEGREE_B = 24,
    parameter logic [DEGREE_B-1:0] POLY_B = CRC24A_POLY
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               start_i,
    input logic               start_crc_i,
    input logic               start_sel_b_i,
    input logic [COUNT_W-1:0] start_chunks_i,

    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  logic [     CHUNK_W-1:0] in_data_i,
    input  logic                    in_last_i,
    input  logic [CHUNK_BYTE_W-1:0] in_bytes_i,

    output logic               out_valid_o,
    input  logic               out_ready_i,
    output logic [CHUNK_W-1:0] out_data_o,
    output logic               idle_o
);

  typedef enum logic [2:0] {
    APP_IDLE,
    APP_DATA,
    APP_WAIT,
    APP_MERGE,
    APP_SPILL,
    APP_ZERO
  } app_state_e;

  app_state_e                    state_q;
  logic       [     COUNT_W-1:0] left_q;
  logic                          first_q;
  logic                          crc_en_q;
  logic                          sel_b_q;
  logic       [     CHUNK_W-1:0] hold_q;
  logic       [CHUNK_BYTE_W-1:0] hold_bytes_q;
  logic       [       PAD_W-1:0] pad_q;
  logic                          wait_q;
  logic       [   CRC_MAX_W-1:0] crc_q;
  logic       [     CHUNK_W-1:0] spill_q;
  logic                          out_valid_q;
  logic       [     CHUNK_W-1:0] out_data_q;

  logic                          out_free;
  logic                          in_fire;
  logic                          crc_feed;
  logic       [   CRC_MAX_W-1:0] crc_a;
  logic       [   CRC_MAX_W-1:0] crc_b;
  logic       [       PAD_W-1:0] in_pad;
  logic       [             5:0] crc_length;

  assign out_free = !out_valid_q || out_ready_i;
  assign in_ready_o = (state_q == APP_DATA) && out_free;
  assign in_fire = in_valid_i && in_ready_o;
  assign crc_feed = in_fire && crc_en_q;
  assign in_pad = PAD_W'(CHUNK_BYTES - in_bytes_i);
  assign crc_length = 6'((HAS_B && sel_b_q) ? DEGREE_B : DEGREE_A);

  // remainders of the data chunks
  dlp_enc_intake_crc #(
      .DEGREE(DEGREE_A),
      .POLY  (POLY_A)
  ) u_crc_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(crc_feed),
      .in_first_i(first_q),
      .in_data_i (in_data_i),
      .pad_i     (pad_q),
      .crc_o     (crc_a)
  );

  if (HAS_B) begin : g_crc_b
    dlp_enc_intake_crc #(
        .DEGREE(DEGREE_B),
        .POLY  (POLY_B)
    ) u_crc_b (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(crc_feed),
        .in_first_i(first_q),
        .in_data_i (in_data_i),
        .pad_i     (pad_q),
        .crc_o     (crc_b)
    );
  end else begin : g_no_crc_b
    assign crc_b = '0;
  end

  // remainder placed after the held bytes, with what does not fit spilled into the next chunk
  logic [2*CHUNK_W-1:0] merged;

  assign merged = {{CHUNK_W{1'b0}}, hold_q}
      | ({{(2 * CHUNK_W - CRC_MAX_W) {1'b0}}, crc_q} << {hold_bytes_q, 3'b000});

  // sequence
  logic load;
  logic [CHUNK_W-1:0] load_data;

  always_comb begin
    load = 1'b0;
    load_data = '0;
    case (state_q)
      APP_DATA: begin
        load = in_fire && !(in_last_i && crc_en_q && in_bytes_i != CHUNK_BYTE_W'(CHUNK_BYTES));
        load_data = in_data_i;
      end
      APP_MERGE: begin
        load = out_free;
        load_data = merged[CHUNK_W-1:0];
      end
      APP_SPILL: begin
        load = out_free;
        load_data = spill_q;
      end
      APP_ZERO: begin
        load = out_free && (left_q != '0);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APP_IDLE;
      left_q <= '0;
      first_q <= 1'b0;
      crc_en_q <= 1'b0;
      sel_b_q <= 1'b0;
      pad_q <= '0;
      wait_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (start_i) begin
      state_q <= APP_DATA;
      left_q <= start_chunks_i;
      first_q <= 1'b1;
      crc_en_q <= start_crc_i;
      sel_b_q <= start_sel_b_i;
      pad_q <= '0;
      wait_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (load) begin
        out_valid_q <= 1'b1;
        left_q <= left_q - 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (in_fire) begin
        first_q <= 1'b0;
      end
      case (state_q)
        APP_DATA: begin
          if (in_fire && in_last_i) begin
            pad_q   <= in_pad;
            wait_q  <= 1'b0;
            state_q <= crc_en_q ? APP_WAIT : APP_ZERO;
          end
        end
        // the remainder of the last chunk leaves dlp_crc two cycles after it went in
        APP_WAIT: begin
          wait_q <= 1'b1;
          if (wait_q) begin
            state_q <= APP_MERGE;
          end
        end
        APP_MERGE: begin
          if (out_free) begin
            state_q <= ({1'b0, hold_bytes_q, 3'b000} + 8'(crc_length) > 8'(CHUNK_W)) ? APP_SPILL
                                                                                        : APP_ZERO;
          end
        end
        APP_SPILL: begin
          if (out_free) begin
            state_q <= APP_ZERO;
          end
        end
        APP_ZERO: begin
          if (left_q == '0) begin
            state_q <= APP_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_data_q <= load_data;
    end
    if (in_fire && in_last_i) begin
      if (in_bytes_i == CHUNK_BYTE_W'(CHUNK_BYTES)) begin
        hold_q <= '0;
        hold_bytes_q <= '0;
      end else begin
        hold_q <= in_data_i;
        hold_bytes_q <= in_bytes_i;
      end
    end
    if (state_q == APP_WAIT && wait_q) begin
      crc_q <= (HAS_B && sel_b_q) ? crc_b : crc_a;
    end
    if (state_q == APP_MERGE && out_free) begin
      spill_q <= merged[2*CHUNK_W-1:CHUNK_W];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;

  // nothing offered and nothing more to send without further input
  assign idle_o = !out_valid_q && (state_q == APP_IDLE || state_q == APP_DATA);

endmodule
