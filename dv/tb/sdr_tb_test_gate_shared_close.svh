// =============================================================================
// sdr_tb_test_gate_shared_close.svh : both sides loaded against one close
// =============================================================================

class sdr_tb_test_gate_shared_close extends sdr_tb_test_sched;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Express class 6 and preemptable class 1 share a window that closes on
  // both at once. Preemption is active on even ports and not on odd ones,
  // and the two swap halfway.
  task lists();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      longint          scale = byte_ps(p) / 800;
      list.enable = 1'b1;
      list.add(8'h42, 2_600 * scale);
      list.add(8'h00, 300 * scale);
      list.add(8'hFF, guard_ns(p));
      list.add(8'h40, 900 * scale);
      list.add(8'h02, 700 * scale);
      list.cycle_time = 0;
      foreach (list.interval[i]) list.cycle_time += list.interval[i];
      list.set_base(0);
      write_bank(p, list);
      env.set_preempt_map(p, 8'h02);
    end
    commit_gates();
    wait_takeover();
  endtask

  task load(longint span_ns);
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer_classes(p, peer(p, 1), frames_for(p, span_ns, 30, 700), 30, 60, 1518, 8'h02);
      offer_classes(p, peer(p, 2), frames_for(p, span_ns, 30, 700), 30, 60, 1518, 8'h40);
    end
  endtask

  virtual task body();
    longint span = TB_NMAC > 4 ? 300_000 : 120_000;
    env.watchdog = 3_000_000;
    env.learn_stations();
    for (int p = 0; p < TB_NMAC; p++) env.tx[p].pmac = p % 2 == 0;
    start_gate_checks();
    lists();
    load(span);
    env.wait_drain();
    for (int p = 0; p < TB_NMAC; p++) env.tx[p].pmac = p % 2 == 1;
    load(span);
    env.wait_drain();
    finish_gate_checks();
    report_express_wait();
  endtask

endclass
