// =============================================================================
// sdr_tb_test_stream_gate_near_change.svh : one stream gate changed soon after R
// =============================================================================

class sdr_tb_test_stream_gate_near_change extends sdr_tb_stream_test;

  localparam int GATE = 37;
  localparam int HANDLE = 150;
  localparam int TRIALS = 6;
  localparam longint AFTER_R_NS = 3_000;
  localparam longint WRITE_NS = 4_000;
  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;
  localparam int LENGTH = 64;

  sdr_tb_stream_servo servo;
  int                 src;
  int                 sink;
  bit         [47:0]  da;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // A list of two or three intervals of 10 to 11 us, open and closed in
  // turn. Short intervals put an old edge just before Tc within the reach
  // of one walk round.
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
      interval.push_back(longint'($urandom_range(11_000, 10_000)));
      cycle += interval[i];
    end
    gate_bank(GATE, base_ns, cycle, open, ipv, interval);
  endtask

  // the first edge of the running list at or after t
  function longint next_edge(longint t);
    sdr_tb_stream_gate bank = env.model.stream.gate_oper[GATE];
    longint            boundary;
    boundary = bank.base_ns + ((t - bank.base_ns) / bank.cycle_ns) * bank.cycle_ns;
    while (1) begin
      foreach (bank.entry_ns[i]) begin
        if (boundary >= t) return boundary;
        boundary += bank.entry_ns[i];
      end
    end
  endfunction

  task read_time(bit [19:0] low_addr, bit [19:0] high_addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(low_addr, low);
    env.read_reg(high_addr, high);
    value = longint'({high, low});
  endtask

  virtual task body();
    bit     [31:0] lead;
    longint        latency = 0;
    longint        change;
    int            sent = 0;

    env.watchdog = 1_500_000;
    env.learn_stations();
    src  = TB_NMAC > 4 ? 8 : 0;
    sink = TB_NMAC > 4 ? 9 : 1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    static_da(SDR_MAX_PORTS'(1) << sink, da, 8'h5A);
    null_stream(da, HANDLE);
    filter(HANDLE, 0, 1'b0, GATE);

    // the time base at 4 ns per cycle
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.write_reg(REG_TIME_INCR_FRAC, 32'h0);
    env.write_reg(REG_TIME_INCR_NS, 32'd4);
    servo.clock.rate_change(env.cycle, 4.0);

    // The first commit runs a list from a base of zero and measures how long
    // the writes and the commit take. Each later list has its base placed
    // 3 us after the reference time R of its own commit, so Tc is the base,
    // and 200 to 900 ns after an edge of the running list. A record cut back
    // at Tc then ends just after its last old edge, and the advance that
    // puts the new list behind Tc is allowed only a few us before Tc.
    for (int trial = 0; trial <= TRIALS; trial++) begin
      longint request;
      longint base = 0;
      longint commit_time;
      longint cycle;
      longint at;
      if (trial != 0) begin
        base = next_edge(sched_ns() + WRITE_NS + latency + longint'(lead) + AFTER_R_NS) +
            longint'($urandom_range(900, 200));
        while (sched_ns() < base - AFTER_R_NS - longint'(lead) - latency) env.wait_cycles(4);
      end
      request = sched_ns();
      random_bank(base);
      cycle = env.model.stream.gate_next[GATE].cycle_ns;
      env.commit();
      read_time(20'h0_0088, 20'h0_008C, commit_time);
      if (trial == 0) latency = commit_time - request;
      change = base;
      if (commit_time + longint'(lead) > base) begin
        change = base + ((commit_time + longint'(lead) - base + cycle - 1) / cycle) * cycle;
      end
      env.model.stream.gate_change_at(GATE, change);
      if (trial != 0) begin
        $display("NOTE stream_gate_near_change: trial %0d change %0d ns after R", trial,
                 change - commit_time - longint'(lead));
      end

      // a frame every few hundred ns to past the first new interval
      at = sched_ns() + 2_000;
      while (at < change + 12_000) begin
        void'(frame_at(src, da, at, LENGTH, 0));
        sent++;
        at += longint'($urandom_range(500, 200));
      end
      while (sched_ns() < change + 13_000) env.wait_cycles(64);
      env.wait_drain();
      env.model.stream.gate_retire(GATE);
    end
    $display("NOTE stream_gate_near_change: %0d frames sent", sent);
    check_filter("near_change", HANDLE, env.model.stream.ambiguous);
  endtask

endclass
