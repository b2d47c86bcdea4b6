// =============================================================================
// sdr_tb_test_gate_cycle_ext.svh : old cycles stretched and cut at a change
// =============================================================================

class sdr_tb_test_gate_cycle_ext extends sdr_tb_test_sched;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // The new list keeps the cycle of the old one and its base lies a chosen
  // offset after an old boundary, so the change time is that offset after
  // the last old boundary. Offsets below the extension stretch the last
  // entry; others cut the old cycle.
  task change(longint offset_percent);
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list old = env.gm.spans[p][$].list;
      sdr_tb_gate_list list = new();
      list.enable = 1'b1;
      list.add(8'h0F, old.cycle_time / 3);
      list.add(8'hF0, old.cycle_time / 3);
      list.add(8'hFF, old.cycle_time - 2 * (old.cycle_time / 3));
      list.cycle_time = old.cycle_time;
      list.cycle_ext  = old.cycle_time / 4;
      list.set_base(old.base() + old.cycle_time * offset_percent / 100);
      write_bank(p, list);
    end
    commit_gates();
    wait_takeover();
  endtask

  virtual task body();
    int stretched = 0;
    env.watchdog = 3_000_000;
    env.learn_stations();
    start_gate_checks();

    // the first list: the guard entry last, so a stretch holds it open
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      longint          part = guard_ns(p);
      list.enable = 1'b1;
      list.add(8'h3C, part);
      list.add(8'hC3, part);
      list.add(8'hFF, part);
      list.cycle_time = 3 * part;
      list.cycle_ext  = part;
      list.set_base(0);
      write_bank(p, list);
    end
    commit_gates();
    wait_takeover();

    for (int p = 0; p < TB_NPORTS; p++) begin
      offer_classes(p, peer(p), TB_CFG.port_10g[p] ? 200 : 25, 25, 60, 1000, 8'hFF);
    end
    change(10);
    for (int p = 0; p < TB_NMAC; p++) stretched += env.gm.spans[p][$-1].stretch_from >= 0;
    change(60);
    change(20);
    for (int p = 0; p < TB_NMAC; p++) stretched += env.gm.spans[p][$-1].stretch_from >= 0;
    env.wait_drain();
    finish_gate_checks();
    env.report.figure("cycle_ext_stretched", real'(stretched));
    if (stretched == 0) env.report.error("no change stretched the old cycle");
  endtask

endclass
