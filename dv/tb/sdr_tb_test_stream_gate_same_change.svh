// =============================================================================
// sdr_tb_test_stream_gate_same_change.svh : every stream gate at one Tc
// =============================================================================

class sdr_tb_test_stream_gate_same_change extends sdr_tb_test_stream_gate_verdicts;

  localparam int GATES = 256;
  localparam int STREAM_COUNT = 40;
  localparam int FIRST_HANDLE = 360;
  localparam longint OLD_CYCLE_NS = 20_000;
  localparam longint STEP_NS = 64'd1_000_000_000;
  localparam longint BASE_BACK_NS = 3_000_000;
  localparam longint MARGIN_NS = 1_000;
  localparam longint BEFORE_NS = 2_000;
  localparam longint AFTER_NS = 10_000;
  localparam int REALIGN_LIMIT = 40_000;
  localparam int LENGTH = 64;

  sdr_tb_stream_servo servo;
  int                 src          [2];
  int                 sink;
  bit         [47:0]  da           [STREAM_COUNT];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit     [31:0] lead;
    bit     [31:0] status;
    longint        base;
    longint        cycle;
    longint        request;
    longint        latency;
    longint        target;
    longint        committed;
    longint        change;
    longint        at;
    int            late = 0;
    int            waited;
    int            sent = 0;

    env.watchdog = 1_200_000;
    env.learn_stations();
    src          = TB_NMAC > 4 ? '{8, 10} : '{0, 2};
    sink         = TB_NMAC > 4 ? 9 : 1;
    first_handle = FIRST_HANDLE;
    streams      = STREAM_COUNT;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // The time is stepped 1 s forward first, so that a base 3 ms back is a
    // valid PTP time. Every record is realigned before a list is written.
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    servo.step(STEP_NS);
    env.wait_cycles(int'(sdr_tb_stream_clock::STEP_LATE) + 16);
    for (waited = 0; waited < REALIGN_LIMIT; waited += 64) begin
      env.read_reg(TB_REG_STATUS, status);
      if (!status[3]) break;
      env.wait_cycles(64);
    end
    if (waited >= REALIGN_LIMIT) env.report.fail("STATUS.STREAM_REALIGN stays set after the step");

    // Every gate closed from one base, in one commit. The time from the
    // first bank write to commit done is measured for the second commit.
    request = sched_ns();
    for (int g = 0; g < GATES; g++) begin
      gate_bank(g, 0, OLD_CYCLE_NS, '{1'b0}, '{-1}, '{OLD_CYCLE_NS});
    end
    env.commit();
    commit_time(committed);
    latency = committed - request;
    change  = change_time(0, OLD_CYCLE_NS, committed + longint'(lead));
    for (int g = 0; g < GATES; g++) env.model.stream.gate_change_at(g, change);
    while (sched_ns() < change + 4_000) env.wait_cycles(64);
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);

    // streams on gates across the whole index range, both ends included
    for (int k = 0; k < STREAM_COUNT; k++) begin
      int gate = (k * (GATES - 1) + (STREAM_COUNT - 1) / 2) / (STREAM_COUNT - 1);
      if (k != 0 && k != STREAM_COUNT - 1) gate += $urandom_range(2, 0) - 1;
      gated_stream(FIRST_HANDLE + k, gate, sink, 8'h90 + 8'(k), da[k]);
    end

    // One commit opens every gate from one base a whole number of cycles
    // up to 3 ms back, placed so that Tc falls just after R. All 256 gates
    // then take one change time with the least time to place it.
    cycle   = longint'($urandom_range(24_000, 10_000));
    request = sched_ns();
    target  = request + latency + longint'(lead) + MARGIN_NS;
    base    = target - longint'($urandom_range(32'(BASE_BACK_NS / cycle), 0)) * cycle;
    for (int g = 0; g < GATES; g++) gate_bank(g, base, cycle, '{1'b1}, '{-1}, '{cycle});
    env.commit();
    commit_time(committed);
    change = change_time(base, cycle, committed + longint'(lead));
    for (int g = 0; g < GATES; g++) begin
      gate_change[g] = change;
      env.model.stream.gate_change_at(g, change);
    end
    $display("NOTE stream_gate_same_change: %0d gates committed at %0d ns, change at %0d ns, %0d ns after R",
             GATES, committed, change, change - committed - longint'(lead));
    env.report.figure("same_change_after_reference_ns", real'(change - committed - longint'(lead)));

    // frames of every stream from just before Tc to 10 us after it
    at = change - BEFORE_NS;
    while (sched_ns() < at - 8_000) env.wait_cycles(64);
    while (at < change + AFTER_NS) begin
      void'(send_at(src[sent%2], da[$urandom_range(STREAM_COUNT - 1, 0)], at, LENGTH));
      sent++;
      at += longint'($urandom_range(130, 70));
    end

    // PENDING of every gate, read in turn from 1,024 cycles after Tc
    while (sched_ns() < change + bound_ns()) env.wait_cycles(4);
    for (int g = 0; g < GATES; g++) begin
      gate_status(g, status);
      if (status[0]) begin
        late++;
        env.report.error($sformatf("gate %0d PENDING %0d ns after the change time %0d ns", g,
                                   sched_ns() - change, change));
      end
    end
    $display("NOTE stream_gate_same_change: %0d frames sent, %0d gates PENDING past the bound",
             sent, late);
    env.report.figure("same_change_pending_late", real'(late));

    // verdicts
    while (sched_ns() < change + AFTER_NS + 2_000) env.wait_cycles(64);
    settle();
    judge_frames("same_change");
    check_realign("same_change", '{src[0], src[1]});
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);
    for (int k = 0; k < STREAM_COUNT; k++) begin
      check_filter("same_change", FIRST_HANDLE + k, env.model.stream.ambiguous);
    end
  endtask

endclass
