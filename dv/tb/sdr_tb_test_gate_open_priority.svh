// =============================================================================
// sdr_tb_test_gate_open_priority.svh : strict priority at a common opening
// =============================================================================

class sdr_tb_test_gate_open_priority extends sdr_tb_test_gate_rest;

  localparam longint CYCLE_NS = 20_000;
  localparam longint OPEN_AT = 3_000;
  localparam int FRAME_LEN = 1_500;
  localparam int ROUNDS = 8;
  localparam int VARIANTS = 3;

  // last bytes at the source port, from the start of the loaded cycle
  localparam longint FIRST_AT = 500;
  localparam longint SECOND_AT = 2_000;

  sdr_tb_frame higher      [$];
  sdr_tb_frame lower       [$];
  bit          lower_first [$];
  int          port_of     [$];
  int          variant     [$];
  longint      opening     [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function string variant_name(int v);
    case (v)
      0:       return "preemptable";
      1:       return "pmac_low";
      default: return "express";
    endcase
  endfunction

  // Classes 1 and 2 open together from 3,000 to 9,000 ns into a 20,000-ns
  // cycle, and a 1,500-byte frame of each waits in the closed entry. The
  // queue order changes every two cycles, so each order falls on odd and
  // on even cycles of the run. The classes are preemptable with
  // pmac_active_i high, then with it low, and then express.
  virtual task body();
    longint start;

    env.watchdog = 1_200_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h00, OPEN_AT);
      list.add(8'h06, 6_000);
      list.add(8'h00, 11_000);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      setup_port(p, list, 8'h06);
    end
    commit_gates();
    wait_takeover();

    start = (now_sched() / CYCLE_NS + 2) * CYCLE_NS;
    for (int v = 0; v < VARIANTS; v++) begin
      set_variant(v);
      for (int k = 0; k < ROUNDS; k++) begin
        wait_sched(start - 2_000);
        for (int p = 0; p < TB_NMAC; p++) begin
          bit     swap = (k / 2) % 2 == 1;
          longint class2_at = swap ? SECOND_AT : FIRST_AT;
          longint class1_at = swap ? FIRST_AT : SECOND_AT;
          if (!TB_CFG.port_10g[p]) continue;
          higher.push_back(arrive(mac_peer(p), p, FRAME_LEN, 2, v < 2, start + class2_at));
          lower.push_back(arrive(mac_peer(p), p, FRAME_LEN, 1, v < 2, start + class1_at));
          lower_first.push_back(swap);
          port_of.push_back(p);
          variant.push_back(v);
          opening.push_back(start + OPEN_AT);
        end
        start += CYCLE_NS;
      end
      wait_sched(start - CYCLE_NS + 7_000);
    end
    env.wait_drain(100_000);

    check_order();
    report_opening_wait();
    finish_gate_checks();
  endtask

  // Both frames of a cycle have left by 7,000 ns into it, so the side and
  // pmac_active_i change only between frames.
  task set_variant(int v);
    for (int p = 0; p < TB_NMAC; p++) begin
      if (!TB_CFG.port_10g[p]) continue;
      env.tx[p].pmac = v != 1;
      if (v == 2) env.set_preempt_map(p, 8'h00);
    end
    if (v == 2) env.commit();
  endtask

  // index into the wire records of a port for a frame, or -1
  function int sent_index(int port, sdr_tb_frame frame);
    foreach (env.gm.sent_class[port][k]) begin
      if (env.gm.sent_arrival[port][k] == frame.last_cycle && env.gm.sent_class[port][k] == frame.cls)
        return k;
    end
    return -1;
  endfunction

  // At every opening the class 2 frame is presented ahead of the class 1 frame.
  function void check_order();
    int     checked  [VARIANTS] = '{default: 0};
    int     inverted [VARIANTS] = '{default: 0};
    longint worst    [VARIANTS] = '{default: 0};
    foreach (higher[i]) begin
      int     p = port_of[i];
      int     v = variant[i];
      int     high_index = sent_index(p, higher[i]);
      int     low_index = sent_index(p, lower[i]);
      longint open_cycle = env.gm.cycle_of_sched(opening[i], higher[i].last_cycle);
      longint high_delay;
      longint low_delay;
      if (high_index < 0 || low_index < 0) begin
        env.report.error($sformatf("port %0d: a frame of the %s opening at %0d ns never left", p,
                                   variant_name(v), opening[i]));
        continue;
      end
      high_delay = env.gm.sent_present[p][high_index] - open_cycle;
      low_delay  = env.gm.sent_present[p][low_index] - open_cycle;
      checked[v]++;
      if (high_delay > worst[v]) worst[v] = high_delay;
      if (low_delay < high_delay) begin
        inverted[v]++;
        env.report.error($sformatf(
                         "port %0d: %s opening at %0d ns, class %0d queued first, class 1 frame presented %0d cycles after it and class 2 frame %0d cycles after it",
                         p, variant_name(v), opening[i], lower_first[i] ? 1 : 2, low_delay, high_delay));
      end
    end
    for (int v = 0; v < VARIANTS; v++) begin
      env.report.figure($sformatf("openings_%s", variant_name(v)), real'(checked[v]));
      env.report.figure($sformatf("class1_first_%s", variant_name(v)), real'(inverted[v]));
      env.report.figure($sformatf("class2_first_beat_cycles_%s", variant_name(v)), real'(worst[v]));
      if (checked[v] == 0) env.report.error($sformatf("no %s opening was checked", variant_name(v)));
    end
  endfunction

endclass
