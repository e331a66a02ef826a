module dlp_tb_irq_mon
  import dlp_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [11:0] paddr_i,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic        pready_i,
    input logic        pslverr_i,
    input logic [ 3:0] awid_i,
    input logic [31:0] awaddr_i,
    input logic        awvalid_i,
    input logic        awready_i,
    input logic [ 3:0] bid_i,
    input logic [ 1:0] bresp_i,
    input logic        bvalid_i,
    input logic        bready_i,
    input logic [ 3:0] arid_i,
    input logic        arvalid_i,
    input logic        arready_i,
    input logic [ 3:0] rid_i,
    input logic [ 1:0] rresp_i,
    input logic        rlast_i,
    input logic        rvalid_i,
    input logic        rready_i,
    input logic        irq_hi_i,
    input logic        irq_lo_i,
    input logic        irq_err_i
);

  localparam int unsigned HI = 0;
  localparam int unsigned LO = 1;
  localparam int unsigned ERR = 2;

  // cycles from a register write to the pin, and from an event to the pin; the specification gives
  // no figure, so these are the testbench's bounds
  localparam longint unsigned REG_LAG = 2;
  localparam longint unsigned SET_LAG = 24;
  localparam longint unsigned ERR_LAG = 64;
  localparam int unsigned PHASES = 8;

  typedef struct {
    longint unsigned cycle;
    bit              must;
  } stim_t;

  logic            [ 2:0] enable;
  logic            [ 2:0] lines;
  logic            [ 2:0] lines_q;
  longint unsigned        enable_set    [3];
  longint unsigned        enable_clear  [3];
  longint unsigned        clear_at      [3];
  bit                     clear_seen    [3];
  stim_t                  stims         [3] [$];
  logic            [31:0] ring_base     [2];
  logic            [31:0] ring_size     [2];
  logic            [31:0] aw_zero       [$];
  bit                     rd_failed     [logic [3:0]];
  longint unsigned        rises         [3];
  longint unsigned        events        [3];
  int unsigned            phase_seen    [3] [PHASES];
  longint unsigned        clear_gap     [int unsigned];
  longint unsigned        last_clear;

  // offsets listed in the specification, for the unmapped-access events
  function automatic bit listed(input logic [11:0] offset);
    if (offset inside {12'h000, 12'h004, 12'h008, 12'h020, 12'h024, 12'h028, 12'h02C, 12'h030, 12'h034,
                       12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054}) begin
      return 1'b1;
    end
    return (offset >= 12'h100 && offset < 12'h120 || offset >= 12'h140 && offset < 12'h160)
        && offset[1:0] == 2'd0;
  endfunction

  function automatic int ring_of(input logic [31:0] addr);
    for (int ring = 0; ring < 2; ring++) begin
      if (addr >= ring_base[ring] && addr < ring_base[ring] + 64 * ring_size[ring]) begin
        return ring;
      end
    end
    return -1;
  endfunction

  function automatic void note_stim(input int unsigned bit_index, input bit must);
    stims[bit_index].push_back('{cycle: tb_cycle, must: must && enable[bit_index]});
    if (must) begin
      events[bit_index]++;
    end
  endfunction

  function automatic void reset_state();
    enable = '0;
    aw_zero.delete();
    rd_failed.delete();
    for (int b = 0; b < 3; b++) begin
      stims[b].delete();
      enable_set[b]   = 0;
      enable_clear[b] = 0;
      clear_seen[b]   = 1'b0;
    end
    ring_base = '{default: '0};
    ring_size = '{default: '0};
  endfunction

  initial begin
    reset_state();
    lines_q = '0;
    rises = '{default: 0};
    events = '{default: 0};
    last_clear = 0;
    foreach (phase_seen[b, p]) begin
      phase_seen[b][p] = 0;
    end
  end

  assign lines = {irq_err_i, irq_lo_i, irq_hi_i};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_state();
      lines_q <= '0;
    end else begin
      // register writes and the events they cause
      if (psel_i && penable_i && pready_i) begin
        if (pslverr_i && !listed(paddr_i)) begin
          note_stim(ERR, 1'b1);
        end else if (pslverr_i && pwrite_i && pstrb_i == 4'hF && paddr_i >= 12'h100
                     && (paddr_i[4:0] == 5'h00 || paddr_i[4:0] == 5'h08
                         || paddr_i[4:0] == 5'h04 && pwdata_i <= 32'd1024)) begin
          note_stim(ERR, 1'b1);
        end else if (pslverr_i || pwrite_i && paddr_i >= 12'h100 && paddr_i[4:0] == 5'h18) begin
          note_stim(ERR, 1'b0);
        end
        if (pwrite_i && !pslverr_i && paddr_i == 12'h044) begin
          for (int b = 0; b < 3; b++) begin
            if (pwdata_i[b] && !enable[b]) begin
              enable_set[b] = tb_cycle;
            end
            if (!pwdata_i[b] && enable[b]) begin
              enable_clear[b] = tb_cycle;
            end
          end
          enable = pwdata_i[2:0];
        end
        if (pwrite_i && paddr_i == 12'h040) begin
          for (int b = 0; b < 3; b++) begin
            if (pwdata_i[b]) begin
              clear_at[b]   = tb_cycle;
              clear_seen[b] = 1'b1;
            end
          end
          if (last_clear != 0 && tb_cycle - last_clear < 16) begin
            clear_gap[int'(tb_cycle-last_clear)] = clear_gap.exists(
                int'(tb_cycle - last_clear)
            ) ? clear_gap[int'(tb_cycle-last_clear)] + 1 : 1;
          end
          last_clear = tb_cycle;
        end
        if (pwrite_i && !pslverr_i && paddr_i >= 12'h100 && paddr_i < 12'h160) begin
          if (paddr_i[4:0] == 5'h00) begin
            ring_base[paddr_i[6] ? LO : HI] = {pwdata_i[31:6], 6'd0};
          end
          if (paddr_i[4:0] == 5'h04) begin
            ring_size[paddr_i[6] ? LO : HI] = 32'(pwdata_i[10:0]);
          end
        end
      end

      // record completions, and the AXI responses that can log an error
      if (awvalid_i && awready_i && awid_i == 4'd0) begin
        aw_zero.push_back(awaddr_i);
      end
      if (bvalid_i && bready_i) begin
        if (bid_i == 4'd0 && aw_zero.size() > 0) begin
          int ring;
          ring = ring_of(aw_zero.pop_front());
          if (ring >= 0) begin
            note_stim(ring == 1 ? LO : HI, 1'b1);
            phase_note(ring == 1 ? LO : HI);
          end
          note_stim(ERR, 1'b0);
        end
        if (bresp_i != 2'b00) begin
          note_stim(ERR, 1'b1);
        end
      end
      if (arvalid_i && arready_i && arid_i == 4'd0) begin
        note_stim(ERR, 1'b0);
      end
      if (rvalid_i && rready_i) begin
        if (rresp_i != 2'b00) begin
          rd_failed[rid_i] = 1'b1;
        end
        if (rid_i == 4'd0) begin
          note_stim(ERR, 1'b0);
        end
        if (rlast_i && rd_failed.exists(rid_i)) begin
          rd_failed.delete(rid_i);
          note_stim(ERR, 1'b1);
        end
      end

      check_lines();
      lines_q <= lines;
    end
  end

  // cycles from the last clear to a completion, to show that clears met sets in every phase
  function automatic void phase_note(input int unsigned bit_index);
    if (clear_seen[bit_index] && tb_cycle - clear_at[bit_index] < PHASES) begin
      phase_seen[bit_index][int'(tb_cycle-clear_at[bit_index])]++;
    end
  endfunction

  function automatic void check_lines();
    string name[3] = '{"irq_hi_o", "irq_lo_o", "irq_err_o"};
    longint unsigned lag;
    bit found;
    for (int b = 0; b < 3; b++) begin
      lag = (b == ERR) ? ERR_LAG : SET_LAG;

      // a raise follows an event or a new enable, and each event accounts for one raise; an APB access
      // can raise the line in the cycle it completes
      if (lines[b] && !lines_q[b]) begin
        rises[b]++;
        found = 1'b0;
        foreach (stims[b][i]) begin
          if (tb_cycle >= stims[b][i].cycle && tb_cycle - stims[b][i].cycle <= lag) begin
            stims[b].delete(i);
            found = 1'b1;
            break;
          end
        end
        if (!found && !(enable_set[b] != 0 && tb_cycle - enable_set[b] <= REG_LAG)) begin
          tb_fail($sformatf("%s raised without an event or a new enable", name[b]));
        end
      end

      // held until its status bit is cleared or its enable goes
      if (!lines[b] && lines_q[b] && !(clear_seen[b] && tb_cycle - clear_at[b] <= REG_LAG)
          && !(enable_clear[b] != 0 && tb_cycle - enable_clear[b] <= REG_LAG)) begin
        tb_fail($sformatf("%s dropped without a clear", name[b]));
      end

      // every completion, and every error that is always logged, raises an enabled line
      foreach (stims[b][i]) begin
        if (lines[b] && tb_cycle >= stims[b][i].cycle) begin
          stims[b][i].must = 1'b0;
        end
      end
      while (stims[b].size() > 0 && tb_cycle - stims[b][0].cycle > lag) begin
        if (stims[b][0].must && enable[b] && enable_clear[b] < stims[b][0].cycle) begin
          tb_fail($sformatf("%s not raised within %0d cycles of the event at cycle %0d", name[b], lag,
                            stims[b][0].cycle));
        end
        void'(stims[b].pop_front());
      end
    end
  endfunction

  function automatic void report();
    string phases;
    for (int b = 0; b < 3; b++) begin
      phases = "";
      for (int p = 0; p < PHASES; p++) begin
        phases = {phases, $sformatf(" %0d", phase_seen[b][p])};
      end
      tb_info($sformatf("interrupt %0d: %0d raises, %0d events that must raise it, completions after a clear by phase:%s",
                        b, rises[b], events[b], phases));
    end
  endfunction

  // every phase between the clears and the completions of a ring was met
  function automatic bit phases_covered(input int unsigned bit_index, input int unsigned period);
    for (int p = 0; p < int'(period); p++) begin
      if (phase_seen[bit_index][p] == 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned clear_period();
    int unsigned    best;
    longint unsigned count;
    best  = 0;
    count = 0;
    foreach (clear_gap[gap]) begin
      if (clear_gap[gap] > count) begin
        best  = gap;
        count = clear_gap[gap];
      end
    end
    return best;
  endfunction

endmodule
