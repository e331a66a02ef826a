module dlp_cmd_queue #(
    parameter type cmd_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic load_i,
    input  cmd_t cmd_i,
    output logic full_o,

    output logic valid_o,
    input  logic ready_i,
    output cmd_t cmd_o
);

  logic head_valid_q;
  cmd_t head_q;
  logic spare_valid_q;
  cmd_t spare_q;

  // A new command enters whenever the spare entry is free. The ready only moves entries between
  // the two registers, so a late ready from an arbiter stays off the logic that makes commands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q <= '0;
      spare_valid_q <= 1'b0;
      spare_q <= '0;
    end else if (!head_valid_q || ready_i) begin
      head_valid_q <= spare_valid_q || load_i;
      head_q <= spare_valid_q ? spare_q : cmd_i;
      spare_valid_q <= 1'b0;
    end else if (load_i) begin
      spare_valid_q <= 1'b1;
      spare_q <= cmd_i;
    end
  end

  assign full_o = spare_valid_q;
  assign valid_o = head_valid_q;
  assign cmd_o = head_q;

endmodule
