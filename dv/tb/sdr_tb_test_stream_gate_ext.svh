// =============================================================================
// sdr_tb_test_stream_gate_ext.svh : stream gate config change under extension
// =============================================================================

class sdr_tb_test_stream_gate_ext extends sdr_tb_stream_test;

  localparam int CUT_GATE = 20;
  localparam int STRETCH_GATE = 21;
  localparam int CUT = 120;
  localparam int STRETCH = 121;
  localparam longint CYCLE_NS = 40_000;
  localparam longint OPEN_NS = 10_000;
  localparam longint TAIL_NS = 20_000;

  int src;
  int sink;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function int fast_port(int except = -1);
    for (int p = 0; p < TB_NMAC; p++) if (TB_CFG.port_10g[p] && p != except) return p;
    return -1;
  endfunction

  virtual task body();
    bit     [47:0] da       [2];
    int            gate     [2] = '{CUT_GATE, STRETCH_GATE};
    bit     [31:0] lead;
    longint        base;
    longint        change;
    longint        boundary;
    longint        offsets  [$];
    env.watchdog = 2_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = fast_port();
    sink = fast_port(src);
    if (sink < 0) sink = TB_CPU;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // Both old lists open for 10 us of 40 us. The change time falls 20 us
    // after an old boundary, which equals the extension of the first gate,
    // so its old cycle is cut, and is 1 ns below that of the second, whose
    // closed entry before the boundary is stretched to the change time.
    for (int k = 0; k < 2; k++) begin
      bit [47:0] mac;
      static_da(SDR_MAX_PORTS'(1) << sink, mac);
      da[k] = mac;
      null_stream(mac, CUT + k);
      filter(CUT + k, 0, 1'b0, gate[k]);
    end
    base = sched_ns() + 2 * longint'(lead) + 40_000;
    base = base - base % CYCLE_NS + CYCLE_NS;
    gate_bank(CUT_GATE, base, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{OPEN_NS, CYCLE_NS - OPEN_NS},
              TAIL_NS);
    gate_bank(STRETCH_GATE, base, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1},
              '{OPEN_NS, CYCLE_NS - OPEN_NS}, TAIL_NS + 1);
    env.commit();
    env.model.stream.gate_change_at(CUT_GATE, base);
    env.model.stream.gate_change_at(STRETCH_GATE, base);
    while (sched_ns() < base + 2_000) env.wait_cycles(64);
    env.wait_cycles(1_100);
    env.model.stream.gate_retire(CUT_GATE);
    env.model.stream.gate_retire(STRETCH_GATE);

    // new lists, closed then open, taking over mid-cycle of the old ones
    change   = sched_ns() + 2 * longint'(lead) + 40_000;
    change   = change - (change - base) % CYCLE_NS + CYCLE_NS + TAIL_NS;
    boundary = change - TAIL_NS;
    for (int k = 0; k < 2; k++) begin
      gate_bank(gate[k], change, CYCLE_NS, '{1'b0, 1'b1}, '{-1, -1}, '{10_000, 30_000});
    end
    env.commit();
    env.model.stream.gate_change_at(CUT_GATE, change);
    env.model.stream.gate_change_at(STRETCH_GATE, change);
    env.model.stream.gate_oper[STRETCH_GATE].hold_from = boundary;
    env.model.stream.gate_oper[STRETCH_GATE].hold_to = change;

    // frames around the last old boundary and the change time
    offsets = '{-5_000, 2_000, 6_000, 14_000, TAIL_NS + 2_000, TAIL_NS + 12_000};
    foreach (offsets[i]) begin
      for (int k = 0; k < 2; k++) void'(frame_at(src, da[k], boundary + offsets[i] + 300 * k));
    end
    while (sched_ns() < change + 14_000) env.wait_cycles(64);
    env.wait_cycles(1_100);
    env.wait_drain();
    env.model.stream.gate_retire(CUT_GATE);
    env.model.stream.gate_retire(STRETCH_GATE);
    check_filter("cut", CUT, env.model.stream.ambiguous);
    check_filter("stretch", STRETCH, env.model.stream.ambiguous);
    if (env.model.stream.filter_cnt[CUT][1] == env.model.stream.filter_cnt[STRETCH][1]) begin
      env.report.error("the stimulus passes as many frames through the cut gate as the stretched");
    end
  endtask

endclass
