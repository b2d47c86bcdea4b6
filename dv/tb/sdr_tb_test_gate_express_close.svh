// =============================================================================
// sdr_tb_test_gate_express_close.svh : express opening near a preemptable close
// =============================================================================

class sdr_tb_test_gate_express_close extends sdr_tb_test_sched;

  localparam longint CYCLE_NS = 9_300;
  localparam longint EXPRESS_AT = 6_000;
  localparam longint PREEMPT_CLOSE = 7_300;
  localparam int PREEMPT_LEN = 1_500;
  localparam int EXPRESS_LEN = 1_000;
  localparam int SWEEP = 8;

  // last beat of the last class 0 frame of a loaded cycle, swept by window
  localparam longint ARRIVE_FIRST = 4_650;
  localparam longint ARRIVE_STEP = 168;
  localparam longint FRAME_SPACING = 1_240;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Class 7 opens 6,000 ns into the cycle and class 0 closes 1,300 ns later.
  // Every third cycle carries no class 0 frame and gives the wait on an
  // idle port. The other cycles carry a train of 1,500-byte class 0 frames
  // whose last frame is in flight at the opening at a phase that moves from
  // cycle to cycle, and the class 7 frame of such a cycle must reach the
  // wire within the minimum fragment plus 16 cycles of the idle wait. The
  // class 7 frames come from the CPU port, so they never share a receive
  // wire with the class 0 trains.
  virtual task body();
    longint first_cycle;
    int     loaded;

    env.watchdog = 1_500_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h01, EXPRESS_AT);
      list.add(8'h81, PREEMPT_CLOSE - EXPRESS_AT);
      list.add(8'h80, CYCLE_NS - PREEMPT_CLOSE);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      write_bank(p, list);
      env.set_preempt_map(p, 8'h01);
      env.tx[p].pmac = 1'b1;
    end
    commit_gates();
    wait_takeover();

    first_cycle = (now_sched() / CYCLE_NS + 2) * CYCLE_NS;
    loaded = 0;
    for (int w = 0; loaded < SWEEP; w++) begin
      longint start = first_cycle + w * CYCLE_NS;
      bit     idle = w % 3 == 0;
      while (now_sched() < start - 4_000) env.wait_cycles(16);
      for (int p = 0; p < TB_NMAC; p++) begin
        longint last = ARRIVE_FIRST + loaded * ARRIVE_STEP;
        if (!TB_CFG.port_10g[p]) continue;
        arrive(TB_CPU, p, EXPRESS_LEN, 7, 1'b0, start + 2_000);
        if (idle) continue;
        for (longint at = last - ((last - 300) / FRAME_SPACING) * FRAME_SPACING; at <= last;
             at += FRAME_SPACING) begin
          arrive(mac_peer(p), p, PREEMPT_LEN, 0, 1'b1, start + at);
        end
      end
      if (!idle) loaded++;
    end
    env.wait_drain(400_000);
    finish_gate_checks();
    report_express_wait();
    judge_waits();
  endtask

  // one frame whose last byte reaches its source port at a schedule time
  function void arrive(int src, int dst, int length, int cls, bit preemptable, longint at_ns);
    sdr_tb_frame frame = env.make(src, env.station[dst], length, cls, 1'b1, 12'd1, preemptable);
    frame.ready_ps = env.now_ps + (at_ns - now_sched()) * 1000 -
        longint'(length + 20) * byte_ps(src);
    env.send(frame);
  endfunction

  // Each class 7 frame is measured from its opening to its first byte on
  // the wire. A cycle counts as loaded when a class 0 frame was still on the
  // wire or in the MAC at the opening.
  function void judge_waits();
    longint idle_worst = -1;
    longint loaded_worst = -1;
    longint excess_worst = 0;
    int     idle_count = 0;
    int     loaded_count = 0;
    for (int p = 0; p < TB_NMAC; p++) begin
      longint idle_max = -1;
      longint waits[$];
      bit     busy [$];
      if (!TB_CFG.port_10g[p]) continue;
      foreach (env.gm.sent_class[p][k]) begin
        longint present = env.gm.sent_present[p][k];
        longint opening;
        longint open_cycle;
        bit     in_flight = 1'b0;
        if (env.gm.sent_class[p][k] != 7 || env.gm.sent_pre[p][k]) continue;
        opening    = (env.gm.sched_of_cycle(present) / CYCLE_NS) * CYCLE_NS + EXPRESS_AT;
        open_cycle = env.gm.cycle_of_sched(opening, present);
        foreach (env.gm.sent_class[p][j]) begin
          if (env.gm.sent_pre[p][j] && env.gm.sent_cycle[p][j] < open_cycle &&
              env.gm.sent_end[p][j] >= open_cycle)
            in_flight = 1'b1;
        end
        waits.push_back(env.gm.sent_wire_start[p][k] - open_cycle);
        busy.push_back(in_flight);
        if (!in_flight && waits[$] > idle_max) idle_max = waits[$];
      end
      if (idle_max < 0) begin
        env.report.error($sformatf("port %0d: no class 7 frame met an idle port at its opening",
                                   p));
        continue;
      end
      if (idle_max > idle_worst) idle_worst = idle_max;
      foreach (waits[i]) begin
        if (!busy[i]) begin
          idle_count++;
          continue;
        end
        loaded_count++;
        if (waits[i] > loaded_worst) loaded_worst = waits[i];
        if (waits[i] - idle_max > excess_worst) excess_worst = waits[i] - idle_max;
        if (waits[i] - idle_max > env.tx[p].min_fragment_cycles() + 16) begin
          env.report.error($sformatf(
                           "port %0d: class 7 frame on the wire %0d cycles after its opening behind a class 0 frame, %0d more than on an idle port (bound %0d)",
                           p,
                           waits[i],
                           waits[i] - idle_max,
                           env.tx[p].min_fragment_cycles() + 16
                           ));
        end
      end
    end
    if (loaded_count == 0) env.report.error("no class 7 frame met a class 0 frame in flight");
    env.report.figure("express_close_idle_cycles", real'(idle_worst));
    env.report.figure("express_close_loaded_cycles", real'(loaded_worst));
    env.report.figure("express_close_excess_cycles", real'(excess_worst));
    env.report.figure("express_close_loaded_openings", real'(loaded_count));
    env.report.figure("express_close_idle_openings", real'(idle_count));
  endfunction

endclass
