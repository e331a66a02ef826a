module dlp_front_stage
  import dlp_pkg::*;
#(
    parameter  int unsigned DEPTH     = FE_STAGE_BEATS,
    parameter  int unsigned REC_DEPTH = 32,
    localparam int unsigned KINDS     = 2,
    localparam int unsigned PTR_W     = $clog2(DEPTH),
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1),
    localparam int unsigned ID_W      = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // code blocks of the ring, by intake and by load into the soft buffer
    input logic accept_i,
    input logic run_start_i,
    input logic loading_i,

    // HARQ (kind 0) and LLR (kind 1) read commands
    input  logic [KINDS-1:0]                 load_i,
    input  logic [KINDS-1:0]                 grant_i,
    input  logic [KINDS-1:0][BEAT_LEN_W-1:0] grant_len_i,
    output logic                             issue_en_o,

    // beats from the read slots
    input  logic         [KINDS-1:0] in_valid_i,
    output logic         [KINDS-1:0] in_ready_o,
    input  dlp_rd_beat_t [KINDS-1:0] in_beat_i,

    // beats of the code block in the soft buffer
    output logic         [KINDS-1:0] out_valid_o,
    input  logic         [KINDS-1:0] out_ready_i,
    output dlp_rd_beat_t [KINDS-1:0] out_beat_o
);

  localparam int unsigned REC_PTR_W = $clog2(REC_DEPTH);
  localparam int unsigned REC_CNT_W = $clog2(REC_DEPTH + 1);
  localparam int unsigned RAM_W = AXI_DATA_W + 1;
  localparam int unsigned IDS = 1 << ID_W;

  typedef logic [ID_W-1:0] id_t;

  typedef struct packed {
    logic staged;
    logic [PTR_W-1:0] base;
  } record_t;

  // code-block ids of the issue stream and of the soft buffer
  id_t  stream_id_q;
  id_t  run_id_q;
  logic running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_id_q <= '0;
      run_id_q <= '0;
    end else begin
      if (accept_i) begin
        stream_id_q <= stream_id_q + 1'b1;
      end
      if (run_start_i) begin
        run_id_q <= run_id_q + 1'b1;
      end
    end
  end

  // reads of the code block in the soft buffer go straight to it
  assign running = (stream_id_q == run_id_q) && loading_i;

  // Each command loaded ahead holds a burst's worth of room until its grant, because the burst
  // length is known only at the head of the command queue. The grant's own length is allocated
  // in the next cycle from registers, which keeps the AR ready off the counter adders. The room
  // check stays safe in between, as the burst still holds its eight beats in pending_q.
  logic [COUNT_W-1:0] used_q;
  logic [2:0] pending_q;
  logic [KINDS-1:0][1:0] shadow_q;
  logic [KINDS-1:0][1:0] shadow_cnt_q;
  logic [KINDS-1:0] grant_q;
  logic [KINDS-1:0] grant_staged_q;
  logic [KINDS-1:0][BEAT_LEN_W-1:0] grant_len_q;
  id_t grant_id_q;
  logic [KINDS-1:0] rec_room;
  logic room;

  assign room = (32'(used_q) + (32'(pending_q) << 3) + BURST_BEATS_MAX) <= DEPTH;
  assign issue_en_o = (running || room) && (&rec_room);

  // grant registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      grant_staged_q <= '0;
      grant_len_q <= '0;
      grant_id_q <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        grant_q[kind] <= grant_i[kind];
        grant_staged_q[kind] <= grant_i[kind] && shadow_q[kind][0];
      end
      grant_len_q <= grant_len_i;
      grant_id_q  <= stream_id_q;
    end
  end

  // the shadow follows the command queue in the grant cycle itself
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
      shadow_cnt_q <= '0;
      pending_q <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        logic [1:0] shifted;
        logic [1:0] count;
        shifted = grant_i[kind] ? {1'b0, shadow_q[kind][1]} : shadow_q[kind];
        count   = shadow_cnt_q[kind] - 2'(grant_i[kind]);
        if (load_i[kind]) begin
          shifted[count[0]] = !running;
          count = count + 1'b1;
        end
        shadow_q[kind] <= shifted;
        shadow_cnt_q[kind] <= count;
      end
      pending_q <= pending_q + 3'(load_i[0] && !running) + 3'(load_i[1] && !running)
          - 3'(grant_staged_q[0]) - 3'(grant_staged_q[1]);
    end
  end

  // staged beats of each code block and kind, so the code block in the soft buffer takes its own
  // staged beats first and then its direct ones
  logic [IDS-1:0][KINDS-1:0][COUNT_W-1:0] staged_cnt_q;
  logic [KINDS-1:0] use_stage;
  logic [KINDS-1:0] pop;

  assign use_stage[0] = staged_cnt_q[run_id_q][0] != '0;
  assign use_stage[1] = (staged_cnt_q[run_id_q][1] != '0) && !use_stage[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_cnt_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          logic [COUNT_W-1:0] add;
          logic take;
          add = (grant_staged_q[kind] && (grant_id_q == id_t'(id)))
              ? COUNT_W'(grant_len_q[kind]) + 1'b1 : '0;
          take = pop[kind] && (run_id_q == id_t'(id));
          staged_cnt_q[id][kind] <= staged_cnt_q[id][kind] + add - COUNT_W'(take);
        end
      end
    end
  end

  // allocation in the cycle after the grant, in grant order
  logic [PTR_W-1:0] tail_q;
  logic [KINDS-1:0] rec_push;
  record_t [KINDS-1:0] rec_in;
  logic [KINDS-1:0] rec_valid;
  record_t [KINDS-1:0] rec_head;
  logic [KINDS-1:0] rec_pop;
  logic [KINDS-1:0][BEAT_LEN_W-1:0] beat_q;

  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      rec_push[kind] = grant_q[kind];
      rec_in[kind].staged = grant_staged_q[kind];
      rec_in[kind].base = tail_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      used_q <= '0;
    end else begin
      tail_q <= tail_q + (grant_staged_q[0] ? PTR_W'(grant_len_q[0]) + 1'b1 : '0)
          + (grant_staged_q[1] ? PTR_W'(grant_len_q[1]) + 1'b1 : '0);
      used_q <= used_q + (grant_staged_q[0] ? COUNT_W'(grant_len_q[0]) + 1'b1 : '0)
          + (grant_staged_q[1] ? COUNT_W'(grant_len_q[1]) + 1'b1 : '0)
          - COUNT_W'(pop[0]) - COUNT_W'(pop[1]);
    end
  end

  // bursts of each client in AR order, which is their R order
  for (genvar kind = 0; kind < KINDS; kind++) begin : g_rec
    record_t [REC_DEPTH-1:0] rec_q;
    logic [REC_PTR_W-1:0] rec_wr_q;
    logic [REC_PTR_W-1:0] rec_rd_q;
    logic [REC_CNT_W-1:0] rec_cnt_q;

    assign rec_valid[kind] = rec_cnt_q != '0;

    // The product's read-slot limit keeps a client below this depth. A client with more bursts
    // outstanding, as in the unit bench, loads no further command. A burst granted in the last
    // cycle is in neither count yet, so its grant register holds its place.
    assign rec_room[kind] = 32'(rec_cnt_q) + 32'(shadow_cnt_q[kind]) + 32'(grant_q[kind])
        < REC_DEPTH;
    assign rec_head[kind] = rec_q[rec_rd_q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rec_q <= '0;
        rec_wr_q <= '0;
        rec_rd_q <= '0;
        rec_cnt_q <= '0;
        beat_q[kind] <= '0;
      end else begin
        if (rec_push[kind]) begin
          rec_q[rec_wr_q] <= rec_in[kind];
          rec_wr_q <= rec_wr_q + 1'b1;
        end
        if (rec_pop[kind]) begin
          rec_rd_q <= rec_rd_q + 1'b1;
        end
        rec_cnt_q <= rec_cnt_q + REC_CNT_W'(rec_push[kind]) - REC_CNT_W'(rec_pop[kind]);
        if (in_valid_i[kind] && in_ready_o[kind]) begin
          beat_q[kind] <= in_beat_i[kind].last ? '0 : beat_q[kind] + 1'b1;
        end
      end
    end
  end

  // Staged beats are always taken, so they leave their read slot on arrival. Only one client
  // can hand over a beat from the slot RAM per cycle, and the LLR side yields if both show one.
  logic [KINDS-1:0] stage_write;
  logic [KINDS-1:0] direct_ready;
  logic wr_en;
  logic [PTR_W-1:0] wr_addr;
  dlp_rd_beat_t wr_beat;

  always_comb begin
    stage_write[0] = in_valid_i[0] && rec_valid[0] && rec_head[0].staged;
    stage_write[1] = in_valid_i[1] && rec_valid[1] && rec_head[1].staged && !stage_write[0];
    for (int kind = 0; kind < KINDS; kind++) begin
      direct_ready[kind] = rec_valid[kind] && !rec_head[kind].staged && !use_stage[kind]
          && out_ready_i[kind];
      in_ready_o[kind] = stage_write[kind] || direct_ready[kind];
      rec_pop[kind] = in_valid_i[kind] && in_ready_o[kind] && in_beat_i[kind].last;
    end
    wr_en = |stage_write;
    wr_beat = stage_write[0] ? in_beat_i[0] : in_beat_i[1];
    wr_addr = stage_write[0] ? rec_head[0].base + PTR_W'(beat_q[0])
                             : rec_head[1].base + PTR_W'(beat_q[1]);
  end

  // staging buffer, read in allocation order
  logic [DEPTH-1:0] entry_valid_q;
  logic [PTR_W-1:0] head_q;
  logic head_valid_q;
  logic rd_en;
  logic [RAM_W-1:0] rd_data;
  dlp_rd_beat_t head_beat;

  assign rd_en = entry_valid_q[head_q] && (!head_valid_q || (|pop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      head_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (wr_en && (wr_addr == PTR_W'(entry))) begin
          entry_valid_q[entry] <= 1'b1;
        end else if (rd_en && (head_q == PTR_W'(entry))) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
      if (rd_en) begin
        head_q <= head_q + 1'b1;
        head_valid_q <= 1'b1;
      end else if (|pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  dlp_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i({wr_beat.data, wr_beat.err}),
      .rd_en_i  (rd_en),
      .rd_addr_i(head_q),
      .rd_data_o(rd_data)
  );

  assign head_beat.data = rd_data[RAM_W-1:1];
  assign head_beat.err  = rd_data[0];
  assign head_beat.last = 1'b0;

  logic unused_last;
  assign unused_last = wr_beat.last;

  // the code block in the soft buffer, from the staging buffer first
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      out_valid_o[kind] = use_stage[kind] ? head_valid_q
                                          : (in_valid_i[kind] && rec_valid[kind]
                                             && !rec_head[kind].staged);
      out_beat_o[kind] = use_stage[kind] ? head_beat : in_beat_i[kind];
      pop[kind] = use_stage[kind] && head_valid_q && out_ready_i[kind];
    end
  end

endmodule
