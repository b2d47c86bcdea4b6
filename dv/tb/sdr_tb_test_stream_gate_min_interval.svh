// =============================================================================
// sdr_tb_test_stream_gate_min_interval.svh : every stream gate at the minimum interval
// =============================================================================

class sdr_tb_test_stream_gate_min_interval extends sdr_tb_stream_test;

  localparam int GATES = 256;
  localparam int STREAMS = 32;
  localparam int FIRST_HANDLE = 200;
  localparam longint INTERVAL_NS = 10_000;
  localparam longint CYCLE_NS = 2 * INTERVAL_NS;
  localparam longint QUIET_NS = 50_000;
  localparam longint TRAFFIC_NS = 80_000;
  localparam int LENGTH = 64;

  int        src       [2];
  int        sink;
  bit [47:0] da        [STREAMS];
  int        gate      [STREAMS];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit     [31:0] lead;
    bit     [31:0] low;
    bit     [31:0] high;
    longint        commit_time;
    longint        change;
    longint        start;
    longint        at;
    longint        realign;
    int            sent = 0;

    env.watchdog = 2_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = TB_NMAC > 4 ? '{8, 10} : '{0, 2};
    sink = TB_NMAC > 4 ? 9 : 1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // one stream on every eighth gate
    for (int k = 0; k < STREAMS; k++) begin
      gate[k] = 8 * k + $urandom_range(7, 0);
      static_da(SDR_MAX_PORTS'(1) << sink, da[k], 8'h70 + 8'(k));
      null_stream(da[k], FIRST_HANDLE + k);
      filter(FIRST_HANDLE + k, 0, 1'b0, gate[k]);
    end

    // Every gate runs [open][closed] at the minimum interval from a base of
    // zero, so all records change state in the same cycle.
    for (int g = 0; g < GATES; g++) begin
      gate_bank(g, 0, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{INTERVAL_NS, INTERVAL_NS});
    end
    env.commit();
    env.read_reg(20'h0_0088, low);
    env.read_reg(20'h0_008C, high);
    commit_time = longint'({high, low});
    change = ((commit_time + longint'(lead) + CYCLE_NS - 1) / CYCLE_NS) * CYCLE_NS;
    for (int g = 0; g < GATES; g++) env.model.stream.gate_change_at(g, change);
    $display("NOTE stream_gate_min_interval: %0d gates committed at %0d ns, change at %0d ns",
             GATES, commit_time, change);

    // Frames of the streams from two ports far below the rate of the sink,
    // with no host access in the first part.
    start = change + 24_000;
    while (sched_ns() < start - 8_000) env.wait_cycles(64);
    at = start;
    while (at < start + TRAFFIC_NS) begin
      int k = $urandom_range(STREAMS - 1, 0);
      void'(frame_at(src[sent%2], da[k], at, LENGTH, 0));
      sent++;
      at += longint'($urandom_range(110, 40));
    end
    while (sched_ns() < start + QUIET_NS) env.wait_cycles(64);
    env.read_counter(src[0], TB_CNT_DROP + int'(SDR_DROP_GATE_REALIGN), realign);
    $display("NOTE stream_gate_min_interval: %0d frames sent, %0d dropped as realigning on port %0d after %0d ns",
             sent, realign, src[0], QUIET_NS);
    while (sched_ns() < start + TRAFFIC_NS + 2_000) env.wait_cycles(64);
    env.wait_drain();
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);
    for (int k = 0; k < STREAMS; k++) begin
      check_filter("min_interval", FIRST_HANDLE + k, env.model.stream.ambiguous);
    end
  endtask

endclass
