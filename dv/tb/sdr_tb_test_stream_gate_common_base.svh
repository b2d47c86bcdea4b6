// =============================================================================
// sdr_tb_test_stream_gate_common_base.svh : 256 stream gates on one base
// =============================================================================

class sdr_tb_test_stream_gate_common_base extends sdr_tb_test_stream_gate_verdicts;

  localparam int GATES = 256;
  localparam int STREAM_COUNT = 32;
  localparam int FIRST_HANDLE = 300;
  localparam longint INTERVAL_NS = 10_000;
  localparam longint CYCLE_NS = 2 * INTERVAL_NS;
  localparam longint START_NS = 24_000;
  localparam longint QUIET_NS = 50_000;
  localparam longint TRAFFIC_NS = 80_000;
  localparam int LENGTH = 64;
  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;

  // a whole ns increment in place of the reset one, or 0
  int                 whole_incr_ns;
  sdr_tb_stream_servo servo;
  int        src       [2];
  int        sink;
  bit [47:0] da        [STREAM_COUNT];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit     [31:0] lead;
    longint        base;
    longint        committed;
    longint        change;
    longint        start;
    longint        at;
    int            sent = 0;

    env.watchdog = 1_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src          = TB_NMAC > 4 ? '{8, 10} : '{0, 2};
    sink         = TB_NMAC > 4 ? 9 : 1;
    first_handle = FIRST_HANDLE;
    streams      = STREAM_COUNT;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    if (whole_incr_ns != 0) begin
      servo = new(env);
      env.model.stream.clock = servo.clock;
      env.write_reg(REG_TIME_INCR_FRAC, 32'h0);
      env.write_reg(REG_TIME_INCR_NS, 32'(whole_incr_ns));
      servo.clock.rate_change(env.cycle, real'(whole_incr_ns));
      incr_ns = real'(whole_incr_ns);
    end

    // Streams on gates across the whole index range, both ends included,
    // because the order in which the walker visits the gates is free.
    for (int k = 0; k < STREAM_COUNT; k++) begin
      int gate = 8 * k + $urandom_range(7, 0);
      if (k == 0) gate = 0;
      if (k == STREAM_COUNT - 1) gate = GATES - 1;
      gated_stream(FIRST_HANDLE + k, gate, sink, 8'h30 + 8'(k), da[k]);
    end

    // every gate on [open][closed] from one base in the past, in one commit
    base = longint'($urandom_range(32'(sched_ns()), 0));
    for (int g = 0; g < GATES; g++) begin
      gate_bank(g, base, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{INTERVAL_NS, INTERVAL_NS});
    end
    env.commit();
    commit_time(committed);
    change = change_time(base, CYCLE_NS, committed + longint'(lead));
    for (int g = 0; g < GATES; g++) env.model.stream.gate_change_at(g, change);
    $display("NOTE stream_gate_common_base: base %0d ns, commit at %0d ns, change at %0d ns", base,
             committed, change);

    // Frames from two ports far below the rate of the sink, with no host
    // access for the first 50 us. The gaps are stretched with the increment
    // because a frame takes as many cycles on the wire at any increment.
    start = change + START_NS;
    while (sched_ns() < start - 8_000) env.wait_cycles(64);
    at = start;
    while (at < start + TRAFFIC_NS) begin
      void'(send_at(src[sent%2], da[$urandom_range(STREAM_COUNT - 1, 0)], at, LENGTH));
      sent++;
      at += longint'(real'($urandom_range(80, 30)) * incr_ns / TB_INCR_NS);
    end
    while (sched_ns() < start + QUIET_NS) env.wait_cycles(64);

    // verdicts
    while (sched_ns() < start + TRAFFIC_NS + 2_000) env.wait_cycles(64);
    settle();
    $display("NOTE stream_gate_common_base: %0d frames sent", sent);
    judge_frames("common_base");
    check_realign("common_base", '{src[0], src[1]});
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);
    for (int k = 0; k < STREAM_COUNT; k++) begin
      check_filter("common_base", FIRST_HANDLE + k, env.model.stream.ambiguous);
    end
  endtask

endclass
