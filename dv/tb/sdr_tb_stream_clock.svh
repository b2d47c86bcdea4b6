// =============================================================================
// sdr_tb_stream_clock.svh : PTP time model under servo adjustments
// =============================================================================

class sdr_tb_stream_clock;

  localparam longint STEP_EARLY = 16;
  localparam longint STEP_LATE = 64;
  localparam longint WRAP_NS = 64'd4 * 64'd1_000_000_000;

  // piecewise linear time: the rate changes at a cycle, and a step lands
  // somewhere in a window of cycles after its write
  longint zero_cycle;
  longint rate_cycle [$];
  real    rate_ns    [$];
  longint step_low   [$];
  longint step_high  [$];
  longint step_ns    [$];

  function new(longint zero_cycle);
    this.zero_cycle = zero_cycle;
    rate_cycle.push_back(zero_cycle);
    rate_ns.push_back(TB_INCR_NS);
  endfunction

  function void rate_change(longint cycle, real incr_ns);
    rate_cycle.push_back(cycle);
    rate_ns.push_back(incr_ns);
  endfunction

  function void step(longint write_cycle, longint delta_ns);
    step_low.push_back(write_cycle - STEP_EARLY);
    step_high.push_back(write_cycle + STEP_LATE);
    step_ns.push_back(delta_ns);
  endfunction

  // time without steps, in ns
  function real free_run(longint cycle);
    real total = 0.0;
    for (int i = 0; i < rate_cycle.size(); i++) begin
      longint from = rate_cycle[i];
      longint to = i + 1 < rate_cycle.size() ? rate_cycle[i+1] : cycle;
      if (from >= cycle) break;
      if (to > cycle) to = cycle;
      total += real'(to - from) * rate_ns[i];
    end
    return total;
  endfunction

  // the earliest and the latest time the core may hold at a cycle
  function void bounds(longint cycle, output longint early, output longint late);
    longint base = longint'(free_run(cycle));
    early = base;
    late  = base;
    foreach (step_ns[i]) begin
      if (cycle >= step_high[i]) begin
        early += step_ns[i];
        late += step_ns[i];
      end else if (cycle >= step_low[i]) begin
        if (step_ns[i] < 0) early += step_ns[i];
        else late += step_ns[i];
      end
    end
  endfunction

  function longint now_ns(longint cycle);
    longint early;
    longint late;
    bounds(cycle, early, late);
    return late;
  endfunction

  // an ingress stamp {seconds[1:0], ns} against the window of the model
  function bit stamp_ok(longint cycle, longint latency_ns, bit [31:0] stamp, longint slack_ns,
                        output longint expected);
    longint early;
    longint late;
    longint seen;
    bounds(cycle, early, late);
    early -= latency_ns + slack_ns;
    late = late - latency_ns + slack_ns;
    seen = longint'(stamp[31:30]) * 64'd1_000_000_000 + longint'(stamp[29:0]);
    expected = ((early + slack_ns) % WRAP_NS + WRAP_NS) % WRAP_NS;
    for (longint turn = early - early % WRAP_NS - WRAP_NS; turn <= late; turn += WRAP_NS) begin
      if (turn + seen >= early && turn + seen <= late) return 1'b1;
    end
    return 1'b0;
  endfunction

endclass
