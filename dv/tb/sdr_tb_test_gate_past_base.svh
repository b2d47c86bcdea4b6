// =============================================================================
// sdr_tb_test_gate_past_base.svh : past base times, one on the commit itself
// =============================================================================

class sdr_tb_test_gate_past_base extends sdr_tb_test_sched;

  localparam int TRIALS = 5;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Early in the run the schedule time is below three cycles, so the base
  // then goes back less than one cycle to stay a valid PTP time.
  function longint past_base(longint request, longint cycle);
    return request >= 3 * cycle ? request - 3 * cycle : request % cycle;
  endfunction

  // The first commit measures how long the bank writes and the commit take.
  // Later ones place the base on the expected commit time, with a cycle of a
  // quarter of the lead, so a boundary falls on the reference time or within
  // a few ns of it. Each commit is made with the switch idle, which keeps its
  // duration the same from trial to trial, and traffic starts after it.
  virtual task body();
    longint latency = 0;
    longint lead = TB_CFG.config_change_lead_ns;
    int     exact = 0;

    env.watchdog = 3_000_000;
    env.learn_stations();
    start_gate_checks();
    for (int trial = 0; trial < TRIALS; trial++) begin
      longint request = now_sched();
      longint estimate = request + latency + longint'($urandom_range(8, 0)) - 4;
      for (int p = 0; p < TB_NMAC; p++) begin
        sdr_tb_gate_list list = new();
        longint          cycle = lead / 4;
        if (cycle < guard_ns(p) + 1_000) cycle = lead / 2;
        if (cycle < guard_ns(p) + 1_000) cycle = lead;
        list.enable = 1'b1;
        list.add(8'($urandom) | 8'h80, cycle - guard_ns(p));
        list.add(8'hFF, guard_ns(p));
        list.cycle_time = cycle;
        list.set_base(trial == 0 ? past_base(request, cycle) : estimate);
        write_bank(p, list);
      end
      commit_gates();
      latency = env.gm.spans[0][$].commit_sched - request;
      for (int p = 0; p < TB_NPORTS; p++) begin
        offer_classes(p, peer(p), TB_CFG.port_10g[p] ? 40 : 6, 50, 60, 1518, 8'hFF);
      end
      for (int p = 0; p < TB_NMAC; p++) begin
        longint reference = env.gm.spans[p][$].commit_sched + lead;
        longint change = env.gm.change_time(p);
        if (change - reference < 4) exact++;
        if (change < reference || change >= reference + env.gm.admin[p].cycle_time) begin
          env.report.error($sformatf("port %0d: change time %0d ns for reference %0d ns", p,
                                     change, reference));
        end
      end
      wait_takeover();
      env.wait_drain();
    end
    finish_gate_checks();
    env.report.figure("past_base_on_reference", real'(exact));
  endtask

endclass
