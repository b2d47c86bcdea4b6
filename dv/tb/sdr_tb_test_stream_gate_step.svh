// =============================================================================
// sdr_tb_test_stream_gate_step.svh : time steps under stream gates and meters
// =============================================================================

class sdr_tb_test_stream_gate_step extends sdr_tb_stream_test;

  localparam int GATE = 7;
  localparam int GATED = 50;
  localparam int METERED = 51;
  localparam longint CYCLE_NS = 1_000_000;
  localparam longint OPEN_NS = 200_000;
  localparam int REALIGN_LIMIT = 32_768;
  localparam int FRAME_BYTES = 500;

  sdr_tb_stream_servo servo;
  int                 src;
  int                 sink;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function int fast_port(int except = -1);
    for (int p = 0; p < TB_NMAC; p++) if (TB_CFG.port_10g[p] && p != except) return p;
    return -1;
  endfunction

  // frames of a stream every spacing_ns over a span
  function void stream_frames(bit [47:0] da, longint span_ns, longint spacing_ns, int length = 100);
    for (longint t = 0; t < span_ns; t += spacing_ns) begin
      sdr_tb_frame frame = env.make(src, da, length, 0, 1'b1, 12'd1);
      frame.ready_ps = env.now_ps + t * 1000;
      env.send(frame);
    end
  endfunction

  // A step with the window in which gate records may be stale, and the
  // realignment time seen in STATUS.STREAM_REALIGN.
  task step(longint delta_ns, string part);
    longint        step_cycle = env.cycle;
    longint        low_cycle = -1;
    bit            seen_high = 1'b0;
    bit     [31:0] status;
    env.model.stream.stale_from.push_back(step_cycle - 200);
    env.model.stream.stale_to.push_back(step_cycle + 64 + REALIGN_LIMIT);
    servo.step(delta_ns);
    for (int i = 0; i < REALIGN_LIMIT / 16 + 256; i++) begin
      env.read_reg(TB_REG_STATUS, status);
      seen_high |= status[3];
      if (!status[3] && seen_high) begin
        low_cycle = env.cycle;
        break;
      end
    end
    if (low_cycle < 0) begin
      env.report.error($sformatf("%s: STATUS.STREAM_REALIGN did not rise and fall", part));
      return;
    end
    env.report.figure($sformatf("stream_realign_cycles_%s", part), real'(low_cycle - step_cycle));
    if (low_cycle - step_cycle > REALIGN_LIMIT + 200) begin
      env.report.error($sformatf(
                       "%s: stream gates realigned %0d cycles after the step, limit %0d",
                       part,
                       low_cycle - step_cycle,
                       REALIGN_LIMIT
                       ));
    end
    env.model.stream.stale_to[$] = low_cycle + 64;
  endtask

  virtual task body();
    bit     [47:0] gated_da;
    bit     [47:0] metered_da;
    bit     [31:0] lead;
    longint        base;
    int            passed;
    env.watchdog = 4_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.learn_stations();
    src  = fast_port();
    sink = fast_port(src);
    if (sink < 0) sink = TB_CPU;

    // times far from zero, so a step of -10 s keeps them positive
    servo.step(64'd20_000_000_000);
    env.wait_cycles(200);

    static_da(SDR_MAX_PORTS'(1) << sink, gated_da);
    static_da(SDR_MAX_PORTS'(1) << sink, metered_da);
    null_stream(gated_da, GATED);
    null_stream(metered_da, METERED);
    filter(GATED, 0, 1'b0, GATE);
    meter(METERED, 250_000, 0, 2 * FRAME_BYTES, 0);
    filter(METERED, 0, 1'b0, -1, METERED);
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    base = sched_ns() + 2 * longint'(lead) + 40_000;
    gate_bank(GATE, base, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{OPEN_NS, CYCLE_NS - OPEN_NS});
    gate_commit(GATE, base);

    // At phase 100 us of the open interval the time steps back 300 us into
    // the closed interval of the cycle before. The record of the running
    // gate says open until 200 us, which no frame may follow.
    while (sched_ns() < base + 60_000) env.wait_cycles(64);
    stream_frames(gated_da, 120_000, 1_000);
    while (sched_ns() < base + 100_000) env.wait_cycles(16);
    step(-300_000, "backward");

    // forward 250 us, into the open interval of the next cycle
    while (sched_ns() < base - 200_000 + 30_000) env.wait_cycles(64);
    step(250_000, "forward");
    env.wait_drain();

    passed = 0;
    foreach (env.sb.frames[id]) begin
      sdr_tb_outcome taken = chosen(env.sb.frames[id]);
      if (taken != null && taken.handle_valid && taken.handle == GATED && taken.drop == SDR_DROP_NONE)
        passed++;
    end
    $display("NOTE stream_gate_step: %0d gated frames passed", passed);

    // A meter at 250 Mb/s under a stream of 200 Mb/s stays green across a
    // step of -10 s, because it refills by monotonic time.
    stream_frames(metered_da, 200_000, 20_000, FRAME_BYTES);
    env.wait_cycles(int'(100_000_000 / TB_PERIOD_PS));
    servo.step(-64'sd10_000_000_000);
    env.wait_drain();
    if (env.model.stream.filter_cnt[METERED][4] != 0) begin
      env.report.error("the model turned frames of the conforming stream red");
    end

    check_filter("step", METERED);
    settle_gate_drops(src);
  endtask

endclass
