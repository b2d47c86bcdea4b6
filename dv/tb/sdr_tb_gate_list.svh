// =============================================================================
// sdr_tb_gate_list.svh : one port gate list with its parameters
// =============================================================================

class sdr_tb_gate_list;

  localparam int OP_SET = 0;
  localparam int OP_HOLD = 1;
  localparam int OP_RELEASE = 2;

  bit               enable;
  bit     [    7:0] idle_gates;
  longint           cycle_time;
  longint           cycle_ext;
  bit     [   47:0] base_sec;
  bit     [   29:0] base_ns;
  longint           hold_advance;
  longint           release_advance;
  bit     [    7:0] gates           [$];
  int               op              [$];
  longint           interval        [$];

  function new();
    idle_gates = 8'hFF;
  endfunction

  function sdr_tb_gate_list copy();
    sdr_tb_gate_list other = new();
    other.enable          = enable;
    other.idle_gates      = idle_gates;
    other.cycle_time      = cycle_time;
    other.cycle_ext       = cycle_ext;
    other.base_sec        = base_sec;
    other.base_ns         = base_ns;
    other.hold_advance    = hold_advance;
    other.release_advance = release_advance;
    other.gates           = gates;
    other.op              = op;
    other.interval        = interval;
    return other;
  endfunction

  function int length();
    return gates.size();
  endfunction

  function void add(bit [7:0] entry_gates, longint entry_interval, int entry_op = OP_SET);
    gates.push_back(entry_gates);
    interval.push_back(entry_interval);
    op.push_back(entry_op);
  endfunction

  // schedule time of the base, (seconds x 10^9 + ns) modulo 2^64
  function longint base();
    return longint'(base_sec) * 64'd1_000_000_000 + longint'(base_ns);
  endfunction

  // PTP time has no negative values, and the unsigned divide below would wrap.
  function void set_base(longint sched_ns);
    if (sched_ns < 0) $fatal(1, "gate list base %0d ns is negative", sched_ns);
    base_sec = 48'(sched_ns / 64'd1_000_000_000);
    base_ns  = 30'(sched_ns % 64'd1_000_000_000);
  endfunction

  // offset of entry i in its cycle, or -1 when it starts at or after the end
  function longint entry_start(int i);
    longint start = 0;
    for (int k = 0; k < i; k++) start += interval[k];
    return start < cycle_time ? start : -1;
  endfunction

  function int entry_at(longint phase);
    longint start = 0;
    for (int i = 0; i < gates.size(); i++) begin
      if (i == gates.size() - 1 || phase < start + interval[i]) return i;
      start += interval[i];
      if (start >= cycle_time) return i;
    end
    return gates.size() - 1;
  endfunction

  function bit [7:0] gates_at_phase(longint phase);
    if (!enable) return idle_gates;
    return gates[entry_at(phase)];
  endfunction

  // A list runs from one cycle before its base. Earlier times, which only a
  // backward step reaches, keep every gate closed.
  function longint first_start();
    return base() - cycle_time;
  endfunction

  function bit [7:0] gates_at_time(longint t);
    if (!enable) return idle_gates;
    if (t < first_start()) return 8'h00;
    return gates_at_phase((t - first_start()) % cycle_time);
  endfunction

  // start of the cycle that holds t, for t at or after first_start()
  function longint cycle_start_at(longint t);
    return first_start() + ((t - first_start()) / cycle_time) * cycle_time;
  endfunction

  // first cycle boundary at or after t
  function longint boundary_at_or_after(longint t);
    longint b = base();
    if (t <= b) return b;
    return b + ((t - b + cycle_time - 1) / cycle_time) * cycle_time;
  endfunction

  function string describe();
    string text = $sformatf("enable %0b, cycle %0d ns, ext %0d ns, base %0d ns, %0d entries",
                            enable, cycle_time, cycle_ext, base(), gates.size());
    return text;
  endfunction

endclass
