// =============================================================================
// sdr_tb_test_reconfig.svh : random commits under full traffic
// =============================================================================

class sdr_tb_test_reconfig extends sdr_tb_test_sched;

  localparam int NUM_KEYS = 12;
  localparam longint HORIZON_NS = 20_000;
  localparam int FEED_CYCLES = 2_000;
  localparam int STREAM_REALIGN_LIMIT = 40_000;
  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;
  localparam int MAX_PPM = 200;
  localparam longint MAX_STEP_NS = 50_000;
  // step landing, port realignment and the change time computed after it
  localparam longint STEP_CHANGE_CYCLES = 64 + 1_024 + 140;
  localparam longint STEP_LAND_CYCLES = 64 + 8;

  sdr_tb_stream_servo                       servo;
  sdr_tb_reconf_streams                     streams;
  bit                                       stop;
  int                                       commits;
  longint                                   next_ps          [TB_NPORTS];

  // keys rewritten by the commits, each at a fixed FDB index
  bit                   [             47:0] key_mac          [ NUM_KEYS];
  int                                       key_index        [ NUM_KEYS];
  bit                   [SDR_MAX_PORTS-1:0] key_mask         [ NUM_KEYS];
  bit                                       key_valid        [ NUM_KEYS];
  int                                       fdb_writes;
  int                                       map_writes;
  int                                       sid_writes;
  int                                       port_gate_writes;
  int                                       past_bases;
  int                                       future_bases;
  int                                       hold_lists;
  int                                       near_bases;
  bit                                       port_gates;
  bit                                       trace;

  // A step and a commit never overlap between the request and the change
  // time the model computes, because the model cannot tell which of the two
  // landed first.
  bit                                       commit_busy;
  bit                                       step_busy;
  longint                                   step_issue;
  longint                                   committed_cycle  [  TB_NMAC];

  function new(sdr_tb_env env);
    super.new(env);
    port_gates = 1'b1;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Bulk traffic is a same-speed permutation below line rate. Frames to the
  // rewritten keys come from fast ports at a rate that still fits when a
  // deleted key floods to every 1 GbE port. Fast ports leave room for the
  // reconfigured streams, which go to fast ports only.
  function int bulk_load(int port);
    return TB_CFG.port_10g[port] ? 65 : 80;
  endfunction

  function int key_permille(int port);
    if (!TB_CFG.port_10g[port]) return 0;
    return TB_NMAC > 4 ? 5 : 20;
  endfunction

  function void feed(longint until_ps);
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (next_ps[p] < env.now_ps) next_ps[p] = env.now_ps;
      while (next_ps[p] < until_ps) begin
        sdr_tb_frame frame;
        int          length;
        int          pcp = $urandom_range(7, 0);
        int          share = bulk_load(p) * 10 + key_permille(p);
        frame = streams.next_frame(p, next_ps[p]);
        if (frame != null) begin
          length = frame.len();
        end else if ($urandom_range(share - 1, 0) < key_permille(p)) begin
          length = pick_length(60, 256);
          frame = env.make(p, key_mac[$urandom_range(NUM_KEYS-1, 0)], length, pcp, 1'b1, 12'd1,
                           pcp < 4);
        end else begin
          length = pick_length(60, 1518);
          frame  = env.make(p, env.station[peer(p)], length, pcp, 1'b1, 12'd1, pcp < 4);
        end
        frame.ready_ps = next_ps[p];
        next_ps[p] += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(p) * 1000 / share;
        env.send(frame);
      end
    end
  endfunction

  task feeder();
    while (!stop) begin
      feed(env.now_ps + HORIZON_NS * 1000);
      env.wait_cycles(FEED_CYCLES);
    end
  endtask

  // ===========================================================================
  // Time base
  // ===========================================================================

  // The servo steers and steps the time base as sdr_tb_stream_servo does,
  // and the gate model and the stream gate windows follow every change.
  task adjust(int ppm);
    real        incr;
    bit  [39:0] fixed;
    incr  = TB_INCR_NS * (1.0 + real'(ppm) * 1.0e-6);
    fixed = 40'(longint'(incr * 4294967296.0));
    servo.adjust(ppm);
    env.gm.rate_change(env.cycle, longint'(fixed));
  endtask

  task step(longint amount_ns);
    longint        seconds = amount_ns / 1_000_000_000;
    longint        issue;
    longint        landed;
    bit     [31:0] status;
    int            waited;
    while (commit_busy) env.wait_cycles(8);
    step_busy = 1'b1;
    env.write_reg(sdr_tb_stream_servo::REG_ADJ_NS, 32'(amount_ns % 1_000_000_000));
    env.write_reg(sdr_tb_stream_servo::REG_ADJ_SEC_LO, seconds[31:0]);
    env.write_reg(sdr_tb_stream_servo::REG_ADJ_SEC_HI, 32'(seconds[47:32]));
    issue      = env.cycle;
    step_issue = issue;
    streams.step_written(issue);
    env.write_reg(sdr_tb_stream_servo::REG_TIME_CMD, 32'h1);
    if (trace) $display("TRACE cycle %0d time step of %0d ns written", env.cycle, amount_ns);
    servo.clock.step(env.cycle, amount_ns);

    // The step lands at most STEP_EARLY cycles before its write and STEP_LATE
    // after it, and the time runs at less than 2 ns a cycle meanwhile.
    landed = env.cycle + sdr_tb_stream_clock::STEP_LATE;
    streams.step_landed(servo.clock.now_ns(issue + streams.STEP_LAND_CYCLES),
                        servo.clock.now_ns(landed) -
                            (landed - issue + sdr_tb_stream_clock::STEP_EARLY) * 2,
                        servo.clock.now_ns(landed));
    servo.steps++;
    env.gm.time_step(issue, amount_ns);
    fork
      begin
        env.wait_cycles(int'(STEP_LAND_CYCLES));
        step_busy = 1'b0;
      end
    join_none
    if (trace) begin
      for (int p = 0; p < TB_NMAC; p++) begin
        if (!env.gm.pending[p]) continue;
        $display("TRACE cycle %0d port %0d change moved to %0d ns (or %0d ns)", env.cycle, p,
                 env.gm.change_time(p), env.gm.alt_change[p]);
      end
    end
    env.wait_cycles(int'(streams.STEP_LAND_CYCLES) + 16);
    if (env.cycle < issue + STEP_CHANGE_CYCLES) env.wait_cycles(int'(issue + STEP_CHANGE_CYCLES - env.cycle));
    if (port_gates) adopt_changes();
    for (waited = 0; waited < STREAM_REALIGN_LIMIT; waited += 64) begin
      env.read_reg(TB_REG_STATUS, status);
      if (!status[3]) break;
      env.wait_cycles(64);
    end
    if (waited >= STREAM_REALIGN_LIMIT) begin
      env.report.error("STATUS.STREAM_REALIGN still set 32,768 cycles after a step");
    end
    streams.realign_done(env.cycle);
    check_sched("a step");
  endtask

  // A boundary near the step may or may not be the recomputed change time,
  // so the one CHANGE_TIME gives is kept.
  task adopt_changes();
    for (int p = 0; p < TB_NMAC; p++) begin
      longint seen;
      if (!env.gm.pending[p] || env.gm.spans[p].size() < 2 || committed_cycle[p] > step_issue) continue;
      read_change_time(p, seen);
      if (trace) $display("TRACE cycle %0d port %0d CHANGE_TIME %0d ns", env.cycle, p, seen);
      if (seen == env.gm.change_time(p) || env.gm.adopt_change(p, seen)) continue;
      env.report.error($sformatf(
                       "port %0d: CHANGE_TIME reads %0d ns after a step, the model gives %0d or %0d ns",
                       p,
                       seen,
                       env.gm.change_time(p),
                       env.gm.alt_change[p]
                       ));
    end
  endtask

  // the schedule time read back against the gate model and the servo clock
  task check_sched(string after);
    longint earliest = now_sched();
    longint seen;
    longint early;
    longint late;
    read_sched(seen);
    servo.clock.bounds(env.cycle, early, late);
    if (seen < earliest - 4 || seen > now_sched() + 4) begin
      env.report.error($sformatf(
                       "SCHED reads %0d ns after %s, the gate model gives %0d to %0d ns",
                       seen,
                       after,
                       earliest,
                       now_sched()
                       ));
    end
    if (trace) begin
      $display("TRACE cycle %0d SCHED %0d, gate model %0d, servo clock %0d to %0d", env.cycle,
               seen, now_sched(), early, late);
    end
  endtask

  function longint earliest_sched();
    longint early;
    longint late;
    servo.clock.bounds(env.cycle, early, late);
    return early;
  endfunction

  task steer();
    step(64'd5_000_000_000);
    while (!stop) begin
      env.wait_cycles($urandom_range(8_000, 2_000));
      if (stop) break;
      if ($urandom_range(2, 0) != 0) begin
        adjust($urandom_range(2 * MAX_PPM, 0) - MAX_PPM);
        env.wait_cycles(100);
        check_sched("an increment change");
      end else begin
        longint delta = longint'($urandom_range(MAX_STEP_NS, 1));
        if ($urandom_range(1, 0)) delta = -delta;
        step(delta);
      end
    end
  endtask

  // ===========================================================================
  // Forwarding keys, class maps and identification entries
  // ===========================================================================

  function sdr_fdb_entry_t key_entry(int k);
    return
    '{
        valid: key_valid[k],
        is_static: 1'b1,
        age: 2'd0,
        vid: 12'd1,
        mac: key_mac[k],
        mask: key_mask[k]
    }
    ;
  endfunction

  function void pick_keys(ref int used[$]);
    for (int k = 0; k < NUM_KEYS; k++) begin
      bit taken;
      do begin
        key_mac[k]   = k % 3 == 0 ? {8'h01, 8'h00, 8'h5E, 8'h7F, 16'($urandom)} :
                                    {8'h02, 8'hC0, 32'($urandom)};
        key_index[k] = env.model.free_way(key_mac[k], 12'd1);
        taken = key_index[k] < 0;
        foreach (used[j]) taken |= used[j] == key_index[k];
      end while (taken);
      used.push_back(key_index[k]);
      key_valid[k] = 1'b0;
      key_mask[k]  = '0;
    end
  endfunction

  task stage_keys();
    int count = $urandom_range(4, 1);
    for (int i = 0; i < count; i++) begin
      int k = $urandom_range(NUM_KEYS - 1, 0);
      key_valid[k] = $urandom_range(4, 0) != 0;
      key_mask[k]  = SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS;
      env.fdb_stage(key_index[k], key_entry(k));
      fdb_writes++;
    end
  endtask

  task stage_maps();
    for (int p = 0; p < TB_NMAC; p++) begin
      if ($urandom_range(3, 0) != 0) continue;
      env.set_preempt_map(p, 8'($urandom));
      map_writes++;
      if (trace) begin
        $display("TRACE cycle %0d port %0d PREEMPT_MAP %02h", env.cycle, p,
                 env.model.preempt_staged[p]);
      end
    end
  endtask

  // Entries keyed on the DA of the CPU station, the SA of a port station or
  // a rewritten key, in their set or in the CAM, with handles below those of
  // the reconfigured streams. The CPU port shows the handle of each frame.
  task stage_identification();
    int count = $urandom_range(3, 1);
    for (int i = 0; i < count; i++) begin
      bit [47:0] mac;
      bit        source;
      int        index;
      case ($urandom_range(
          2, 0
      ))
        0: begin
          mac    = env.station[TB_CPU];
          source = 1'b0;
        end
        1: begin
          mac    = env.station[pick_port(TB_CPU)];
          source = 1'b1;
        end
        default: begin
          mac    = key_mac[$urandom_range(NUM_KEYS - 1, 0)];
          source = 1'b0;
        end
      endcase
      if ($urandom_range(3, 0) == 0) index = sdr_tb_stream_host::CAM_BASE + $urandom_range(31, 0);
      else index = sdr_tb_stream_host::set_index(mac, 12'd1, source, $urandom_range(3, 0));

      // the entries of the reconfigured streams are rewritten only by their own writes
      foreach (streams.sid_index[k]) if (streams.sid_index[k] == index) index = -1;
      if (index < 0) continue;
      sdr_tb_stream_host::sid_stage(env, index, $urandom_range(3, 0) != 0, mac, 12'd1, source,
                                    $urandom_range(sdr_tb_reconf_streams::HANDLE_BASE - 1, 0));
      sid_writes++;
    end
  endtask

  // ===========================================================================
  // Port gate lists
  // ===========================================================================

  // Random entries close any classes for at most a fifth of the cycle, some
  // with set-and-hold, and the list ends with every gate open and the hold
  // released for the longest frame and more, so every queue drains. The hold
  // advance covers T(124), as 8.5 asks. Only the last entry releases, with no
  // advance, because a preempted frame resumes at the release whatever its
  // class gate then shows. The base lies in the past, on the reference time
  // of the commit or ahead of it.
  function sdr_tb_gate_list port_list(int port, longint now_ns);
    sdr_tb_gate_list list = new();
    longint          scale = byte_ps(port) / 800;
    longint          open_ns = guard_ns(port) * 4;
    longint          closed = 0;
    int              entries = $urandom_range(3, 1);
    bit              hold = $urandom_range(1, 0);
    list.enable = 1'b1;
    if (hold) list.hold_advance = frame_ns(port, 124) + longint'($urandom_range(1_500, 0));
    for (int i = 0; i < entries; i++) begin
      longint interval = longint'($urandom_range(600, 100)) * scale;
      int     op = hold ? $urandom_range(sdr_tb_gate_list::OP_HOLD, sdr_tb_gate_list::OP_SET) :
          sdr_tb_gate_list::OP_SET;
      list.add(8'($urandom), interval, op);
      closed += interval;
    end
    list.add(8'hFF, open_ns + closed * 4,
             hold ? sdr_tb_gate_list::OP_RELEASE : sdr_tb_gate_list::OP_SET);
    if (hold) hold_lists++;
    list.cycle_time = closed * 5 + open_ns;
    list.cycle_ext  = longint'($urandom_range(3, 0)) * list.cycle_time / 4;
    case ($urandom_range(
        2, 0
    ))
      0: begin
        longint back = longint'($urandom_range(30, 1)) * list.cycle_time;
        list.set_base(now_ns > back ? now_ns - back : now_ns % list.cycle_time);
        past_bases++;
      end
      1: begin
        list.set_base(now_ns + longint'(TB_CFG.config_change_lead_ns));
        near_bases++;
      end
      default: begin
        list.set_base(now_ns + longint'(TB_CFG.config_change_lead_ns) + longint'($urandom_range(
                      100_000, 0)));
        future_bases++;
      end
    endcase
    return list;
  endfunction

  function void trace_list(int port, sdr_tb_gate_list list);
    string entries = "";
    foreach (list.gates[i]) begin
      entries = {entries, $sformatf(" %02h/%0d/%0d", list.gates[i], list.interval[i], list.op[i])};
    end
    $display("TRACE cycle %0d port %0d bank: %s, hold %0d ns, release %0d ns, entries%s",
             env.cycle, port, list.describe(), list.hold_advance, list.release_advance, entries);
  endfunction

  task stage_port_gates();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list;
      if (env.gm.pending[p] || $urandom_range(3, 0) != 0) continue;
      list = port_list(p, now_sched());
      write_bank(p, list);
      port_gate_writes++;
      if (trace) trace_list(p, list);
    end
  endtask

  // a takeover confirmed by PENDING frees the bank for the next commit
  task poll_port_gates();
    for (int p = 0; p < TB_NMAC; p++) begin
      bit [31:0] status;
      if (!env.gm.pending[p] || now_sched() < env.gm.change_time(p)) continue;
      env.read_reg(gate_reg(p, GATE_STATUS), status);
      if (!status[STATUS_PENDING]) begin
        env.gm.settle(p, now_sched());
        if (trace) $display("TRACE cycle %0d port %0d no longer pending", env.cycle, p);
      end
    end
  endtask

  // ===========================================================================
  // Host
  // ===========================================================================

  task commit_all();
    bit     [31:0] low;
    bit     [31:0] high;
    bit            latched     [TB_NMAC];
    bit            any = 1'b0;
    longint        commit_time;
    while (step_busy) env.wait_cycles(8);
    commit_busy = 1'b1;
    for (int p = 0; p < TB_NMAC; p++) begin
      latched[p] = env.gm.written[p];
      any |= latched[p];
    end
    any |= streams.gates_written();
    streams.commit_request();
    env.gm.commit_request();
    env.commit_request();
    env.commit_wait();
    streams.commit_done();
    if (any) begin
      env.read_reg(REG_COMMIT_TIME_LO, low);
      env.read_reg(REG_COMMIT_TIME_HI, high);
      commit_time = longint'({high, low});
      for (int p = 0; p < TB_NMAC; p++) begin
        if (!latched[p]) continue;
        void'(env.gm.commit_done(p, commit_time));
        committed_cycle[p] = env.cycle;
        if (trace) begin
          $display("TRACE cycle %0d port %0d change at %0d ns, commit at %0d ns", env.cycle, p,
                   env.gm.change_time(p), commit_time);
        end
      end
      streams.commit_time(commit_time);
    end
    commit_busy = 1'b0;
    commits++;
  endtask

  task host_commits(int total);
    bit [31:0] version;
    for (int i = 0; i < total; i++) begin
      env.wait_cycles($urandom_range(2_500, 200));
      streams.poll_gates(earliest_sched());
      if (port_gates) poll_port_gates();
      if ($urandom_range(7, 0) != 0) stage_keys();
      if ($urandom_range(2, 0) == 0) stage_maps();
      if ($urandom_range(1, 0) == 0) stage_identification();
      streams.stage_random(now_sched());
      if (port_gates) stage_port_gates();
      if (trace) $display("TRACE cycle %0d commit %0d requested", env.cycle, i);
      commit_all();
      if (trace) $display("TRACE cycle %0d commit %0d seen done", env.cycle, i);
      if (i % 10 == 9) begin
        env.read_reg(TB_REG_CONFIG_VERSION, version);
        if (version != 32'(commits))
          env.report.error($sformatf("CONFIG_VERSION reads %0d after %0d commits", version, commits
                           ));
      end
    end
  endtask

  virtual task body();
    int total;
    int used       [$];
    int numbers;
    int duplicates;
    if (!$value$plusargs("commits=%d", total)) total = 50;
    trace        = $test$plusargs("trace");
    port_gates   = port_gates && !$test$plusargs("no_port_gates");
    env.watchdog = longint'(total) * 14_000 + 600_000;
    env.learn_stations();
    pick_keys(used);
    streams = new(env);
    streams.plan(used);
    streams.trace = trace;
    streams.fixed_gates = $test$plusargs("fixed_stream_gates");
    streams.fixed_states = $test$plusargs("single_state_gates");
    env.sb.hook = streams;
    for (int p = 0; p < TB_NMAC; p++) begin
      env.tx[p].pmac              = 1'b1;
      env.rx[p].split_preemptable = 1'b1;
    end
    servo = new(env);

    // first configuration of the streams, then traffic and the servo
    streams.setup();
    commit_all();
    if (port_gates) start_gate_checks();
    fork
      feeder();
      steer();
    join_none
    host_commits(total);
    stop = 1'b1;
    env.wait_drain();
    if (port_gates) finish_gate_checks();
    streams.check_listeners(env.report, numbers, duplicates);
    if (trace) streams.trace_drops();

    env.report.figure("reconfig_commits", real'(commits));
    env.report.figure("reconfig_frames_checked", real'(env.sb.rx_frames));
    env.report.figure("reconfig_copies_checked", real'(env.sb.tx_copies));
    env.report.figure("reconfig_frames_with_two_sets", real'(streams.frames_in_flight));
    env.report.figure("reconfig_mixed_copies", real'(env.sb.mixed_copies));
    env.report.figure("reconfig_fdb_writes", real'(fdb_writes));
    env.report.figure("reconfig_class_map_writes", real'(map_writes));
    env.report.figure("reconfig_stream_id_writes", real'(sid_writes + streams.sid_writes));
    env.report.figure("reconfig_filter_writes", real'(streams.filter_writes));
    env.report.figure("reconfig_meter_writes", real'(streams.meter_writes));
    env.report.figure("reconfig_stream_gate_writes", real'(streams.gate_writes));
    env.report.figure("reconfig_frer_map_writes", real'(streams.map_writes));
    env.report.figure("reconfig_recovery_writes", real'(streams.recovery_writes));
    env.report.figure("reconfig_generator_writes", real'(streams.generator_writes));
    env.report.figure("reconfig_port_gate_writes", real'(port_gate_writes));
    env.report.figure("reconfig_port_gate_past_bases", real'(past_bases));
    env.report.figure("reconfig_port_gate_near_bases", real'(near_bases));
    env.report.figure("reconfig_port_gate_future_bases", real'(future_bases));
    env.report.figure("reconfig_port_gate_hold_lists", real'(hold_lists));
    env.report.figure("reconfig_listener_numbers", real'(numbers));
    env.report.figure("reconfig_listener_passed_again", real'(duplicates));
    env.report.figure("reconfig_listener_remaps", real'(streams.remaps));
    env.report.figure("reconfig_match_writes", real'(streams.match_writes));
    env.report.figure("reconfig_metered_frames", real'(streams.meters.frames_metered));
    env.report.figure("reconfig_meter_splits", real'(streams.meters.frames_split));
    env.report.figure("reconfig_meter_branches_pruned", real'(streams.meters.branches_pruned));
    env.report.figure("reconfig_meters_lost", real'(streams.meters.meters_lost));
    env.report.figure("reconfig_open_class_frames", real'(streams.open_class_frames));
    env.report.figure("reconfig_servo_adjusts", real'(servo.adjusts));
    env.report.figure("reconfig_servo_steps", real'(servo.steps));
  endtask

endclass

// the same commits with the port gates left disabled
class sdr_tb_test_reconfig_streams extends sdr_tb_test_reconfig;

  function new(sdr_tb_env env);
    super.new(env);
    port_gates = 1'b0;
  endfunction

endclass
