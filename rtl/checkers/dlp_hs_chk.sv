module dlp_hs_chk #(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned WIDTH = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [CHANNELS-1:0]            valid_i,
    input logic [CHANNELS-1:0]            ready_i,
    input logic [CHANNELS-1:0][WIDTH-1:0] payload_i
);

  // an offer holds until taken
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[channel] && !ready_i[channel] |=> valid_i[channel]);

    a_payload_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i[channel] && !ready_i[channel] |=> $stable(
        payload_i[channel]
    ));
  end

endmodule
