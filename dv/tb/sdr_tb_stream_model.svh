// =============================================================================
// sdr_tb_stream_model.svh : stream identification, PSFP and FRER model
// =============================================================================

class sdr_tb_stream_entry;
  bit                    valid;
  bit [   SDR_MAC_W-1:0] mac;
  bit [   SDR_VID_W-1:0] vid;
  bit                    source;
  bit [SDR_HANDLE_W-1:0] handle;

  function bit [127:0] data();
    bit [127:0] word = '0;
    word[47:0]  = mac;
    word[59:48] = vid;
    word[60]    = source;
    word[63]    = valid;
    word[72:64] = handle;
    return word;
  endfunction

  function bit hits(bit [SDR_MAC_W-1:0] key_mac, bit [SDR_VID_W-1:0] key_vid, bit key_source);
    return valid && mac == key_mac && vid == key_vid && source == key_source;
  endfunction
endclass

// one stream gate list with its parameters
class sdr_tb_stream_gate;
  bit           enable;
  bit           open                = 1'b1;
  bit           ipv_valid;
  bit     [2:0] ipv;
  longint       base_ns;
  longint       cycle_ns;
  bit           entry_open     [$];
  bit           entry_ipv_valid[$];
  bit     [2:0] entry_ipv      [$];
  longint       entry_ns       [$];

  // a stretched entry: times in [hold_from, hold_to) keep the state in force
  // just before hold_from
  longint       hold_from           = -1;
  longint       hold_to             = -1;

  // state and IPV at schedule time t, counted in whole cycles from the base
  // time in both directions
  function void state(longint t, output bit is_open, output bit has_ipv, output bit [2:0] value);
    longint offset;
    longint start = 0;
    is_open = open;
    has_ipv = ipv_valid;
    value   = ipv;
    if (!enable || entry_ns.size() == 0) return;
    if (t >= hold_from && t < hold_to) t = hold_from - 1;
    offset = (t - base_ns) % cycle_ns;
    if (offset < 0) offset += cycle_ns;
    foreach (entry_ns[i]) begin
      if (start >= cycle_ns || offset < start) break;
      is_open = entry_open[i];
      has_ipv = entry_ipv_valid[i];
      value   = entry_ipv[i];
      start += entry_ns[i];
    end
  endfunction
endclass

class sdr_tb_stream_model;

  localparam int NUM_SET_ENTRIES = TB_CFG.sid_sets * TB_CFG.sid_ways;
  localparam int NUM_ENTRIES = NUM_SET_ENTRIES + TB_CFG.sid_cam;

  sdr_tb_stream_entry                 table_now       [NUM_ENTRIES];
  sdr_tb_stream_entry                 table_next      [NUM_ENTRIES];
  int                                 staged          [          $];
  sdr_tb_stream_entry                 staged_entry    [          $];
  int                                 owned           [          $];
  sdr_tb_stream_entry                 owned_entry     [          $];

  // FRER tables and state; entries owned by a running commit wait here
  sdr_frer_tb_pkg::frer_model         frer;
  int                                 frer_owned_tbl  [          $];
  int                                 frer_owned_index[          $];
  bit                         [127:0] frer_owned_data [          $];

  // ===========================================================================
  // Stream filters, meters and stream gates
  // ===========================================================================

  localparam int NUM_FILTERS = 512;
  localparam longint UNITS_PER_BYTE = 8_000_000;

  // A frame whose colour or gate state changes within this many ns of its
  // last beat is accepted with either result, because the testbench knows
  // the cycle of the last beat only to a few cycles of the core's stamp.
  longint                     tolerance_ns                           = 16;
  longint                     zero_cycle;

  bit                 [127:0] filter_word         [NUM_FILTERS];
  bit                         filter_blocked      [NUM_FILTERS];
  bit                 [127:0] meter_word          [NUM_FILTERS];
  longint                     meter_tc            [NUM_FILTERS];
  longint                     meter_te            [NUM_FILTERS];
  longint                     meter_last          [NUM_FILTERS];
  bit                         meter_red           [NUM_FILTERS];
  int                         psfp_tbl            [          $];
  int                         psfp_index          [          $];
  bit                 [127:0] psfp_data           [          $];
  int                         psfp_owned_tbl      [          $];
  int                         psfp_owned_index    [          $];
  bit                 [127:0] psfp_owned_data     [          $];
  sdr_tb_stream_gate          gate_oper[int];
  sdr_tb_stream_gate          gate_next[int];
  longint                     gate_change_ns[int];
  longint                     filter_cnt          [NUM_FILTERS] [6];
  int                         ambiguous;
  bit                         blocked_event;

  // Schedule time under steps, and the cycles in which a gate record may be
  // stale after a step. A frame met there may also take the outcomes listed
  // in alternatives.
  sdr_tb_stream_clock         clock;
  longint                     stale_from          [          $];
  longint                     stale_to            [          $];
  sdr_tb_outcome              alternatives        [          $];

  // ===========================================================================
  // Numbers passed by sequence recovery
  // ===========================================================================

  // Each frame met by a vector recovery function is recorded with the take-
  // any epoch of the function, and a number may leave the switch once per
  // epoch. Numbers move at most HISTORY - 1 per pass, so two passes of one
  // number fewer than PASS_SPAN passes apart are always a duplicate.
  localparam longint PASS_SPAN = 1024;
  int          rcvy_epoch[int];
  longint      rcvy_passes[int];
  string       pass_key[int unsigned];
  longint      pass_seen[string];
  int unsigned pass_frame[string];

  function new();
    frer = new();
    reset_core();
  endfunction

  function void reset_core();
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      table_now[i]  = new();
      table_next[i] = table_now[i];
    end
    staged.delete();
    staged_entry.delete();
    owned.delete();
    owned_entry.delete();
    frer.reset();
    frer_owned_tbl.delete();
    frer_owned_index.delete();
    frer_owned_data.delete();
    foreach (filter_word[i]) begin
      filter_word[i]    = '0;
      filter_blocked[i] = 1'b0;
      meter_word[i]     = '0;
      meter_red[i]      = 1'b0;
      for (int k = 0; k < 6; k++) filter_cnt[i][k] = 0;
    end
    psfp_tbl.delete();
    psfp_index.delete();
    psfp_data.delete();
    psfp_owned_tbl.delete();
    psfp_owned_index.delete();
    psfp_owned_data.delete();
    gate_oper.delete();
    gate_next.delete();
    gate_change_ns.delete();
    ambiguous     = 0;
    blocked_event = 1'b0;
    stale_from.delete();
    stale_to.delete();
    alternatives.delete();
    rcvy_epoch.delete();
    rcvy_passes.delete();
    pass_key.delete();
    pass_seen.delete();
    pass_frame.delete();
  endfunction

  function void reset_host();
    staged.delete();
    staged_entry.delete();
    frer.drop_staged();
    psfp_tbl.delete();
    psfp_index.delete();
    psfp_data.delete();
  endfunction

  // ===========================================================================
  // Staging and commits
  // ===========================================================================

  function void stage(int index, sdr_tb_stream_entry entry);
    staged.push_back(index);
    staged_entry.push_back(entry);
  endfunction

  // the table after the owned entries, in write order
  function void commit_request();
    owned       = staged;
    owned_entry = staged_entry;
    staged.delete();
    staged_entry.delete();
    table_next = table_now;
    foreach (owned[i]) table_next[owned[i]] = owned_entry[i];
    frer_owned_tbl   = frer.staged_tbl;
    frer_owned_index = frer.staged_index;
    frer_owned_data  = frer.staged_data;
    frer.drop_staged();
    psfp_owned_tbl   = psfp_tbl;
    psfp_owned_index = psfp_index;
    psfp_owned_data  = psfp_data;
    psfp_tbl.delete();
    psfp_index.delete();
    psfp_data.delete();
  endfunction

  function void commit_done();
    bit [127:0] later_data [$];
    int         later_tbl  [$];
    int         later_index[$];
    table_now = table_next;
    owned.delete();
    owned_entry.delete();

    // entries staged after the request belong to the next commit
    later_tbl   = frer.staged_tbl;
    later_index = frer.staged_index;
    later_data  = frer.staged_data;
    frer.drop_staged();
    foreach (frer_owned_tbl[i])
    frer.stage(frer_owned_tbl[i], frer_owned_index[i], frer_owned_data[i]);
    frer.commit();
    foreach (frer.switched[i]) rcvy_epoch[frer.switched[i]]++;
    foreach (later_tbl[i]) frer.stage(later_tbl[i], later_index[i], later_data[i]);
    frer_owned_tbl.delete();
    frer_owned_index.delete();
    frer_owned_data.delete();

    // filter and meter writes, with their state restarted
    foreach (psfp_owned_tbl[i]) begin
      int index = psfp_owned_index[i];
      if (psfp_owned_tbl[i] == 0) begin
        filter_word[index]    = psfp_owned_data[i];
        filter_blocked[index] = 1'b0;
      end else begin
        // a meter made valid starts full, a valid one keeps its buckets
        longint cbs = longint'(psfp_owned_data[i][87:64]) * UNITS_PER_BYTE;
        longint ebs = longint'(psfp_owned_data[i][119:96]) * UNITS_PER_BYTE;
        if (!meter_word[index][31]) begin
          meter_tc[index]   = cbs;
          meter_te[index]   = ebs;
          meter_last[index] = 0;
        end else begin
          if (meter_tc[index] > cbs) meter_tc[index] = cbs;
          if (meter_te[index] > ebs) meter_te[index] = ebs;
        end
        meter_word[index] = psfp_owned_data[i];
        meter_red[index]  = 1'b0;
      end
    end
    psfp_owned_tbl.delete();
    psfp_owned_index.delete();
    psfp_owned_data.delete();

    // latched gate banks take over at their change time
    foreach (gate_next[g]) begin
      if (gate_next[g] != null && !gate_change_ns.exists(g)) gate_change_ns[g] = -1;
    end
  endfunction

  function void commit_aborted();
    psfp_owned_tbl.delete();
    psfp_owned_index.delete();
    psfp_owned_data.delete();
    table_next = table_now;
    owned.delete();
    owned_entry.delete();
    frer_owned_tbl.delete();
    frer_owned_index.delete();
    frer_owned_data.delete();
  endfunction

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // sets before the CAM, lower ways and CAM entries first
  function int find(bit with_owned, bit [SDR_MAC_W-1:0] mac, bit [SDR_VID_W-1:0] vid, bit source);
    int set = int'(sdr_sid_hash(mac, vid, source));
    for (int w = 0; w < TB_CFG.sid_ways; w++) begin
      int index = set * TB_CFG.sid_ways + w;
      if (entry(with_owned, index).hits(mac, vid, source)) return index;
    end
    for (int k = 0; k < TB_CFG.sid_cam; k++) begin
      if (entry(with_owned, NUM_SET_ENTRIES + k).hits(mac, vid, source)) begin
        return NUM_SET_ENTRIES + k;
      end
    end
    return -1;
  endfunction

  function sdr_tb_stream_entry entry(bit with_owned, int index);
    return with_owned ? table_next[index] : table_now[index];
  endfunction

  // a DA match wins over an SA match
  function bit lookup(bit with_owned, bit [SDR_MAC_W-1:0] da, bit [SDR_MAC_W-1:0] sa,
                      bit [SDR_VID_W-1:0] vid, output bit [SDR_HANDLE_W-1:0] handle);
    int index = find(with_owned, da, vid, 1'b0);
    if (index < 0) index = find(with_owned, sa, vid, 1'b1);
    handle = index < 0 ? '0 : entry(with_owned, index).handle;
    return index >= 0;
  endfunction

  // ===========================================================================
  // PSFP
  // ===========================================================================

  function void psfp_stage(int tbl, int index, bit [127:0] data);
    psfp_tbl.push_back(tbl);
    psfp_index.push_back(index);
    psfp_data.push_back(data);
  endfunction

  // The admin bank of a gate, latched by the next commit. The test gives
  // the change time once it knows it.
  function void gate_admin(int gate, sdr_tb_stream_gate bank);
    if (!gate_oper.exists(gate)) gate_oper[gate] = new();
    gate_next[gate] = bank;
    gate_change_ns.delete(gate);
  endfunction

  function void gate_change_at(int gate, longint change_ns);
    gate_change_ns[gate] = change_ns;
  endfunction

  function void gate_cancel(int gate);
    gate_next.delete(gate);
    gate_change_ns.delete(gate);
  endfunction

  function void gate_state(int gate, longint t, output bit is_open, output bit has_ipv,
                           output bit [2:0] value);
    sdr_tb_stream_gate bank;
    if (!gate_oper.exists(gate)) gate_oper[gate] = new();
    bank = gate_oper[gate];
    if (gate_next.exists(
            gate
        ) && gate_change_ns.exists(
            gate
        ) && gate_change_ns[gate] >= 0 && t >= gate_change_ns[gate]) begin
      bank = gate_next[gate];
    end
    bank.state(t, is_open, has_ipv, value);
  endfunction

  // the new list is the oper list once the change time has passed
  function void gate_retire(int gate);
    if (!gate_next.exists(gate)) return;
    gate_oper[gate] = gate_next[gate];
    gate_next.delete(gate);
    gate_change_ns.delete(gate);
  endfunction

  // colour of a frame of n units at time t: 0 green, 1 yellow, 2 red
  function int meter_colour(int index, longint n, longint t, ref longint tc, ref longint te,
                            ref longint last);
    bit     [127:0] word = meter_word[index];
    longint         dt;
    longint         c;
    longint         excess = 0;
    longint         cbs = longint'(word[87:64]) * UNITS_PER_BYTE;
    longint         ebs = longint'(word[119:96]) * UNITS_PER_BYTE;
    dt   = t > last ? t - last : 0;
    last = t > last ? t : last;
    c    = tc + longint'(word[23:0]) * dt;
    if (c > cbs) begin
      excess = c - cbs;
      c      = cbs;
    end
    tc = c;
    te = te + longint'(word[55:32]) * dt + (word[24] ? excess : 0);
    if (te > ebs) te = ebs;
    if (meter_red[index]) return 2;
    if (n <= tc) begin
      tc -= n;
      return 0;
    end
    if (n <= te) begin
      te -= n;
      return 1;
    end
    return 2;
  endfunction

  // Filter, gate and meter of a frame with a handle, in arrival order. A
  // frame whose result would change within the band is counted as ambiguous
  // and takes the result at the nominal time.
  function void psfp_apply(sdr_tb_frame frame, sdr_tb_outcome outcome, longint mono_ns,
                           longint sched_ns, longint sched_low = sched_ns, bit stale = 1'b0);
    int                    h;
    bit            [127:0] word;
    sdr_drop_e             reason = SDR_DROP_NONE;
    sdr_drop_e             other = SDR_DROP_NONE;
    bit                    is_open;
    bit                    has_ipv = 1'b0;
    bit            [  2:0] value;
    bit                    open_early;
    bit                    open_late;
    bit                    ipv_early;
    bit            [  2:0] value_early;
    int                    colour = 0;
    sdr_tb_outcome         second;
    if (!outcome.handle_valid) return;
    h    = int'(outcome.handle);
    word = filter_word[h];
    filter_cnt[h][0]++;
    if (!word[63]) begin
      filter_cnt[h][1]++;
      return;
    end

    // blocked state and maximum SDU
    if (filter_blocked[h]) begin
      reason = SDR_DROP_BLOCKED;
    end else if (word[11:0] != 0 && frame.len() > int'(word[11:0])) begin
      reason = SDR_DROP_MAX_SDU;
      if (word[12]) begin
        filter_blocked[h] = 1'b1;
        blocked_event     = 1'b1;
      end
    end
    if (reason != SDR_DROP_NONE) begin
      filter_cnt[h][2]++;
      psfp_drop(outcome, reason);
      return;
    end

    // stream gate at the schedule time of the last beat
    if (word[16]) begin
      int gate = int'(word[31:24]);
      gate_state(gate, sched_ns, is_open, has_ipv, value);
      gate_state(gate, sched_ns - tolerance_ns, open_early, ipv_early, value_early);
      gate_state(gate, sched_ns + tolerance_ns, open_late, ipv_early, value_early);
      if (open_early != is_open || open_late != is_open) ambiguous++;
      gate_alternative(outcome, gate, sched_low - tolerance_ns);
      gate_alternative(outcome, gate, sched_ns + tolerance_ns);
      if (sched_low != sched_ns) ambiguous++;
      if (stale) begin
        second = new();
        copy_outcome(outcome, second);
        psfp_drop(second, SDR_DROP_GATE_REALIGN);
        alternatives.push_back(second);
        ambiguous++;
      end
      if (!is_open) begin
        filter_cnt[h][3]++;
        psfp_drop(outcome, SDR_DROP_GATE_CLOSED);
        return;
      end
    end

    // meter, with the colour at both ends of the band
    if (word[44] && meter_word[int'(word[40:32])][31]) begin
      int     m = int'(word[40:32]);
      longint n = longint'(frame.len()) * UNITS_PER_BYTE;
      longint tc = meter_tc[m];
      longint te = meter_te[m];
      longint last = meter_last[m];
      int     early;
      int     late;
      early  = meter_colour(m, n, mono_ns - tolerance_ns, tc, te, last);
      tc     = meter_tc[m];
      te     = meter_te[m];
      last   = meter_last[m];
      late   = meter_colour(m, n, mono_ns + tolerance_ns, tc, te, last);
      colour = meter_colour(m, n, mono_ns, meter_tc[m], meter_te[m], meter_last[m]);
      if (colour == 2 && meter_word[m][26]) meter_red[m] = 1'b1;
      if (early != colour || late != colour) ambiguous++;
      if (colour == 2 || colour == 1 && meter_word[m][25]) begin
        filter_cnt[h][4]++;
        psfp_drop(outcome, SDR_DROP_METER);
        return;
      end
    end

    filter_cnt[h][1]++;
    if (colour == 1) filter_cnt[h][5]++;
    if (has_ipv) outcome.cls = int'(value);
  endfunction

  function void psfp_drop(sdr_tb_outcome outcome, sdr_drop_e reason);
    outcome.drop    = reason;
    outcome.dest    = '0;
    outcome.deliver = '0;
  endfunction

  function void copy_outcome(sdr_tb_outcome from, sdr_tb_outcome to);
    to.dest         = from.dest;
    to.deliver      = from.deliver;
    to.cls          = from.cls;
    to.reason       = from.reason;
    to.drop         = from.drop;
    to.refused      = from.refused;
    to.handle_valid = from.handle_valid;
    to.handle       = from.handle;
  endfunction

  // the gate state at the other end of a step window, when it differs
  function void gate_alternative(sdr_tb_outcome outcome, int gate, longint sched_ns);
    sdr_tb_outcome       other = new();
    bit                  is_open;
    bit                  has_ipv;
    bit            [2:0] value;
    copy_outcome(outcome, other);
    gate_state(gate, sched_ns, is_open, has_ipv, value);
    if (!is_open) psfp_drop(other, SDR_DROP_GATE_CLOSED);
    else if (has_ipv) other.cls = int'(value);
    alternatives.push_back(other);
  endfunction

  // ===========================================================================
  // One frame through the stream units
  // ===========================================================================

  // A gate met within a stale window may also drop the frame as realigning.
  function bit in_stale_window(longint cycle);
    foreach (stale_from[i]) if (cycle >= stale_from[i] && cycle <= stale_to[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Filter, gate, meter and FRER of a frame, in arrival order. The schedule
  // time follows the clock model when a test steps the time.
  function void apply(sdr_tb_frame frame, sdr_tb_outcome outcome, bit rtag, bit [15:0] seq);
    longint mono = longint'(real'(frame.last_cycle - zero_cycle) * TB_INCR_NS);
    longint sched_low = mono;
    longint sched_high = mono;
    alternatives.delete();
    if (clock != null) clock.bounds(frame.last_cycle, sched_low, sched_high);
    psfp_apply(frame, outcome, mono, sched_high, sched_low, in_stale_window(frame.last_cycle));
    if (outcome.drop != SDR_DROP_NONE && outcome.drop != SDR_DROP_NO_DEST) return;
    frer_apply(outcome, frame.src_port, rtag, seq, mono, frame.id);
  endfunction

  // alternatives that differ from the outcome already pushed
  function void take_alternatives(sdr_tb_frame frame);
    foreach (alternatives[i]) begin
      bit known = 1'b0;
      foreach (frame.outcomes[k]) known |= frame.outcomes[k].same(alternatives[i]);
      if (!known) frame.outcomes.push_back(alternatives[i]);
    end
    alternatives.delete();
  endfunction

  // ===========================================================================
  // FRER
  // ===========================================================================

  // Recovery, generation, tag action and split of a frame with a handle, in
  // the order the frames reach the unit. The outcome takes the result.
  function void frer_apply(sdr_tb_outcome outcome, int src, bit rtag, bit [15:0] seq, longint mono,
                           int unsigned id = 0);
    sdr_cdesc_t                   item;
    sdr_frer_tb_pkg::frer_verdict verdict;
    if (!outcome.handle_valid) return;
    item                     = '0;
    item.desc.src_port       = SDR_PORT_W'(src);
    item.desc.rtag           = rtag;
    item.desc.rtag_seq       = seq;
    item.desc.rx_mono        = 64'(mono);
    item.stream.handle_valid = 1'b1;
    item.stream.handle       = outcome.handle;
    verdict                  = frer.process(item);
    if (rtag && verdict.rcvy >= 0) begin
      if (verdict.restart) rcvy_epoch[verdict.rcvy]++;
      pass_key[id] = $sformatf("%0d/%0d/%0d", verdict.rcvy, rcvy_epoch[verdict.rcvy], seq);
    end
    if (verdict.drop) begin
      outcome.drop    = verdict.reason;
      outcome.dest    = '0;
      outcome.deliver = '0;
      return;
    end
    outcome.rtag_push    = verdict.push;
    outcome.rtag_pop     = verdict.pop;
    outcome.rtag_rewrite = verdict.rewrite;
    outcome.seq          = verdict.seq;
    if (verdict.split) begin
      outcome.split   = 1'b1;
      outcome.dest    = verdict.split_mask & TB_ALL_PORTS & ~(SDR_MAX_PORTS'(1) << src);
      outcome.deliver = outcome.dest;
      outcome.drop    = outcome.dest == '0 ? SDR_DROP_NO_DEST : SDR_DROP_NONE;
    end
  endfunction

  // The first copy of a frame to leave the switch passed recovery. Returns
  // a complaint when its number already passed the function in this epoch.
  function string recovery_delivered(int unsigned id);
    string key;
    int    r;
    if (!pass_key.exists(id)) return "";
    key = pass_key[id];
    r   = key.atoi();
    pass_key.delete(id);
    if (!rcvy_passes.exists(r)) rcvy_passes[r] = 0;
    if (pass_seen.exists(
            key
        ) && pass_frame[key] != id && rcvy_passes[r] - pass_seen[key] < PASS_SPAN) begin
      return $sformatf(
          "frame %0d: number %s (function/epoch/number) already passed recovery with frame %0d",
          id,
          key,
          pass_frame[key]
      );
    end
    rcvy_passes[r]++;
    pass_seen[key]  = rcvy_passes[r];
    pass_frame[key] = id;
    return "";
  endfunction

endclass
