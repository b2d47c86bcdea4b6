// =============================================================================
// sdr_tb_test_gate_random.svh : random gate lists on every port under load
// =============================================================================

class sdr_tb_test_gate_random extends sdr_tb_test_sched;

  localparam longint SPAN_NS = 400_000;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  task new_lists();
    for (int p = 0; p < TB_NMAC; p++) begin
      longint          scale = byte_ps(p) / 800;
      sdr_tb_gate_list list;
      list = random_list(p, $urandom_range(8, 2), guard_ns(p), 100 * scale, 1_500 * scale,
                         longint'($urandom_range(50_000, 0)));
      list.cycle_ext = longint'($urandom_range(3, 0)) * list.cycle_time / 4;
      write_bank(p, list);
    end
    commit_gates();
  endtask

  virtual task body();
    env.watchdog = 2_000_000;
    env.learn_stations();

    // preemption on every other port, with a random class map
    for (int p = 0; p < TB_NMAC; p++) begin
      env.tx[p].pmac = p % 2 == 0;
      env.set_preempt_map(p, 8'($urandom) & 8'h3F);
      if ($urandom_range(1, 0)) set_tx_latency(p, $urandom_range(200, 0));
    end
    start_gate_checks();
    new_lists();

    // full traffic through two list changes
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer_classes(p, peer(p), frames_for(p, SPAN_NS, 35, 700), 35, 60, 1518, 8'hFF);
    end
    env.wait_cycles(int'(SPAN_NS / 3 * 1000 / TB_PERIOD_PS));
    new_lists();
    wait_takeover();
    env.wait_cycles(int'(SPAN_NS / 4 * 1000 / TB_PERIOD_PS));
    new_lists();
    env.wait_drain();
    finish_gate_checks();
    report_express_wait();
    report_opening_wait();
  endtask

endclass
