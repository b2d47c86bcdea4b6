// =============================================================================
// sdr_tb_test_sched.svh : host steps shared by the gate and shaper tests
// =============================================================================

class sdr_tb_test_sched extends sdr_tb_test;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam bit [19:0] REG_SCHED_LO = 20'h0_0064;
  localparam bit [19:0] REG_SCHED_HI = 20'h0_0068;
  localparam bit [19:0] REG_ADJ_NS = 20'h0_0070;
  localparam bit [19:0] REG_ADJ_SEC_LO = 20'h0_0074;
  localparam bit [19:0] REG_ADJ_SEC_HI = 20'h0_0078;
  localparam bit [19:0] REG_TIME_CMD = 20'h0_007C;
  localparam bit [19:0] REG_COMMIT_TIME_LO = 20'h0_0088;
  localparam bit [19:0] REG_COMMIT_TIME_HI = 20'h0_008C;
  localparam bit [19:0] REG_SHAPERS = 20'h0_1800;
  localparam bit [19:0] REG_GATES = 20'h8_0000;

  localparam int GATE_ADMIN_CTRL = 'h000;
  localparam int GATE_ADMIN_LIST_LEN = 'h004;
  localparam int GATE_ADMIN_CYCLE_TIME = 'h008;
  localparam int GATE_ADMIN_CYCLE_EXT = 'h00C;
  localparam int GATE_ADMIN_BASE_NS = 'h010;
  localparam int GATE_ADMIN_BASE_SEC_LO = 'h014;
  localparam int GATE_ADMIN_BASE_SEC_HI = 'h018;
  localparam int GATE_ADMIN_HOLD_ADVANCE = 'h01C;
  localparam int GATE_ADMIN_RELEASE_ADVANCE = 'h020;
  localparam int GATE_OPER_CTRL = 'h040;
  localparam int GATE_OPER_LIST_LEN = 'h044;
  localparam int GATE_OPER_CYCLE_TIME = 'h048;
  localparam int GATE_STATUS = 'h080;
  localparam int GATE_CHANGE_TIME_LO = 'h084;
  localparam int GATE_CHANGE_TIME_HI = 'h088;
  localparam int GATE_CMD = 'h08C;
  localparam int GATE_ADMIN_LIST = 'h1000;
  localparam int GATE_OPER_LIST = 'h2000;

  localparam int STATUS_PENDING = 0;
  localparam int STATUS_REALIGNING = 1;
  localparam int STATUS_WRITTEN = 2;

  // CHANGE_TIME holds its previous value until the engine has computed the new one
  localparam int CHANGE_TIME_CYCLES = 140;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function bit [19:0] gate_reg(int port, int offset);
    return REG_GATES + 20'(port) * 20'h4000 + 20'(offset);
  endfunction

  function longint now_sched();
    return env.gm.sched_of_cycle(env.cycle);
  endfunction

  function longint frame_ns(int port, int length);
    return (longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(port) + 999) / 1000;
  endfunction

  // ===========================================================================
  // Admin banks and commits
  // ===========================================================================

  task write_bank(int port, sdr_tb_gate_list list);
    env.gm.host_from[port].push_back(env.cycle);
    write_params(port, list);
    for (int i = 0; i < list.length(); i++) write_entry(port, i, list.gates[i], list.op[i],
                                                         list.interval[i]);
    env.gm.host_to[port].push_back(env.cycle + 16);
    env.gm.admin[port] = list.copy();
    env.gm.bank_written(port);
  endtask

  task write_params(int port, sdr_tb_gate_list list, bit [1:0] expected = SDR_RESP_OKAY);
    env.expect_write(gate_reg(port, GATE_ADMIN_CTRL), {16'h0, list.idle_gates, 7'h0, list.enable},
                     expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_LIST_LEN), 32'(list.length()), expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_CYCLE_TIME), 32'(list.cycle_time), expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_CYCLE_EXT), 32'(list.cycle_ext), expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_BASE_NS), 32'(list.base_ns), expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_BASE_SEC_LO), list.base_sec[31:0], expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_BASE_SEC_HI), 32'(list.base_sec[47:32]), expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_HOLD_ADVANCE), 32'(list.hold_advance), expected);
    env.expect_write(gate_reg(port, GATE_ADMIN_RELEASE_ADVANCE), 32'(list.release_advance),
                     expected);
  endtask

  task write_entry(int port, int index, bit [7:0] gates, int op, longint interval,
                   bit [1:0] expected = SDR_RESP_OKAY);
    bit [19:0] addr = gate_reg(port, GATE_ADMIN_LIST) + 20'(index) * 20'h8;
    env.expect_write(addr + 20'h4, 32'(interval), expected);
    env.expect_write(addr, {22'h0, 2'(op), gates}, expected);
  endtask

  task read_change_time(int port, output longint change);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(gate_reg(port, GATE_CHANGE_TIME_LO), low);
    env.read_reg(gate_reg(port, GATE_CHANGE_TIME_HI), high);
    change = longint'({high, low});
  endtask

  task read_sched(output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(REG_SCHED_LO, low);
    env.read_reg(REG_SCHED_HI, high);
    value = longint'({high, low});
  endtask

  // Commits the written banks and checks each change time against the model.
  task commit_gates();
    bit     [31:0] low;
    bit     [31:0] high;
    bit     [31:0] status;
    longint        commit_time;
    longint        now;
    env.commit_request();
    env.gm.commit_request();
    env.commit_wait();
    env.wait_cycles(CHANGE_TIME_CYCLES);
    env.read_reg(REG_COMMIT_TIME_LO, low);
    env.read_reg(REG_COMMIT_TIME_HI, high);
    commit_time = longint'({high, low});
    now         = now_sched();
    if (commit_time > now || commit_time < now - 200_000) begin
      env.report.error($sformatf("COMMIT_TIME reads %0d ns, the schedule time is now %0d ns",
                                 commit_time, now));
    end
    for (int p = 0; p < TB_NMAC; p++) begin
      longint want = env.gm.commit_done(p, commit_time);
      longint seen;
      if (want < 0) continue;
      read_change_time(p, seen);
      if (seen != want) begin
        env.report.error($sformatf(
                         "port %0d: CHANGE_TIME reads %0d ns, expected %0d ns (commit at %0d ns)",
                         p,
                         seen,
                         want,
                         commit_time
                         ));
      end
      env.read_reg(gate_reg(p, GATE_STATUS), status);
      if (!status[STATUS_PENDING] && want > now_sched()) begin
        env.report.error($sformatf("port %0d: GATE_STATUS.PENDING is clear before the change time",
                                   p));
      end
    end
  endtask

  // waits until every pending change has taken over and its bank is free
  task wait_takeover();
    bit [31:0] status;
    for (int p = 0; p < TB_NMAC; p++) begin
      if (!env.gm.pending[p]) continue;
      while (now_sched() < env.gm.change_time(p) + 1_000) env.wait_cycles(64);
      env.wait_cycles(1024);
      env.read_reg(gate_reg(p, GATE_STATUS), status);
      if (status[STATUS_PENDING]) begin
        env.report.error($sformatf("port %0d: GATE_STATUS.PENDING still set 1,024 cycles after the change",
                                   p));
      end
      env.gm.settle(p, now_sched());
    end
  endtask

  task cancel(int port);
    env.write_reg(gate_reg(port, GATE_CMD), 32'h1);
    env.gm.cancel(port, now_sched());
  endtask

  // ===========================================================================
  // Time base, shapers and port settings
  // ===========================================================================

  task time_step(longint amount_ns);
    // signed operands only, so a backward step splits into negative parts
    longint    seconds = amount_ns / longint'(1_000_000_000);
    longint    nanos = amount_ns % longint'(1_000_000_000);
    longint    issue;
    longint    sched_prior;
    longint    seen;
    longint    want;
    bit [31:0] status;
    env.write_reg(REG_ADJ_NS, 32'(nanos));
    env.write_reg(REG_ADJ_SEC_LO, seconds[31:0]);
    env.write_reg(REG_ADJ_SEC_HI, 32'(seconds[47:32]));
    issue = env.cycle;
    env.write_reg(REG_TIME_CMD, 32'h1);
    env.gm.time_step(issue, amount_ns);

    // ingress timestamps follow the step as well
    if (env.sb.clock == null) env.sb.clock = new(env.sb.time_zero_cycle);
    env.sb.clock.step(env.cycle, amount_ns);
    env.wait_cycles(80);
    sched_prior = now_sched();
    read_sched(seen);
    want = now_sched();
    $display("NOTE SCHED reads %0d ns, the model gives %0d to %0d ns across the read", seen, sched_prior,
             want);
    if (seen > want || seen < want - 200) begin
      env.report.error($sformatf("SCHED reads %0d ns after a step of %0d ns, expected about %0d ns",
                                 seen, amount_ns, want));
    end
    for (int i = 0; i < 1100; i += 16) begin
      env.read_reg(TB_REG_STATUS, status);
      if (!status[2]) return;
    end
    env.report.error("STATUS.PORT_REALIGN still set 1,024 cycles after a step");
  endtask

  task set_shaper(int port, int cls, bit enable, int slope_kbps);
    bit [19:0] addr = REG_SHAPERS + 20'(port) * 20'h40 + 20'(cls) * 20'h8;
    env.write_reg(addr + 20'h4, 32'(slope_kbps));
    env.write_reg(addr, 32'(enable));
  endtask

  task set_tx_latency(int port, int ns);
    env.write_reg(env.port_reg(port, TB_PORT_LATENCY), {16'(ns), 16'(env.model.rx_latency[port])});
    env.tx[port].tx_latency_ps = longint'(ns) * 1000;
  endtask

  // ===========================================================================
  // Lists
  // ===========================================================================

  // A list whose every cycle ends with all gates open long enough for the
  // longest frame, so no queue starves whatever the random entries close.
  function sdr_tb_gate_list random_list(int port, int entries, longint guard_ns,
                                        longint slot_min_ns, longint slot_max_ns, longint base);
    sdr_tb_gate_list list = new();
    longint          total = 0;
    list.enable = 1'b1;
    for (int i = 0; i < entries; i++) begin
      longint interval = longint'($urandom_range(int'(slot_max_ns), int'(slot_min_ns)));
      list.add(8'($urandom), interval);
      total += interval;
    end
    list.add(8'hFF, guard_ns);
    list.cycle_time = total + guard_ns;
    list.set_base(base);
    return list;
  endfunction

  function longint guard_ns(int port);
    return frame_ns(port, 1522) + 2_000;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // frames of the given classes from src to the station of dst at a share of
  // the line rate, starting at a chosen time
  function void offer_classes(int src, int dst, int count, int load_percent, int low, int high,
                              bit [7:0] classes, longint start_ps = -1, bit preemptable = 1'b0);
    longint at = start_ps < 0 ? env.now_ps : start_ps;
    int     choices[$];
    for (int c = 0; c < 8; c++) if (classes[c]) choices.push_back(c);
    for (int i = 0; i < count; i++) begin
      int          length = pick_length(low, high);
      int          cls = choices[$urandom_range(choices.size() - 1, 0)];
      sdr_tb_frame frame = env.make(src, env.station[dst], length, cls, 1'b1, 12'd1, preemptable);
      frame.ready_ps = at;
      at += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(src) * 100 / load_percent;
      env.send(frame);
    end
  endfunction

  // the next MAC port of the same speed, never the CPU port
  function int mac_peer(int port);
    for (int step = 1; step < TB_NMAC; step++) begin
      int other = (port + step) % TB_NMAC;
      if (TB_CFG.port_10g[other] == TB_CFG.port_10g[port]) return other;
    end
    return port;
  endfunction

  // frames needed to fill a span at a share of the line rate
  function int frames_for(int port, longint span_ns, int load_percent, int mean_length);
    longint per_frame = frame_ns(port, mean_length) * 100 / load_percent;
    return int'(span_ns / per_frame) + 1;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function void start_gate_checks();
    env.gm.active     = 1'b1;
    env.gm.probe_seen = sdr_tb_gate_probe_log::bound;
    env.gm.check_from = env.cycle;
    env.gm.epoch_from = env.cycle;
  endfunction

  // A gate test whose probe or wire checks saw nothing fails, because a check
  // that did not run must not pass.
  function void finish_gate_checks();
    if (!env.gm.probe_seen) begin
      env.report.error("the gate probe on sdr_gcl gate_o is not bound, so gate timing cannot be checked");
    end
    env.gm.check_range(env.gm.epoch_from, env.cycle - 4);
    env.gm.check_express_waits(env.gm.check_from, env.cycle - 4);
    if (env.gm.frames_checked == 0) env.report.error("no frame was checked against the gate lists");
    env.report.figure("gate_frames_checked", real'(env.gm.frames_checked));
    env.report.figure("gate_change_errors", real'(env.gm.gate_error_cycles));
    env.report.figure("gate_close_overruns", real'(env.gm.overruns));
    env.report.figure("gate_early_first_beats", real'(env.gm.early_starts));
    env.report.figure("gate_ttc_errors", real'(env.gm.ttc_errors));
    env.report.figure("gate_close_margin_ns", env.gm.worst_margin_ns);
    env.report.figure("express_opening_waits_checked", real'(env.gm.express_waits_checked));
    env.report.figure("express_opening_wait_cycles", real'(env.gm.express_wait_worst));
  endfunction

  // Openings where a frame waited, with the first beat within the bound of
  // 8.1. On a list whose classes open at most entry boundaries every wait
  // may see another opening, which 8.1 leaves without a bound.
  function void report_opening_wait();
    env.gm.measure_openings(env.gm.check_from, env.cycle - 4, 256);
    if (env.gm.openings_measured == 0 && env.gm.opening_restart_worst == 0)
      env.report.error("no frame waited at a gate opening on an idle port, so 8.1 was not checked");
    env.report.figure("opening_waits_checked", real'(env.gm.openings_measured));
    env.report.figure("opening_waits_skipped", real'(env.gm.openings_skipped));
    env.report.figure("opening_first_beat_cycles", real'(env.gm.opening_worst));
    env.report.figure("opening_first_beat_takeover_cycles", real'(env.gm.opening_takeover_worst));
    env.report.figure("opening_first_beat_restarted_cycles", real'(env.gm.opening_restart_worst));
  endfunction

  function void report_express_wait();
    longint worst = 0;
    longint tail = 0;
    longint bound = -1;
    for (int p = 0; p < TB_NMAC; p++) begin
      if (env.tx[p].express_wait_max > worst) worst = env.tx[p].express_wait_max;
      if (env.tx[p].express_wait_tail_max > tail) tail = env.tx[p].express_wait_tail_max;
      if (bound < 0 || env.tx[p].min_fragment_cycles() + 16 < bound)
        bound = env.tx[p].min_fragment_cycles() + 16;
    end
    env.report.figure("express_wait_cycles", real'(worst));
    env.report.figure("express_wait_tail_cycles", real'(tail));
    env.report.figure("express_wait_bound_cycles", real'(bound));
  endfunction

endclass
