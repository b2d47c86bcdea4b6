// =============================================================================
// sdr_tb_test_gate_express_window.svh : express windows open on every port
// =============================================================================

class sdr_tb_test_gate_express_window extends sdr_tb_test_sched;

  localparam longint CYCLE_NS = 20_000;
  localparam longint EXPRESS_NS = 6_000;
  localparam int WINDOWS = 10;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Every MAC port runs the same list from the same base, so the express
  // windows open in the same cycle everywhere. Preemptable classes 0 to 3
  // stay open throughout, and class 7 frames wait for each opening.
  virtual task body();
    longint first_open;
    longint worst[TB_NMAC];
    int     measured;

    env.watchdog = 2_000_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      list.enable = 1'b1;
      list.add(8'h0F, CYCLE_NS - EXPRESS_NS);
      list.add(8'h8F, EXPRESS_NS);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      write_bank(p, list);
      env.set_preempt_map(p, 8'h0F);
      env.tx[p].pmac = 1'b1;
      env.tx[p].check_express_wait = 1'b1;
    end
    commit_gates();
    wait_takeover();

    // Preemptable frames are at least 120 bytes, so the MAC merge can cut
    // every one of them within a minimum fragment. They enter through the
    // preemptable receive contexts of the MAC ports, so a class 7 frame
    // waits at its source for one of them at most, which at 1 GbE is kept
    // short enough to land before the window opens.
    first_open = (now_sched() / CYCLE_NS + 2) * CYCLE_NS - EXPRESS_NS;
    for (int p = 0; p < TB_NMAC; p++) begin
      int high = TB_CFG.port_10g[p] ? 1518 : 500;
      offer_classes(p, peer(p, 1), frames_for(p, CYCLE_NS * WINDOWS, 45, 700), 45, 120, high,
                    8'h0F, -1, 1'b1);
    end

    // two express frames per window and port, received before it opens
    for (int w = 0; w < WINDOWS; w++) begin
      longint open_at = first_open + w * CYCLE_NS;
      while (now_sched() < open_at - EXPRESS_NS - 4_000) env.wait_cycles(16);
      for (int p = 0; p < TB_NPORTS; p++) begin
        for (int i = 0; i < 2; i++) env.send(env.make(peer(p, 2), env.station[p], 64 + 64 * i, 7,
                                                       1'b1));
      end
    end
    env.wait_drain();

    // wait from each opening to the first express beat taken by the MAC
    measured = 0;
    for (int p = 0; p < TB_NMAC; p++) begin
      worst[p] = 0;
      foreach (env.tx[p].express_starts[i]) begin
        longint start = env.tx[p].express_starts[i];
        longint opened = env.gm.cycle_of_sched(
            ((env.gm.sched_of_cycle(start) + EXPRESS_NS) / CYCLE_NS) * CYCLE_NS - EXPRESS_NS,
            start);
        longint wait_cycles = start - opened;
        if (wait_cycles < 0 || wait_cycles > EXPRESS_NS * 1000 / TB_PERIOD_PS) continue;
        if (i > 0 && env.tx[p].express_starts[i-1] >= opened) continue;
        measured++;
        if (wait_cycles > worst[p]) worst[p] = wait_cycles;
        if (wait_cycles > env.tx[p].min_fragment_cycles() + 16) begin
          env.report.error($sformatf(
                           "port %0d: first express beat %0d cycles after its window opened (bound %0d)",
                           p,
                           wait_cycles,
                           env.tx[p].min_fragment_cycles() + 16
                           ));
        end
      end
    end
    if (measured < WINDOWS) env.report.error($sformatf("only %0d express openings measured", measured));
    finish_gate_checks();
    report_express_wait();
    for (int p = 0; p < TB_NMAC; p++) begin
      if (TB_CFG.port_10g[p]) env.report.figure($sformatf("express_window_wait_cycles_port%0d", p),
                                                real'(worst[p]));
    end
  endtask

endclass
