module dlp_axi_rd
  import dlp_pkg::*;
#(
    localparam int unsigned CLIENT_W = $clog2(RD_CLIENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        [RD_CLIENTS-1:0] client_axi_rd_cmd_valid_i,
    output logic        [RD_CLIENTS-1:0] axi_client_rd_cmd_ready_o,
    input  dlp_rd_cmd_t [RD_CLIENTS-1:0] client_axi_rd_cmd_i,
    input  logic                         jobq_axi_desc_hi_i,
    input  logic                         jobq_axi_enc_lo_busy_i,

    output logic         [RD_CLIENTS-1:0] axi_client_rd_beat_valid_o,
    input  logic         [RD_CLIENTS-1:0] client_axi_rd_beat_ready_i,
    output dlp_rd_beat_t [RD_CLIENTS-1:0] axi_client_rd_beat_o,

    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,

    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    output logic                         axi_jobq_rd_err_valid_o,
    output logic        [  CLIENT_W-1:0] axi_jobq_rd_err_client_o,
    output logic        [AXI_ADDR_W-1:0] axi_jobq_rd_err_addr_o,
    output dlp_rd_tag_t                  axi_jobq_rd_err_tag_o
);

  localparam int unsigned SLOT_W = $clog2(READ_SLOTS);
  localparam int unsigned SLOT_CNT_W = SLOT_W + 1;
  localparam int unsigned RAM_DEPTH = READ_SLOTS * BURST_BEATS_MAX;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned AVAIL_W = RAM_ADDR_W + 1;
  localparam int unsigned RAM_W = AXI_DATA_W + 1;
  localparam int unsigned ENC_CNT_W = $clog2(ENC_READ_SLOTS + 1);
  localparam int unsigned LO_OTHER_MAX = READ_SLOTS_LO_MAX - ENC_READ_SLOTS;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_CNT_W-1:0] slot_cnt_t;

  // slot state
  logic [READ_SLOTS-1:0] slot_free_q;
  logic [READ_SLOTS-1:0] slot_lo_q;
  logic [READ_SLOTS-1:0][BEAT_LEN_W-1:0] slot_len_q;
  slot_cnt_t slot_used_q;
  slot_cnt_t slot_lo_used_q;

  // per-client slot queues
  slot_t [RD_CLIENTS-1:0][READ_SLOTS-1:0] queue_q;
  slot_cnt_t [RD_CLIENTS-1:0] queue_alloc_ptr_q;
  slot_cnt_t [RD_CLIENTS-1:0] queue_fill_ptr_q;
  slot_cnt_t [RD_CLIENTS-1:0] queue_drain_ptr_q;
  logic [RD_CLIENTS-1:0][BEAT_LEN_W-1:0] fill_beat_q;
  logic [RD_CLIENTS-1:0][BEAT_LEN_W-1:0] drain_beat_q;
  logic [RD_CLIENTS-1:0][AVAIL_W-1:0] beats_avail_q;
  logic [RD_CLIENTS-1:0] fill_err_q;

  // client priority
  logic [RD_CLIENTS-1:0] client_hi;
  logic [RD_CLIENTS-1:0] client_drain_hi;
  logic [RD_CLIENTS-1:0] client_enc;

  always_comb begin
    client_enc = '0;
    client_enc[RD_ENC_LO] = 1'b1;
    client_enc[RD_ENC_HI] = 1'b1;
    client_hi = '0;
    client_hi[RD_DESC] = jobq_axi_desc_hi_i;
    client_hi[RD_LLR_HI] = 1'b1;
    client_hi[RD_HARQ_HI] = 1'b1;
    client_hi[RD_ENC_HI] = 1'b1;
    client_drain_hi = client_hi;
    client_drain_hi[RD_DESC] = 1'b1;
  end

  // AR arbitration and slot allocation
  logic ar_valid_q;
  logic ar_load;
  logic slot_room_desc;
  logic slot_room_data;
  logic slot_room_lo;
  logic slot_room_lo_other;
  logic [1:0][ENC_CNT_W-1:0] enc_used_q;
  logic [1:0] enc_room;
  slot_cnt_t slot_lo_other_used;
  logic [RD_CLIENTS-1:0] ar_req;
  logic ar_grant_valid;
  logic [CLIENT_W-1:0] ar_grant_idx;
  logic [RD_CLIENTS-1:0] ar_grant;
  logic ar_issue;
  slot_t alloc_slot;
  dlp_rd_cmd_t ar_cmd;

  assign ar_load = !ar_valid_q || m_axi_arready_i;
  // the last slot is kept for high-ring descriptor fetches
  assign slot_room_desc = slot_used_q < slot_cnt_t'(READ_SLOTS);
  assign slot_room_data = slot_used_q < slot_cnt_t'(READ_SLOTS - 1);
  assign slot_room_lo = slot_lo_used_q < slot_cnt_t'(READ_SLOTS_LO_MAX);

  // the normal-ring encoder keeps its share of the normal-ring slots while it has a job
  assign slot_lo_other_used = slot_lo_used_q - slot_cnt_t'(enc_used_q[PRIO_LO]);
  assign slot_room_lo_other = !jobq_axi_enc_lo_busy_i
      || slot_lo_other_used < slot_cnt_t'(LO_OTHER_MAX);
  assign enc_room[PRIO_LO] = enc_used_q[PRIO_LO] < ENC_CNT_W'(ENC_READ_SLOTS);
  assign enc_room[PRIO_HI] = enc_used_q[PRIO_HI] < ENC_CNT_W'(ENC_READ_SLOTS);

  always_comb begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      ar_req[client] = ar_load && client_axi_rd_cmd_valid_i[client]
          && (client_hi[client] || slot_room_lo)
          && ((client == RD_DESC && client_hi[client]) ? slot_room_desc : slot_room_data)
          && (client_hi[client] || client_enc[client] || slot_room_lo_other)
          && (!client_enc[client] || enc_room[client_hi[client]]);
    end
  end

  dlp_axi_arb #(
      .CLIENTS(RD_CLIENTS)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_req),
      .hi_i         (client_hi),
      .take_i       (1'b1),
      .grant_valid_o(ar_grant_valid),
      .grant_idx_o  (ar_grant_idx),
      .grant_o      (ar_grant)
  );

  assign ar_issue = ar_grant_valid;
  assign axi_client_rd_cmd_ready_o = ar_grant;
  assign ar_cmd = client_axi_rd_cmd_i[ar_grant_idx];

  always_comb begin
    alloc_slot = '0;
    for (int slot = READ_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_free_q[slot]) begin
        alloc_slot = slot_t'(slot);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= ar_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_issue) begin
      m_axi_arid_o <= AXI_ID_W'(ar_grant_idx);
      m_axi_araddr_o <= ar_cmd.addr;
      m_axi_arlen_o <= AXI_LEN_W'(ar_cmd.len);
      slot_len_q[alloc_slot] <= ar_cmd.len;
      slot_lo_q[alloc_slot] <= !client_hi[ar_grant_idx];
      queue_q[ar_grant_idx][queue_alloc_ptr_q[ar_grant_idx][SLOT_W-1:0]] <= alloc_slot;
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_arsize_o  = AXI_SIZE_64B;
  assign m_axi_arburst_o = AXI_BURST_INCR;

  // R capture
  logic rready_q;
  logic r_valid_s1;
  logic [AXI_ID_W-1:0] r_id_s1;
  logic [AXI_DATA_W-1:0] r_data_s1;
  logic r_err_s1;
  logic [1:0] r_unused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q   <= 1'b0;
      r_valid_s1 <= 1'b0;
    end else begin
      rready_q   <= 1'b1;
      r_valid_s1 <= m_axi_rvalid_i && rready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      r_id_s1   <= m_axi_rid_i;
      r_data_s1 <= m_axi_rdata_i;
      r_err_s1  <= m_axi_rresp_i[1];
    end
  end

  assign m_axi_rready_o = rready_q;

  // burst ends are counted from the command length, so rlast goes unused
  assign r_unused = {m_axi_rlast_i, m_axi_rresp_i[0]};

  // slot fill
  logic [CLIENT_W-1:0] r_client_s1;
  logic r_known_s1;
  slot_t r_slot_s1;
  logic [BEAT_LEN_W-1:0] r_beat_s1;
  logic r_burst_end_s1;
  logic r_err_report_s1;

  assign r_client_s1 = r_id_s1[CLIENT_W-1:0];
  assign r_known_s1 = r_valid_s1 && (r_id_s1 < AXI_ID_W'(RD_CLIENTS))
      && (queue_fill_ptr_q[r_client_s1] != queue_alloc_ptr_q[r_client_s1]);
  assign r_slot_s1 = queue_q[r_client_s1][queue_fill_ptr_q[r_client_s1][SLOT_W-1:0]];
  assign r_beat_s1 = fill_beat_q[r_client_s1];
  assign r_burst_end_s1 = r_beat_s1 == slot_len_q[r_slot_s1];
  assign r_err_report_s1 = r_known_s1 && r_burst_end_s1 && (fill_err_q[r_client_s1] || r_err_s1);

  // drain to clients
  logic [RD_CLIENTS-1:0] out_valid_q;
  dlp_rd_beat_t [RD_CLIENTS-1:0] out_beat_q;
  logic [RD_CLIENTS-1:0] inflight_q;
  logic inflight_last_q;
  logic [RAM_W-1:0] ram_rd_data;
  dlp_rd_beat_t ram_beat;
  logic [RD_CLIENTS-1:0] beat_valid;
  logic [RD_CLIENTS-1:0] drain_req;
  logic [RD_CLIENTS-1:0] drain_pick;
  logic drain_grant_valid;
  logic [CLIENT_W-1:0] drain_grant_idx;
  logic [RD_CLIENTS-1:0] drain_grant;
  slot_t drain_slot;
  logic [BEAT_LEN_W-1:0] drain_beat;
  logic drain_last;
  logic drain_free;

  assign beat_valid = out_valid_q | inflight_q;

  always_comb begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      drain_req[client] = (beats_avail_q[client] != '0)
          && (!beat_valid[client] || client_axi_rd_beat_ready_i[client]);
    end
  end

  // descriptor beats drain first, so a descriptor reaches the job queue exactly three cycles
  // after its R handshake
  always_comb begin
    drain_pick = drain_req;
    if (drain_req[RD_DESC]) begin
      drain_pick = '0;
      drain_pick[RD_DESC] = 1'b1;
    end
  end

  dlp_axi_arb #(
      .CLIENTS(RD_CLIENTS)
  ) u_drain_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (drain_pick),
      .hi_i         (client_drain_hi),
      .take_i       (1'b1),
      .grant_valid_o(drain_grant_valid),
      .grant_idx_o  (drain_grant_idx),
      .grant_o      (drain_grant)
  );

  assign drain_slot = queue_q[drain_grant_idx][queue_drain_ptr_q[drain_grant_idx][SLOT_W-1:0]];
  assign drain_beat = drain_beat_q[drain_grant_idx];
  assign drain_last = drain_beat == slot_len_q[drain_slot];
  assign drain_free = drain_grant_valid && drain_last;

  assign ram_beat.data = ram_rd_data[RAM_W-1:1];
  assign ram_beat.err = ram_rd_data[0];
  assign ram_beat.last = inflight_last_q;

  always_comb begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      axi_client_rd_beat_o[client] = out_valid_q[client] ? out_beat_q[client] : ram_beat;
    end
  end

  assign axi_client_rd_beat_valid_o = beat_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      inflight_last_q <= 1'b0;
      out_valid_q <= '0;
    end else begin
      inflight_q <= drain_grant;
      inflight_last_q <= drain_last;
      for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
        if (inflight_q[client] && !client_axi_rd_beat_ready_i[client]) begin
          out_valid_q[client] <= 1'b1;
        end else if (out_valid_q[client] && client_axi_rd_beat_ready_i[client]) begin
          out_valid_q[client] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
      if (inflight_q[client] && !client_axi_rd_beat_ready_i[client]) begin
        out_beat_q[client] <= ram_beat;
      end
    end
  end

  // slot and queue bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
      slot_used_q <= '0;
      slot_lo_used_q <= '0;
    end else if (ar_issue || drain_free) begin
      for (int unsigned slot = 0; slot < READ_SLOTS; slot++) begin
        if (ar_issue && alloc_slot == slot_t'(slot)) begin
          slot_free_q[slot] <= 1'b0;
        end else if (drain_free && drain_slot == slot_t'(slot)) begin
          slot_free_q[slot] <= 1'b1;
        end
      end
      slot_used_q <= slot_used_q + slot_cnt_t'(ar_issue) - slot_cnt_t'(drain_free);
      slot_lo_used_q <= slot_lo_used_q + slot_cnt_t'(ar_issue && !client_hi[ar_grant_idx])
          - slot_cnt_t'(drain_free && slot_lo_q[drain_slot]);
    end
  end

  // encoder bursts, from AR to the last beat handed over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enc_used_q <= '0;
    end else begin
      for (int unsigned prio = 0; prio < 2; prio++) begin
        logic [CLIENT_W-1:0] enc_client;
        logic take;
        logic give;
        enc_client = (prio == PRIO_HI) ? CLIENT_W'(RD_ENC_HI) : CLIENT_W'(RD_ENC_LO);
        take = ar_issue && ar_grant_idx == enc_client;
        give = drain_free && drain_grant_idx == enc_client;
        if (take != give) begin
          enc_used_q[prio] <= take ? enc_used_q[prio] + 1'b1 : enc_used_q[prio] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_alloc_ptr_q <= '0;
      queue_fill_ptr_q <= '0;
      queue_drain_ptr_q <= '0;
      fill_beat_q <= '0;
      drain_beat_q <= '0;
      beats_avail_q <= '0;
      fill_err_q <= '0;
    end else begin
      for (int unsigned client = 0; client < RD_CLIENTS; client++) begin
        logic fill;
        logic drain;
        fill  = r_known_s1 && r_client_s1 == CLIENT_W'(client);
        drain = drain_grant[client];
        if (ar_grant[client]) begin
          queue_alloc_ptr_q[client] <= queue_alloc_ptr_q[client] + 1'b1;
        end
        if (fill) begin
          fill_beat_q[client] <= r_burst_end_s1 ? '0 : fill_beat_q[client] + 1'b1;
          fill_err_q[client]  <= !r_burst_end_s1 && (fill_err_q[client] || r_err_s1);
          if (r_burst_end_s1) begin
            queue_fill_ptr_q[client] <= queue_fill_ptr_q[client] + 1'b1;
          end
        end
        if (drain) begin
          drain_beat_q[client] <= drain_last ? '0 : drain_beat_q[client] + 1'b1;
          if (drain_last) begin
            queue_drain_ptr_q[client] <= queue_drain_ptr_q[client] + 1'b1;
          end
        end
        if (fill != drain) begin
          beats_avail_q[client] <= fill ? beats_avail_q[client] + 1'b1 : beats_avail_q[client] - 1'b1;
        end
      end
    end
  end

  // slot data
  dlp_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(RAM_DEPTH)
  ) u_slot_ram (
      .clk_i    (clk_i),
      .wr_en_i  (r_known_s1),
      .wr_addr_i({r_slot_s1, r_beat_s1}),
      .wr_data_i({r_data_s1, r_err_s1}),
      .rd_en_i  (drain_grant_valid),
      .rd_addr_i({drain_slot, drain_beat}),
      .rd_data_o(ram_rd_data)
  );

  // error burst address and tag
  logic err_valid_s2;
  logic [CLIENT_W-1:0] err_client_s2;

  dlp_ram_1r1w #(
      .WIDTH($bits(dlp_rd_tag_t) + AXI_ADDR_W),
      .DEPTH(READ_SLOTS)
  ) u_addr_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ar_issue),
      .wr_addr_i(alloc_slot),
      .wr_data_i({ar_cmd.tag, ar_cmd.addr}),
      .rd_en_i  (r_err_report_s1),
      .rd_addr_i(r_slot_s1),
      .rd_data_o({axi_jobq_rd_err_tag_o, axi_jobq_rd_err_addr_o})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_s2  <= 1'b0;
      err_client_s2 <= '0;
    end else begin
      err_valid_s2 <= r_err_report_s1;
      if (r_err_report_s1) begin
        err_client_s2 <= r_client_s1;
      end
    end
  end

  assign axi_jobq_rd_err_valid_o  = err_valid_s2;
  assign axi_jobq_rd_err_client_o = err_client_s2;

endmodule
