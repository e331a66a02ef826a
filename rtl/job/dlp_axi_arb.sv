module dlp_axi_arb #(
    parameter  int unsigned CLIENTS  = 7,
    localparam int unsigned CLIENT_W = $clog2(CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ CLIENTS-1:0] req_i,
    input  logic [ CLIENTS-1:0] hi_i,
    input  logic                take_i,
    output logic                grant_valid_o,
    output logic [CLIENT_W-1:0] grant_idx_o,
    output logic [ CLIENTS-1:0] grant_o
);

  logic [CLIENTS-1:0] hi_req;
  logic [CLIENTS-1:0] pick_req;
  logic [CLIENT_W-1:0] last_q;
  logic found;

  assign hi_req   = req_i & hi_i;
  assign pick_req = (hi_req != '0) ? hi_req : req_i;

  // round robin from the last grant
  always_comb begin
    grant_idx_o = '0;
    found = 1'b0;
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (!found && pick_req[client] && CLIENT_W'(client) > last_q) begin
        grant_idx_o = CLIENT_W'(client);
        found = 1'b1;
      end
    end
    for (int unsigned client = 0; client < CLIENTS; client++) begin
      if (!found && pick_req[client]) begin
        grant_idx_o = CLIENT_W'(client);
        found = 1'b1;
      end
    end
  end

  assign grant_valid_o = req_i != '0;

  always_comb begin
    grant_o = '0;
    if (grant_valid_o) begin
      grant_o[grant_idx_o] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= CLIENT_W'(CLIENTS - 1);
    end else if (take_i && grant_valid_o) begin
      last_q <= grant_idx_o;
    end
  end

endmodule
