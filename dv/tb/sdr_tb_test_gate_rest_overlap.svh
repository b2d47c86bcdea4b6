// =============================================================================
// sdr_tb_test_gate_rest_overlap.svh : parked rest across overlapping class windows
// =============================================================================

class sdr_tb_test_gate_rest_overlap extends sdr_tb_test_gate_rest;

  localparam longint CYCLE_NS = 20_000;
  localparam int CLASS2_LEN = 1_500;
  localparam int CLASS1_LEN = 1_200;
  localparam int EXPRESS_LEN = 300;
  localparam int ROUNDS = 8;
  localparam int GAP_CYCLES = 1;
  localparam int DRAIN_CYCLES = 6;

  // last byte at the source port, from the start of the loaded cycle
  localparam longint CLASS2_AT = -3_000;
  localparam longint CLASS1_AT = -1_500;
  localparam longint EXPRESS_AT = 1_505;

  // The express frame of the first cycle comes just after class 1 opens, so
  // a port that starts the class 1 frame behind the class 2 frame parks a
  // rest of both classes. In the second part it is swept from about the
  // class 1 dispatch to late in the class 2 frame.
  localparam longint SWEEP_FROM = 1_460;
  localparam longint SWEEP_STEP = 25;

  // A frame queued behind nothing leaves within two cycles of the list. With
  // an express frame in every cycle each class may lose every other window,
  // so a frame then gets two cycles for itself and for each frame of its
  // class still queued ahead of it.
  localparam longint FRAME_LIMIT_NS = 2 * CYCLE_NS;
  localparam longint HOLD_LIMIT_NS = 2 * CYCLE_NS;

  sdr_tb_frame tracked       [$];
  int          tracked_port  [$];
  int          tracked_phase [$];
  longint      sent_at       [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Classes 1 and 2 are preemptable and class 6 is express and always open.
  // Class 2 is open from 520 to 2,000 ns into the cycle and class 1 from
  // 1,500 to 3,000, so both are open from 1,500 to 2,000. A 1,500-byte class
  // 2 frame and a 1,200-byte class 1 frame are queued in every cycle while
  // only class 6 is open. A 300-byte class 6 frame preempts the class 2
  // frame late in its window, in the first cycle only and then, after an
  // empty cycle, in every cycle.
  virtual task body();
    longint first_cycle;
    longint last_start;
    int     left;

    env.watchdog = 1_200_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h40, 520);
      list.add(8'h44, 980);
      list.add(8'h46, 500);
      list.add(8'h42, 1_000);
      list.add(8'h40, 17_000);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      setup_port(p, list, 8'h06);
    end
    commit_gates();
    wait_takeover();

    first_cycle = (now_sched() / CYCLE_NS + 2) * CYCLE_NS;
    for (int phase = 0; phase < 2; phase++) begin
      for (int k = 0; k < ROUNDS; k++) begin
        longint start = first_cycle + longint'(phase * (ROUNDS + GAP_CYCLES) + k) * CYCLE_NS;
        wait_sched(start - 5_000);
        for (int p = 0; p < TB_NMAC; p++) begin
          if (!TB_CFG.port_10g[p]) continue;
          track(p, phase, arrive(mac_peer(p), p, CLASS2_LEN, 2, 1'b1, start + CLASS2_AT));
          track(p, phase, arrive(mac_peer(p), p, CLASS1_LEN, 1, 1'b1, start + CLASS1_AT));
          if (phase == 0 && k == 0) begin
            void'(arrive(mac_peer(p), p, EXPRESS_LEN, 6, 1'b0, start + EXPRESS_AT));
          end else if (phase == 1) begin
            longint sweep_at = SWEEP_FROM + k * SWEEP_STEP + $urandom_range(SWEEP_STEP - 1, 0);
            void'(arrive(mac_peer(p), p, EXPRESS_LEN, 6, 1'b0, start + sweep_at));
          end
        end
        last_start = start;
      end
    end
    wait_tracked(last_start + DRAIN_CYCLES * CYCLE_NS);

    show_frames(8'h46, CYCLE_NS);
    left = check_tracked();
    check_hold_spans();
    finish_rest_checks(2);
    if (left > 0) env.report.fail($sformatf("%0d preemptable frames never left their port", left));
  endtask

  function void track(int port, int phase, sdr_tb_frame frame);
    tracked.push_back(frame);
    tracked_port.push_back(port);
    tracked_phase.push_back(phase);
  endfunction

  task wait_tracked(longint limit_ns);
    while (now_sched() < limit_ns) begin
      bit done = 1'b1;
      foreach (tracked[i]) done &= tracked[i].delivered[tracked_port[i]];
      if (done) return;
      env.wait_cycles(256);
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // wire end of a tracked frame in schedule time, or -1 while it has not left
  function longint wire_end(int i);
    int p = tracked_port[i];
    foreach (env.gm.sent_class[p][k]) begin
      if (env.gm.sent_arrival[p][k] == tracked[i].last_cycle &&
          env.gm.sent_class[p][k] == tracked[i].cls && env.gm.sent_pre[p][k])
        return env.gm.sched_of_cycle(env.gm.sent_end[p][k]);
    end
    return -1;
  endfunction

  // Every frame must leave within its limit, counted from the cycle its last
  // byte was received. Returns the number of frames that never left.
  function int check_tracked();
    int     left = 0;
    int     late = 0;
    longint worst = 0;
    int     left_port[TB_NMAC] = '{default: 0};
    foreach (tracked[i]) sent_at.push_back(wire_end(i));
    foreach (tracked[i]) begin
      int     p = tracked_port[i];
      longint queued = env.gm.sched_of_cycle(tracked[i].last_cycle);
      longint limit = FRAME_LIMIT_NS;
      if (tracked_phase[i] == 1) begin
        for (int j = 0; j < i; j++) begin
          if (tracked_port[j] != p || tracked[j].cls != tracked[i].cls) continue;
          if (sent_at[j] < 0 || sent_at[j] > queued) limit += FRAME_LIMIT_NS;
        end
      end
      if (sent_at[i] < 0) begin
        left++;
        left_port[p]++;
        if (left_port[p] == 1) begin
          env.report.error($sformatf(
                           "port %0d: class %0d frame of %0d bytes queued %0d ns into a cycle never left",
                           p, tracked[i].cls, tracked[i].len(), queued % CYCLE_NS));
        end
        continue;
      end
      if (sent_at[i] - queued > worst) worst = sent_at[i] - queued;
      if (sent_at[i] - queued > limit) begin
        late++;
        env.report.error($sformatf(
                         "port %0d: class %0d frame of %0d bytes left the wire %0d ns after it was queued (limit %0d ns)",
                         p, tracked[i].cls, tracked[i].len(), sent_at[i] - queued, limit));
      end
    end
    for (int p = 0; p < TB_NMAC; p++) begin
      if (!TB_CFG.port_10g[p]) continue;
      env.report.figure($sformatf("frames_left_port%0d", p), real'(left_port[p]));
    end
    env.report.figure("preemptable_frames_queued", real'(tracked.size()));
    env.report.figure("preemptable_frames_left", real'(left));
    env.report.figure("preemptable_frames_late", real'(late));
    env.report.figure("preemptable_frame_wait_ns", real'(worst));
    return left;
  endfunction

  // hold_req_o has no list hold here, so every high span is an overrun hold
  function void check_hold_spans();
    for (int p = 0; p < TB_NMAC; p++) begin
      longint rise = -1;
      longint longest = 0;
      bit     high_at_end = 1'b0;
      if (!TB_CFG.port_10g[p]) continue;
      foreach (env.gm.pin_cycle[p][i]) begin
        longint c = env.gm.pin_cycle[p][i];
        if (c < env.gm.check_from) continue;
        if (env.gm.pin_value[p][i]) rise = c;
        else if (rise >= 0) begin
          longint span = env.gm.sched_of_cycle(c) - env.gm.sched_of_cycle(rise);
          if (span > longest) longest = span;
          rise = -1;
        end
      end
      if (rise >= 0) begin
        longint span = now_sched() - env.gm.sched_of_cycle(rise);
        if (span > longest) longest = span;
        high_at_end = 1'b1;
      end
      env.report.figure($sformatf("hold_high_ns_port%0d", p), real'(longest));
      env.report.figure($sformatf("hold_high_at_end_port%0d", p), real'(high_at_end));
      if (longest > HOLD_LIMIT_NS) begin
        env.report.error($sformatf("port %0d: hold_req_o stayed high for %0d ns%s (limit %0d ns)", p,
                                   longest, high_at_end ? " up to the end of the run" : "",
                                   HOLD_LIMIT_NS));
      end
    end
  endfunction

endclass
