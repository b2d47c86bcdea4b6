// =============================================================================
// sdr_tb_test_gate_hold_step.svh : hold_req_o kept through time steps
// =============================================================================

class sdr_tb_test_gate_hold_step extends sdr_tb_test_sched;

  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;

  localparam longint INCR_NS = 4;
  localparam longint HALF_NS = 1_000;
  localparam longint CYCLE_NS = 2_000;
  localparam longint AFTER_NS = 32;
  localparam longint BEFORE_NS = 288;
  localparam longint STEP_LOW_NS = -20_000;
  localparam longint STEP_HIGH_NS = 60_000;
  localparam longint FLOOR_NS = 100_000;
  localparam int SLOW_STEPS = 12;
  localparam int FAST_STEPS = 30;
  localparam longint LAND_CYCLES = 64;
  localparam longint REALIGN_CYCLES = 1_024;
  localparam longint SETTLE_CYCLES = 1_300;
  localparam longint ANCHOR_CYCLES = 3_000;
  localparam longint ANCHOR_SHIFTS = 64;

  // one step and what each port did across it
  longint step_write  [$];
  longint step_amount [$];
  longint keep_to     [TB_NMAC] [$];
  longint follow_from [TB_NMAC] [$];

  longint increment_cycle;
  int     steps_changed = 0;
  int     slow_steps_changed = 0;
  int     port_steps_changed = 0;
  int     port_steps_checked = 0;
  int     new_level_at_end = 0;
  int     edge_errors = 0;
  int     edges_checked = 0;
  longint realign_worst = 0;
  longint register_worst = 0;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // List and its hold level
  // ===========================================================================

  // [set-and-hold, all open, 1,000 ns][set-and-release, all open, 1,000 ns]
  function sdr_tb_gate_list hold_list();
    sdr_tb_gate_list list = new();
    list.enable = 1'b1;
    list.add(8'hFF, HALF_NS, sdr_tb_gate_list::OP_HOLD);
    list.add(8'hFF, HALF_NS, sdr_tb_gate_list::OP_RELEASE);
    list.cycle_time = CYCLE_NS;
    list.set_base(0);
    return list;
  endfunction

  function bit list_level(longint t);
    return (t % CYCLE_NS) < HALF_NS;
  endfunction

  function longint phase_of(longint t);
    return t % HALF_NS;
  endfunction

  // first cycle in which the event after the one in force at cycle c is due
  function longint next_event_cycle(longint c);
    longint t = (env.gm.sched_of_cycle(c) / HALF_NS + 1) * HALF_NS;
    return cycle_within(t, c, c + 1_000);
  endfunction

  // ===========================================================================
  // Pin edges against the list
  // ===========================================================================

  function void pin_edges(int port, longint first, longint last, ref longint cycles[$],
                          ref bit values[$]);
    cycles.delete();
    values.delete();
    foreach (env.gm.pin_cycle[port][i]) begin
      longint c = env.gm.pin_cycle[port][i];
      if (c < first) continue;
      if (c > last) break;
      cycles.push_back(c);
      values.push_back(env.gm.pin_value[port][i]);
    end
  endfunction

  // The model's own search can land on an earlier pass of the same time
  // when a backward step lies near, so the stretch is searched in halves.
  function longint cycle_within(longint t, longint first, longint last);
    longint low = first;
    longint high = last + 1;
    while (low < high) begin
      longint middle = (low + high) / 2;
      if (env.gm.sched_of_cycle(middle) >= t) high = middle;
      else low = middle + 1;
    end
    return low;
  endfunction

  // edges of the list hold in (first, last], in a stretch without a step
  function void list_edges(longint first, longint last, ref longint cycles[$], ref bit values[$]);
    longint t = (env.gm.sched_of_cycle(first) / HALF_NS + 1) * HALF_NS;
    longint stop = env.gm.sched_of_cycle(last);
    cycles.delete();
    values.delete();
    while (t <= stop) begin
      cycles.push_back(cycle_within(t, first, last));
      values.push_back(list_level(t));
      t += HALF_NS;
    end
  endfunction

  // Mismatches of hold_req_o with the list from first to last. An edge may
  // come up to slack cycles from its event, and first must lie clear of one.
  function int judge_stretch(int port, longint first, longint last, longint slack, bit quiet);
    longint want_cycle[$];
    bit     want_value[$];
    longint seen_cycle[$];
    bit     seen_value[$];
    int     off = 0;
    if (last <= first) return 0;
    list_edges(first, last, want_cycle, want_value);
    pin_edges(port, first + 1, last, seen_cycle, seen_value);
    if (env.gm.pin_at(port, first) != list_level(env.gm.sched_of_cycle(first))) begin
      off++;
      if (!quiet) begin
        env.report.error($sformatf(
                         "port %0d: hold_req_o is %0b at schedule time %0d ns, the list gives %0b",
                         port,
                         env.gm.pin_at(port, first),
                         env.gm.sched_of_cycle(first),
                         list_level(env.gm.sched_of_cycle(first))
                         ));
      end
    end
    foreach (seen_cycle[i]) begin
      bit matched = 1'b0;
      foreach (want_cycle[k]) begin
        if (want_value[k] == seen_value[i] && seen_cycle[i] >= want_cycle[k] - slack &&
            seen_cycle[i] <= want_cycle[k] + slack)
          matched = 1'b1;
      end
      if (!quiet) edges_checked++;
      if (matched) continue;
      off++;
      if (!quiet) begin
        edge_errors++;
        env.report.error($sformatf(
                         "port %0d: hold_req_o went to %0b at schedule time %0d ns, where the list has no such event",
                         port,
                         seen_value[i],
                         env.gm.sched_of_cycle(seen_cycle[i])
                         ));
      end
    end
    foreach (want_cycle[k]) begin
      bit matched = 1'b0;
      if (want_cycle[k] <= first + slack || want_cycle[k] >= last - slack) continue;
      foreach (seen_cycle[i]) begin
        if (want_value[k] == seen_value[i] && seen_cycle[i] >= want_cycle[k] - slack &&
            seen_cycle[i] <= want_cycle[k] + slack)
          matched = 1'b1;
      end
      if (matched) continue;
      off++;
      if (!quiet) begin
        edge_errors++;
        env.report.error($sformatf(
                         "port %0d: hold_req_o did not go to %0b at schedule time %0d ns",
                         port,
                         want_value[k],
                         env.gm.sched_of_cycle(want_cycle[k])
                         ));
      end
    end
    return off;
  endfunction

  // ===========================================================================
  // Time base
  // ===========================================================================

  // The increment write goes through the host model directly, because the
  // model needs the cycle in which the core took it.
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
  endtask

  function void move_increment(longint cycle);
    void'(env.gm.rate_cycle.pop_back());
    void'(env.gm.rate_incr.pop_back());
    void'(env.gm.rate_base_fp.pop_back());
    env.gm.rate_change(cycle, INCR_NS <<< 32);
  endfunction

  // No register tells the cycle from which the new increment applies. The
  // model takes the middle of the shifts after the write under which every
  // hold edge of every port since then lands in its exact cycle.
  function void anchor_increment();
    longint first = increment_cycle + LAND_CYCLES + 8;
    longint last = env.cycle - 4;
    longint fits [$];
    int     best = -1;
    int     best_off = 0;
    for (int shift = 0; shift <= ANCHOR_SHIFTS; shift++) begin
      int off = 0;
      move_increment(increment_cycle + shift);
      for (int p = 0; p < TB_NMAC; p++) begin
        off += judge_stretch(p, next_event_cycle(first) + 2, last, 0, 1'b1);
      end
      if (off == 0) fits.push_back(shift);
      if (best < 0 || off < best_off) begin
        best     = shift;
        best_off = off;
      end
    end
    if (fits.size() == 0) begin
      env.report.error($sformatf(
                       "no increment cycle within %0d cycles of the write places every hold edge, at best %0d off",
                       ANCHOR_SHIFTS,
                       best_off
                       ));
      move_increment(increment_cycle + best);
      return;
    end
    move_increment(increment_cycle + fits[fits.size()/2]);
    $display("NOTE gate_hold_step: the 4 ns increment is taken as applied %0d cycles after its write (%0d shifts fit)",
             fits[fits.size()/2], fits.size());
    env.report.figure("hold_step_increment_cycles", real'(fits[fits.size()/2]));
  endfunction

  // Steps back stop well clear of the base, so that the gates never stay
  // closed for a base ahead of the time (8.8).
  function longint pick_step();
    longint amount = longint'($urandom_range(int'(STEP_HIGH_NS - STEP_LOW_NS), 0)) + STEP_LOW_NS;
    if (now_sched() + amount < FLOOR_NS) amount = longint'($urandom_range(int'(STEP_HIGH_NS), 0));
    return amount;
  endfunction

  // ===========================================================================
  // One step
  // ===========================================================================

  task take_step(int index);
    longint        amount = pick_step();
    longint        target = AFTER_NS + 8 + longint'($urandom_range(int'(HALF_NS - BEFORE_NS - AFTER_NS - 80), 0));
    longint        write_cycle;
    longint        write_phase;
    longint        sched_prior;
    longint        seen;
    longint        want;
    int            watched = index % TB_NMAC;
    bit            busy_seen = 1'b0;
    longint        busy_last = -1;
    longint        idle_done = -1;
    bit            level   [TB_NMAC];
    bit     [31:0] status;
    sdr_tb_axil_op op = new();
    int            changed = 0;

    env.write_reg(REG_ADJ_NS, 32'(amount));

    // TIME_CMD is taken between 32 ns after an event and 288 ns before the next
    while (phase_of(now_sched()) < target || phase_of(now_sched()) > target + 32) env.wait_cycles(1);
    op.write = 1'b1;
    op.addr  = REG_TIME_CMD;
    op.data  = 32'h1;
    op.strb  = 4'hF;
    env.host.access(op);
    if (op.aborted || op.resp != SDR_RESP_OKAY) begin
      env.report.fail($sformatf("TIME_CMD write returned response %0d", op.resp));
    end
    write_cycle = op.taken_cycle;
    write_phase = phase_of(env.gm.sched_of_cycle(write_cycle));
    if (write_phase < AFTER_NS || write_phase > HALF_NS - BEFORE_NS) begin
      env.report.error($sformatf("step %0d: TIME_CMD was taken %0d ns after an event of the list",
                                 index, write_phase));
    end
    for (int p = 0; p < TB_NMAC; p++) level[p] = env.gm.pin_at(p, write_cycle);
    env.gm.time_step(write_cycle, amount);
    if (env.sb.clock == null) env.sb.clock = new(env.sb.time_zero_cycle);
    env.sb.clock.step(env.cycle, amount);
    step_write.push_back(write_cycle);
    step_amount.push_back(amount);

    // REALIGNING of one port, read back to back
    while (env.cycle < write_cycle + LAND_CYCLES + REALIGN_CYCLES + 64) begin
      longint issued = env.cycle;
      env.read_reg(gate_reg(watched, GATE_STATUS), status);
      if (status[STATUS_REALIGNING]) begin
        busy_seen = 1'b1;
        busy_last = issued;
      end else if (busy_seen) begin
        idle_done = env.cycle;
        break;
      end
    end
    if (!busy_seen) begin
      env.report.error($sformatf("step %0d: GATE_STATUS.REALIGNING of port %0d never read 1",
                                 index, watched));
    end else if (idle_done < 0) begin
      env.report.error($sformatf("step %0d: GATE_STATUS.REALIGNING of port %0d still 1 %0d cycles after the write",
                                 index, watched, env.cycle - write_cycle));
    end else if (idle_done - write_cycle > register_worst) begin
      register_worst = idle_done - write_cycle;
    end

    sched_prior = now_sched();
    read_sched(seen);
    want = now_sched();
    if (seen > want || seen < sched_prior - 200) begin
      env.report.error($sformatf("step %0d: SCHED reads %0d ns after a step of %0d ns, the model gives %0d ns",
                                 index, seen, amount, want));
    end
    while (env.cycle < write_cycle + SETTLE_CYCLES) env.wait_cycles(16);

    // the gates stay closed while the port realigns
    for (int p = 0; p < TB_NMAC; p++) begin
      longint closed = -1;
      longint reopen = -1;
      longint end_cycle;
      longint next;
      longint seen_cycle[$];
      bit     seen_value[$];
      foreach (sdr_tb_gate_probe_log::change_cycle[p][i]) begin
        longint c = sdr_tb_gate_probe_log::change_cycle[p][i];
        if (c < write_cycle) continue;
        if (closed < 0 && sdr_tb_gate_probe_log::change_gates[p][i] == 8'h00) closed = c;
        else if (closed >= 0 && sdr_tb_gate_probe_log::change_gates[p][i] != 8'h00) begin
          reopen = c;
          break;
        end
      end
      if (closed < 0 || reopen < 0) begin
        env.report.error($sformatf("step %0d: port %0d did not close and reopen its gates for the realignment",
                                   index, p));
        keep_to[p].push_back(write_cycle + LAND_CYCLES + REALIGN_CYCLES);
        follow_from[p].push_back(write_cycle + SETTLE_CYCLES);
        continue;
      end
      if (reopen - write_cycle > realign_worst) realign_worst = reopen - write_cycle;
      if (reopen > write_cycle + LAND_CYCLES + REALIGN_CYCLES) begin
        env.report.error($sformatf("step %0d: port %0d reopened its gates %0d cycles after the write",
                                   index, p, reopen - write_cycle));
      end

      // the level of the write cycle up to the end of the realignment
      end_cycle = reopen - 2;
      if (p == watched && busy_last > end_cycle) end_cycle = busy_last;
      pin_edges(p, write_cycle + 1, end_cycle, seen_cycle, seen_value);
      port_steps_checked++;
      if (seen_cycle.size() > 0) begin
        port_steps_changed++;
        changed++;
        env.report.error($sformatf(
                         "step %0d of %0d ns: port %0d hold_req_o went from %0b to %0b %0d cycles after the TIME_CMD write, %0d cycles before its gates reopened",
                         index,
                         amount,
                         p,
                         level[p],
                         seen_value[0],
                         seen_cycle[0] - write_cycle,
                         reopen - seen_cycle[0]
                         ));
      end

      // up to the next event either level may stand
      next = next_event_cycle(reopen);
      pin_edges(p, end_cycle + 1, next - 2, seen_cycle, seen_value);
      if (seen_cycle.size() > 1) begin
        env.report.error($sformatf("step %0d: port %0d hold_req_o changed %0d times between the realignment and the next event",
                                   index, p, seen_cycle.size()));
      end
      if (env.gm.pin_at(p, next - 2) != level[p]) new_level_at_end++;
      keep_to[p].push_back(end_cycle);
      follow_from[p].push_back(next + 2);
    end
    if (changed > 0) steps_changed++;
    if (changed > 0 && index < SLOW_STEPS) slow_steps_changed++;
    $display("NOTE gate_hold_step: step %0d of %0d ns taken %0d ns after an event, %0d ports changed level, port %0d realigning read up to %0d cycles",
             index, amount, write_phase, changed, watched, busy_last - write_cycle);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // Every MAC port runs the hold list with preemption active, first at the
  // reset increment and then at 4 ns a cycle, and the time base is stepped
  // between events of the list.
  virtual task body();
    longint first;

    env.watchdog = 400_000;
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      env.tx[p].pmac = 1'b1;
      write_bank(p, hold_list());
    end
    commit_gates();
    wait_takeover();
    first = next_event_cycle(env.cycle) + 2;
    env.write_reg(REG_ADJ_SEC_LO, 32'h0);
    env.write_reg(REG_ADJ_SEC_HI, 32'h0);

    for (int i = 0; i < SLOW_STEPS; i++) take_step(i);

    set_increment();
    env.wait_cycles(int'(ANCHOR_CYCLES));
    anchor_increment();
    for (int i = 0; i < FAST_STEPS; i++) take_step(SLOW_STEPS + i);

    // end the last stretch between two events
    env.wait_cycles(1_000);
    while (phase_of(now_sched()) < 400 || phase_of(now_sched()) > 600) env.wait_cycles(1);

    // the list from the first takeover on, apart from each step
    for (int p = 0; p < TB_NMAC; p++) begin
      longint from = first;
      foreach (step_write[k]) begin
        void'(judge_stretch(p, from, step_write[k] - 1, 1, 1'b0));
        from = follow_from[p][k];
      end
      void'(judge_stretch(p, from, env.cycle - 4, 1, 1'b0));
    end

    if (!env.gm.probe_seen) begin
      env.report.error("the gate probe on sdr_gcl gate_o is not bound, so the realignment cannot be seen");
    end
    env.gm.check_range(env.gm.epoch_from, env.cycle - 4);
    if (port_steps_checked == 0 || edges_checked == 0) env.report.error("no step or hold edge was checked");
    env.report.figure("hold_step_steps", real'(step_write.size()));
    env.report.figure("hold_step_steps_changed", real'(steps_changed));
    env.report.figure("hold_step_slow_steps_changed", real'(slow_steps_changed));
    env.report.figure("hold_step_port_steps_changed", real'(port_steps_changed));
    env.report.figure("hold_step_port_steps_checked", real'(port_steps_checked));
    env.report.figure("hold_step_new_level_at_end", real'(new_level_at_end));
    env.report.figure("hold_step_edges_checked", real'(edges_checked));
    env.report.figure("hold_step_edge_errors", real'(edge_errors));
    env.report.figure("hold_step_gate_errors", real'(env.gm.gate_error_cycles));
    env.report.figure("hold_step_reopen_cycles", real'(realign_worst));
    env.report.figure("hold_step_realigning_cycles", real'(register_worst));
  endtask

endclass
