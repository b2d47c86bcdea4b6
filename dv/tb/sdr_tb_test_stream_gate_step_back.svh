// =============================================================================
// sdr_tb_test_stream_gate_step_back.svh : step back before a takeover
// =============================================================================

// A stream gate runs list A after a takeover from list P, while a third bank
// is latched and pending. The time then steps back to before the takeover
// of A. The gate realigns with A from its base, so frames follow A and never
// P, which shows the opposite state at every frame.
class sdr_tb_test_stream_gate_step_back extends sdr_tb_stream_test;

  localparam int GATE = 9;
  localparam int HANDLE = 77;
  localparam longint CYCLE_NS = 20_000;
  localparam longint HALF_NS = 10_000;
  localparam longint EDGE_NS = 2_000;
  localparam longint STEP_NS = 250_000;
  localparam longint PENDING_NS = 1_000_000_000;
  localparam int REALIGN_LIMIT = 32_768;

  sdr_tb_stream_servo        servo;
  int                        src;
  int                        sink;
  bit                 [47:0] da;
  sdr_tb_frame               sent  [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function int fast_port(int except = -1);
    for (int p = 0; p < TB_NMAC; p++) if (TB_CFG.port_10g[p] && p != except) return p;
    return -1;
  endfunction

  function bit open_at(longint t);
    bit       is_open;
    bit       has_ipv;
    bit [2:0] value;
    env.model.stream.gate_state(GATE, t, is_open, has_ipv, value);
    return is_open;
  endfunction

  // frames every 2.5 us over a span, none within 2 us of a gate edge
  task frames(longint from_ns, longint to_ns);
    for (longint at = from_ns; at < to_ns; at += 2_500) begin
      if (open_at(at - EDGE_NS) != open_at(at) || open_at(at + EDGE_NS) != open_at(at)) continue;
      sent.push_back(frame_at(src, da, at, 100, 0));
    end
  endtask

  task step_back();
    longint        step_cycle = env.cycle;
    longint        low_cycle = -1;
    bit            seen_high = 1'b0;
    bit     [31:0] status;
    env.model.stream.stale_from.push_back(step_cycle - 200);
    env.model.stream.stale_to.push_back(step_cycle + 64 + REALIGN_LIMIT);
    servo.step(-STEP_NS);
    for (int i = 0; i < REALIGN_LIMIT / 16 + 256; i++) begin
      env.read_reg(TB_REG_STATUS, status);
      seen_high |= status[3];
      if (!status[3] && seen_high) begin
        low_cycle = env.cycle;
        break;
      end
    end
    if (low_cycle < 0) begin
      env.report.error("STATUS.STREAM_REALIGN did not rise and fall after the step");
      return;
    end
    env.model.stream.stale_to[$] = low_cycle + 64;
  endtask

  virtual task body();
    bit     [31:0] lead;
    longint        base;
    longint        takeover;
    longint        pending;
    int            passed;
    int            dropped;
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.learn_stations();
    src  = fast_port();
    sink = fast_port(src);
    if (sink < 0) sink = TB_CPU;

    servo.step(64'd20_000_000_000);
    env.wait_cycles(200);
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    static_da(SDR_MAX_PORTS'(1) << sink, da, 8'h5B);
    null_stream(da, HANDLE);
    filter(HANDLE, 0, 1'b0, GATE);

    // list P, closed then open, in force well before the step target
    base = sched_ns() + 2 * longint'(lead);
    base -= base % CYCLE_NS;
    gate_bank(GATE, base, CYCLE_NS, '{1'b0, 1'b1}, '{-1, -1}, '{HALF_NS, HALF_NS});
    gate_commit(GATE, base);

    // list A, open then closed, takes over from P at its base
    takeover = sched_ns() + 2 * longint'(lead);
    takeover -= takeover % CYCLE_NS;
    gate_bank(GATE, takeover, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{HALF_NS, HALF_NS});
    gate_commit(GATE, takeover);

    // a third bank stays latched and pending through the step
    pending = sched_ns() + PENDING_NS;
    pending -= pending % CYCLE_NS;
    gate_bank(GATE, pending, CYCLE_NS, '{1'b1}, '{-1}, '{CYCLE_NS});
    env.commit();
    env.model.stream.gate_change_at(GATE, pending);

    // back to before the takeover of A, which realigns from its base
    frames(sched_ns() + 5_000, sched_ns() + 40_000);
    while (sched_ns() < takeover + 50_000) env.wait_cycles(64);
    step_back();
    if (sched_ns() + 40_000 > takeover) begin
      env.report.error($sformatf(
                       "the realignment ended at %0d ns, too close to the takeover at %0d ns",
                       sched_ns(),
                       takeover
                       ));
    end
    frames(sched_ns() + 4_000, takeover - 4_000);
    env.wait_drain();

    passed  = 0;
    dropped = 0;
    foreach (sent[i]) begin
      if (sent[i].delivered != '0) passed++;
      else dropped++;
    end
    env.report.figure("stream_step_back_passed", real'(passed));
    env.report.figure("stream_step_back_dropped", real'(dropped));
    if (passed == 0 || dropped == 0) env.report.error("the frames did not meet both gate states");
    check_filter("step_back", HANDLE, env.model.stream.ambiguous);
    settle_gate_drops(src);
  endtask

endclass
