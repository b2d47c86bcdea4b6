// =============================================================================
// sdr_tb_scoreboard.svh : frame matching, order and completeness checks
// =============================================================================

class sdr_tb_scoreboard;

  localparam int NP = TB_NPORTS;
  localparam int RECENT_CYCLES = 300;

  sdr_tb_report report;
  sdr_tb_model  model;

  sdr_tb_frame  frames[int unsigned];
  bit           unresolved[int unsigned];
  sdr_tb_frame  recent                   [   $];
  int           next_order;
  int           epoch;
  int           last_order               [2*NP] [NP][8];
  string        last_on_side             [  NP] [ 8][2];

  // statistics for the figures
  longint       rx_frames;
  longint       tx_copies;
  longint       rx_wire                  [  NP];
  longint       tx_wire                  [  NP];
  longint       latency_min;
  longint       latency_max;
  longint       last_tx_cycle;
  bit           time_known;
  longint       time_zero_cycle;
  sdr_tb_stream_clock clock;
  sdr_tb_reconf_hook  hook;
  longint             mixed_copies;

  function new(sdr_tb_report report, sdr_tb_model model);
    this.report = report;
    this.model  = model;
    clear_order();
    latency_min = -1;
  endfunction

  function void clear_order();
    for (int s = 0; s < 2 * NP; s++) begin
      for (int d = 0; d < NP; d++) begin
        for (int c = 0; c < 8; c++) last_order[s][d][c] = -1;
      end
    end
  endfunction

  // ===========================================================================
  // Ingress
  // ===========================================================================

  function void rx_done(sdr_tb_frame frame, longint cycle);
    frame.last_cycle = cycle;
    frame.order      = next_order++;
    frame.epoch      = epoch;
    frames[frame.id] = frame;
    rx_frames++;
    rx_wire[frame.src_port] += frame.len() + SDR_WIRE_OVERHEAD;
    void'(model.receive(frame));
    if (hook != null) hook.classify(frame);
    update(frame);
    while (recent.size() > 0 && recent[0].last_cycle < cycle - RECENT_CYCLES) begin
      void'(recent.pop_front());
    end
    recent.push_back(frame);
  endfunction

  function void commit_request(longint cycle);
    model.commit_request();
    foreach (recent[i]) begin
      if (recent[i].last_cycle >= cycle - RECENT_CYCLES) begin
        model.widen(recent[i]);
        if (hook != null) hook.classify(recent[i]);
        update(recent[i]);
      end
    end
  endfunction

  // Every frame not yet complete is lost, and so are the counters.
  function void core_reset();
    foreach (unresolved[id]) frames[id].lost = 1'b1;
    foreach (frames[id]) frames[id].lost = 1'b1;
    unresolved.delete();
    recent.delete();
    epoch++;
    model.reset_core();
    clear_order();
  endfunction

  // ===========================================================================
  // Egress
  // ===========================================================================

  function int extract_id(const ref byte unsigned bytes[$]);
    int offset = 12;
    if (bytes.size() < 20) return -1;
    if ({bytes[12], bytes[13]} == SDR_TPID_CTAG) offset = 16;
    if (offset + 1 < bytes.size() && {bytes[offset], bytes[offset+1]} == model.rtag_etype) begin
      offset += SDR_RTAG_BYTES;
    end
    offset += 2;
    if (offset + 4 > bytes.size() || bytes[offset] != 8'h5D) return -1;
    return int'({bytes[offset+1], bytes[offset+2], bytes[offset+3]});
  endfunction

  function sdr_tb_frame lookup(const ref byte unsigned bytes[$]);
    int id = extract_id(bytes);
    if (id < 0 || !frames.exists(id)) return null;
    return frames[id];
  endfunction

  function void tx_done(int port, bit preemptable, const ref byte unsigned bytes[$],
                        sdr_cpu_tx_user_t user, longint first_cycle, longint cycle);
    int           id;
    sdr_tb_frame  frame;
    byte unsigned wanted      [$];
    bit           allowed;
    bit           reason_ok;
    bit    [31:0] fits;
    int           key_class;
    int           key_context;
    longint       latency;

    last_tx_cycle = cycle;
    tx_copies++;
    tx_wire[port] += bytes.size() + SDR_WIRE_OVERHEAD;
    id = extract_id(bytes);
    if (id < 0 || !frames.exists(id)) begin
      report.fail($sformatf("port %0d sent an unknown frame of %0d bytes", port, bytes.size()));
      return;
    end
    frame = frames[id];
    if (frame.lost) begin
      report.fail($sformatf("%s left port %0d after a core reset cut it", frame.describe(), port));
      return;
    end
    if (frame.ingress_drop != SDR_DROP_NONE) begin
      report.fail($sformatf(
                  "%s left port %0d although ingress drops it as %s",
                  frame.describe(),
                  port,
                  frame.ingress_drop.name()
                  ));
      return;
    end
    if (frame.delivered[port]) begin
      report.fail($sformatf("%s left port %0d twice", frame.describe(), port));
      return;
    end
    allowed   = 1'b0;
    reason_ok = 1'b0;
    foreach (frame.outcomes[i]) begin
      if (frame.outcomes[i].deliver[port]) begin
        allowed = 1'b1;
        if (user.reason == frame.outcomes[i].reason &&
            user.handle_valid == frame.outcomes[i].handle_valid &&
            (!user.handle_valid || user.handle == frame.outcomes[i].handle)) begin
          reason_ok = 1'b1;
        end
      end
    end
    if (!allowed) begin
      report.fail($sformatf(
                  "%s left port %0d, outside its destination set %0h",
                  frame.describe(),
                  port,
                  frame.outcomes[0].deliver
                  ));
      return;
    end

    // contents after the tag edits of any outcome allowed here
    allowed = 1'b0;
    fits    = '0;
    foreach (frame.outcomes[i]) begin
      if (!frame.outcomes[i].deliver[port]) continue;
      model.edit(frame, port, wanted, frame.outcomes[i]);
      if (wanted == bytes) allowed = 1'b1;
      if (wanted == bytes && i < 32) fits[i] = 1'b1;
    end
    if (!allowed) begin
      report.fail($sformatf(
                  "%s left port %0d with %0d bytes that differ from the %0d expected",
                  frame.describe(),
                  port,
                  bytes.size(),
                  wanted.size()
                  ));
      return;
    end

    // every copy of one frame from one outcome, never a mix of two
    if ((frame.fits & fits) == '0) begin
      mixed_copies++;
      report.error($sformatf("%s left port %0d with edits of another outcome than its earlier copies",
                             frame.describe(), port));
    end
    frame.fits &= fits;
    if (frame.cls_open) resolve_class(frame, port, preemptable, fits);

    // egress side and CPU metadata
    if (port == TB_CPU) begin
      if (user.src_port != SDR_PORT_W'(frame.src_port) || !reason_ok) begin
        report.fail($sformatf(
                    "%s reached the CPU with src_port %0d, reason %s, handle %0b/%0d",
                    frame.describe(),
                    user.src_port,
                    user.reason.name(),
                    user.handle_valid,
                    user.handle
                    ));
        return;
      end
      check_timestamp(frame, user.rx_ts);
    end else if (frame.cls_open ? !model.side_possible(port, frame.cls, preemptable) :
                                  !model.side_ok(port, frame.cls, preemptable)) begin
      report.fail($sformatf(
                  "%s of class %0d left port %0d on the %s side (map asked %02h, committed %02h, last on the other side: %s)",
                  frame.describe(),
                  frame.cls,
                  port,
                  preemptable ? "preemptable" : "express",
                  model.preempt_asked[port],
                  model.preempt_oper[port],
                  last_on_side[port][frame.cls][!preemptable]
                  ));
      return;
    end
    if (port != TB_CPU && !frame.cls_open) begin
      last_on_side[port][frame.cls][preemptable] =
          $sformatf("%s, first beat at cycle %0d, last at %0d", frame.describe(), first_cycle, cycle);
    end

    // order within one receive context, egress port and class
    key_class   = frame.cls;
    key_context = 2 * frame.src_port + int'(frame.src_pre);
    if (!frame.cls_open && last_order[key_context][port][key_class] > frame.order) begin
      report.fail(
          $sformatf(
          "%s overtook a later frame of class %0d on port %0d", frame.describe(), key_class, port));
      return;
    end
    if (!frame.cls_open) last_order[key_context][port][key_class] = frame.order;

    if (frame.delivered == '0) begin
      string complaint = model.stream.recovery_delivered(frame.id);
      if (complaint != "") report.error(complaint);
    end
    frame.delivered[port] = 1'b1;
    model.delivered(frame, port, bytes.size());
    latency = first_cycle - frame.last_cycle;
    if (latency_min < 0 || latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    update(frame);
  endfunction

  // A stream gate IPV near an edge can leave the class open. The side the
  // copy left on settles it when only one of the classes maps there. The
  // classes the copy may have are only asked about, because a copy of
  // another class must not move them to the side of a requested map.
  function void resolve_class(sdr_tb_frame frame, int port, bit preemptable, bit [31:0] fits);
    int found = -1;
    bit several = 1'b0;
    foreach (frame.outcomes[i]) begin
      int cls = frame.outcomes[i].cls;
      if (i >= 32 || !fits[i]) continue;
      if (port != TB_CPU && !model.side_possible(port, cls, preemptable)) continue;
      if (found >= 0 && cls != found) several = 1'b1;
      if (found < 0) found = cls;
    end
    if (found < 0) return;
    frame.cls      = found;
    frame.cls_open = several;
  endfunction

  // The time base starts at 0 when the core domain leaves reset, 3 edges
  // after the pin rises, and advances by the reset increment. The stamp is
  // taken back to the wire by the port's receive latency.
  function void check_timestamp(sdr_tb_frame frame, bit [31:0] stamp);
    longint expected;
    longint seen;
    longint error;
    if (!time_known) return;
    if (clock != null) begin
      if (!clock.stamp_ok(frame.first_cycle, longint'(model.rx_latency[frame.src_port]), stamp,
                          TB_TS_SLACK_NS, expected)) begin
        report.error($sformatf("%s reached the CPU with rx_ts %0h, expected about %0d ns",
                               frame.describe(), stamp, expected));
      end
      return;
    end
    expected = longint'(real'(frame.first_cycle - time_zero_cycle) * TB_INCR_NS) -
        longint'(model.rx_latency[frame.src_port]);
    if (expected < 0) expected += 64'd4 * 64'd1_000_000_000;
    seen = longint'(stamp[31:30]) * 64'd1_000_000_000 + longint'(stamp[29:0]);
    expected = expected % (64'd4 * 64'd1_000_000_000);
    error = seen - expected;
    if (error < -TB_TS_SLACK_NS || error > TB_TS_SLACK_NS) begin
      report.error($sformatf(
                   "%s reached the CPU with rx_ts %0d ns, expected about %0d ns",
                   frame.describe(),
                   seen,
                   expected
                   ));
    end
  endfunction

  // ===========================================================================
  // Completion
  // ===========================================================================

  function bit settled(sdr_tb_frame frame);
    if (frame.lost || frame.ingress_drop != SDR_DROP_NONE) return 1'b1;
    foreach (frame.outcomes[i]) begin
      if (frame.outcomes[i].deliver == frame.delivered) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void update(sdr_tb_frame frame);
    if (settled(frame)) unresolved.delete(frame.id);
    else unresolved[frame.id] = 1'b1;
  endfunction

  function int pending();
    return unresolved.num();
  endfunction

  function string pending_text();
    foreach (unresolved[id]) begin
      return $sformatf(
          "%s reached ports %0h of %0h",
          frames[id].describe(),
          frames[id].delivered,
          frames[id].outcomes[0].deliver
      );
    end
    return "none";
  endfunction

  // A frame that no port received, with outcomes that drop it for different
  // reasons, may count under any of them.
  function bit drop_unknown(sdr_tb_frame frame);
    sdr_drop_e reasons[$];
    if (frame.delivered != '0) return 1'b0;
    foreach (frame.outcomes[i]) begin
      bit known;
      known = 1'b0;
      if (frame.outcomes[i].deliver != '0 || frame.outcomes[i].drop == SDR_DROP_NONE) continue;
      foreach (reasons[k]) known |= reasons[k] == frame.outcomes[i].drop;
      if (!known) reasons.push_back(frame.outcomes[i].drop);
    end
    if (reasons.size() < 2) return 1'b0;
    foreach (reasons[i]) model.cnt_either[frame.src_port][TB_CNT_DROP+int'(reasons[i])]++;
    return 1'b1;
  endfunction

  // settle the outcome-dependent counters of every frame
  function void final_check();
    foreach (frames[id]) begin
      sdr_tb_frame frame = frames[id];
      bit          found = 1'b0;
      if (frame.lost || frame.ingress_drop != SDR_DROP_NONE) continue;
      if (drop_unknown(frame)) continue;
      foreach (frame.outcomes[i]) begin
        if (!found && frame.outcomes[i].deliver == frame.delivered) begin
          model.settle(frame, frame.outcomes[i]);
          found = 1'b1;
        end
      end
      if (!found) begin
        report.error($sformatf(
                     "%s reached ports %0h, expected %0h",
                     frame.describe(),
                     frame.delivered,
                     frame.outcomes[0].deliver
                     ));
      end
    end
  endfunction

endclass
