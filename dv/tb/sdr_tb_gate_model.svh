// =============================================================================
// sdr_tb_gate_model.svh : reference model of port gates and the time base
// =============================================================================

// One list in operation on a port, from its change time to the next one.
class sdr_tb_gate_span;

  sdr_tb_gate_list list;
  longint          start;
  longint          stop;
  longint          stretch_from;
  bit      [  7:0] stretch_gates;
  longint          commit_sched;

  function new(sdr_tb_gate_list list, longint start);
    this.list         = list;
    this.start        = start;
    this.stop         = 64'h7FFF_FFFF_FFFF_FFFF;
    this.stretch_from = -1;
    this.commit_sched = -1;
  endfunction

  function bit [7:0] gates_at(longint t);
    if (!list.enable) return list.idle_gates;
    if (stretch_from >= 0 && t >= stretch_from) return stretch_gates;
    return list.gates_at_time(t);
  endfunction

endclass

class sdr_tb_gate_model;

  localparam int NMAC = TB_NMAC;
  localparam longint INCR_FP = 64'h1_BD37_A6F5;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam longint STEP_WINDOW = 64 + 1024 + 64;
  localparam longint STEP_LATE = 96;
  // cycles from a step to the read of the recomputed change time
  localparam longint STEP_CHECK_CYCLES = 400;
  localparam longint HOLD_SLACK_NS = 5_100;
  // The time to close may be 16 cycles old, so a frame that close to the
  // limit may still be sent (8.5).
  localparam real OVERRUN_SLACK_NS = 2.0 + 16.0 * TB_MONO_PS / 1000.0;
  localparam longint TTC_HORIZON = 200_000;
  localparam longint TTC_SLACK_NS = 16 * 2 + 2;
  // a change time is known at most this long after commit done or after
  // the realignment of a step
  localparam longint CHANGE_KNOWN_CYCLES = 140;
  // opening to first beat (8.1), and the admin refill after a takeover (8.7)
  localparam longint OPENING_BASE_CYCLES = 30;
  localparam longint REFILL_CYCLES = 1024;

  sdr_tb_report             report;
  sdr_tb_scoreboard         sb;

  // time base: schedule time of env cycle c is (c - zero_cycle) x increment
  // plus the sum of the steps applied by then
  longint                   zero_cycle;
  longint                   step_cycle        [$];
  longint                   step_ns           [$];
  longint                   exempt_from       [$];
  longint                   exempt_to         [$];

  // increments set by a servo: from rate_cycle on, 32.32 ns per cycle
  longint                   rate_cycle        [$];
  longint                   rate_incr         [$];
  longint                   rate_base_fp      [$];

  // lists in operation and the admin banks
  sdr_tb_gate_span          spans             [NMAC] [$];
  sdr_tb_gate_list          admin             [NMAC];
  bit                       written           [NMAC];
  bit                       pending           [NMAC];
  longint                   alt_change        [NMAC];
  longint                   taken_change      [NMAC];
  longint                   config_lead;

  // observations
  bit                       active;
  bit                       probe_seen;
  longint                   check_from;
  longint                   epoch_from;
  longint                   timeline_from;
  longint                   now_cycle;
  longint                   step_decided;
  longint                   step_known;
  longint                   hold_cycle        [NMAC] [$];
  bit                       hold_value        [NMAC] [$];
  int                       hold_taken        [NMAC];
  longint                   pin_cycle         [NMAC] [$];
  bit                       pin_value         [NMAC] [$];
  bit                       pin_last          [NMAC];
  int                       frames_checked;
  int                       fragments_checked;
  int                       rest_fragments_checked;
  int                       skipped;
  real                      worst_margin_ns;
  longint                   gate_error_cycles;
  int                       ttc_errors;
  int                       overruns;
  int                       early_starts;
  int                       sent_class        [NMAC] [$];
  longint                   sent_cycle        [NMAC] [$];
  int                       sent_length       [NMAC] [$];
  longint                   sent_present      [NMAC] [$];
  longint                   sent_arrival      [NMAC] [$];
  longint                   sent_end          [NMAC] [$];
  longint                   sent_need_ns      [NMAC] [$];
  bit                       sent_pre          [NMAC] [$];
  bit                       sent_pmac         [NMAC] [$];
  longint                   sent_wire_start   [NMAC] [$];
  longint                   host_from         [NMAC] [$];
  longint                   host_to           [NMAC] [$];
  int                       openings_measured;
  int                       openings_skipped;
  longint                   opening_restart_worst;
  longint                   opening_worst;
  longint                   opening_takeover_worst;

  // express waits behind a preemptable frame, set by the MAC models
  bit                       pmac_now          [NMAC];
  longint                   fragment_wait     [NMAC];
  longint                   tail_wait         [NMAC];
  longint                   latency_ps        [NMAC];
  int                       express_waits_checked;
  longint                   express_wait_worst;

  function new(sdr_tb_report report, sdr_tb_scoreboard sb);
    this.report      = report;
    this.sb          = sb;
    this.config_lead = TB_CFG.config_change_lead_ns;
    reset_core(0);
  endfunction

  // ===========================================================================
  // Time base
  // ===========================================================================

  function void reset_core(longint zero);
    zero_cycle = zero;
    step_cycle.delete();
    step_ns.delete();
    exempt_from.delete();
    exempt_to.delete();
    rate_cycle.delete();
    rate_incr.delete();
    rate_base_fp.delete();
    for (int p = 0; p < NMAC; p++) begin
      sdr_tb_gate_list idle = new();
      sdr_tb_gate_span first = new(idle, 0);
      spans[p].delete();
      spans[p].push_back(first);
      admin[p]   = idle.copy();
      written[p] = 1'b0;
      pending[p] = 1'b0;
      alt_change[p] = -1;
      taken_change[p] = -1;
      hold_cycle[p].delete();
      hold_value[p].delete();
      hold_taken[p] = sdr_tb_gate_probe_log::hold_cycle[p].size();
      pin_cycle[p].delete();
      pin_value[p].delete();
      pin_last[p] = 1'b0;
    end
    check_from    = zero + 16;
    epoch_from    = zero + 16;
    timeline_from = zero;
  endfunction

  function longint offset_at(longint cycle);
    longint offset = 0;
    foreach (step_cycle[i]) if (cycle >= step_cycle[i]) offset += step_ns[i];
    return offset;
  endfunction

  // the segment of the rate changes that holds a cycle, or -1
  function int rate_segment(longint cycle);
    for (int i = rate_cycle.size() - 1; i >= 0; i--) if (cycle >= rate_cycle[i]) return i;
    return -1;
  endfunction

  // time since the zero cycle without steps, in 32.32 ns
  function longint free_fp(longint cycle);
    int i = rate_segment(cycle);
    if (i < 0) return (cycle - zero_cycle) * INCR_FP;
    return rate_base_fp[i] + (cycle - rate_cycle[i]) * rate_incr[i];
  endfunction

  function void rate_change(longint cycle, longint incr_fp);
    rate_base_fp.push_back(free_fp(cycle));
    rate_cycle.push_back(cycle);
    rate_incr.push_back(incr_fp);
  endfunction

  function longint sched_of_cycle(longint cycle);
    if (rate_cycle.size() > 0) return (free_fp(cycle) >>> 32) + offset_at(cycle);
    return ((cycle - zero_cycle) * INCR_FP >>> 32) + offset_at(cycle);
  endfunction

  // env time now_ps belongs to the cycle whose falling edge it is
  function real sched_of_ps(longint ps);
    real cycles = real'(ps) / TB_MONO_PS;
    longint cycle = longint'($floor(cycles));
    int segment = rate_segment(cycle);
    if (segment >= 0) begin
      return (real'(free_fp(cycle)) + (cycles - real'(cycle)) * real'(rate_incr[segment])) /
          4294967296.0 + real'(offset_at(cycle));
    end
    return (cycles - real'(zero_cycle)) * real'(INCR_FP) / 4294967296.0 + real'(offset_at(cycle));
  endfunction

  function longint cycle_of_sched(longint t, longint hint);
    longint cycle = hint;
    repeat (3) begin
      int segment = rate_segment(cycle);
      if (segment < 0) cycle = zero_cycle + ((t - offset_at(cycle)) <<< 32) / INCR_FP;
      else
        cycle = rate_cycle[segment] +
            (((t - offset_at(cycle)) <<< 32) - rate_base_fp[segment]) / rate_incr[segment];
    end
    while (sched_of_cycle(cycle) >= t && cycle > zero_cycle) cycle--;
    while (sched_of_cycle(cycle) < t) cycle++;
    return cycle;
  endfunction

  // The step lands within 64 cycles of its write, so gates and frames near it
  // are not judged until the engines have realigned.
  //
  // The timeline before the step is checked first, because afterwards only
  // the list in force and a pending change stay, whatever the new time.
  function void time_step(longint write_cycle, longint amount_ns);
    longint now = sched_of_cycle(write_cycle);
    if (active) check_range(epoch_from, write_cycle - 4);
    step_cycle.push_back(write_cycle + 32);
    step_ns.push_back(amount_ns);
    exempt_from.push_back(write_cycle - 2);
    exempt_to.push_back(write_cycle + STEP_WINDOW);
    epoch_from    = write_cycle + STEP_WINDOW;
    timeline_from = write_cycle - 2;
    step_decided  = sched_of_cycle(write_cycle + STEP_LATE);
    step_known    = sched_of_cycle(write_cycle + STEP_WINDOW + CHANGE_KNOWN_CYCLES);
    for (int p = 0; p < NMAC; p++) begin
      sdr_tb_gate_span last = spans[p][$];
      bit              changing = spans[p].size() > 1 && last.start > now;
      sdr_tb_gate_span current = changing ? spans[p][$-1] : last;
      current.start        = 0;
      current.stop         = NEVER;
      current.stretch_from = -1;
      current.commit_sched = -1;
      spans[p].delete();
      spans[p].push_back(current);
      alt_change[p]   = -1;
      taken_change[p] = -1;
      if (changing) begin
        // a takeover inside the landing window may come before the step
        if (last.start <= sched_of_cycle(write_cycle + STEP_LATE) - amount_ns) begin
          taken_change[p] = last.start;
          exempt_to[$]    = write_cycle + STEP_WINDOW + STEP_CHECK_CYCLES;
        end
        last.commit_sched = 0;
        spans[p].push_back(last);
        retime(p, last, sched_of_cycle(write_cycle + STEP_LATE) + config_lead, step_decided,
               step_known, write_cycle + STEP_LATE);
        alt_change[p] = last.list.boundary_at_or_after(now + amount_ns + config_lead);
        if (alt_change[p] == last.start) alt_change[p] = -1;
      end
    end
  endfunction

  function void check_range(longint first, longint last);
    if (last <= first) return;
    check_gates(first, last);
    check_hold(first, last);
    check_ttc(first, last);
  endfunction

  function bit exempt(longint cycle);
    foreach (exempt_from[i]) if (cycle >= exempt_from[i] && cycle <= exempt_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  function bit exempt_range(longint first, longint last);
    foreach (exempt_from[i]) if (last >= exempt_from[i] && first <= exempt_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Config change
  // ===========================================================================

  function void bank_written(int port);
    written[port] = 1'b1;
  endfunction

  function void commit_request();
    for (int p = 0; p < NMAC; p++) begin
      if (written[p]) begin
        pending[p] = 1'b1;
        written[p] = 1'b0;
      end
    end
  endfunction

  // returns the change time of the port, or -1 when nothing was latched
  function longint commit_done(int port, longint commit_time);
    sdr_tb_gate_list list;
    sdr_tb_gate_span span;
    longint          change;
    if (!pending[port]) return -1;
    list   = admin[port].copy();
    change = list.boundary_at_or_after(commit_time + config_lead);
    span   = new(list, change);
    span.commit_sched = commit_time;
    close_old(port, change, commit_time,
              commit_time + (CHANGE_KNOWN_CYCLES * INCR_FP >>> 32) + 1, now_cycle);
    spans[port].push_back(span);
    return change;
  endfunction

  // The old list ends at the change time, stretched or cut. A boundary
  // reached before the change time is known is cut. Between the commit or
  // step and the latest time the change is known, the engine may do either,
  // so the gates of that stretch are not judged.
  //
  // Schedule times are mapped to cycles from the landed cycle, which for a
  // step is the write cycle plus STEP_LATE. From the write cycle itself a
  // backward step maps the boundary to where that time passed before it.
  function void close_old(int port, longint change, longint decided, longint known,
                          longint landed_cycle);
    sdr_tb_gate_span old = spans[port][$];
    longint          boundary;
    old.stop         = change;
    old.stretch_from = -1;
    if (!old.list.enable || change <= old.list.base()) return;
    boundary = old.list.base() +
        ((change - old.list.base()) / old.list.cycle_time) * old.list.cycle_time;
    if (boundary < old.start || boundary <= decided) return;
    if (change == boundary || change - boundary >= old.list.cycle_ext || boundary <= old.start)
      return;
    if (boundary <= known) begin
      exempt_from.push_back(cycle_of_sched(boundary, landed_cycle) - 4);
      exempt_to.push_back(cycle_of_sched(change, landed_cycle) + 4);
      return;
    end
    old.stretch_from  = boundary;
    old.stretch_gates = old.gates_at(boundary - 1);
  endfunction

  function void retime(int port, sdr_tb_gate_span span, longint reference_time, longint decided,
                       longint known, longint landed_cycle);
    span.start = span.list.boundary_at_or_after(reference_time);
    spans[port].pop_back();
    close_old(port, span.start, decided, known, landed_cycle);
    spans[port].push_back(span);
  endfunction

  // The step lands within 64 cycles of its write, so a boundary in that
  // window may or may not be the new change time, and a change due in that
  // window may have taken over before the step. The one read is kept.
  function bit adopt_change(int port, longint seen);
    if (taken_change[port] >= 0 && seen == taken_change[port]) begin
      sdr_tb_gate_span taken = spans[port][$];
      taken.start        = 0;
      taken.stop         = NEVER;
      taken.stretch_from = -1;
      taken.commit_sched = -1;
      spans[port].delete();
      spans[port].push_back(taken);
      taken_change[port] = -1;
      alt_change[port]   = -1;
      return 1'b1;
    end
    if (alt_change[port] < 0 || seen != alt_change[port]) return 1'b0;
    retime(port, spans[port][$], seen, step_decided, step_known, now_cycle);
    alt_change[port] = -1;
    return 1'b1;
  endfunction

  function void cancel(int port, longint now);
    if (spans[port].size() > 1 && spans[port][$].start > now) begin
      void'(spans[port].pop_back());
      spans[port][$].stop         = NEVER;
      spans[port][$].stretch_from = -1;
    end
    pending[port] = 1'b0;
  endfunction

  // the bank has taken over when its change time has passed
  function void settle(int port, longint now);
    if (pending[port] && spans[port][$].start <= now) pending[port] = 1'b0;
  endfunction

  function longint change_time(int port);
    return spans[port][$].start;
  endfunction

  // ===========================================================================
  // Timeline queries
  // ===========================================================================

  function sdr_tb_gate_span span_at(int port, longint t);
    for (int i = spans[port].size() - 1; i > 0; i--) begin
      if (t >= spans[port][i].start) return spans[port][i];
    end
    return spans[port][0];
  endfunction

  function bit [7:0] gates_at(int port, longint t);
    return span_at(port, t).gates_at(t);
  endfunction

  // times in [from, to) where the gates may change, in order
  function void change_times(int port, longint from, longint to, ref longint times[$]);
    times.delete();
    foreach (spans[port][s]) begin
      sdr_tb_gate_span span = spans[port][s];
      longint          lo = span.start > from ? span.start : from;
      longint          hi = span.stop < to ? span.stop : to;
      longint          cycle_start;
      if (lo >= hi) continue;
      if (span.start >= from) times.push_back(span.start);
      if (!span.list.enable) continue;
      if (lo < span.list.first_start()) begin
        if (span.list.first_start() < hi) times.push_back(span.list.first_start());
        lo = span.list.first_start();
      end
      cycle_start = span.list.cycle_start_at(lo);
      while (cycle_start < hi) begin
        for (int i = 0; i < span.list.length(); i++) begin
          longint offset = span.list.entry_start(i);
          longint t = cycle_start + offset;
          if (offset < 0) break;
          if (t < lo || t >= hi) continue;
          if (span.stretch_from >= 0 && t >= span.stretch_from) continue;
          times.push_back(t);
        end
        cycle_start += span.list.cycle_time;
      end
    end
    times.sort();
  endfunction

  // first time after t at which class cls is closed, with the change-time cap
  function longint next_close(int port, int cls, longint t, longint horizon);
    longint times[$];
    longint close = NEVER;
    if (!gates_at(port, t)[cls]) return t;
    change_times(port, t + 1, t + horizon, times);
    foreach (times[i]) begin
      if (!gates_at(port, times[i])[cls]) begin
        close = times[i];
        break;
      end
    end
    foreach (spans[port][s]) begin
      sdr_tb_gate_span span = spans[port][s];
      if (span.commit_sched >= 0 && span.commit_sched <= t && span.start > t && span.start < close)
        close = span.start;
    end
    return close;
  endfunction

  // the close in force at t, for a fragment that starts behind it
  function longint last_close(int port, int cls, longint t);
    longint times[$];
    change_times(port, t - 1_000_000, t + 1, times);
    for (int i = times.size() - 1; i >= 0; i--) begin
      if (times[i] <= t && !gates_at(port, times[i])[cls] && gates_at(port, times[i] - 1)[cls])
        return times[i];
    end
    return t;
  endfunction

  // hold request rises and falls, each a programmed time and a level
  function void hold_events(int port, longint from, longint to, ref longint times[$],
                            ref bit levels[$]);
    times.delete();
    levels.delete();
    foreach (spans[port][s]) begin
      sdr_tb_gate_span span = spans[port][s];
      longint          lo = span.start > from ? span.start : from;
      longint          cycle_start;
      if (!span.list.enable || lo >= span.stop) continue;
      if (lo < span.list.first_start()) lo = span.list.first_start();
      cycle_start = span.list.cycle_start_at(lo);
      while (cycle_start < span.stop && cycle_start < to + 10_000) begin
        for (int i = 0; i < span.list.length(); i++) begin
          longint offset = span.list.entry_start(i);
          longint t = cycle_start + offset;
          longint at;
          if (offset < 0) break;
          if (t < span.start || t >= span.stop) continue;
          if (span.stretch_from >= 0 && t >= span.stretch_from) continue;
          if (span.list.op[i] == sdr_tb_gate_list::OP_HOLD) begin
            at = t - span.list.hold_advance;
            if (at >= from && at < to) begin
              times.push_back(at);
              levels.push_back(1'b1);
            end
          end else if (span.list.op[i] == sdr_tb_gate_list::OP_RELEASE) begin
            at = t - span.list.release_advance;
            if (at >= from && at < to) begin
              times.push_back(at);
              levels.push_back(1'b0);
            end
          end
        end
        cycle_start += span.list.cycle_time;
      end
    end
  endfunction

  // ===========================================================================
  // Observations
  // ===========================================================================

  // The list hold is read from gate_o by the probe. hold_req_o adds the
  // overrun hold of the dispatcher to it (8.6).
  function void step(longint cycle, bit [SDR_MAX_MAC_PORTS-1:0] hold_pins);
    now_cycle = cycle;
    for (int p = 0; p < NMAC; p++) begin
      while (hold_taken[p] < sdr_tb_gate_probe_log::hold_cycle[p].size()) begin
        hold_cycle[p].push_back(sdr_tb_gate_probe_log::hold_cycle[p][hold_taken[p]]);
        hold_value[p].push_back(sdr_tb_gate_probe_log::hold_value[p][hold_taken[p]]);
        hold_taken[p]++;
      end
      if (hold_pins[p] != pin_last[p]) begin
        pin_cycle[p].push_back(cycle);
        pin_value[p].push_back(hold_pins[p]);
        pin_last[p] = hold_pins[p];
      end
    end
  endfunction

  // Every fragment of a frame must lie inside an open window of its class,
  // and no frame started under one list may reach past the change time.
  function void frame_on_wire(int port, sdr_tb_frame frame, bit preemptable, longint starts[$],
                              longint ends[$], longint first_seen, longint present_seen,
                              int length);
    int     cls = frame.cls;
    longint first_cycle = first_seen - 1;
    longint present = present_seen - 1;
    bit     opened;
    if (port < NMAC) begin
      sent_class[port].push_back(cls);
      sent_cycle[port].push_back(first_cycle);
      sent_length[port].push_back(length);
      sent_present[port].push_back(present);
      sent_arrival[port].push_back(frame.last_cycle);
      sent_end[port].push_back(ends.size() > 0 ? longint'(ends[$] / TB_MONO_PS) : present);
      sent_need_ns[port].push_back(ends.size() > 0 ?
                                   (ends[$] - longint'(real'(present) * TB_MONO_PS)) / 1000 : 0);
      sent_pre[port].push_back(preemptable);
      sent_pmac[port].push_back(pmac_now[port]);
      sent_wire_start[port].push_back(starts.size() > 0 ? longint'(starts[0] / TB_MONO_PS) :
                                      present);
    end
    if (!active || port >= NMAC || first_cycle < check_from) return;
    if (frame.cls_open) begin
      skipped++;
      return;
    end
    if (exempt_range(present - 2, first_seen + 2)) begin
      skipped++;
      return;
    end

    // The timeline before the last step is gone, so a frame that started
    // under it and ends after the step is not judged.
    if (present - 2 < timeline_from) begin
      skipped++;
      return;
    end
    frames_checked++;

    // the first beat is judged when it was offered, as the MAC may take it later
    opened = 1'b0;
    for (longint c = present - 1; c <= present + 1; c++) begin
      opened |= gates_at(port, sched_of_cycle(c))[cls];
    end
    if (!opened) begin
      early_starts++;
      report.error($sformatf(
                   "port %0d: first beat of %s (class %0d) offered at schedule time %0d ns, gates %02h",
                   port,
                   frame.describe(),
                   cls,
                   sched_of_cycle(present),
                   gates_at(port, sched_of_cycle(present))
                   ));
    end

    foreach (starts[i]) begin
      real    start_ns = sched_of_ps(starts[i]);
      real    end_ns = sched_of_ps(ends[i]);
      longint close;
      longint from;
      real    margin;
      if (exempt_range(longint'(starts[i] / TB_MONO_PS) - 2, longint'(ends[i] / TB_MONO_PS) + 2)) begin
        skipped++;
        continue;
      end
      fragments_checked++;
      if (preemptable && i > 0) rest_fragments_checked++;
      from = longint'($floor(start_ns)) + 1;
      if (i == 0 && !gates_at(port, from)[cls] && gates_at(port, from + 4)[cls]) from += 4;
      close = next_close(port, cls, from, longint'(end_ns - start_ns) + 16);
      if (close == from) close = last_close(port, cls, from);
      margin = real'(close) - end_ns;
      if (close != NEVER && (margin < worst_margin_ns || frames_checked == 1)) worst_margin_ns = margin;
      if (margin < -OVERRUN_SLACK_NS) begin
        overruns++;
        report.error($sformatf(
                     "port %0d: %s fragment %0d of %s (class %0d) on the wire %0.1f to %0.1f ns, past the close at %0d ns",
                     port,
                     preemptable ? "preemptable" : "express",
                     i,
                     frame.describe(),
                     cls,
                     start_ns,
                     end_ns,
                     close
                     ));
      end
    end
  endfunction

  // ===========================================================================
  // Opening to first beat
  // ===========================================================================

  // list entries that start in (from, to] under the list in force at from
  function int entries_between(int port, longint from, longint to);
    sdr_tb_gate_span span = span_at(port, from);
    longint          cycle_start;
    int              count = 0;
    if (!span.list.enable || from < span.list.first_start()) return 0;
    cycle_start = span.list.cycle_start_at(from);
    while (cycle_start <= to) begin
      for (int i = 0; i < span.list.length(); i++) begin
        longint offset = span.list.entry_start(i);
        if (offset < 0) break;
        if (cycle_start + offset > from && cycle_start + offset <= to) count++;
      end
      cycle_start += span.list.cycle_time;
    end
    return count;
  endfunction

  function bit hold_between(int port, longint first, longint last);
    if (pin_at(port, first)) return 1'b1;
    foreach (pin_cycle[port][i]) begin
      if (pin_cycle[port][i] >= first && pin_cycle[port][i] <= last) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A frame that was queued before its class gate opened, on a port with
  // nothing in flight, is presented within the bound of 8.1 after gate_o
  // rises. Openings while the host writes the port's list are not judged,
  // and those within the admin refill after a takeover get the refill time.
  function void measure_openings(longint first, longint last, longint arrival_cycles);
    for (int p = 0; p < NMAC; p++) begin
      for (int i = 1; i < sdr_tb_gate_probe_log::change_cycle[p].size(); i++) begin
        longint   open_cycle = sdr_tb_gate_probe_log::change_cycle[p][i];
        bit [7:0] rose = sdr_tb_gate_probe_log::change_gates[p][i] &
            ~sdr_tb_gate_probe_log::change_gates[p][i-1];
        if (open_cycle < first || open_cycle > last) continue;
        for (int cls = 0; cls < 8; cls++) begin
          longint close_cycle = last;
          int     pick = -1;
          bit     busy = 1'b0;
          longint delay;
          longint taken;
          longint bound;
          int     entries;
          if (!rose[cls]) continue;
          for (int j = i + 1; j < sdr_tb_gate_probe_log::change_cycle[p].size(); j++) begin
            if (!sdr_tb_gate_probe_log::change_gates[p][j][cls]) begin
              close_cycle = sdr_tb_gate_probe_log::change_cycle[p][j];
              break;
            end
          end
          foreach (sent_present[p][k]) begin
            if (sent_present[p][k] >= open_cycle &&
                (pick < 0 || sent_present[p][k] < sent_present[p][pick]))
              pick = k;
            if (sent_present[p][k] < open_cycle && sent_end[p][k] >= open_cycle - 1) busy = 1'b1;
          end
          if (pick < 0 || busy || sent_class[p][pick] != cls) continue;
          if (sent_present[p][pick] >= close_cycle) continue;
          if (sent_arrival[p][pick] == 0 || sent_arrival[p][pick] > open_cycle - arrival_cycles)
            continue;
          if (sent_pre[p][pick] && hold_between(p, open_cycle - 1, sent_present[p][pick])) continue;
          if (exempt_range(open_cycle - 4, sent_present[p][pick] + 4)) continue;
          delay = sent_present[p][pick] - open_cycle;
          if (host_between(p, open_cycle - 4, sent_present[p][pick]) ||
              capped_between(p, open_cycle, sent_present[p][pick])) begin
            openings_skipped++;
            continue;
          end

          // another class opening restarts the close search, which has no bound then
          if (opened_between(p, i, sent_present[p][pick])) begin
            if (delay > opening_restart_worst) opening_restart_worst = delay;
            continue;
          end
          taken = takeover_before(p, open_cycle);
          entries = entries_between(p, sched_of_cycle(open_cycle),
                                    sched_of_cycle(open_cycle) + 128 + sent_need_ns[p][pick]);
          // the walkers read at most once each per entry, and entries last 18 cycles or more
          bound = OPENING_BASE_CYCLES + 2 * longint'(TB_NPORTS) + longint'(entries) +
              2 * ((delay + 17) / 18);
          if ($test$plusargs("opening_log")) begin
            $display("OPENING port %0d class %0d at %0d: delay %0d bound %0d entries %0d need %0d ns, takeover %0d cycles before, pre %0b, %0d bytes",
                     p, cls, open_cycle, delay, bound, entries, sent_need_ns[p][pick],
                     taken < 0 ? -1 : open_cycle - taken, sent_pre[p][pick], sent_length[p][pick]);
          end
          if (taken >= 0 && open_cycle - taken <= REFILL_CYCLES) begin
            bound += REFILL_CYCLES - (open_cycle - taken);
            if (delay > opening_takeover_worst) opening_takeover_worst = delay;
          end else if (delay > opening_worst) begin
            opening_worst = delay;
          end
          openings_measured++;
          if (delay > bound) begin
            report.error($sformatf(
                         "port %0d: first beat of a class %0d frame %0d cycles after its gate opened at schedule time %0d ns (bound %0d)",
                         p,
                         cls,
                         delay,
                         sched_of_cycle(open_cycle),
                         bound
                         ));
          end
        end
      end
    end
  endfunction

  // An express frame queued before its class opened, with only preemptable
  // frames in flight on the port, reaches the wire within the bound of 8.1,
  // the MAC latency and the wait for a cut. The wait is that of a frame that
  // ends too soon to be cut where the preemptable frame in flight ends
  // within that time of the opening.
  function void check_express_waits(longint first, longint last);
    for (int p = 0; p < NMAC; p++) begin
      bit any_pmac = 1'b0;
      foreach (sent_pmac[p][k]) any_pmac |= sent_pmac[p][k];
      if (!any_pmac) continue;
      for (int i = 1; i < sdr_tb_gate_probe_log::change_cycle[p].size(); i++) begin
        longint   open_cycle = sdr_tb_gate_probe_log::change_cycle[p][i];
        bit [7:0] rose = sdr_tb_gate_probe_log::change_gates[p][i] &
            ~sdr_tb_gate_probe_log::change_gates[p][i-1];
        if (open_cycle < first || open_cycle > last) continue;
        for (int cls = 0; cls < 8; cls++) begin
          longint close_cycle = last;
          int     pick = -1;
          bit     busy_pre = 1'b0;
          bit     busy_other = 1'b0;
          longint busy_end = 0;
          int     busy_pick = -1;
          longint delay;
          longint need_ns;
          longint bound;
          longint allowance;
          longint taken;
          longint wire_free;
          longint tail_ns;
          if (!rose[cls]) continue;
          for (int j = i + 1; j < sdr_tb_gate_probe_log::change_cycle[p].size(); j++) begin
            if (!sdr_tb_gate_probe_log::change_gates[p][j][cls]) begin
              close_cycle = sdr_tb_gate_probe_log::change_cycle[p][j];
              break;
            end
          end
          foreach (sent_present[p][k]) begin
            if (sent_present[p][k] >= open_cycle &&
                (pick < 0 || sent_present[p][k] < sent_present[p][pick]))
              pick = k;
            if (sent_present[p][k] < open_cycle && sent_end[p][k] >= open_cycle - 1) begin
              if (sent_pre[p][k] && sent_pmac[p][k]) begin
                busy_pre = 1'b1;
                if (sent_end[p][k] > busy_end) begin
                  busy_end  = sent_end[p][k];
                  busy_pick = k;
                end
              end else begin
                busy_other = 1'b1;
              end
            end
          end
          if (pick < 0 || !busy_pre || busy_other) continue;
          if (sent_pre[p][pick] || !sent_pmac[p][pick] || sent_class[p][pick] != cls) continue;
          if (sent_present[p][pick] >= close_cycle) continue;
          if (sent_arrival[p][pick] == 0 || sent_arrival[p][pick] > open_cycle - 256) continue;
          if (exempt_range(open_cycle - 4, sent_wire_start[p][pick] + 4)) continue;
          if (host_between(p, open_cycle - 4, sent_present[p][pick]) ||
              capped_between(p, open_cycle, sent_present[p][pick]) ||
              opened_between(p, i, sent_present[p][pick]))
            continue;

          // A frame that fits its close only without the T(124) of 8.5 may
          // wait for the preemptable frame to end, under either reading of W.
          need_ns = (longint'(sent_length[p][pick] + SDR_WIRE_OVERHEAD) *
                     (TB_CFG.port_10g[p] ? 800 : 8000) + 999) / 1000;
          tail_ns = (longint'(124 + SDR_WIRE_OVERHEAD) * (TB_CFG.port_10g[p] ? 800 : 8000) + 999) /
              1000;
          wire_free = sched_of_cycle(open_cycle) + 128 + latency_ps[p] / 1000;
          if (sched_of_cycle(busy_end) > wire_free) wire_free = sched_of_cycle(busy_end);
          if (wire_free + need_ns + tail_ns + 64 > sched_of_cycle(close_cycle)) continue;

          // the walkers read at most once each per entry they pass
          delay = sent_wire_start[p][pick] - open_cycle;
          allowance = busy_end - open_cycle <= tail_wait[p] - 16 ? tail_wait[p] : fragment_wait[p];
          bound = OPENING_BASE_CYCLES + 2 * longint'(TB_NPORTS) +
              longint'(entries_between(p, sched_of_cycle(open_cycle),
                                       sched_of_cycle(open_cycle) + 128 + latency_ps[p] / 1000 +
                                       need_ns)) +
              2 * longint'(entries_between(p, sched_of_cycle(open_cycle),
                                           sched_of_cycle(sent_present[p][pick]))) +
              (latency_ps[p] + TB_PERIOD_PS - 1) / TB_PERIOD_PS + allowance;
          // bound from the latest end of the admin refill
          taken = takeover_before(p, open_cycle);
          if (taken >= 0 && open_cycle - taken <= REFILL_CYCLES) begin
            bound += REFILL_CYCLES - (open_cycle - taken);
          end
          express_waits_checked++;
          if (delay > express_wait_worst) express_wait_worst = delay;
          if (delay > bound) begin
            report.error($sformatf(
                         "port %0d: class %0d frame of %0d bytes on the wire %0d cycles after its gate opened at schedule time %0d ns (bound %0d), presented after %0d cycles, behind a class %0d frame of %0d bytes that ended %0d cycles after the opening, its class closing %0d ns after it",
                         p,
                         cls,
                         sent_length[p][pick],
                         delay,
                         sched_of_cycle(open_cycle),
                         bound,
                         sent_present[p][pick] - open_cycle,
                         sent_class[p][busy_pick],
                         sent_length[p][busy_pick],
                         busy_end - open_cycle,
                         next_close(p, sent_class[p][busy_pick], sched_of_cycle(open_cycle),
                                    TTC_HORIZON) - sched_of_cycle(open_cycle)
                         ));
          end
        end
      end
    end
  endfunction

  // latest takeover of a new list at or before cycle, or -1
  function longint takeover_before(int port, longint cycle);
    longint taken = -1;
    foreach (spans[port][s]) begin
      longint c;
      if (s == 0) continue;
      c = cycle_of_sched(spans[port][s].start, cycle);
      if (c <= cycle && (taken < 0 || c > taken)) taken = c;
    end
    return taken;
  endfunction

  // a gate of the port opened after change i and up to last
  function bit opened_between(int port, int i, longint last);
    for (int j = i + 1; j < sdr_tb_gate_probe_log::change_cycle[port].size(); j++) begin
      if (sdr_tb_gate_probe_log::change_cycle[port][j] > last) break;
      if ((sdr_tb_gate_probe_log::change_gates[port][j] &
           ~sdr_tb_gate_probe_log::change_gates[port][j-1]) != '0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // a commit capped the closes of the port at a change time after first
  function bit capped_between(int port, longint first, longint last);
    foreach (spans[port][s]) begin
      if (spans[port][s].commit_sched >= 0 && spans[port][s].commit_sched <= sched_of_cycle(last) &&
          spans[port][s].start > sched_of_cycle(first))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit host_between(int port, longint first, longint last);
    foreach (host_from[port][i]) begin
      if (last >= host_from[port][i] && first <= host_to[port][i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Gate engine probe
  // ===========================================================================

  // compare gate_o as logged by the probe with the timeline, both ways
  function void check_gates(longint first, longint last);
    longint times[$];
    if (!probe_seen) return;
    for (int p = 0; p < NMAC; p++) begin

      // every observed change lands on a programmed one or a cycle after it,
      // never ahead of it
      foreach (sdr_tb_gate_probe_log::change_cycle[p][i]) begin
        longint   seen_cycle = sdr_tb_gate_probe_log::change_cycle[p][i];
        bit [7:0] seen = sdr_tb_gate_probe_log::change_gates[p][i];
        bit       ok = 1'b0;
        if (seen_cycle < first || seen_cycle > last || exempt(seen_cycle)) continue;
        for (longint c = seen_cycle - 1; c <= seen_cycle; c++) begin
          if (gates_at(p, sched_of_cycle(c)) == seen) ok = 1'b1;
        end
        if (!ok) gate_error(p, seen_cycle, seen, gates_at(p, sched_of_cycle(seen_cycle)));
      end

      // every programmed change is seen within a cycle
      change_times(p, sched_of_cycle(first), sched_of_cycle(last), times);
      foreach (times[i]) begin
        longint   c = cycle_of_sched(times[i], first);
        bit [7:0] want = gates_at(p, times[i]);
        bit [7:0] got;
        if (exempt_range(c - 4, c + 4)) continue;
        if (i + 1 < times.size() && times[i+1] - times[i] < 8) continue;
        got = sdr_tb_gate_probe_log::value_at(p, c + 1);
        if (got != want) begin
          gate_error(p, c + 1, got, want);
          report_next_change(p, c - 1, want);
        end
      end
    end
  endfunction

  // where the missing value did show up, to tell a lag from a wrong list
  function void report_next_change(int port, longint cycle, bit [7:0] want);
    if (report.errors > report.shown) return;
    foreach (sdr_tb_gate_probe_log::change_cycle[port][i]) begin
      longint seen_cycle = sdr_tb_gate_probe_log::change_cycle[port][i];
      if (seen_cycle < cycle) continue;
      if (sdr_tb_gate_probe_log::change_gates[port][i] == want) begin
        $display("      port %0d: %02h appears %0d cycles later, at %0d ns", port, want,
                 seen_cycle - cycle - 1, sched_of_cycle(seen_cycle));
        return;
      end
    end
    $display("      port %0d: %02h never appears after that", port, want);
  endfunction

  function void gate_error(int port, longint cycle, bit [7:0] seen, bit [7:0] want);
    gate_error_cycles++;
    report.error($sformatf(
                 "port %0d: gate_o reads %02h at schedule time %0d ns, the list gives %02h",
                 port,
                 seen,
                 sched_of_cycle(cycle),
                 want
                 ));
  endfunction

  // hold_req_o against the set-and-hold and set-and-release entries
  function void check_hold(longint first, longint last);
    longint times [$];
    bit     levels[$];
    for (int p = 0; p < NMAC; p++) begin
      // An edge in the last cycle of the range can belong to an event at
      // exactly its schedule time, so the events reach a little past both
      // ends and only those inside are checked for their level.
      hold_events(p, sched_of_cycle(first) - 4, sched_of_cycle(last) + 4, times, levels);
      check_hold_edges(p, first, last, times, levels);
      check_hold_pin(p, first, last);
      foreach (times[i]) begin
        longint c = cycle_of_sched(times[i], first);
        bit     got;
        if (c < first || c > last) continue;
        if (near_change(p, times[i]) || exempt_range(c - 4, c + 4)) continue;
        got = hold_at(p, c + 1);
        if (got != levels[i]) begin
          report.error($sformatf(
                       "port %0d: hold_req_o is %0b at schedule time %0d ns, expected %0b",
                       p,
                       got,
                       sched_of_cycle(c + 1),
                       levels[i]
                       ));
        end
      end
    end
  endfunction

  // every observed edge of hold_req_o matches a programmed one within a cycle
  function void check_hold_edges(int port, longint first, longint last, longint times[$],
                                 bit levels[$]);
    foreach (hold_cycle[port][i]) begin
      longint c = hold_cycle[port][i];
      bit     matched = 1'b0;
      if (c < first || c > last || exempt_range(c - 4, c + 4)) continue;
      if (near_change(port, sched_of_cycle(c))) continue;
      foreach (times[k]) begin
        longint expected = cycle_of_sched(times[k], c);
        if (levels[k] == hold_value[port][i] && expected >= c - 1 && expected <= c + 1) begin
          matched = 1'b1;
        end
      end
      if (!matched) begin
        report.error($sformatf("port %0d: hold_req_o changed to %0b at schedule time %0d ns, which no entry programs",
                               port, hold_value[port][i], sched_of_cycle(c)));
      end
    end
  endfunction

  // hold_req_o is high in every cycle of the list hold
  function void check_hold_pin(int port, longint first, longint last);
    foreach (hold_cycle[port][i]) begin
      longint c = hold_cycle[port][i];
      if (c < first || c > last || !hold_value[port][i] || exempt_range(c - 4, c + 4)) continue;
      if (!pin_at(port, c)) begin
        report.error($sformatf("port %0d: list hold rose at schedule time %0d ns and hold_req_o did not",
                               port, sched_of_cycle(c)));
      end
    end
    foreach (pin_cycle[port][i]) begin
      longint c = pin_cycle[port][i];
      if (c < first || c > last || pin_value[port][i] || exempt_range(c - 4, c + 4)) continue;
      if (hold_at(port, c)) begin
        report.error($sformatf("port %0d: hold_req_o fell at schedule time %0d ns under the list hold",
                               port, sched_of_cycle(c)));
      end
    end
  endfunction

  function bit pin_at(int port, longint cycle);
    bit level = 1'b0;
    foreach (pin_cycle[port][i]) begin
      if (pin_cycle[port][i] > cycle) break;
      level = pin_value[port][i];
    end
    return level;
  endfunction

  function bit near_change(int port, longint t);
    foreach (spans[port][s]) begin
      if (s > 0 && t >= spans[port][s].start - HOLD_SLACK_NS && t <= spans[port][s].start + 100)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit hold_at(int port, longint cycle);
    bit level = 1'b0;
    foreach (hold_cycle[port][i]) begin
      if (hold_cycle[port][i] > cycle) break;
      level = hold_value[port][i];
    end
    return level;
  endfunction

  // A close beyond the longest frame and the dispatch latency cannot stop a
  // dispatch, so a time to close past it is not judged.
  function longint relevant_ns(int port);
    return (longint'(SDR_MAX_FRAME + SDR_WIRE_OVERHEAD) * (TB_CFG.port_10g[port] ? 800 : 8000)) /
        1000 + 1_000;
  endfunction

  // the time to close given to the dispatcher is a lower bound
  function void check_ttc(longint first, longint last);
    if (!probe_seen) return;
    for (int p = 0; p < NMAC; p++) begin
      foreach (sdr_tb_gate_probe_log::sample_cycle[p][i]) begin
        longint              c = sdr_tb_gate_probe_log::sample_cycle[p][i];
        sdr_gate_t           gate = sdr_tb_gate_probe_log::sample_gate[p][i];
        longint              now;
        if (c < first || c > last || exempt_range(c - 20, c + 20)) continue;
        now = sched_of_cycle(c);
        for (int cls = 0; cls < 8; cls++) begin
          longint ttc = longint'(gate.ttc[cls]);
          longint close;
          if (!gate.open[cls]) continue;
          close = next_close(p, cls, now, ttc > TTC_HORIZON ? TTC_HORIZON : ttc + 64);
          if (close != NEVER && close - now <= relevant_ns(p) && ttc > close - now + TTC_SLACK_NS)
          begin
            ttc_errors++;
            report.error($sformatf(
                         "port %0d: time to close of class %0d reads %0d ns at schedule time %0d ns, but it closes at %0d ns",
                         p,
                         cls,
                         ttc,
                         now,
                         close
                         ));
          end
        end
      end
    end
  endfunction

endclass
