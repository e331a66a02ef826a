module dlp_enc_intake_col
  import dlp_pkg::*;
  import dlp_enc_intake_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  block_start_i,
    input logic [COL_WORD_W-1:0] block_words_i,
    input logic [ CHUNK_POS_W:0] block_last_bits_i,
    input logic [     COL_W-1:0] block_cols_i,

    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  logic [CHUNK_W-1:0] in_data_i,

    output logic             wr_valid_o,
    output logic [COL_W-1:0] wr_col_o,
    output logic [LANES-1:0] wr_data_o,
    output logic             done_o
);

  // column j starts at bit j Z of the code block, which is bit phase_q of the window's low
  // chunk. The third entry keeps the ready registered at one chunk per cycle.
  localparam int unsigned WINDOW = 3;

  logic [     WINDOW-1:0][CHUNK_W-1:0] window_q;
  logic [            1:0]              count_q;
  logic [CHUNK_POS_W-1:0]              phase_q;
  logic [ COL_WORD_W-1:0]              word_q;
  logic [      COL_W-1:0]              col_q;
  logic                                running_q;
  logic [ COL_WORD_W-1:0]              words_q;
  logic [  CHUNK_POS_W:0]              last_bits_q;
  logic [      COL_W-1:0]              cols_q;
  logic [  COL_WORDS-1:0][CHUNK_W-1:0] parts_q;
  logic                                wr_valid_q;
  logic                                wr_last_q;
  logic [      COL_W-1:0]              wr_col_q;

  logic                                last_word;
  logic [CHUNK_POS_W+1:0]              phase_end;
  logic                                need_high;
  logic                                have;
  logic                                fire;
  logic                                pop;
  logic                                load;
  logic [    CHUNK_W-1:0]              word;
  logic [            1:0]              count_after_pop;

  assign last_word = word_q == words_q - 1'b1;
  assign phase_end = {2'b00, phase_q} + {1'b0, last_bits_q};
  assign need_high = last_word ? (phase_end > (CHUNK_POS_W + 2)'(CHUNK_W)) : (phase_q != '0);
  assign have = (count_q != '0) && (!need_high || count_q >= 2'd2);
  assign fire = running_q && have;

  // the window moves one chunk per word, and by the carry of phase + last bits after a column
  assign pop = fire && (!last_word || phase_end[CHUNK_POS_W]);
  assign in_ready_o = count_q != 2'(WINDOW);
  assign load = in_valid_i && in_ready_o;
  assign count_after_pop = count_q - {1'b0, pop};

  assign word = CHUNK_W'({window_q[1], window_q[0]} >> phase_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      phase_q <= '0;
      word_q <= '0;
      col_q <= '0;
      running_q <= 1'b0;
      words_q <= COL_WORD_W'(1);
      last_bits_q <= '0;
      cols_q <= '0;
      wr_valid_q <= 1'b0;
      wr_last_q <= 1'b0;
    end else if (block_start_i) begin
      count_q <= '0;
      phase_q <= '0;
      word_q <= '0;
      col_q <= '0;
      running_q <= 1'b1;
      words_q <= block_words_i;
      last_bits_q <= block_last_bits_i;
      cols_q <= block_cols_i;
      wr_valid_q <= 1'b0;
      wr_last_q <= 1'b0;
    end else begin
      count_q <= count_after_pop + {1'b0, load};
      wr_valid_q <= fire && last_word;
      wr_last_q <= fire && last_word && (col_q == cols_q - 1'b1);
      if (fire) begin
        if (last_word) begin
          word_q  <= '0;
          phase_q <= phase_end[CHUNK_POS_W-1:0];
          col_q   <= col_q + 1'b1;
          if (col_q == cols_q - 1'b1) begin
            running_q <= 1'b0;
          end
        end else begin
          word_q <= word_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      window_q[0] <= window_q[1];
      window_q[1] <= window_q[2];
    end
    if (load) begin
      window_q[count_after_pop] <= in_data_i;
    end
    if (fire) begin
      parts_q[word_q] <= word;
    end
    if (fire && last_word) begin
      wr_col_q <= col_q;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_col_o = wr_col_q;
  // the parts hold the column in the cycle after its last word, while the next word goes in
  assign wr_data_o = parts_q;
  assign done_o = wr_valid_q && wr_last_q;

endmodule
