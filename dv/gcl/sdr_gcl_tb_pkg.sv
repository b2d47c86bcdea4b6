// =============================================================================
// sdr_gcl_tb_pkg.sv : gate list reference model of the gcl testbench
// =============================================================================

package sdr_gcl_tb_pkg;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // ===========================================================================
  // One list configuration, from its takeover to the next
  // ===========================================================================

  // The model follows the gate list rules of the specification: cycle k
  // starts at B + k x C, entry i at the sum of the intervals before it,
  // entries at or after the cycle end are skipped and the last one holds to
  // the cycle end. The old list ends at the next takeover, stretched over
  // the last boundary B_j when Tc - B_j is below the extension.
  class gcl_list;
    bit                    enable;
    bit              [7:0] gates;
    longint unsigned       base;
    longint unsigned       cycle;
    longint unsigned       ext;
    longint unsigned       hold_adv;
    longint unsigned       release_adv;
    int                    len;
    bit              [7:0] entry_gates   [256];
    bit              [1:0] entry_op      [256];
    longint unsigned       interval      [256];
    longint unsigned       start         [257];

    longint unsigned       takeover;
    longint unsigned       ends;
    bit                    stretched;
    longint unsigned       last_boundary;

    function new();
      enable = 0;
      gates = 8'hFF;
      len = 0;
      takeover = 0;
      ends = NEVER;
      stretched = 0;
    endfunction

    function void finish();
      start[0] = 0;
      for (int i = 0; i < len; i++) start[i+1] = start[i] + interval[i];
    endfunction

    function gcl_list copy();
      gcl_list other;
      other = new();
      other.enable = enable;
      other.gates = gates;
      other.base = base;
      other.cycle = cycle;
      other.ext = ext;
      other.hold_adv = hold_adv;
      other.release_adv = release_adv;
      other.len = len;
      for (int i = 0; i < 256; i++) begin
        other.entry_gates[i] = entry_gates[i];
        other.entry_op[i] = entry_op[i];
        other.interval[i] = interval[i];
      end
      other.finish();
      return other;
    endfunction

    // start of the cycle holding t, t at or after some boundary
    function longint unsigned cycle_start(longint unsigned t);
      if (t < base) begin
        return base - ((base - t + cycle - 1) / cycle) * cycle;
      end
      return base + ((t - base) / cycle) * cycle;
    endfunction

    // entry in force at phase (0 <= phase < C)
    function int entry_at(longint unsigned phase);
      int low, high, mid;
      low  = 0;
      high = len - 1;
      while (low < high) begin
        mid = (low + high + 1) / 2;
        if (start[mid] <= phase && start[mid] < cycle) low = mid;
        else high = mid - 1;
      end
      return low;
    endfunction

    function bit [7:0] plain_gates(longint unsigned t);
      longint unsigned cs;
      if (!enable) return gates;
      cs = cycle_start(t);
      return entry_gates[entry_at(t-cs)];
    endfunction

    function bit [7:0] gates_at(longint unsigned t);
      if (enable && stretched && t >= last_boundary) return plain_gates(last_boundary - 1);
      return plain_gates(t);
    endfunction

    // next entry start after t in this list alone, NEVER when disabled
    function longint unsigned next_change(longint unsigned t);
      longint unsigned cs, phase;
      int i;
      if (!enable) return NEVER;
      if (stretched && t >= last_boundary) return NEVER;
      cs = cycle_start(t);
      phase = t - cs;
      i = entry_at(phase);
      if (i + 1 < len && start[i+1] < cycle) return cs + start[i+1];
      return cs + cycle;
    endfunction

    // called when the next list takes over at tc
    function void close_at(longint unsigned tc);
      longint unsigned bj;
      ends = tc;
      if (!enable) return;
      bj = cycle_start(tc);
      last_boundary = bj;
      stretched = (tc != bj) && (tc - bj < ext);
    endfunction
  endclass

  // ===========================================================================
  // Per-port history of lists
  // ===========================================================================

  // A takeover is never undone: after a backward step the list in
  // operation stays, so the active list only moves forward.
  class gcl_port_model;
    gcl_list lists[$];
    int active;

    function new();
      gcl_list first;
      first = new();
      lists.push_back(first);
      active = 0;
    endfunction

    function void advance(longint unsigned t);
      while (active + 1 < lists.size() && t >= lists[active+1].takeover) active++;
    endfunction

    function gcl_list at(longint unsigned t);
      int i;
      i = active;
      while (i + 1 < lists.size() && t >= lists[i+1].takeover) i++;
      return lists[i];
    endfunction

    function void take(gcl_list next, longint unsigned tc);
      lists[$].close_at(tc);
      next.takeover = tc;
      lists.push_back(next);
    endfunction

    function bit [7:0] gates_at(longint unsigned t);
      return at(t).gates_at(t);
    endfunction

    // first time after t at which class c is closed, searched up to horizon
    function longint unsigned close_after(int c, longint unsigned t, longint unsigned horizon);
      longint unsigned now_t, next_t;
      gcl_list list;
      now_t = t;
      for (int n = 0; n < 100000; n++) begin
        list   = at(now_t);
        next_t = list.next_change(now_t);
        if (list.ends != NEVER && (next_t == NEVER || next_t > list.ends)) next_t = list.ends;
        if (next_t == NEVER || next_t > horizon) return NEVER;
        if (!gates_at(next_t) [c]) return next_t;
        now_t = next_t;
      end
      return NEVER;
    endfunction
  endclass

endpackage
