// =============================================================================
// sdr_tb_test_gate_step.svh : time steps while gate lists run
// =============================================================================

class sdr_tb_test_gate_step extends sdr_tb_test_sched;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  task lists(longint base);
    for (int p = 0; p < TB_NMAC; p++) begin
      longint scale = byte_ps(p) / 800;
      write_bank(p, random_list(p, $urandom_range(5, 2), guard_ns(p), 200 * scale, 1_200 * scale,
                                base));
    end
  endtask

  task traffic(longint span_ns);
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer_classes(p, peer(p), frames_for(p, span_ns, 30, 600), 30, 60, 1200, 8'hFF);
    end
  endtask

  // Steps forward and backward under traffic, a step while a change is
  // pending, which moves the change time, and a step back to before the base
  // of the lists. The first step goes 2 s ahead so that no later step takes
  // the schedule time below zero.
  virtual task body();
    longint steps[4] = '{2_000_000_000, -300_000, 250_000, -1_000_000_000};
    env.watchdog = 3_000_000;
    env.learn_stations();
    start_gate_checks();
    lists(0);
    commit_gates();
    wait_takeover();

    foreach (steps[i]) begin
      traffic(60_000);
      env.wait_cycles(10_000);
      time_step(steps[i] + longint'($urandom_range(999, 0)));
      env.wait_drain();
    end

    // a pending change computes its change time again after a step
    lists(0);
    commit_gates();
    env.wait_cycles(200);
    time_step(-5_000_000);
    env.wait_cycles(CHANGE_TIME_CYCLES);
    for (int p = 0; p < TB_NMAC; p++) begin
      longint seen;
      read_change_time(p, seen);
      if (seen != env.gm.change_time(p) && !env.gm.adopt_change(p, seen)) begin
        env.report.error($sformatf("port %0d: CHANGE_TIME reads %0d ns after a step, expected %0d ns",
                                   p, seen, env.gm.change_time(p)));
      end
    end
    traffic(40_000);
    wait_takeover();
    env.wait_drain();

    // lists that took over at their base, then a step back to more than a
    // cycle before it, where the gates stay closed until one cycle before it
    begin
      longint base = now_sched() + 2 * TB_CFG.config_change_lead_ns;
      longint longest = 0;
      lists(base);
      commit_gates();
      wait_takeover();
      for (int p = 0; p < TB_NMAC; p++) begin
        longint cycle = env.gm.spans[p][$].list.cycle_time;
        if (cycle > longest) longest = cycle;
      end
      traffic(40_000);
      env.wait_cycles(5_000);
      time_step(base - now_sched() - 2 * longest - 20_000);
      traffic(40_000);
      env.wait_drain();
    end
    finish_gate_checks();
  endtask

endclass
