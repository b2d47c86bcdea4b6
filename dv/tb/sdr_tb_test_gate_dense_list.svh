// =============================================================================
// sdr_tb_test_gate_dense_list.svh : long frames across many short slots
// =============================================================================

class sdr_tb_test_gate_dense_list extends sdr_tb_test_sched;

  localparam int SLOTS = 64;
  localparam int OPEN_SLOTS = 56;
  localparam longint SLOT_NS_1G = 488;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Class 0 stays open across 56 slots of 488 ns (49 ns at 10 GbE), while the
  // other classes flip from slot to slot.
  virtual task body();
    longint cycle_ns[TB_NPORTS];
    int     count;
    longint delivered;

    env.watchdog = 2_000_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      longint          slot = TB_CFG.port_10g[p] ? 49 : SLOT_NS_1G;
      list.enable = 1'b1;
      for (int i = 0; i < SLOTS; i++) begin
        bit [7:0] gates = 8'($urandom) & 8'hFE;
        if (i < OPEN_SLOTS) gates[0] = 1'b1;
        list.add(gates, slot);
      end
      list.cycle_time = slot * SLOTS;
      list.set_base(0);
      cycle_ns[p] = list.cycle_time;
      write_bank(p, list);
    end
    commit_gates();
    wait_takeover();

    // two maximum-length frames fit each window, so 70 percent of the line
    // keeps every class 0 queue bounded
    for (int p = 0; p < TB_NPORTS; p++) begin
      count = TB_CFG.port_10g[p] ? 120 : 16;
      offer_classes(p, peer(p), count, 70, 1518, 1518, 8'h01);
    end
    delivered = env.sb.tx_copies;
    env.wait_drain();
    finish_gate_checks();
    report_opening_wait();
    env.report.figure("dense_list_frames", real'(env.sb.tx_copies - delivered));
  endtask

endclass
