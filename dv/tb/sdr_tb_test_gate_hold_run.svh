// =============================================================================
// sdr_tb_test_gate_hold_run.svh : hold events due in consecutive cycles
// =============================================================================

class sdr_tb_test_gate_hold_run extends sdr_tb_test_gate_hold_change;

  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;

  localparam longint INCR_NS = 4;
  localparam longint CYCLE_NS = 10_000;
  localparam longint OPEN_NS = 6_160;
  localparam longint SLOT_NS = 64;
  localparam int SLOTS = 60;
  localparam int PHASES = 3;
  localparam int SHOWN = 8;

  int     cycles_checked   = 0;
  int     events_checked   = 0;
  int     cycles_off       = 0;
  int     edges_checked    = 0;
  int     edges_early      = 0;
  int     edges_late       = 0;
  longint increment_cycle;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Lists
  // ===========================================================================

  function longint advance_of(int phase, int port);
    case ((phase + port) % 3)
      0:       return 3_000;
      1:       return 2_000;
      default: return 5_000;
    endcase
  endfunction

  function void add_slots(sdr_tb_gate_list list);
    for (int i = 0; i < SLOTS; i++) begin
      list.add(8'hFF, SLOT_NS,
               (i % 2 == 0) ? sdr_tb_gate_list::OP_HOLD : sdr_tb_gate_list::OP_RELEASE);
    end
  endfunction

  // [all open, set, 6,160 ns] ahead of the slots, no advance
  function sdr_tb_gate_list slots_last(longint base);
    sdr_tb_gate_list list = new();
    list.enable = 1'b1;
    list.add(8'hFF, OPEN_NS);
    add_slots(list);
    list.cycle_time = CYCLE_NS;
    list.set_base(base);
    return list;
  endfunction

  // the slots ahead of [all open, set, 6,160 ns], with one advance for both
  function sdr_tb_gate_list slots_first(longint base, longint advance);
    sdr_tb_gate_list list = new();
    list.enable          = 1'b1;
    list.hold_advance    = advance;
    list.release_advance = advance;
    add_slots(list);
    list.add(8'hFF, OPEN_NS);
    list.cycle_time = CYCLE_NS;
    list.set_base(base);
    return list;
  endfunction

  // ===========================================================================
  // Time base
  // ===========================================================================

  // The increment is written through the host model directly, because the
  // model needs the cycle in which the core took the write.
  task set_increment();
    sdr_tb_axil_op op = new();
    env.write_reg(REG_TIME_INCR_FRAC, 32'h0);
    op.write = 1'b1;
    op.addr  = REG_TIME_INCR_NS;
    op.data  = 32'(INCR_NS);
    op.strb  = 4'hF;
    env.host.access(op);
    if (op.aborted || op.resp != SDR_RESP_OKAY) begin
      env.report.fail($sformatf("TIME_INCR_NS write returned response %0d", op.resp));
    end
    increment_cycle = op.taken_cycle;
    env.gm.rate_change(increment_cycle, INCR_NS <<< 32);
    $display("NOTE gate_hold_run: TIME_INCR_NS write taken in cycle %0d, answered in cycle %0d",
             increment_cycle, env.cycle);
  endtask

  function void move_increment(longint cycle);
    void'(env.gm.rate_cycle.pop_back());
    void'(env.gm.rate_incr.pop_back());
    void'(env.gm.rate_base_fp.pop_back());
    env.gm.rate_change(cycle, INCR_NS <<< 32);
  endfunction

  // The new increment takes effect a few cycles after the write response
  // (9.1), and the host model does not see that edge exactly. The model
  // therefore takes the first cycle within 64 cycles
  // of the write at which every event of port 0 in the first cycle of the
  // late slots lands exactly. Those events lie 16 cycles apart, and every
  // later event must then land on the same time base.
  function void anchor_increment(longint first, sdr_tb_gate_list lists[$], longint changes[$]);
    sdr_tb_gate_list late    [$];
    longint          takeover[$];
    late.push_back(lists[0]);
    takeover.push_back(changes[0]);
    for (int shift = 0; shift <= 64; shift++) begin
      bit     level   [$];
      bit     pin     [$];
      longint taken   [$];
      longint last;
      int     off = 0;
      move_increment(increment_cycle + shift);
      last = env.gm.cycle_of_sched(changes[0] + CYCLE_NS, first);
      hold_model(first, last, late, takeover, level, taken);
      pin_levels(0, first, last, pin);
      foreach (level[i]) if (level[i] != pin[i]) off++;
      if (off == 0 && taken.size() > 0) begin
        $display(
            "NOTE gate_hold_run: the increment is taken as applied from cycle %0d, %0d cycles after the write",
            increment_cycle + shift + 1, shift + 1);
        env.report.figure("hold_run_increment_cycles", real'(shift + 1));
        return;
      end
    end
    move_increment(increment_cycle);
    env.report.error(
        "no increment cycle within 64 cycles of the write places the events of the late slots");
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // level of hold_req_o in every cycle from first to last
  function void pin_levels(int port, longint first, longint last, ref bit pin[$]);
    int edge_index = 0;
    bit level = 1'b0;
    pin.delete();
    for (longint c = first; c <= last; c++) begin
      while (edge_index < env.gm.pin_cycle[port].size() &&
             env.gm.pin_cycle[port][edge_index] <= c) begin
        level = env.gm.pin_value[port][edge_index];
        edge_index++;
      end
      pin.push_back(level);
    end
  endfunction

  function void level_edges(bit level[$], longint first, ref longint edges[$]);
    edges.delete();
    for (int i = 1; i < level.size(); i++) if (level[i] != level[i-1]) edges.push_back(first + i);
  endfunction

  // Every cycle from two cycles of the old list before the change time to
  // two cycles of the new list after it must match the model.
  function void judge_change(int port, int phase, longint change, longint late_start, longint first,
                             longint last, bit level[$], bit pin[$], longint taken[$]);
    longint from = env.gm.cycle_of_sched(change - 2 * CYCLE_NS, first);
    longint to = env.gm.cycle_of_sched(change + 2 * CYCLE_NS, first);
    int     off = 0;
    int     shown = 0;
    longint first_off = 0;
    longint last_off = 0;
    if (change - 2 * CYCLE_NS < late_start) from = env.gm.cycle_of_sched(late_start, first);
    if (to > last) to = last;
    foreach (taken[i]) if (taken[i] >= from && taken[i] <= to) events_checked++;
    for (longint c = from; c <= to; c++) begin
      bit     want = level[c-first];
      bit     seen = pin[c-first];
      longint sched = env.gm.sched_of_cycle(c);
      longint offset = sched - change;
      cycles_checked++;
      if (seen == want) continue;
      if (off == 0) begin
        first_off = offset;
        env.report.error($sformatf(
                         "port %0d: hold_req_o is %0b at Tc %0d ns (schedule time %0d ns), expected %0b",
                         port,
                         seen,
                         offset,
                         sched,
                         want
                         ));
      end
      if (port == 0 && shown < SHOWN) begin
        $display(
            "NOTE gate_hold_run: port 0 change %0d at Tc %0d ns (cycle %0d) reads %0b, expected %0b",
            phase, offset, c, seen, want);
        shown++;
      end
      last_off = offset;
      off++;
    end
    cycles_off += off;
    $display(
        "NOTE gate_hold_run: port %0d change %0d at %0d ns, advance %0d ns: %0d of %0d cycles off, from Tc %0d to Tc %0d ns",
        port, phase, change, advance_of(phase, port), off, to - from + 1, first_off, last_off);
  endfunction

  // No change of hold_req_o may come before the model's change of the same
  // rank over the whole run, which catches an event ahead of its cycle or
  // ahead of the cycle after the event before it.
  function void judge_order(int port, longint first, bit level[$], bit pin[$]);
    longint expected[$];
    longint seen    [$];
    int     count;
    level_edges(level, first, expected);
    level_edges(pin, first, seen);
    count = expected.size() < seen.size() ? expected.size() : seen.size();
    if (expected.size() != seen.size()) begin
      env.report.error($sformatf(
                       "port %0d: hold_req_o changed %0d times over the run, the model %0d",
                       port,
                       seen.size(),
                       expected.size()
                       ));
    end
    for (int j = 0; j < count; j++) begin
      edges_checked++;
      if (seen[j] > expected[j]) edges_late++;
      if (seen[j] >= expected[j]) continue;
      if (edges_early == 0) begin
        env.report.error($sformatf(
                         "port %0d: hold_req_o change %0d came at schedule time %0d ns, %0d cycles ahead of its event",
                         port,
                         j,
                         env.gm.sched_of_cycle(seen[j]),
                         expected[j] - seen[j]
                         ));
      end
      edges_early++;
    end
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  // Every MAC port runs the late slots and then, from a boundary, the early
  // slots, three times, each port with its own advance in each round. The
  // early slots of the new list fall due before the change time and must
  // follow the last release of the old list one per cycle.
  virtual task body();
    sdr_tb_gate_list lists      [TB_NMAC] [$];
    longint          changes    [TB_NMAC] [$];
    longint          switches   [      $];
    longint          late_starts[      $];
    longint          base;
    longint          first;
    longint          last;

    env.watchdog = 2_000_000;
    set_increment();
    base = longint'($urandom_range(int'(now_sched() / 2), 0));

    for (int phase = 0; phase < PHASES; phase++) begin

      // late slots
      for (int p = 0; p < TB_NMAC; p++) begin
        sdr_tb_gate_list list = slots_last(base);
        write_bank(p, list);
        env.tx[p].pmac = 1'b1;
        lists[p].push_back(list);
      end
      commit_gates();
      for (int p = 0; p < TB_NMAC; p++) changes[p].push_back(env.gm.change_time(p));
      if (phase == 0) first = env.gm.cycle_of_sched(changes[0][0], env.cycle) - 64;
      late_starts.push_back(changes[0][$]);
      wait_takeover();

      // early slots from a boundary of the late slots
      for (int p = 0; p < TB_NMAC; p++) begin
        sdr_tb_gate_list list = slots_first(base, advance_of(phase, p));
        write_bank(p, list);
        lists[p].push_back(list);
      end
      commit_gates();
      for (int p = 0; p < TB_NMAC; p++) changes[p].push_back(env.gm.change_time(p));
      switches.push_back(changes[0][$]);
      if ((changes[0][$] - changes[0][$-1]) % CYCLE_NS != 0) begin
        env.report.error(
            $sformatf("change time %0d ns is not a boundary of the list before it", changes[0][$]));
      end
      wait_takeover();
      while (now_sched() < switches[$] + 2 * CYCLE_NS + 1_000) env.wait_cycles(64);
    end
    last = env.cycle - 2;
    anchor_increment(first, lists[0], changes[0]);

    // judge every port against the list-order model
    for (int p = 0; p < TB_NMAC; p++) begin
      bit     level[$];
      bit     pin  [$];
      longint taken[$];
      hold_model(first, last, lists[p], changes[p], level, taken);
      pin_levels(p, first, last, pin);
      foreach (switches[k])
      judge_change(p, k, switches[k], late_starts[k], first, last, level, pin, taken);
      judge_order(p, first, level, pin);
    end

    if (cycles_checked == 0 || events_checked == 0) begin
      env.report.error("no cycle or no hold event was checked");
    end
    env.report.figure("hold_run_cycles_checked", real'(cycles_checked));
    env.report.figure("hold_run_events_checked", real'(events_checked));
    env.report.figure("hold_run_cycles_off", real'(cycles_off));
    env.report.figure("hold_run_edges_checked", real'(edges_checked));
    env.report.figure("hold_run_edges_early", real'(edges_early));
    env.report.figure("hold_run_edges_late", real'(edges_late));
  endtask

endclass
