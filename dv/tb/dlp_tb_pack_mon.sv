module dlp_tb_pack_mon
  import dlp_pkg::*;
  import dlp_tb_pkg::*;
();

  logic                                  clk;
  logic                                  rst_n;
  logic            [1:0]                 start;
  logic            [1:0]                 done;
  logic            [1:0][SEGMENTS_W-1:0] segments;
  dlp_cb_task_t    [1:0]                 start_task;

  bit                                    logging;
  bit              [1:0]                 active;
  longint unsigned                       busy;
  longint unsigned                       decodes    [2];
  longint unsigned                       members    [2];

  assign clk = tb_top.clk_i;
  assign rst_n = tb_top.rst_ni;
  assign start = tb_top.u_dut.u_core.sched_llrmem_start;
  assign done = tb_top.u_dut.u_core.sched_llrmem_done;
  assign start_task = tb_top.u_dut.u_core.llrmem_sched_task;

  assign segments = tb_top.u_dut.u_core.llrmem_sched_segments;

  initial begin
    logging = $test$plusargs("PACK_LOG=1");
    active = '0;
    busy = 0;
    decodes = '{0, 0};
    members = '{0, 0};
  end

  // busy while a decode of either ring has started and not finished, preempted included
  always @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
    end else begin
      if (active != '0) begin
        busy <= busy + 1;
      end
      for (int prio = 0; prio < 2; prio++) begin
        if (start[prio]) begin
          decodes[prio] <= decodes[prio] + 1;
          members[prio] <= members[prio] + 64'(segments[prio]);
          if (logging) begin
            tb_info($sformatf(
                    "pack: start prio %0d segments %0d bg %0d z %0d cap %0d",
                    prio,
                    segments[prio],
                    start_task[prio].bg ? 2 : 1,
                    start_task[prio].z,
                    start_task[prio].cap
                    ));
          end
        end
        if (done[prio] && logging) begin
          tb_info($sformatf("pack: done prio %0d", prio));
        end
      end
      active <= (active | start) & ~done;
    end
  end

  final begin
    if (logging) begin
      tb_info($sformatf(
              "pack: %0d normal decodes of %0d members, %0d high, %0d busy cycles",
              decodes[PRIO_LO],
              members[PRIO_LO],
              decodes[PRIO_HI],
              busy
              ));
    end
  end

endmodule

bind tb_top dlp_tb_pack_mon u_pack_mon ();
