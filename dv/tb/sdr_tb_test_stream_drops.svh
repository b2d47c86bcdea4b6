// =============================================================================
// sdr_tb_test_stream_drops.svh : every stream filter drop reason
// =============================================================================

class sdr_tb_test_stream_drops extends sdr_tb_stream_test;

  localparam int IPV_GATE = 250;
  localparam int STEP_GATE = 251;
  localparam longint IPV_CYCLE_NS = 40_000;
  localparam longint STEP_CYCLE_NS = 30_000;
  localparam longint STEP_NS = 7_000;
  localparam int REALIGN_LIMIT = 32_768;

  sdr_tb_stream_servo servo;
  int                 src;
  int                 sink;
  longint             lead_ns;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // a 10 GbE source, so frames can be placed within a few ns
  function int fast_port(int except = -1);
    for (int p = 0; p < TB_NMAC; p++) if (TB_CFG.port_10g[p] && p != except) return p;
    return -1;
  endfunction

  // a base time on a cycle boundary far enough ahead to take over at once
  function longint future_base(longint cycle_ns);
    longint base = sched_ns() + 2 * lead_ns + 40_000;
    return base - base % cycle_ns + cycle_ns;
  endfunction

  // ===========================================================================
  // Filter and meter drops
  // ===========================================================================

  task sdu_and_meter();
    bit [47:0] plain;
    bit [47:0] blocking;
    bit [47:0] metered;
    static_da(SDR_MAX_PORTS'(1) << sink, plain);
    static_da(SDR_MAX_PORTS'(1) << sink, blocking);
    static_da(SDR_MAX_PORTS'(1) << sink, metered);
    null_stream(plain, 10);
    null_stream(blocking, 11);
    null_stream(metered, 13);
    filter(10, 200);
    filter(11, 200, 1'b1);
    meter(13, 1, 0, 250, 0);
    filter(13, 0, 1'b0, -1, 13);
    env.commit();

    for (int i = 0; i < 4; i++) begin
      void'(frame_at(src, plain, sched_ns() + 5_000 + 2_000 * i, i % 2 ? 300 : 200));
      void'(frame_at(src, blocking, sched_ns() + 6_000 + 2_000 * i, i == 1 ? 201 : 100));
      void'(frame_at(src, metered, sched_ns() + 7_000 + 2_000 * i, 100));
    end
    env.wait_drain();
  endtask

  // ===========================================================================
  // Gate closed, IPV and frames longer than an edge
  // ===========================================================================

  task ipv_gate();
    bit     [47:0] da;
    longint        base;
    longint        start;

    static_da(SDR_MAX_PORTS'(1) << sink, da);
    null_stream(da, 12);
    filter(12, 0, 1'b0, IPV_GATE);
    env.set_preempt_map(sink, 8'h20);
    base = future_base(IPV_CYCLE_NS);
    gate_bank(IPV_GATE, base, IPV_CYCLE_NS, '{1'b1, 1'b1, 1'b0}, '{5, -1, -1},
              '{15_000, 10_000, 15_000});
    gate_commit(IPV_GATE, base);

    // frames in the middle of each interval over three cycles
    start = base + (sched_ns() - base) / IPV_CYCLE_NS * IPV_CYCLE_NS + 2 * IPV_CYCLE_NS;
    // The gate is met at the last byte: a frame whose first byte is in an
    // open interval and whose last byte is not is dropped, and the other way
    // round it passes with the IPV of its last byte.
    for (int k = 0; k < 3; k++) begin
      longint cycle_start = start + k * IPV_CYCLE_NS;
      void'(frame_at(src, da, cycle_start + 7_000, 100, 1));
      void'(frame_at(src, da, cycle_start + 20_000, 100, 1));
      void'(frame_at(src, da, cycle_start + 25_000 + 300, 1500, 1));
      void'(frame_at(src, da, cycle_start + 32_000, 100, 1));
      void'(frame_at(src, da, cycle_start + IPV_CYCLE_NS + 300, 1500, 1));
    end
    env.wait_drain();
  endtask

  // ===========================================================================
  // Gate realigning after a step
  // ===========================================================================

  task step_gate();
    bit     [47:0] da;
    longint        base;
    longint        step_cycle;
    longint        high_cycle = -1;
    longint        low_cycle = -1;
    longint        at_ns;
    longint        frame_ps;
    longint        realigned;
    bit     [31:0] status;

    static_da(SDR_MAX_PORTS'(1) << sink, da);
    null_stream(da, 14);
    filter(14, 0, 1'b0, STEP_GATE);
    base = future_base(STEP_CYCLE_NS);
    gate_bank(STEP_GATE, base, STEP_CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{12_000, 18_000});
    gate_commit(STEP_GATE, base);

    // back-to-back frames from 10 us before the step to 60 us after it
    frame_ps = longint'(100 + SDR_WIRE_OVERHEAD) * byte_ps(src);
    for (longint t = 0; t < 70_000_000; t += frame_ps) begin
      sdr_tb_frame frame = env.make(src, da, 100, 0, 1'b1, 12'd1);
      frame.ready_ps = env.now_ps + t;
      env.send(frame);
    end
    env.wait_cycles(int'(10_000_000 / TB_PERIOD_PS));

    // the step and the records it leaves stale, with the realignment time
    step_cycle = env.cycle;
    env.model.stream.stale_from.push_back(step_cycle - 200);
    env.model.stream.stale_to.push_back(step_cycle + 64 + REALIGN_LIMIT);
    servo.step(STEP_NS);
    for (int i = 0; i < REALIGN_LIMIT / 16 + 256; i++) begin
      env.read_reg(TB_REG_STATUS, status);
      if (status[3] && high_cycle < 0) high_cycle = env.cycle;
      if (!status[3] && high_cycle >= 0) begin
        low_cycle = env.cycle;
        break;
      end
    end
    env.wait_drain();

    if (high_cycle < 0) env.report.error("step: STATUS.STREAM_REALIGN was never seen high");
    if (low_cycle < 0) begin
      env.report.error("step: STATUS.STREAM_REALIGN did not fall");
    end else begin
      env.report.figure("stream_realign_cycles", real'(low_cycle - step_cycle));
      env.model.stream.stale_to[$] = low_cycle + 64;
      if (low_cycle - step_cycle > REALIGN_LIMIT + 200) begin
        env.report.error($sformatf(
                         "step: stream gates realigned %0d cycles after the step, limit %0d",
                         low_cycle - step_cycle,
                         REALIGN_LIMIT
                         ));
      end
    end

    // Frames that met the stale record are told apart from closed-gate drops
    // by the port counter only.
    env.read_counter(src, TB_CNT_DROP + int'(SDR_DROP_GATE_REALIGN), realigned);
    $display("NOTE step: %0d frames dropped as realigning", realigned);
    if (realigned == 0) env.report.error("step: no frame met the stale gate record");
  endtask

  // ===========================================================================
  // Filter counters from the outcomes the frames took
  // ===========================================================================

  task check_filter_taken(string part, int handle);
    longint expected[6] = '{default: 0};
    longint seen;
    foreach (env.sb.frames[id]) begin
      sdr_tb_outcome taken = chosen(env.sb.frames[id]);
      if (taken == null || !taken.handle_valid || taken.handle != handle) continue;
      expected[0]++;
      case (taken.drop)
        SDR_DROP_MAX_SDU, SDR_DROP_BLOCKED:          expected[2]++;
        SDR_DROP_GATE_CLOSED, SDR_DROP_GATE_REALIGN: expected[3]++;
        SDR_DROP_METER:                              expected[4]++;
        default:                                     expected[1]++;
      endcase
    end
    for (int id = 0; id < 5; id++) begin
      read_counter64(REG_FILTER_COUNTERS + 20'(handle) * 20'h40 + 20'(id) * 20'h8, seen);
      if (seen != expected[id]) begin
        env.report.error($sformatf(
                         "%s: filter %0d counter %s reads %0d, the frames give %0d",
                         part,
                         handle,
                         filter_names[id],
                         seen,
                         expected[id]
                         ));
      end
    end
  endtask

  virtual task body();
    bit [31:0] lead;
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.learn_stations();
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    lead_ns = longint'(lead);
    src = fast_port();
    sink = fast_port(src);
    if (sink < 0) sink = TB_CPU;
    $display("NOTE stream_drops: source port %0d, sink port %0d", src, sink);

    $display("NOTE stream_drops: maximum SDU, blocked and meter");
    sdu_and_meter();
    $display("NOTE stream_drops: gate closed and IPV");
    ipv_gate();
    $display("NOTE stream_drops: gate realigning");
    step_gate();

    for (int h = 10; h <= 14; h++) check_filter_taken("drops", h);
    settle_gate_drops(src);
  endtask

endclass
