module dlp_enc_copy_fv
  import dlp_pkg::*;
  import dlp_enc_rm_pkg::*;
(
    input logic clk_i,

    // free choices of the environment
    input logic        [      1:0]                start_valid_i,
    input dlp_enc_cb_t [      1:0]                start_cb_i,
    input logic        [      1:0][CB_SLOT_W-1:0] start_slot_i,
    input logic        [LANES-1:0]                rd_data_i
);

  // reset in the first cycle only
  logic reset_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) begin
    reset_q <= 1'b0;
  end

  assign rst_ni = !reset_q;

  logic [1:0] busy;

  dlp_enc_copy u_copy (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .start_valid_i          (start_valid_i),
      .start_cb_i             (start_cb_i),
      .start_slot_i           (start_slot_i),
      .busy_o                 (busy),
      .done_valid_o           (),
      .done_slot_o            (),
      .rate_code_rd_valid_o   (),
      .rate_code_rd_buffer_o  (),
      .rate_code_rd_col_o     (),
      .code_rate_rd_data_i    (rd_data_i),
      .rate_code_free_valid_o (),
      .rate_code_free_buffer_o(),
      .cb_wr_slot_o           (),
      .cb_wr_en_o             (),
      .cb_wr_addr_o           (),
      .cb_wr_data_o           ()
  );

  // dlp_enc_rate starts a copy only while the ring's copy is idle, with the ring's own slot and
  // codeword buffer. A block is of base graph 2 at the smallest Ncb, K - 2Z, either Z = 16 and
  // K' = 120, whose copy ends in the extension phase, or Z = 10 and K' = 56, whose copy waits
  // for its last update of row 0.
  for (genvar ring = 0; ring < 2; ring++) begin : g_env
    m_start_idle :
    assume property (@(posedge clk_i) !start_valid_i[ring] || !busy[ring]);
    m_start_ring :
    assume property (@(posedge clk_i) (ring == PRIO_HI)
        ? start_slot_i[ring] == CB_SLOT_HI && start_cb_i[ring].buffer == ENC_BUF_HI
        : start_slot_i[ring] < CB_SLOT_HI && start_cb_i[ring].buffer < ENC_BUF_HI);
    m_start_block :
    assume property (@(posedge clk_i) start_cb_i[ring].bg && ((start_cb_i[ring].z == Z_W'(16)
        && start_cb_i[ring].kp == KP_W'(120) && start_cb_i[ring].fillers == KP_W'(40)
        && start_cb_i[ring].ncb == NCB_W'(128)) || (start_cb_i[ring].z == Z_W'(10)
        && start_cb_i[ring].kp == KP_W'(56) && start_cb_i[ring].fillers == KP_W'(44)
        && start_cb_i[ring].ncb == NCB_W'(80))));
  end

  // a normal-ring copy held in its extension or wait phase by a high-ring copy
  c_ext_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_copy.phase_q[PRIO_LO] == 2'd3 && u_copy.ctx_ready[PRIO_HI]);
  c_wait_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_copy.phase_q[PRIO_LO] == 2'd2 && u_copy.ctx_ready[PRIO_HI]);

endmodule
