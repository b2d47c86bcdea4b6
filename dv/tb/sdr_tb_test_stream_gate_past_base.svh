// =============================================================================
// sdr_tb_test_stream_gate_past_base.svh : stream gate base on the commit
// =============================================================================

class sdr_tb_test_stream_gate_past_base extends sdr_tb_stream_test;

  localparam int GATE = 11;
  localparam int HANDLE = 132;
  localparam longint CYCLE_NS = 20_000;
  localparam int TRIALS = 4;
  localparam longint EDGE_NS = 1_500;
  localparam bit [19:0] REG_COMMIT_TIME_LO = 20'h0_0088;
  localparam bit [19:0] REG_COMMIT_TIME_HI = 20'h0_008C;
  localparam int CHANGE_TIME_LO = 'h44;
  localparam int CHANGE_TIME_HI = 'h48;

  int        src;
  int        sink;
  bit [47:0] da;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function bit open_at(longint t);
    bit       is_open;
    bit       has_ipv;
    bit [2:0] value;
    env.model.stream.gate_state(GATE, t, is_open, has_ipv, value);
    return is_open;
  endfunction

  // frames every 2.5 us in a span, skipped within 1.5 us of a gate edge
  task frames(longint from_ns, longint to_ns);
    for (longint at = from_ns; at < to_ns; at += 2_500) begin
      if (open_at(at - EDGE_NS) != open_at(at) || open_at(at + EDGE_NS) != open_at(at)) continue;
      if (at < sched_ns() + 10_000) continue;
      void'(frame_at(src, da, at, 100, 0));
    end
  endtask

  task read_time(bit [19:0] low_addr, bit [19:0] high_addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(low_addr, low);
    env.read_reg(high_addr, high);
    value = longint'({high, low});
  endtask

  // The first commit measures how long the bank writes and the commit take
  // from the time the base is chosen. Later bases are placed on the expected
  // commit time, so that a boundary of the new list falls on the commit, and
  // the change time is checked against the commit time read back.
  virtual task body();
    bit     [31:0] lead;
    longint        latency = 0;
    int            exact = 0;
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = TB_NMAC > 4 ? 9 : 2;
    sink = TB_NMAC > 4 ? 8 : 3;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    static_da(SDR_MAX_PORTS'(1) << sink, da, 8'h59);
    null_stream(da, HANDLE);
    filter(HANDLE, 0, 1'b0, GATE);

    for (int trial = 0; trial <= TRIALS; trial++) begin
      longint request = sched_ns();
      longint base;
      longint commit_time;
      longint change;
      longint seen;
      bit     first_open = trial % 2;
      base = trial == 0 ? request - request % CYCLE_NS :
          request + latency + longint'($urandom_range(6, 0)) - 3;
      gate_bank(GATE, base, CYCLE_NS, '{first_open, !first_open}, '{-1, -1}, '{10_000, 10_000});
      env.commit();
      read_time(REG_COMMIT_TIME_LO, REG_COMMIT_TIME_HI, commit_time);
      if (trial == 0) latency = commit_time - request;
      change = base + ((commit_time + longint'(lead) - base + CYCLE_NS - 1) / CYCLE_NS) * CYCLE_NS;
      env.model.stream.gate_change_at(GATE, change);
      if ((commit_time - base) % CYCLE_NS < 4 || (commit_time - base) % CYCLE_NS > CYCLE_NS - 4)
        exact++;
      $display(
          "NOTE stream_gate_past_base: base %0d ns before the commit, change at %0d ns after it",
          commit_time - base, change - commit_time);

      frames(sched_ns() + 10_000, change + 3 * CYCLE_NS);
      env.wait_cycles(2_100);
      read_time(REG_GATE + 20'(GATE) * 20'h80 + CHANGE_TIME_LO,
                REG_GATE + 20'(GATE) * 20'h80 + CHANGE_TIME_HI, seen);
      if (seen != change) begin
        env.report.error($sformatf(
                         "trial %0d: CHANGE_TIME reads %0d, expected %0d for commit time %0d",
                         trial,
                         seen,
                         change,
                         commit_time
                         ));
      end
      while (sched_ns() < change + 3 * CYCLE_NS) env.wait_cycles(64);
      env.wait_drain();
      env.model.stream.gate_retire(GATE);
    end
    check_filter("past_base", HANDLE, env.model.stream.ambiguous);
    env.report.figure("stream_past_base_on_commit", real'(exact));
    if (exact == 0) env.report.error("no trial placed a boundary within 4 ns of the commit");
  endtask

endclass
