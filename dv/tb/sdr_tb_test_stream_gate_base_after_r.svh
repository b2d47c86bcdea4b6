// =============================================================================
// sdr_tb_test_stream_gate_base_after_r.svh : one stream gate based after R
// =============================================================================

class sdr_tb_test_stream_gate_base_after_r extends sdr_tb_test_stream_gate_verdicts;

  localparam int HANDLE = 170;
  localparam int TRIALS = 12;
  localparam longint AFTER_R_NS = 3_000;
  localparam longint WRITE_NS = 4_000;
  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;
  localparam int LENGTH = 64;

  sdr_tb_stream_servo servo;
  int                 gate;
  int                 src;
  int                 sink;
  bit         [47:0]  da;
  longint             changes   [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual function longint change_before(int gate, longint sched);
    longint found = -1;
    foreach (changes[i]) if (changes[i] <= sched) found = changes[i];
    return found;
  endfunction

  // two or three intervals of 10 to 13 us, open and closed in turn
  task random_bank(longint base_ns);
    bit     open     [$];
    int     ipv      [$];
    longint interval [$];
    longint cycle = 0;
    bit     first_open = $urandom_range(1, 0);
    int     length = $urandom_range(3, 2);
    for (int i = 0; i < length; i++) begin
      open.push_back(first_open ^ i[0]);
      ipv.push_back(-1);
      interval.push_back(longint'($urandom_range(13_000, 10_000)));
      cycle += interval[i];
    end
    gate_bank(gate, base_ns, cycle, open, ipv, interval);
  endtask

  virtual task body();
    bit     [31:0] lead;
    longint        latency = 0;
    int            sent = 0;

    env.watchdog = 1_500_000;
    env.learn_stations();
    src          = TB_NMAC > 4 ? 8 : 0;
    sink         = TB_NMAC > 4 ? 9 : 1;
    gate         = $urandom_range(1, 0) ? 255 : $urandom_range(255, 0);
    first_handle = HANDLE;
    streams      = 1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    gated_stream(HANDLE, gate, sink, 8'h5B, da);

    // the time base at 4 ns per cycle
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.write_reg(REG_TIME_INCR_FRAC, 32'h0);
    env.write_reg(REG_TIME_INCR_NS, 32'd4);
    servo.clock.rate_change(env.cycle, 4.0);
    incr_ns = 4.0;

    // The first commit runs a list from a base of zero and measures the
    // time from the first bank write to commit done. Each later list has
    // its base 3 us after the R of its own commit, at a random phase of
    // the running list.
    for (int trial = 0; trial <= TRIALS; trial++) begin
      longint request;
      longint base = 0;
      longint committed;
      longint cycle;
      longint change;
      longint at;
      if (trial != 0) begin
        base = sched_ns() + WRITE_NS + latency + longint'(lead) + AFTER_R_NS +
            longint'($urandom_range(13_000, 0));
        while (sched_ns() < base - AFTER_R_NS - longint'(lead) - latency) env.wait_cycles(4);
      end
      request = sched_ns();
      random_bank(base);
      cycle = env.model.stream.gate_next[gate].cycle_ns;
      env.commit();
      commit_time(committed);
      if (trial == 0) latency = committed - request;
      change = change_time(base, cycle, committed + longint'(lead));
      env.model.stream.gate_change_at(gate, change);
      if (trial != 0) begin
        changes.push_back(change);
        $display("NOTE stream_gate_base_after_r: gate %0d trial %0d change %0d ns after R", gate,
                 trial, change - committed - longint'(lead));
      end

      // a frame every few hundred ns from 5 us before Tc to past the first
      // new interval
      at = change - 5_000;
      if (at < sched_ns() + 2_000) at = sched_ns() + 2_000;
      while (at < change + 12_000) begin
        void'(send_at(src, da, at, LENGTH));
        sent++;
        at += longint'($urandom_range(500, 200));
      end
      while (sched_ns() < change + 13_000) env.wait_cycles(64);
      settle(1_024);
      env.model.stream.gate_retire(gate);
    end

    // verdicts
    $display("NOTE stream_gate_base_after_r: %0d frames sent", sent);
    judge_frames("base_after_r");
    check_realign("base_after_r", '{src});
    check_filter("base_after_r", HANDLE, env.model.stream.ambiguous);
  endtask

endclass
