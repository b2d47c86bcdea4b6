// =============================================================================
// sdr_tb_test_gate_hold_order.svh : hold events in list order on every cycle
// =============================================================================

class sdr_tb_test_gate_hold_order extends sdr_tb_test_sched;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // hold and release times of a list in list order, for the entries from the
  // cycle that holds from that start before stop, as far as to
  function void order_events(sdr_tb_gate_list list, longint from, longint to, longint stop,
                             ref longint due[$], ref bit set[$]);
    longint cycle_start = list.cycle_start_at(from);
    due.delete();
    set.delete();
    while (cycle_start < to + 10_000) begin
      for (int i = 0; i < list.length(); i++) begin
        longint offset = list.entry_start(i);
        if (offset < 0) break;
        if (list.op[i] == sdr_tb_gate_list::OP_SET) continue;
        if (cycle_start + offset >= stop) return;
        if (list.op[i] == sdr_tb_gate_list::OP_HOLD) begin
          due.push_back(cycle_start + offset - list.hold_advance);
          set.push_back(1'b1);
        end else begin
          due.push_back(cycle_start + offset - list.release_advance);
          set.push_back(1'b0);
        end
      end
      cycle_start += list.cycle_time;
    end
  endfunction

  // Each event takes effect in the first cycle whose schedule time is at or
  // after its time, and not before the cycle after the event ahead of it in
  // the list. hold_req_o is compared in that same cycle. The model runs from
  // cycle first and is compared from cycle check to cycle last. These tests
  // send no frames, so no overrun hold of the scheduler reaches the pin.
  function int misses(int port, longint first, longint check, longint last, longint due[$],
                      bit set[$]);
    int  next = 0;
    int  edge_index = 0;
    int  missed = 0;
    bit  level = 1'b0;
    bit  pin = 1'b0;
    for (longint c = first; c <= last; c++) begin
      longint sched = env.gm.sched_of_cycle(c);
      if (next < due.size() && due[next] <= sched) begin
        level = set[next];
        next++;
      end
      while (edge_index < env.gm.hold_cycle[port].size() &&
             env.gm.hold_cycle[port][edge_index] <= c) begin
        pin = env.gm.hold_value[port][edge_index];
        edge_index++;
      end
      if (c >= check && pin != level) begin
        if (missed == 0) begin
          env.report.error($sformatf(
                           "port %0d: hold_req_o is %0b at schedule time %0d ns, expected %0b",
                           port,
                           pin,
                           sched,
                           level
                           ));
        end
        missed++;
      end
    end
    return missed;
  endfunction

  // Part 1: pairs of a set-and-hold entry and a set-and-release entry whose
  // release, under the larger release advance, is due from 120 ns ahead of
  // its hold to 8 ns after it. Part 2: a long list of short set-and-hold
  // and set-and-release entries runs while a commit with a change time well
  // past the lead, and then its cancel, restart the hold walker.
  virtual task body();
    sdr_tb_gate_list lists[TB_NMAC];
    longint          due     [$];
    bit              set     [$];
    longint          first;
    longint          check;
    longint          last;
    longint          change;
    int              missed = 0;
    int              checked = 0;

    env.watchdog = 2_000_000;
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      list.enable          = 1'b1;
      list.hold_advance    = 1_000;
      list.release_advance = 3_000;
      for (int pair = 0; pair < 3; pair++) begin
        longint delta = (p == 0) ? longint'(pair * 64) - 120 : longint'($urandom_range(128, 0)) - 120;
        list.add(8'hFF, 2_000 + delta, sdr_tb_gate_list::OP_HOLD);
        list.add(8'hFF, 6_000, sdr_tb_gate_list::OP_RELEASE);
      end
      list.cycle_time = 0;
      foreach (list.interval[i]) list.cycle_time += list.interval[i];
      list.set_base(longint'($urandom_range(int'(now_sched() / 2), 0)));
      write_bank(p, list);
      env.tx[p].pmac = 1'b1;
      lists[p] = list;
    end
    commit_gates();
    wait_takeover();
    first = env.cycle;
    env.wait_cycles(int'(env.gm.cycle_of_sched(now_sched() + 30_000, env.cycle) - env.cycle));
    last = env.cycle - 2;
    check = env.gm.cycle_of_sched(env.gm.sched_of_cycle(first) + 6_000, first);
    for (int p = 0; p < TB_NMAC; p++) begin
      order_events(lists[p], env.gm.sched_of_cycle(first), env.gm.sched_of_cycle(last),
                   64'h7FFF_FFFF_FFFF_FFFF, due, set);
      missed += misses(p, first, check, last, due, set);
      checked += int'(last - check + 1);
    end

    // part 2
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      int entries = $urandom_range(256, 120);
      list.enable          = 1'b1;
      list.hold_advance    = longint'($urandom_range(5_000, 3_500));
      list.release_advance = longint'($urandom_range(5_000, 3_500));
      for (int i = 0; i < entries; i++) begin
        list.add(8'($urandom), longint'($urandom_range(64, 32)),
                 (i % 2 == 0) ? sdr_tb_gate_list::OP_HOLD : sdr_tb_gate_list::OP_RELEASE);
      end
      list.cycle_time = 0;
      foreach (list.interval[i]) list.cycle_time += list.interval[i];
      list.set_base(longint'($urandom_range(int'(now_sched() / 2), 0)));
      write_bank(p, list);
      lists[p] = list;
    end
    commit_gates();
    wait_takeover();
    env.wait_cycles(4_000);

    // a commit whose change time lies 20 us past the lead, then its cancel
    first  = env.cycle;
    change = now_sched() + TB_CFG.config_change_lead_ns + 30_000;
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      list.enable = 1'b1;
      list.add(8'hFF, 2_000, sdr_tb_gate_list::OP_SET);
      list.cycle_time = 2_000;
      list.set_base(change);
      write_bank(p, list);
    end
    env.wait_cycles(4_000);
    check = env.cycle;
    commit_gates();
    env.wait_cycles(6_000);
    for (int p = 0; p < TB_NMAC; p++) cancel(p);
    env.wait_cycles(6_000);
    last = env.cycle - 2;
    for (int p = 0; p < TB_NMAC; p++) begin
      order_events(lists[p], env.gm.sched_of_cycle(first), env.gm.sched_of_cycle(last),
                   64'h7FFF_FFFF_FFFF_FFFF, due, set);
      missed += misses(p, first, check, last, due, set);
      checked += int'(last - check + 1);
    end
    env.report.figure("hold_cycles_checked", real'(checked));
    env.report.figure("hold_cycles_off", real'(missed));
  endtask

endclass
