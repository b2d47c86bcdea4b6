// =============================================================================
// sdr_tb_tx_port.svh : MAC transmit and MAC merge model of one port
// =============================================================================

class sdr_tb_tx_port;

  localparam int EXP = 0;
  localparam int PRE = 1;
  localparam int PREAMBLE = 8;
  localparam int CRC = 4;
  localparam int GAP = 12;
  localparam int LAST_FRAGMENT = 60;
  localparam int NON_PREEMPTABLE = 124;

  sdr_tb_vif        vif;
  sdr_tb_report     report;
  sdr_tb_scoreboard sb;
  sdr_tb_gate_model gm;
  int               port;
  bit               is_cpu;
  longint           ps_per_byte;
  longint           tx_latency_ps;

  // options set by the tests
  int               backpressure;
  bit               blocked;
  bit               pmac;
  bit               check_underrun;
  bit               check_express_wait;
  int               add_frag_size;
  int               cut_delay_max;
  int               wire_lead_bytes;

  // frames in assembly
  byte unsigned     bytes             [2] [$];
  bit               open              [2];
  longint           first_cycle       [2];
  longint           present_cycle     [2];
  longint           frame_present     [2];
  longint           frag_start        [2] [$];
  longint           frag_end          [2] [$];
  sdr_cpu_tx_user_t user;

  // wire: wire_busy_ps is the end of every byte taken so far
  longint           wire_busy_ps;
  bit               underrun_seen     [2];
  int               underruns;

  // MAC merge state of the preemptable side
  bit               pre_in_mac;
  bit               pre_last_taken;
  bit               pre_stopped;
  bit               fragment_open;
  int               fragment_bytes;
  int               carry;
  int               cut_at;
  int               expected_len;
  byte unsigned     expected          [$];
  sdr_tb_frame      pre_frame;
  int               preemptions;
  int               express_behind;

  // rests held by hold_req_o with no express frame in the way
  bit               park_counted;
  longint           park_from;
  longint           park_cycles_max;
  int               parked_rests;
  int               parked_class      [8];

  // express wait behind a preemptable fragment
  longint           exp_present_cycle;
  bit               exp_waiting;
  bit               exp_wait_cut;
  longint           express_wait_max;
  longint           express_wait_tail_max;
  int               express_waits;
  longint           express_starts    [$];

  longint           cycle;
  longint           frames_out;
  int               max_fragments;

  // copies sent with a timestamp request, by first beat
  bit     [   15:0] ts_cookie         [$];
  longint           ts_cycle          [$];
  bit               ts_preemptable    [$];

  function new(sdr_tb_vif vif, sdr_tb_report report, sdr_tb_scoreboard sb, int port);
    this.vif               = vif;
    this.report            = report;
    this.sb                = sb;
    this.port              = port;
    this.is_cpu            = port == TB_CPU;
    this.ps_per_byte       = TB_CFG.port_10g[port] ? 800 : 8000;
    this.exp_present_cycle = -1;
    this.cut_at            = -1;
    this.expected_len      = -1;
    this.present_cycle     = '{-1, -1};
  endfunction

  function bit idle();
    return !open[EXP] && !open[PRE] && !pre_in_mac;
  endfunction

  function string state_text();
    return $sformatf(
        "port %0d MAC: express %s, preemptable %s with %0d bytes, fragment %s at %0d bytes, cut at %0d, expected %0d, held %0b, hold_req %0b",
        port,
        open[EXP] ? "open" : "idle",
        open[PRE] ? "open" : (pre_in_mac ? "in the MAC" : "idle"),
        bytes[PRE].size(),
        fragment_open ? "open" : "closed",
        fragment_bytes,
        cut_at,
        expected_len,
        pre_stopped,
        vif.hold_req[port]
    );
  endfunction

  function void core_reset();
    open           = '{1'b0, 1'b0};
    pre_in_mac     = 1'b0;
    pre_last_taken = 1'b0;
    pre_stopped    = 1'b0;
    fragment_open  = 1'b0;
    carry          = 0;
    cut_at         = -1;
    park_counted   = 1'b0;
    park_from      = -1;
    exp_waiting    = 1'b0;
    pre_frame      = null;
    present_cycle  = '{-1, -1};
  endfunction

  function int min_fragment();
    return LAST_FRAGMENT + 64 * add_frag_size;
  endfunction

  // the wire time of a minimum fragment with its overhead, in cycles
  function longint min_fragment_cycles();
    return (longint'(PREAMBLE + min_fragment() + CRC + GAP) * ps_per_byte + TB_PERIOD_PS - 1) /
        TB_PERIOD_PS;
  endfunction

  function longint tail_cycles();
    return (longint'(NON_PREEMPTABLE + 24) * ps_per_byte + TB_PERIOD_PS - 1) / TB_PERIOD_PS;
  endfunction

  // ===========================================================================
  // Per cycle
  // ===========================================================================

  // a transfer seen now took place on the rising edge half a cycle ago
  function void step(longint cycle, longint now_ps);
    longint accept_ps = now_ps - longint'(TB_MONO_PS / 2.0);
    this.cycle = cycle;
    if (is_cpu) begin
      if (vif.cpu_tx_fire) begin
        take(EXP, accept_ps, vif.cpu_tx_seen.tdata, vif.cpu_tx_seen.tkeep, vif.cpu_tx_seen.tlast,
             vif.cpu_tx_seen.tuser.sof, vif.cpu_tx_seen.tuser.err);
      end
    end else begin
      note_present(EXP, vif.tx_exp_seen[port]);
      note_present(PRE, vif.tx_pre_seen[port]);
      if (vif.tx_exp_fire[port]) begin
        take(EXP, accept_ps, vif.tx_exp_seen[port].tdata, vif.tx_exp_seen[port].tkeep,
             vif.tx_exp_seen[port].tlast, vif.tx_exp_seen[port].tuser.sof,
             vif.tx_exp_seen[port].tuser.err);
      end
      if (vif.tx_pre_fire[port]) begin
        take(PRE, accept_ps, vif.tx_pre_seen[port].tdata, vif.tx_pre_seen[port].tkeep,
             vif.tx_pre_seen[port].tlast, vif.tx_pre_seen[port].tuser.sof,
             vif.tx_pre_seen[port].tuser.err);
      end
      merge(now_ps);
    end
    watch_underrun(now_ps);
    drive_ready(now_ps);
  endfunction

  // the cycle a first beat was first offered, which may come before the MAC takes it
  function void note_present(int side, sdr_mac_beat_t beat);
    if (!open[side] && beat.tvalid && beat.tuser.sof && present_cycle[side] < 0) begin
      present_cycle[side] = cycle;
    end
  endfunction

  function void open_fragment(int side, longint now_ps);
    longint start = now_ps + tx_latency_ps;
    if (wire_busy_ps > start) start = wire_busy_ps;
    frag_start[side].push_back(start);
    wire_busy_ps = start + longint'(PREAMBLE + (side == PRE ? carry : 0)) * ps_per_byte;
    if (side == PRE) begin
      fragment_open  = 1'b1;
      fragment_bytes = carry;
      carry          = 0;
    end
  endfunction

  function void take(int side, longint now_ps, bit [63:0] data, bit [7:0] keep, bit last, bit sof,
                     bit err);
    int count;
    bit resumed;
    resumed = 1'b0;
    if (!open[side]) begin
      if (!sof) begin
        report.fail($sformatf(
                    "port %0d %s side: first beat of a frame without sof",
                    port,
                    side == PRE ? "preemptable" : "express"
                    ));
        return;
      end
      open[side]          = 1'b1;
      underrun_seen[side] = 1'b0;
      first_cycle[side]   = cycle;
      frame_present[side] = present_cycle[side] < 0 || is_cpu ? cycle : present_cycle[side];
      present_cycle[side] = -1;
      bytes[side].delete();
      frag_start[side].delete();
      frag_end[side].delete();
      if (is_cpu) user = vif.cpu_tx_seen.tuser;
      if (side == PRE) begin
        if (pre_in_mac) begin
          report.error($sformatf("port %0d: preemptable frame started behind one still in the MAC",
                                 port));
        end
        pre_in_mac     = 1'b1;
        pre_last_taken = 1'b0;
        carry          = 0;
        cut_at         = -1;
        expected_len   = -1;
        pre_frame      = null;
      end
      open_fragment(side, now_ps);
      if (side == EXP && !is_cpu) express_starts.push_back(cycle - 1);
      if (side == EXP && exp_waiting) finish_wait();
    end else begin
      if (sof) report.fail($sformatf("port %0d: sof inside a frame", port));
      if (is_cpu && vif.cpu_tx_seen.tuser[SDR_PORT_W+3+1+SDR_HANDLE_W+SDR_TS_W-1:0] != '0) begin
        report.fail("CPU port: metadata not zero on a beat other than the first");
      end
      if (side == PRE && !fragment_open) begin
        if (pre_stopped) begin
          report.error($sformatf("port %0d: preemptable beat taken while the MAC merge held it",
                                 port));
        end
        open_fragment(PRE, now_ps);
        resumed = 1'b1;
      end
    end
    if (err) report.fail($sformatf("port %0d: tuser.err set on transmit", port));
    if (!last && keep != 8'hFF)
      report.fail($sformatf("port %0d: partial tkeep %02h before tlast", port, keep));
    if (last && (keep == 8'h00 || (keep & (keep + 8'h01)) != 8'h00)) begin
      report.fail($sformatf("port %0d: tkeep %02h on tlast is not contiguous from bit 0", port, keep
                  ));
    end
    count = 0;
    for (int i = 0; i < 8; i++) begin
      if (keep[i]) begin
        bytes[side].push_back(data[8*i+:8]);
        count++;
      end
    end
    wire_busy_ps += longint'(count) * ps_per_byte;
    if (side == PRE) begin
      fragment_bytes += count;
      if (pre_frame == null && bytes[PRE].size() >= 32) identify();
      if (resumed) check_prefix("resumed");
    end
    if (last) begin
      open[side] = 1'b0;
      if (side == PRE) begin
        if (carry != 0 || !fragment_open) begin
          report.error($sformatf("port %0d: preemptable frame ended outside a fragment", port));
        end
        pre_last_taken = 1'b1;
        if (!pmac || !cut_possible(now_ps)) close_frame(PRE);
      end else begin
        close_frame(EXP);
      end
    end
  endfunction

  // the last fragment of a frame leaves with its FCS
  function void close_frame(int side);
    wire_busy_ps += CRC * ps_per_byte;
    frag_end[side].push_back(wire_busy_ps);
    wire_busy_ps += GAP * ps_per_byte;
    if (side == PRE) begin
      fragment_open  = 1'b0;
      cut_at         = -1;
      pre_in_mac     = 1'b0;
      pre_last_taken = 1'b0;
    end
    frames_out++;
    finish_frame(side);
  endfunction

  function void finish_frame(int side);
    sdr_tb_frame frame = sb.lookup(bytes[side]);
    if (frag_start[side].size() > max_fragments) max_fragments = frag_start[side].size();
    sb.tx_done(port, side == PRE, bytes[side], user, first_cycle[side], cycle);
    if (frame != null && frame.ts_req && !is_cpu) begin
      ts_cookie.push_back(frame.cookie);
      ts_cycle.push_back(first_cycle[side]);
      ts_preemptable.push_back(side == PRE);
    end
    if (frame != null && gm != null && port < TB_NMAC) begin
      gm.pmac_now[port]      = pmac;
      gm.fragment_wait[port] = min_fragment_cycles() + 16;
      gm.tail_wait[port]     = tail_cycles() + 16;
      gm.latency_ps[port]    = tx_latency_ps;
    end
    if (frame != null && gm != null) begin
      gm.frame_on_wire(port, frame, side == PRE, frag_start[side], frag_end[side],
                       first_cycle[side], frame_present[side], bytes[side].size());
    end
  endfunction

  // ===========================================================================
  // MAC merge
  // ===========================================================================

  // The expected bytes tell the model how much of the frame remains, which a
  // MAC merge sublayer learns by buffering ahead of the wire.
  function void identify();
    pre_frame = sb.lookup(bytes[PRE]);
    if (pre_frame == null) return;
    sb.model.edit(pre_frame, port, expected);

    // tag edits of the first outcome for this port that the bytes so far match
    foreach (pre_frame.outcomes[i]) begin
      byte unsigned edited[$];
      bit           same = 1'b1;
      if (!pre_frame.outcomes[i].deliver[port]) continue;
      sb.model.edit(pre_frame, port, edited, pre_frame.outcomes[i]);
      foreach (bytes[PRE][k]) if (k >= edited.size() || bytes[PRE][k] != edited[k]) same = 1'b0;
      if (same) begin
        expected = edited;
        break;
      end
    end
    expected_len = expected.size();
  endfunction

  function void check_prefix(string when);
    if (pre_frame == null) return;
    for (int i = 0; i < bytes[PRE].size(); i++) begin
      if (i >= expected.size() || bytes[PRE][i] != expected[i]) begin
        report.error($sformatf(
                     "port %0d: %s %s differs from its expected bytes at byte %0d",
                     port,
                     pre_frame.describe(),
                     when,
                     i
                     ));
        return;
      end
    end
  endfunction

  // bytes of the current fragment already on the wire and beyond recall
  function int sent_in_fragment(longint now_ps);
    longint on_wire = (now_ps - frag_start[PRE][$]) / ps_per_byte - PREAMBLE;
    if (on_wire < 0) return 0;
    return int'(on_wire);
  endfunction

  // the earliest byte of the open fragment at which it may still be cut
  function int first_legal_cut(longint now_ps);
    int first_legal = min_fragment();
    if (sent_in_fragment(now_ps) > first_legal) first_legal = sent_in_fragment(now_ps);
    return first_legal;
  endfunction

  function bit cut_possible(longint now_ps);
    int offset = bytes[PRE].size() - fragment_bytes;
    if (!fragment_open || expected_len <= 0) return 1'b0;
    return expected_len - (offset + first_legal_cut(now_ps)) >= LAST_FRAGMENT;
  endfunction

  // The MAC merge may cut bytes that it took ahead of its wire, so a frame
  // whose last beat is taken stays open until no legal cut is left.
  function void merge(longint now_ps);
    bit express_wants = vif.tx_exp[port].tvalid || open[EXP];
    bit hold = vif.hold_req[port];
    int offset;
    int first_legal;

    if (!pmac) begin
      if (pre_in_mac && pre_last_taken && fragment_open) close_frame(PRE);
      return;
    end

    // pick a cut at a legal byte, then stop once the bytes up to it are taken
    if ((express_wants || hold) && pre_in_mac && fragment_open && cut_at < 0 &&
        expected_len > 0) begin
      offset      = bytes[PRE].size() - fragment_bytes;
      first_legal = first_legal_cut(now_ps);
      if (cut_delay_max > 0) first_legal += $urandom_range(cut_delay_max, 0);
      if (expected_len - (offset + first_legal) >= LAST_FRAGMENT) cut_at = first_legal;
    end
    if (cut_at >= 0 && fragment_open && fragment_bytes >= cut_at) begin
      carry          = fragment_bytes - cut_at;
      wire_busy_ps   = frag_start[PRE][$] + longint'(PREAMBLE + cut_at + CRC) * ps_per_byte;
      frag_end[PRE].push_back(wire_busy_ps);
      wire_busy_ps += GAP * ps_per_byte;
      fragment_open = 1'b0;
      pre_stopped   = 1'b1;
      park_counted  = 1'b0;
      park_from     = -1;
      cut_at        = -1;
      if (exp_waiting) exp_wait_cut = 1'b1;
      preemptions++;
      check_prefix("preempted");
    end
    watch_park(express_wants, hold);
    if (pre_stopped && !express_wants && !hold) pre_stopped = 1'b0;

    // resume the bytes already in the MAC without waiting for a beat
    if (pre_in_mac && !fragment_open && !pre_stopped && carry > 0) begin
      open_fragment(PRE, now_ps);
      check_prefix("resumed");
    end

    // end the frame once no cut is left
    if (pre_in_mac && pre_last_taken && fragment_open && cut_at < 0 && !cut_possible(now_ps)) begin
      close_frame(PRE);
    end
  endfunction

  // A stopped frame whose rest waits on hold_req_o while no express frame
  // wants the wire counts once as parked, with its class when it is known.
  function void watch_park(bit express_wants, bit hold);
    bit parked = pre_in_mac && pre_stopped && !fragment_open && hold && !express_wants;
    if (!parked) begin
      park_from = -1;
      return;
    end
    if (park_from < 0) park_from = cycle;
    if (cycle - park_from + 1 > park_cycles_max) park_cycles_max = cycle - park_from + 1;
    if (park_counted) return;
    park_counted = 1'b1;
    parked_rests++;
    if (pre_frame != null) parked_class[pre_frame.cls]++;
  endfunction

  // ===========================================================================
  // Express wait
  // ===========================================================================

  function void watch_express();
    bit presented = vif.tx_exp[port].tvalid && vif.tx_exp[port].tuser.sof && !open[EXP];
    if (!presented) begin
      exp_waiting = 1'b0;
      return;
    end
    if (!exp_waiting && pre_in_mac && fragment_open) begin
      exp_waiting       = 1'b1;
      exp_wait_cut      = 1'b0;
      exp_present_cycle = cycle;
    end
  endfunction

  function void finish_wait();
    longint wait_cycles = cycle - exp_present_cycle;
    exp_waiting = 1'b0;
    express_waits++;
    if (exp_wait_cut) begin
      if (wait_cycles > express_wait_max) express_wait_max = wait_cycles;
      if (check_express_wait && wait_cycles > min_fragment_cycles() + 16) begin
        report.error($sformatf(
                     "port %0d: express frame waited %0d cycles behind a preemptable fragment (bound %0d)",
                     port,
                     wait_cycles,
                     min_fragment_cycles() + 16
                     ));
      end
    end else begin
      if (wait_cycles > express_wait_tail_max) express_wait_tail_max = wait_cycles;
      if (check_express_wait && wait_cycles > tail_cycles() + 16) begin
        report.error($sformatf(
                     "port %0d: express frame waited %0d cycles behind a preemptable tail (bound %0d)",
                     port,
                     wait_cycles,
                     tail_cycles() + 16
                     ));
      end
    end
  endfunction

  // ===========================================================================
  // Pins
  // ===========================================================================

  function void watch_underrun(longint now_ps);
    for (int side = 0; side < 2; side++) begin
      if (!open[side] || underrun_seen[side]) continue;
      if (side == PRE && !fragment_open) continue;
      if (wire_busy_ps + TB_PERIOD_PS < now_ps + tx_latency_ps) begin
        underrun_seen[side] = 1'b1;
        underruns++;
        if (check_underrun && backpressure == 0 && !blocked) begin
          report.error($sformatf("port %0d: transmit underrun inside a frame", port));
        end
      end
    end
  endfunction

  function void drive_ready(longint now_ps);
    bit express_wants;
    bit hold;
    bit room;
    bit ready_exp;
    bit ready_pre;

    // A MAC with a lead takes beats while fewer than that many bytes wait
    // for its wire, so it takes the head of a frame at up to a beat a cycle.
    if (wire_lead_bytes > 0) begin
      room = wire_busy_ps < now_ps + tx_latency_ps + longint'(wire_lead_bytes) * ps_per_byte;
    end else begin
      room = wire_busy_ps <= now_ps + tx_latency_ps + 8 * ps_per_byte;
    end
    if (is_cpu) begin
      vif.cpu_tx_tready = !blocked && room &&
          !(backpressure > 0 && $urandom_range(99, 0) < backpressure);
      return;
    end

    watch_express();
    express_wants = vif.tx_exp[port].tvalid || open[EXP];
    if (vif.tx_exp[port].tvalid && pre_in_mac) express_behind++;
    hold = vif.hold_req[port];

    // A new preemptable fragment starts only with no express frame and no
    // hold, so the two sides never take a first beat in the same cycle.
    if (pmac) begin
      ready_exp = room && !(pre_in_mac && fragment_open);
      ready_pre = room && !open[EXP] && (open[PRE] || !pre_in_mac) &&
          ((open[PRE] && fragment_open) || (!pre_stopped && !express_wants && !hold));
    end else begin
      ready_exp = room && !pre_in_mac;
      ready_pre = room && !open[EXP] && !(express_wants && !open[PRE]);
    end
    if (blocked || (backpressure > 0 && $urandom_range(99, 0) < backpressure)) begin
      ready_exp = 1'b0;
      ready_pre = 1'b0;
    end
    vif.tx_exp_tready[port] = ready_exp;
    vif.tx_pre_tready[port] = ready_pre;
    vif.pmac_active[port]   = pmac;
  endfunction

endclass
