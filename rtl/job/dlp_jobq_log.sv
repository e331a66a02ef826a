module dlp_jobq_log
  import dlp_pkg::*;
#(
    parameter  int unsigned SOURCES  = 12,
    localparam int unsigned SOURCE_W = $clog2(SOURCES)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic           [SOURCES-1:0] event_valid_i,
    input dlp_err_entry_t [SOURCES-1:0] event_i,

    output logic           jobq_regs_err_valid_o,
    output dlp_err_entry_t jobq_regs_err_o,
    output logic           jobq_regs_err_lost_o
);

  // mailboxes, one per source
  logic [SOURCES-1:0] box_full_q;
  dlp_err_entry_t [SOURCES-1:0] box_q;
  logic [SOURCE_W-1:0] pick;
  logic [SOURCES-1:0] pick_onehot;
  logic pick_valid;

  dlp_axi_arb #(
      .CLIENTS(SOURCES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (box_full_q),
      .hi_i         ('0),
      .take_i       (1'b1),
      .grant_valid_o(pick_valid),
      .grant_idx_o  (pick),
      .grant_o      (pick_onehot)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_full_q <= '0;
      jobq_regs_err_valid_o <= 1'b0;
      jobq_regs_err_lost_o <= 1'b0;
    end else begin
      jobq_regs_err_valid_o <= pick_valid;
      jobq_regs_err_lost_o  <= |(event_valid_i & box_full_q & ~pick_onehot);
      for (int unsigned source = 0; source < SOURCES; source++) begin
        if (event_valid_i[source]) begin
          box_full_q[source] <= 1'b1;
        end else if (pick_onehot[source]) begin
          box_full_q[source] <= 1'b0;
        end
      end
    end
  end

  // an event that finds its mailbox still full replaces the older one
  always_ff @(posedge clk_i) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (event_valid_i[source]) begin
        box_q[source] <= event_i[source];
      end
    end
    if (pick_valid) begin
      jobq_regs_err_o <= box_q[pick];
    end
  end

endmodule
