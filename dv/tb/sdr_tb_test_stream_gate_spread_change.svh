// =============================================================================
// sdr_tb_test_stream_gate_spread_change.svh : half the stream gates replaced at once
// =============================================================================

class sdr_tb_test_stream_gate_spread_change extends sdr_tb_stream_test;

  localparam int GATES = 256;
  localparam int CHANGED = 128;
  localparam int STREAMS = 40;
  localparam int FIRST_HANDLE = 240;
  localparam int TAKEOVER_BOUND = 1_024;
  localparam int LENGTH = 64;

  int        src          [2];
  int        sink;
  bit [47:0] da           [STREAMS];
  longint    change       [GATES];
  longint    gate_cycle   [GATES];
  longint    gate_base    [GATES];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function longint interval_ns();
    return longint'($urandom_range(24_000, 10_000));
  endfunction

  virtual task body();
    bit     [31:0] lead;
    bit     [31:0] low;
    bit     [31:0] high;
    bit     [31:0] status;
    longint        commit_time;
    longint        first;
    longint        latest;
    longint        cycle;
    longint        base;
    longint        at;
    longint        limit;
    int            gates        [$];
    int            sent = 0;
    int            late = 0;

    env.watchdog = 2_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = TB_NMAC > 4 ? '{8, 10} : '{0, 2};
    sink = TB_NMAC > 4 ? 9 : 1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // every gate closed from a base of zero, in one commit
    for (int g = 0; g < GATES; g++) begin
      gate_cycle[g] = interval_ns();
      gate_bank(g, 0, gate_cycle[g], '{1'b0}, '{-1}, '{gate_cycle[g]});
    end
    env.commit();
    env.read_reg(20'h0_0088, low);
    env.read_reg(20'h0_008C, high);
    commit_time = longint'({high, low});
    for (int g = 0; g < GATES; g++) begin
      cycle = gate_cycle[g];
      env.model.stream.gate_change_at(g, ((commit_time + longint'(lead) + cycle - 1) / cycle) *
                                      cycle);
    end
    while (sched_ns() < commit_time + longint'(lead) + 30_000) env.wait_cycles(64);
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);

    // half the gates change, and streams run through 40 of them
    for (int g = 0; g < GATES; g++) gates.push_back(g);
    gates.shuffle();
    gates = gates[0:CHANGED-1];
    gates.sort();
    for (int k = 0; k < STREAMS; k++) begin
      static_da(SDR_MAX_PORTS'(1) << sink, da[k], 8'h40 + 8'(k));
      null_stream(da[k], FIRST_HANDLE + k);
      filter(FIRST_HANDLE + k, 0, 1'b0, gates[k*CHANGED/STREAMS]);
    end

    // One commit opens the chosen gates, each with a base of its own in the
    // past, so their change times spread over one cycle of the new lists.
    foreach (gates[i]) begin
      gate_cycle[gates[i]] = interval_ns();
      gate_base[gates[i]]  = longint'($urandom_range(32'(sched_ns() / 1_000), 0)) * 1_000;
      gate_bank(gates[i], gate_base[gates[i]], gate_cycle[gates[i]], '{1'b1}, '{-1},
                '{gate_cycle[gates[i]]});
    end
    env.commit();
    env.read_reg(20'h0_0088, low);
    env.read_reg(20'h0_008C, high);
    commit_time = longint'({high, low});
    first = -1;
    latest = 0;
    foreach (gates[i]) begin
      int g = gates[i];
      base  = gate_base[g];
      cycle = gate_cycle[g];
      change[g] = base;
      if (commit_time + longint'(lead) > base) begin
        change[g] = base + ((commit_time + longint'(lead) - base + cycle - 1) / cycle) * cycle;
      end
      env.model.stream.gate_change_at(g, change[g]);
      if (first < 0 || change[g] < first) first = change[g];
      if (change[g] > latest) latest = change[g];
    end
    $display("NOTE stream_gate_spread_change: %0d gates committed at %0d ns, changes from %0d to %0d ns",
             CHANGED, commit_time, first, latest);

    // frames of the streams far below the rate of the sink across the changes
    at = sched_ns() + 10_000;
    while (at < latest + 12_000) begin
      int k = $urandom_range(STREAMS - 1, 0);
      void'(frame_at(src[sent%2], da[k], at, LENGTH, 0));
      sent++;
      at += longint'($urandom_range(160, 60));
    end

    // PENDING of every changed gate, from the bound after the latest change
    limit = longint'(real'(TAKEOVER_BOUND) * TB_INCR_NS);
    while (sched_ns() < latest + limit) env.wait_cycles(8);
    foreach (gates[i]) begin
      env.read_reg(REG_GATE + 20'(gates[i]) * 20'h80 + GATE_STATUS, status);
      if (status[0]) begin
        late++;
        env.report.error($sformatf(
                         "gate %0d PENDING at %0d ns, %0d ns after its change time %0d ns",
                         gates[i],
                         sched_ns(),
                         sched_ns() - change[gates[i]],
                         change[gates[i]]
                         ));
      end
    end
    $display("NOTE stream_gate_spread_change: %0d frames sent, %0d gates PENDING past the bound",
             sent, late);

    while (sched_ns() < latest + 14_000) env.wait_cycles(64);
    env.wait_drain();
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);
    for (int k = 0; k < STREAMS; k++) begin
      check_filter("spread_change", FIRST_HANDLE + k, env.model.stream.ambiguous);
    end
  endtask

endclass
