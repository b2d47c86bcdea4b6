// =============================================================================
// sdr_tb_test_gate_hold_change.svh : hold events across every list change
// =============================================================================

class sdr_tb_test_gate_hold_change extends sdr_tb_test_gate_short_takeover;

  // longest run of consecutive cycles off on one port
  int longest_run = 0;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // The events of each list follow those of the list it replaced, from the
  // entry at its change time. A hold that the old list raised falls at the
  // change time unless an event of the new list has set the level since.
  // The level of cycle c lands in level[c - first], and the cycle in which
  // each event takes effect in taken, in list order.
  function void hold_model(longint first, longint last, sdr_tb_gate_list lists[$],
                           longint changes[$], ref bit level[$], ref longint taken[$]);
    longint due          [$];
    bit     set          [$];
    int     owner        [$];
    longint part_due     [$];
    bit     part_set     [$];
    int     next = 0;
    int     change_index = 0;
    int     source = 0;
    bit     now_level = 1'b0;

    // events of every list in list order
    foreach (lists[k]) begin
      longint stop = (k + 1 < lists.size()) ? changes[k+1] : 64'h7FFF_FFFF_FFFF_FFFF;
      order_events(lists[k], changes[k], env.gm.sched_of_cycle(last), stop, part_due, part_set);
      foreach (part_due[i]) begin
        due.push_back(part_due[i]);
        set.push_back(part_set[i]);
        owner.push_back(k);
      end
    end

    // one event per cycle
    level.delete();
    taken.delete();
    for (longint c = first; c <= last; c++) begin
      longint sched = env.gm.sched_of_cycle(c);
      if (next < due.size() && due[next] <= sched) begin
        now_level = set[next];
        source    = owner[next];
        taken.push_back(c);
        next++;
      end
      while (change_index + 1 < changes.size() && changes[change_index+1] <= sched) begin
        change_index++;
        if (source < change_index) now_level = 1'b0;
      end
      level.push_back(now_level);
    end
  endfunction

  function int misses_across(int port, longint first, longint check, longint last,
                             sdr_tb_gate_list lists[$], longint changes[$]);
    bit     level     [$];
    longint taken     [$];
    int     edge_index = 0;
    int     missed = 0;
    bit     pin = 1'b0;
    int     run = 0;

    hold_model(first, last, lists, changes, level, taken);
    for (longint c = first; c <= last; c++) begin
      longint sched = env.gm.sched_of_cycle(c);
      bit     want = level[c-first];
      while (edge_index < env.gm.hold_cycle[port].size() &&
             env.gm.hold_cycle[port][edge_index] <= c) begin
        pin = env.gm.hold_value[port][edge_index];
        edge_index++;
      end
      if (c >= check && pin != want) begin
        if (missed == 0) begin
          env.report.error($sformatf(
                           "port %0d: hold_req_o is %0b at schedule time %0d ns, expected %0b",
                           port,
                           pin,
                           sched,
                           want
                           ));
        end
        missed++;
        run++;
        if (run > longest_run) longest_run = run;
      end else begin
        run = 0;
      end
    end
    return missed;
  endfunction

  // The lists of gate_short_takeover, compared in every cycle from 4,000 ns
  // after the first takeover to the end, across the three later changes.
  // Each list has its own advance, so the first events of a new list can
  // fall before the last events of the old one.
  virtual task body();
    sdr_tb_gate_list lists   [TB_NMAC] [$];
    longint          changes [TB_NMAC] [$];
    longint          first;
    longint          check;
    longint          last;
    int              missed = 0;
    int              checked = 0;

    env.watchdog = 2_000_000;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int p = 0; p < TB_NMAC; p++) begin
        sdr_tb_gate_list list = round_list(round);
        write_bank(p, list);
        env.tx[p].pmac = 1'b1;
        lists[p].push_back(list);
      end
      commit_gates();
      for (int p = 0; p < TB_NMAC; p++) changes[p].push_back(env.gm.change_time(p));
      wait_takeover();
      if (round == 0) first = env.cycle;
      env.wait_cycles(8_000);
    end

    last  = env.cycle - 2;
    check = env.gm.cycle_of_sched(env.gm.sched_of_cycle(first) + 4_000, first);
    for (int p = 0; p < TB_NMAC; p++) begin
      missed += misses_across(p, first, check, last, lists[p], changes[p]);
      checked += int'(last - check + 1);
    end
    env.report.figure("hold_cycles_checked", real'(checked));
    env.report.figure("hold_cycles_off", real'(missed));
    env.report.figure("hold_longest_run_off", real'(longest_run));
  endtask

endclass
