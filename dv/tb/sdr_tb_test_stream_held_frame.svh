// =============================================================================
// sdr_tb_test_stream_held_frame.svh : preemptable frames held across gates
// =============================================================================

class sdr_tb_test_stream_held_frame extends sdr_tb_stream_test;

  localparam int GATE = 7;
  localparam int HANDLE = 130;
  localparam longint INTERVAL_NS = 15_000;
  localparam longint CYCLE_NS = 4 * INTERVAL_NS;
  localparam int HELD_BYTES = 1500;
  localparam int EXPRESS_BYTES = 500;
  localparam int OPEN_EARLY_IPV = 5;
  localparam int OPEN_LATE_IPV = 2;

  int            src;
  int            sink;
  int            judged_late;
  bit     [47:0] stream_da;
  longint        base_ns;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // gate state and IPV of the list at a schedule time
  function string state_at(longint t);
    bit       is_open;
    bit       has_ipv;
    bit [2:0] value;
    env.model.stream.gate_state(GATE, t, is_open, has_ipv, value);
    if (!is_open) return "closed";
    return has_ipv ? $sformatf("open IPV %0d", value) : "open";
  endfunction

  // A preemptable frame starts 1 us into interval first of the next cycle.
  // Express frames of another flow follow it back to back on the same port
  // and hold it, so that its last beat lands in the middle of interval last.
  task held(int first, int last);
    bit          [47:0] da = stream_da;
    longint             cycle_start;
    longint             start_ns;
    longint             target_ns;
    longint             hold_ns;
    longint             express_ns;
    longint             at_ps;
    int                 count;
    sdr_tb_frame        frame;

    cycle_start = sched_ns() + 20_000;
    cycle_start = cycle_start - (cycle_start - base_ns) % CYCLE_NS + CYCLE_NS;
    start_ns = cycle_start + longint'(first) * INTERVAL_NS + 1_000;
    target_ns = cycle_start + longint'(last) * INTERVAL_NS + INTERVAL_NS / 2;
    hold_ns = target_ns - start_ns - longint'(HELD_BYTES + SDR_WIRE_OVERHEAD) * byte_ps(src) / 1000;
    express_ns = longint'(EXPRESS_BYTES + SDR_WIRE_OVERHEAD) * byte_ps(src) / 1000;
    count = int'((hold_ns + express_ns / 2) / express_ns);

    frame = env.make(src, da, HELD_BYTES, 0, 1'b1, 12'd1, 1'b1);
    frame.ready_ps = ps_at(start_ns);
    env.send(frame);
    at_ps = ps_at(start_ns) + 1_000_000;
    for (int i = 0; i < count; i++) begin
      sdr_tb_frame express = env.make(
          src, env.station[sink], EXPRESS_BYTES, $urandom_range(7, 0), 1'b1, 12'd1, 1'b0
      );
      express.ready_ps = at_ps;
      env.send(express);
    end
    env.wait_drain();

    begin
      longint first_ns = longint'(real'(frame.first_cycle - env.model.stream.zero_cycle) * TB_INCR_NS);
      longint last_ns = longint'(real'(frame.last_cycle - env.model.stream.zero_cycle) * TB_INCR_NS);
      string early = state_at(first_ns);
      string late = state_at(last_ns);
      $display(
          "NOTE stream_held_frame: frame %0d from %0d ns (%s) to %0d ns (%s), %0d express frames",
          frame.id, first_ns - cycle_start, early, last_ns - cycle_start, late, count);
      if (early != late && last_ns - first_ns > INTERVAL_NS) judged_late++;
    end
  endtask

  virtual task body();
    bit [31:0] lead;
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src = TB_NMAC > 4 ? 4 : 0;
    sink = TB_NMAC > 4 ? 5 : 1;
    env.rx[src].split_preemptable = 1'b1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // one stream through a gate of four intervals, open ones with an IPV,
    // and the late IPV the only preemptable class of the sink
    static_da(SDR_MAX_PORTS'(1) << sink, stream_da, 8'h5B);
    null_stream(stream_da, HANDLE);
    filter(HANDLE, 0, 1'b0, GATE);
    env.set_preempt_map(sink, 8'(1 << OPEN_LATE_IPV));
    base_ns = sched_ns() + 2 * longint'(lead) + 100_000;
    base_ns -= base_ns % CYCLE_NS;
    gate_bank(GATE, base_ns, CYCLE_NS, '{1'b1, 1'b0, 1'b1, 1'b0},
              '{OPEN_EARLY_IPV, -1, OPEN_LATE_IPV, -1},
              '{INTERVAL_NS, INTERVAL_NS, INTERVAL_NS, INTERVAL_NS});
    gate_commit(GATE, base_ns);

    // open to open with another IPV, closed to open, open to closed, and
    // across the cycle boundary both ways
    held(0, 2);
    held(1, 2);
    held(0, 3);
    held(2, 4);
    held(3, 5);
    held(0, 0);

    check_filter("held_frame", HANDLE, env.model.stream.ambiguous);
    env.report.figure("held_frames_judged_at_last_beat", real'(judged_late));
    if (judged_late < 4) begin
      env.report.error($sformatf(
                       "only %0d held frames met another gate state at their last beat than at their first",
                       judged_late
                       ));
    end
  endtask

endclass
