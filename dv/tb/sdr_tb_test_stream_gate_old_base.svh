// =============================================================================
// sdr_tb_test_stream_gate_old_base.svh : 128 running stream gates replaced
// =============================================================================

class sdr_tb_test_stream_gate_old_base extends sdr_tb_test_stream_gate_verdicts;

  localparam int GATES = 256;
  localparam int CHANGED = 128;
  localparam int FIRST_HANDLE = 320;
  localparam longint STEP_NS = 64'd1_000_000_000;
  localparam longint BASE_BACK_NS = 3_000_000;
  localparam int REALIGN_LIMIT = 40_000;
  localparam int CLEAR_LIMIT = 20_000;
  localparam int LENGTH = 64;

  sdr_tb_stream_servo servo;
  int                 src          [2];
  int                 sink;
  bit         [47:0]  da           [$];
  longint             gate_cycle   [GATES];
  longint             gate_base    [GATES];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function longint interval_ns();
    return longint'($urandom_range(24_000, 10_000));
  endfunction

  // a base up to 3 ms before now
  function longint old_base();
    return sched_ns() - longint'($urandom_range(32'(BASE_BACK_NS), 0));
  endfunction

  virtual task body();
    bit     [31:0] lead;
    bit     [31:0] status;
    longint        committed;
    longint        first;
    longint        latest;
    longint        at;
    longint        took;
    longint        worst = 0;
    int            gates        [$];
    int            by_time      [$];
    int            late         [$];
    int            waited;
    int            sent = 0;

    env.watchdog = 1_200_000;
    env.learn_stations();
    src  = TB_NMAC > 4 ? '{8, 10} : '{0, 2};
    sink = TB_NMAC > 4 ? 9 : 1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // The time is stepped 1 s forward first, so that bases 3 ms back are
    // valid PTP times. Every record is realigned before a list is written.
    servo = new(env);
    env.model.stream.clock = servo.clock;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    servo.step(STEP_NS);
    env.wait_cycles(int'(sdr_tb_stream_clock::STEP_LATE) + 16);
    for (waited = 0; waited < REALIGN_LIMIT; waited += 64) begin
      env.read_reg(TB_REG_STATUS, status);
      if (!status[3]) break;
      env.wait_cycles(64);
    end
    if (waited >= REALIGN_LIMIT) env.report.fail("STATUS.STREAM_REALIGN stays set after the step");

    // every gate closed, in one commit
    for (int g = 0; g < GATES; g++) begin
      gate_cycle[g] = interval_ns();
      gate_base[g]  = old_base();
      gate_bank(g, gate_base[g], gate_cycle[g], '{1'b0}, '{-1}, '{gate_cycle[g]});
    end
    env.commit();
    commit_time(committed);
    latest = 0;
    for (int g = 0; g < GATES; g++) begin
      longint change = change_time(gate_base[g], gate_cycle[g], committed + longint'(lead));
      env.model.stream.gate_change_at(g, change);
      if (change > latest) latest = change;
    end
    while (sched_ns() < latest + 4_000) env.wait_cycles(64);
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);

    // Half the gates change, the lowest and the highest among them, and
    // 32 to 40 of them carry a stream each.
    for (int g = 1; g < GATES - 1; g++) gates.push_back(g);
    gates.shuffle();
    gates = gates[0:CHANGED-3];
    gates.push_back(0);
    gates.push_back(GATES - 1);
    gates.sort();
    first_handle = FIRST_HANDLE;
    streams      = $urandom_range(40, 32);
    for (int k = 0; k < streams; k++) begin
      bit [47:0] address;
      gated_stream(FIRST_HANDLE + k, gates[(k*(CHANGED-1)+(streams-1)/2)/(streams-1)], sink,
                   8'h60 + 8'(k), address);
      da.push_back(address);
    end

    // One commit opens them, each with a base of its own up to 3 ms back,
    // so their change times spread over one cycle of the new lists.
    foreach (gates[i]) begin
      int g = gates[i];
      gate_cycle[g] = interval_ns();
      gate_base[g]  = old_base();
      gate_bank(g, gate_base[g], gate_cycle[g], '{1'b1}, '{-1}, '{gate_cycle[g]});
    end
    env.commit();
    commit_time(committed);
    first  = -1;
    latest = 0;
    foreach (gates[i]) begin
      int g = gates[i];
      gate_change[g] = change_time(gate_base[g], gate_cycle[g], committed + longint'(lead));
      env.model.stream.gate_change_at(g, gate_change[g]);
      if (first < 0 || gate_change[g] < first) first = gate_change[g];
      if (gate_change[g] > latest) latest = gate_change[g];
    end
    $display("NOTE stream_gate_old_base: %0d gates committed at %0d ns, changes from %0d to %0d ns, %0d streams",
             CHANGED, committed, first, latest, streams);

    // frames of the streams far below the rate of the sink across the changes
    at = sched_ns() + 2_000;
    while (at < latest + 12_000) begin
      void'(send_at(src[sent%2], da[$urandom_range(streams - 1, 0)], at, LENGTH));
      sent++;
      at += longint'($urandom_range(160, 60));
    end

    // PENDING of each changed gate 1,024 cycles after its own change time
    foreach (gates[i]) begin
      int place = by_time.size();
      while (place > 0 && gate_change[by_time[place-1]] > gate_change[gates[i]]) place--;
      by_time.insert(place, gates[i]);
    end
    foreach (by_time[i]) begin
      int g = by_time[i];
      while (sched_ns() < gate_change[g] + bound_ns()) env.wait_cycles(4);
      gate_status(g, status);
      if (status[0]) late.push_back(g);
    end
    foreach (late[i]) begin
      int g = late[i];
      for (waited = 0; waited < CLEAR_LIMIT; waited += 16) begin
        gate_status(g, status);
        if (!status[0]) break;
        env.wait_cycles(16);
      end
      took = longint'(real'(sched_ns() - gate_change[g]) / incr_ns);
      if (took > worst) worst = took;
      env.report.error($sformatf(
                       "gate %0d PENDING %0d cycles after its change time %0d ns, clear %0s %0d cycles after it",
                       g,
                       TAKEOVER_BOUND,
                       gate_change[g],
                       status[0] ? "not yet" : "at most",
                       took
                       ));
    end
    $display("NOTE stream_gate_old_base: %0d frames sent, %0d gates PENDING past the bound", sent,
             late.size());
    env.report.figure("old_base_pending_late", real'(late.size()));
    env.report.figure("old_base_worst_takeover_cycles", real'(worst));

    // verdicts
    while (sched_ns() < latest + 14_000) env.wait_cycles(64);
    settle();
    judge_frames("old_base");
    check_realign("old_base", '{src[0], src[1]});
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);
    for (int k = 0; k < streams; k++) begin
      check_filter("old_base", FIRST_HANDLE + k, env.model.stream.ambiguous);
    end
  endtask

endclass
