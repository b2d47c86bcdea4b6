// =============================================================================
// sdr_tb_test_stream_gate_verdicts.svh : stream gate verdict checks
// =============================================================================

class sdr_tb_test_stream_gate_verdicts extends sdr_tb_stream_test;

  localparam int TAKEOVER_BOUND = 1_024;
  localparam int SETTLE_CYCLES = 8_192;

  // handles of the streams under test and the gate of each
  int     first_handle;
  int     streams;
  int     stream_gate [int];
  bit     used_entry  [int];

  // the change time of each gate, or none for a steady list
  longint gate_change [int];
  real    incr_ns = TB_INCR_NS;

  // ===========================================================================
  // Tallies
  // ===========================================================================

  int     wrong_by_gate [int];
  int     judged;
  int     near_edge;
  int     passed_open;
  int     closed_shut;
  int     lost_open;
  int     leaked_closed;
  int     after_change;
  int     wrong_after_change;
  longint worst_after_change;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // the schedule time of a frame's last beat, as the model takes it
  function longint rx_sched(sdr_tb_frame frame);
    longint low;
    longint high;
    if (env.model.stream.clock == null) begin
      return longint'(real'(frame.last_cycle - env.model.stream.zero_cycle) * TB_INCR_NS);
    end
    env.model.stream.clock.bounds(frame.last_cycle, low, high);
    return high;
  endfunction

  // One frame whose last byte lands at a schedule time. The cycles to go
  // are counted at the increment in use, which frame_at takes as 1 ns per
  // 1,000 ps and so places late when the time base runs faster.
  function sdr_tb_frame send_at(int src, bit [47:0] da, longint at_ns, int length);
    sdr_tb_frame frame = env.make(src, da, length, 0, 1'b1, 12'd1);
    frame.ready_ps = env.now_ps + longint'(real'(at_ns - sched_ns()) * TB_MONO_PS / incr_ns) -
        longint'(length + 20) * byte_ps(src);
    env.send(frame);
    return frame;
  endfunction

  // The change time of a gate at or before a schedule time, or -1. Tests
  // with several changes of one gate override it.
  virtual function longint change_before(int gate, longint sched);
    if (!gate_change.exists(gate) || sched < gate_change[gate]) return -1;
    return gate_change[gate];
  endfunction

  // the takeover bound of 8.7 in ns at the increment in use
  function longint bound_ns();
    return longint'(real'(TAKEOVER_BOUND) * incr_ns);
  endfunction

  // ===========================================================================
  // Streams
  // ===========================================================================

  // A stream to the sink through a gate, in a free way of its set, so that
  // no two streams of a test share one stream identification entry.
  task gated_stream(int handle, int gate, int sink, bit [7:0] tag, output bit [47:0] da);
    int way;
    do begin
      static_da(SDR_MAX_PORTS'(1) << sink, da, tag);
      way = 0;
      while (way < TB_CFG.sid_ways &&
             used_entry.exists(sdr_tb_stream_host::set_index(da, 12'd1, 1'b0, way))) begin
        way++;
      end
    end while (way == TB_CFG.sid_ways);
    used_entry[sdr_tb_stream_host::set_index(da, 12'd1, 1'b0, way)] = 1'b1;
    stream_gate[handle] = gate;
    null_stream(da, handle, way);
    filter(handle, 0, 1'b0, gate);
  endtask

  // ===========================================================================
  // Frame verdicts
  // ===========================================================================

  // Every frame of the streams whose outcomes agree is held to the gate
  // state the model found at its rx_sched. Frames within the model's
  // tolerance of an edge have two outcomes and are only counted.
  function void judge_frames(string part);
    foreach (env.sb.frames[id]) begin
      sdr_tb_frame frame = env.sb.frames[id];
      int          handle;
      int          gate;
      bit          expect_pass;
      bit          seen_pass;
      bit          agree = 1'b1;
      longint      sched;
      longint      change;
      if (frame.lost || frame.outcomes.size() == 0 || !frame.outcomes[0].handle_valid) continue;
      handle = int'(frame.outcomes[0].handle);
      if (handle < first_handle || handle >= first_handle + streams) continue;
      gate        = stream_gate[handle];
      expect_pass = frame.outcomes[0].deliver != '0;
      foreach (frame.outcomes[i]) agree &= (frame.outcomes[i].deliver != '0) == expect_pass;
      if (!agree) begin
        near_edge++;
        continue;
      end

      judged++;
      seen_pass = frame.delivered != '0;
      sched     = rx_sched(frame);
      change    = change_before(gate, sched);
      if (expect_pass && seen_pass) passed_open++;
      if (!expect_pass && !seen_pass) closed_shut++;
      if (expect_pass && !seen_pass) lost_open++;
      if (!expect_pass && seen_pass) leaked_closed++;
      if (change >= 0) begin
        after_change++;
        if (expect_pass != seen_pass) begin
          wrong_after_change++;
          if (sched - change > worst_after_change) worst_after_change = sched - change;
        end
      end
      if (expect_pass != seen_pass) begin
        string seen = "dropped";
        string state = "closed";
        if (seen_pass) seen = "passed";
        if (expect_pass) state = "open";
        wrong_by_gate[gate] = wrong_by_gate.exists(gate) ? wrong_by_gate[gate] + 1 : 1;
        env.report.error($sformatf(
                         "%s: frame %0d of gate %0d (rx_sched %0d ns) %s while the gate is %s",
                         part,
                         frame.id,
                         gate,
                         sched,
                         seen,
                         state
                         ));
      end
    end

    $display("NOTE %s: %0d frames judged, %0d passed open, %0d dropped closed, %0d near an edge",
             part, judged, passed_open, closed_shut, near_edge);
    $display("NOTE %s: %0d dropped while open, %0d passed while closed", part, lost_open,
             leaked_closed);
    if (wrong_by_gate.num() != 0) begin
      string line = "";
      foreach (wrong_by_gate[g]) line = {line, $sformatf(" %0d:%0d", g, wrong_by_gate[g])};
      $display("NOTE %s: frames misjudged by gate (gate:frames)%s", part, line);
    end
    env.report.figure({part, "_frames_judged"}, real'(judged));
    env.report.figure({part, "_dropped_open"}, real'(lost_open));
    env.report.figure({part, "_passed_closed"}, real'(leaked_closed));
    if (after_change != 0) begin
      $display("NOTE %s: %0d frames at or after their gate's change time, %0d not judged by the new list, the latest %0d ns after it",
               part, after_change, wrong_after_change, worst_after_change);
      env.report.figure({part, "_wrong_after_change"}, real'(wrong_after_change));
      env.report.figure({part, "_worst_after_change_ns"}, real'(worst_after_change));
    end
  endfunction

  // Frames that a gate wrongly drops never leave, so the end of the traffic
  // is awaited without the drain check, which the end of the test makes.
  task settle(int cycles = SETTLE_CYCLES);
    bit idle;
    do begin
      idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
      env.wait_cycles(16);
    end while (!idle);
    env.wait_cycles(cycles);
  endtask

  // ===========================================================================
  // Counters and status
  // ===========================================================================

  // No stream gate may drop a frame as realigning without a step or cancel.
  task check_realign(string part, int ports[$]);
    longint count;
    longint total = 0;
    foreach (ports[i]) begin
      env.read_counter(ports[i], TB_CNT_DROP + int'(SDR_DROP_GATE_REALIGN), count);
      total += count;
      if (count != 0) begin
        env.report.error($sformatf("%s: port %0d counts %0d frames dropped as GATE_REALIGN", part,
                                   ports[i], count));
      end
    end
    $display("NOTE %s: %0d frames dropped as GATE_REALIGN", part, total);
    env.report.figure({part, "_gate_realign"}, real'(total));
  endtask

  task gate_status(int gate, output bit [31:0] status);
    env.read_reg(REG_GATE + 20'(gate) * 20'h80 + GATE_STATUS, status);
  endtask

  // schedule time of the last commit
  task commit_time(output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.read_reg(20'h0_0088, low);
    env.read_reg(20'h0_008C, high);
    value = longint'({high, low});
  endtask

  // the first boundary of a list at or after R (8.7)
  function longint change_time(longint base, longint cycle, longint reference_ns);
    if (reference_ns <= base) return base;
    return base + ((reference_ns - base + cycle - 1) / cycle) * cycle;
  endfunction

endclass
