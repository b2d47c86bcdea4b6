// =============================================================================
// sdr_tb_reconf_streams.svh : streams whose tables every commit rewrites
// =============================================================================

// Three kinds of stream run beside the bulk traffic. Filtered streams have
// their filter, meters, stream gates, identification entry, split and pop
// rewritten while their frames are in flight. Listener streams reach the
// switch on two paths, and their recovery functions, the function each is
// mapped to, MATCH and pop are rewritten in flight. Talker streams are
// numbered by a generator whose NEXT_SEQ is rewritten only while none of
// their frames is near the commit.
//
// Meters run with rates and bursts near the stream rate, and their states
// follow the colours the frames show (sdr_tb_stream_meters). Stream gates run
// lists of several states with IPV, and a frame meets the old or the new list
// by its schedule time and the change time. A listener frame may pass
// recovery or be discarded as a duplicate, and the numbers released are
// checked per stream at the end.

// a stream gate list with its cycle-time extension
class sdr_tb_reconf_gate extends sdr_tb_stream_gate;
  longint ext_ns;

  // last boundary at or before t
  function longint boundary_before(longint t);
    longint offset = (t - base_ns) % cycle_ns;
    if (offset < 0) offset += cycle_ns;
    return t - offset;
  endfunction
endclass

class sdr_tb_reconf_streams extends sdr_tb_reconf_hook;

  localparam int KIND_FILTERED = 0;
  localparam int KIND_LISTENER = 1;
  localparam int KIND_TALKER = 2;

  localparam int METER_OPEN = 0;
  localparam int METER_RED = 1;
  localparam int METER_WIDE = 2;
  localparam int METER_EDGE = 3;

  localparam bit [19:0] REG_FILTER = 20'h4_8000;
  localparam bit [19:0] REG_METER = 20'h4_C000;
  localparam bit [19:0] REG_FRER_MAP = 20'h5_0000;
  localparam bit [19:0] REG_SEQGEN = 20'h5_2000;
  localparam bit [19:0] REG_RECOVERY = 20'h5_4000;
  localparam bit [19:0] REG_GATE = 20'h6_0000;
  localparam bit [19:0] REG_GATE_LIST = 20'hC_0000;

  localparam int HANDLE_BASE = 256;
  localparam int GATE_BASE = 128;
  localparam int METER_BASE = 256;
  localparam int RCVY_BASE = 200;
  localparam int GEN_BASE = 200;
  localparam int RCVY_SPARE = 20;
  localparam int GATE_STATUS = 'h40;

  // descriptor age at the gate, and the window in which a step lands
  localparam longint GATE_AGE_CYCLES = 4_096;
  localparam longint STEP_LAND_CYCLES = 64;
  localparam longint REALIGN_NS = 32_768 * TB_PERIOD_PS / 1_000;

  // the admin bank is refilled within 1,024 cycles of the takeover
  localparam longint REFILL_NS = 2_000;

  // a frame within this many ns of a gate edge may take either state
  localparam longint TOLERANCE_NS = 16;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // spacing of stream frames on their own source, in cycles
  localparam longint FILTERED_GAP = 2_500;
  localparam longint LISTENER_GAP = 1_500;
  localparam longint LISTENER_DELAY = 2_500;
  localparam longint TALKER_GAP = 6_000;
  localparam longint TALKER_QUIET = 5_000;

  typedef struct {
    bit valid;
    int max_sdu;
    bit gate_en;
    int gate;
    bit meter_en;
    int meter;
  } filter_t;

  sdr_tb_env                         env;
  bit                                trace;
  bit                                fixed_gates;
  bit                                fixed_states;

  // ===========================================================================
  // Streams
  // ===========================================================================

  int                                kind               [$];
  bit            [             47:0] da                 [$];
  int                                source             [$];
  int                                second             [$];
  int                                fdb_index          [$];
  int                                sid_index          [$];
  int                                handle             [$]          [2];
  int                                gate               [$]          [2];
  int                                meter              [$]          [2];
  int                                function_index     [$];
  int                                generator          [$];
  int                                stream_of_da[bit        [47:0]];
  bit            [SDR_MAX_PORTS-1:0] fast_ports;

  // stream traffic state
  longint                            last_ps            [$];
  int                                next_number        [$];
  int                                copy_number        [$]          [$];
  longint                            copy_due_ps        [$]          [$];
  sdr_tb_frame                       talker_frames      [$]          [$];
  sdr_tb_frame                       listener_seen[int]              [$];

  // ===========================================================================
  // Tables in operation and staged
  // ===========================================================================

  filter_t                           filter_now[int];
  int                                staged_filter      [$];
  filter_t                           staged_fcfg        [$];
  int                                staged_meter       [$];
  bit            [            127:0] staged_mword       [$];
  int                                owned_filter       [$];
  filter_t                           owned_fcfg         [$];
  int                                owned_meter        [$];
  bit            [            127:0] owned_mword        [$];
  sdr_tb_stream_meters               meters;
  bit            [              1:0] metered_old[int unsigned];
  bit            [              1:0] metered_new[int unsigned];
  bit                                overtaken[int unsigned];
  bit                                open;
  longint                            open_cycle;

  // stream gates: the list in operation, the one a latched bank brings, and
  // the one before the last takeover with its end
  sdr_tb_reconf_gate                 gate_now[int];
  sdr_tb_reconf_gate                 gate_next[int];
  sdr_tb_reconf_gate                 gate_prev[int];
  longint                            gate_prev_until[int];
  longint                            gate_prev_cycle[int];
  bit                                gate_prev_loose[int];
  longint                            gate_change[int];
  bit                                gate_written[int];
  bit                                gate_pending[int];
  longint                            gate_from[int];

  // parameters of the latched banks and the latest time their change is due
  longint                            gate_base_ns[int];
  longint                            gate_cycle_ns[int];
  longint                            gate_due[int];
  bit                                gate_late[int];

  // change times that a step may have given a pending gate, each of which
  // ends the old list and may stretch its last entry (8.7, 8.8)
  longint                            gate_stops[int]                [$];
  longint                            gate_prev_stops[int]           [$];
  int                                gate_latched       [$];

  // time steps after which a gate record may be stale; -1 while realigning
  longint                            realign_from       [$];
  longint                            realign_to         [$];

  // outcome of a frame under the old set, as the model gave it first
  sdr_tb_outcome                     base[int unsigned];

  // listener recovery: the function each stream is mapped to (-1 for none)
  // and whether a function passes duplicates (MATCH), in operation and
  // staged, and the cycles around commits in which a number may pass again
  // (restart, loose) or be lost (switch to vector)
  int                                rcvy_now[int];
  int                                rcvy_staged[int];
  bit                                match_now[int];
  bit                                match_staged[int];
  longint                            restart_from[int]              [$];
  longint                            restart_to[int]                [$];
  longint                            loose_from[int]                [$];
  longint                            loose_to[int]                  [$];
  longint                            switch_from[int]               [$];
  longint                            switch_to[int]                 [$];
  int                                remaps;
  int                                match_writes;

  // figures
  int                                filter_writes;
  int                                meter_writes;
  int                                gate_writes;
  int                                map_writes;
  int                                recovery_writes;
  int                                generator_writes;
  int                                sid_writes;
  longint                            frames_in_flight;
  longint                            frames_split;
  longint                            open_class_frames;

  function new(sdr_tb_env env);
    this.env = env;
    meters   = new();
    for (int p = 0; p < TB_NPORTS; p++) if (TB_CFG.port_10g[p]) fast_ports[p] = 1'b1;
  endfunction

  // ===========================================================================
  // Set up
  // ===========================================================================

  function int fast(int k);
    int list[$];
    for (int p = 0; p < TB_NPORTS; p++) if (fast_ports[p] && p != TB_CPU) list.push_back(p);
    return list[k%list.size()];
  endfunction

  function bit [SDR_MAX_PORTS-1:0] random_fast_mask();
    bit [SDR_MAX_PORTS-1:0] mask;
    do mask = SDR_MAX_PORTS'($urandom) & fast_ports; while (mask == '0);
    return mask;
  endfunction

  // a unicast DA with a free FDB way that no other stream or key holds
  function bit [47:0] new_da(ref int used[$], output int index);
    bit [47:0] mac;
    bit        taken;
    do begin
      mac   = {8'h02, 8'hD0, 32'($urandom)};
      index = env.model.free_way(mac, 12'd1);
      taken = index < 0 || stream_of_da.exists(mac);
      foreach (used[i]) taken |= used[i] == index;
    end while (taken);
    used.push_back(index);
    return mac;
  endfunction

  function int add(int stream_kind, int src, int path, ref int used[$]);
    int k = kind.size();
    int index;
    kind.push_back(stream_kind);
    da.push_back(new_da(used, index));
    fdb_index.push_back(index);
    sid_index.push_back(sdr_tb_stream_host::set_index(da[k], 12'd1, 1'b0, $urandom_range(3, 0)));
    source.push_back(src);
    second.push_back(path);
    handle.push_back('{HANDLE_BASE + 2 * k, HANDLE_BASE + 2 * k + 1});
    gate.push_back('{GATE_BASE + 2 * k, GATE_BASE + 2 * k + 1});
    meter.push_back('{METER_BASE + 2 * k, METER_BASE + 2 * k + 1});
    function_index.push_back(RCVY_BASE + k);
    generator.push_back(GEN_BASE + k);
    stream_of_da[da[k]] = k;
    last_ps.push_back(0);
    next_number.push_back(65_400 + $urandom_range(100, 0));
    copy_number.push_back('{});
    copy_due_ps.push_back('{});
    talker_frames.push_back('{});
    return k;
  endfunction

  // Stream sources and paths come from the fast ports, whose load leaves
  // room for the streams at every destination. Talkers start on a slow
  // port where the build has one.
  function void plan(ref int used[$]);
    int slow = -1;
    for (int p = 0; p < TB_NMAC; p++) if (!TB_CFG.port_10g[p] && slow < 0) slow = p;
    for (int i = 0; i < 4; i++) begin
      int src = i % 2 == 0 || slow < 0 ? fast(i) : (slow + i) % TB_NMAC;
      if (!TB_CFG.port_10g[src] && src >= TB_NMAC) src = fast(i);
      void'(add(KIND_FILTERED, src, -1, used));
    end
    for (int i = 0; i < 2; i++) void'(add(KIND_LISTENER, fast(0), fast(1), used));
    void'(add(KIND_TALKER, slow >= 0 ? slow : fast(2), -1, used));
  endfunction

  // ===========================================================================
  // Host writes
  // ===========================================================================

  task write_entry(bit [19:0] table_base, int index, bit [127:0] data);
    env.write_reg(table_base + 20'(index) * 20'h10 + 20'h4, data[63:32]);
    env.write_reg(table_base + 20'(index) * 20'h10 + 20'h8, data[95:64]);
    env.write_reg(table_base + 20'(index) * 20'h10 + 20'hC, data[127:96]);
    env.write_reg(table_base + 20'(index) * 20'h10, data[31:0]);
  endtask

  task stage_filter(int index, filter_t cfg);
    bit [127:0] data = '0;
    data[11:0]  = 12'(cfg.max_sdu);
    data[16]    = cfg.gate_en;
    data[31:24] = 8'(cfg.gate);
    data[40:32] = 9'(cfg.meter);
    data[44]    = cfg.meter_en;
    data[63]    = cfg.valid;
    write_entry(REG_FILTER, index, data);
    staged_filter.push_back(index);
    staged_fcfg.push_back(cfg);
    filter_writes++;
    if (trace) begin
      $display("TRACE cycle %0d filter %0d: valid %0b, max SDU %0d, gate %0d (enable %0b), meter %0d (enable %0b)",
               env.cycle, index, cfg.valid, cfg.max_sdu, cfg.gate, cfg.gate_en, cfg.meter,
               cfg.meter_en);
    end
  endtask

  // Open is VALID = 0. All red has every rate and burst at zero. Wide has the
  // largest rate and burst, and refills faster than any port can send. An
  // edge meter has rates and bursts about those of a filtered stream (60 to
  // 420 bytes every 4.3 us), so its frames meet every colour.
  task stage_meter(int index, int meter_kind);
    bit [127:0] data = '0;
    if (meter_kind != METER_OPEN) data[31] = 1'b1;
    case (meter_kind)
      METER_WIDE: begin
        data[23:0]  = 24'hFF_FFFF;
        data[87:64] = 24'hFF_FFFF;
      end
      METER_EDGE: begin
        data[23:0]   = 24'($urandom_range(600_000, 100_000));
        data[24]     = $urandom_range(1, 0);
        data[25]     = $urandom_range(1, 0);
        data[26]     = $urandom_range(7, 0) == 0;
        data[55:32]  = 24'($urandom_range(300_000, 0));
        data[87:64]  = 24'($urandom_range(1_000, 100));
        data[119:96] = 24'($urandom_range(1_000, 0));
      end
      default: ;
    endcase
    write_entry(REG_METER, index, data);
    staged_meter.push_back(index);
    staged_mword.push_back(data);
    meter_writes++;
  endtask

  task stage_frer(int tbl, int index, bit [127:0] data);
    bit [19:0] table_base;
    case (tbl)
      int'(SDR_TBL_FRER_MAP): table_base = REG_FRER_MAP;
      int'(SDR_TBL_SEQGEN):   table_base = REG_SEQGEN;
      default:                table_base = REG_RECOVERY;
    endcase
    write_entry(table_base, index, data);
    env.model.stream.frer.stage(tbl, index, data);
  endtask

  task stage_map(int k, int h, bit pop, bit split);
    sdr_frer_tb_pkg::frer_map_t map = '{default: 0};
    map.pop        = pop;
    map.split_en   = split;
    map.split_mask = random_fast_mask();
    if (kind[k] == KIND_LISTENER) begin
      map.rcvy_en = 1'b1;
      map.rcvy    = function_index[k];
      rcvy_staged[k] = function_index[k];
    end
    if (kind[k] == KIND_TALKER) begin
      map.gen_en = 1'b1;
      map.gen    = generator[k];
    end
    stage_frer(int'(SDR_TBL_FRER_MAP), h, sdr_frer_tb_pkg::encode_map(map));
    map_writes++;
  endtask

  // History stays long enough for the path delay, so a rewrite never turns a
  // late copy rogue. A listener has two functions, both always valid.
  task stage_recovery(int k, int r, bit match);
    sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg = '{default: 0};
    cfg.valid            = 1'b1;
    cfg.match            = match;
    cfg.history          = $urandom_range(32, 12);
    cfg.paths            = 2;
    cfg.latent_en        = $urandom_range(1, 0);
    cfg.latent_period_ms = 1;
    cfg.latent_diff      = $urandom_range(1000, 0);
    cfg.reset_timeout_us = $urandom_range(1, 0) ? 0 : 5_000;
    stage_frer(int'(SDR_TBL_RECOVERY), r, sdr_frer_tb_pkg::encode_rcvy(cfg));
    match_staged[r] = match;
    recovery_writes++;
    if (match) match_writes++;
  endtask

  // The handle of a listener moves between its two functions or is left
  // without recovery. A function that had no handle starts taking any number
  // at the commit that maps it (10.3).
  task stage_listener_map(int k, bit pop);
    sdr_frer_tb_pkg::frer_map_t map = '{default: 0};
    int                         choice = $urandom_range(5, 0);
    map.pop = pop;
    if (choice < 5) begin
      map.rcvy_en = 1'b1;
      map.rcvy    = function_index[k] + (choice % 2) * RCVY_SPARE;
    end
    rcvy_staged[k] = map.rcvy_en ? map.rcvy : -1;
    stage_frer(int'(SDR_TBL_FRER_MAP), handle[k][0], sdr_frer_tb_pkg::encode_map(map));
    map_writes++;
  endtask

  task stage_sid(int k, bit valid, int h);
    sdr_tb_stream_host::sid_stage(env, sid_index[k], valid, da[k], 12'd1, 1'b0, h);
    sid_writes++;
  endtask

  task stage_fdb(int k);
    env.fdb_stage(fdb_index[k],
                  '{
                      valid: 1'b1,
                      is_static: 1'b1,
                      age: 2'd0,
                      vid: 12'd1,
                      mac: da[k],
                      mask:
                      kind[k]
                      ==
                      KIND_LISTENER
                      ?
                      SDR_MAX_PORTS'(1) << TB_CPU
                      :
                      random_fast_mask
                      ()
                  });
  endtask

  function filter_t random_filter(int k);
    filter_t cfg;
    cfg.valid    = $urandom_range(3, 0) != 0;
    cfg.max_sdu  = $urandom_range(1, 0) ? 0 : $urandom_range(400, 100);
    cfg.gate_en  = $urandom_range(2, 0) != 0;
    cfg.gate     = gate[k][$urandom_range(1, 0)];
    cfg.meter_en = $urandom_range(2, 0) != 0;
    cfg.meter    = meter[k][$urandom_range(1, 0)];
    return cfg;
  endfunction

  // A stream gate list of one to three intervals, each open or closed and
  // half of them with an IPV, or the bank disabled with a state and IPV of
  // its own. The base is in the past, near now or up to 60 us ahead.
  task stage_gate(int g, bit state, longint now_ns);
    bit                [19:0] regs = REG_GATE + 20'(g) * 20'h80;
    bit                [19:0] list = REG_GATE_LIST + 20'(g) * 20'h200;
    int                       entries = $urandom_range(3, 1);
    bit                       enable = $urandom_range(3, 0) != 0;
    longint                   cycle = 0;
    longint                   base;
    sdr_tb_reconf_gate        bank = new();
    for (int i = 0; i < entries; i++) begin
      longint interval = longint'($urandom_range(30_000, 10_000));
      bit     entry_open = fixed_states ? state : $urandom_range(2, 0) != 0;
      bit     ipv_valid = $urandom_range(1, 0);
      bit [2:0] ipv = 3'($urandom_range(7, 0));
      env.write_reg(list + 20'(i) * 20'h8 + 20'h4, 32'(interval));
      env.write_reg(list + 20'(i) * 20'h8, {24'h0, ipv, ipv_valid, 3'h0, entry_open});
      bank.entry_open.push_back(entry_open);
      bank.entry_ipv_valid.push_back(ipv_valid);
      bank.entry_ipv.push_back(ipv);
      bank.entry_ns.push_back(interval);
      cycle += interval;
    end
    case ($urandom_range(
        2, 0
    ))
      0:       base = now_ns - longint'($urandom_range(20, 1)) * cycle;
      1:       base = now_ns + longint'(TB_CFG.config_change_lead_ns);
      default: base = now_ns + longint'($urandom_range(60_000, 0));
    endcase
    if (base < 0) base = 0;
    env.write_reg(regs + 'h04, 32'(entries));
    gate_cycle_ns[g] = cycle + longint'($urandom_range(1, 0)) * 10_000;
    gate_base_ns[g]  = base;
    bank.enable    = enable;
    bank.open      = state;
    bank.ipv_valid = $urandom_range(1, 0);
    bank.ipv       = 3'($urandom_range(7, 0));
    bank.base_ns  = base;
    bank.cycle_ns = gate_cycle_ns[g];
    bank.ext_ns   = $urandom_range(1, 0) ? 0 : 5_000;
    env.write_reg(regs + 'h08, 32'(gate_cycle_ns[g]));
    env.write_reg(regs + 'h0C, 32'(bank.ext_ns));
    env.write_reg(regs + 'h10, 32'(base % 1_000_000_000));
    env.write_reg(regs + 'h14, 32'(base / 1_000_000_000));
    env.write_reg(regs + 'h18, 32'((base / 1_000_000_000) >> 32));
    env.write_reg(regs + 'h00, {24'h0, bank.ipv, bank.ipv_valid, 2'h0, state, enable});
    gate_written[g] = 1'b1;
    gate_next[g]    = bank;
    gate_writes++;
    if (trace) begin
      string text = "";
      foreach (bank.entry_ns[i]) begin
        text = {text, $sformatf(" %0d/%0b%0d/%0d", bank.entry_open[i], bank.entry_ipv_valid[i],
                                bank.entry_ipv[i], bank.entry_ns[i])};
      end
      $display(
          "TRACE cycle %0d stream gate %0d bank: enable %0b, state %0b, %0d entries, cycle %0d ns, ext %0d ns, base %0d ns, now %0d ns, entries%s",
          env.cycle, g, enable, state, entries, gate_cycle_ns[g], bank.ext_ns, base, now_ns, text);
    end
  endtask

  // the first configuration, committed before traffic starts
  task setup();
    for (int k = 0; k < kind.size(); k++) begin
      stage_fdb(k);
      stage_sid(k, 1'b1, handle[k][0]);
      for (int i = 0; i < 2; i++) begin
        filter_t cfg = '{default: 0};
        if (kind[k] == KIND_FILTERED) cfg = random_filter(k);
        stage_filter(handle[k][i], cfg);
        // The spare handle of a listener carries no recovery, so a function
        // that loses the moving handle has none mapped and takes any number
        // when the handle comes back (10.3).
        if (kind[k] == KIND_LISTENER && i == 1) begin
          sdr_frer_tb_pkg::frer_map_t none = '{default: 0};
          stage_frer(int'(SDR_TBL_FRER_MAP), handle[k][i], sdr_frer_tb_pkg::encode_map(none));
          map_writes++;
        end else begin
          stage_map(k, handle[k][i], $urandom_range(1, 0), 1'b0);
        end
        stage_meter(meter[k][i], METER_OPEN);
        gate_now[gate[k][i]] = new();
      end
      if (kind[k] == KIND_LISTENER) begin
        stage_recovery(k, function_index[k], 1'b0);
        stage_recovery(k, function_index[k] + RCVY_SPARE, 1'b0);
      end
      if (kind[k] == KIND_TALKER) begin
        stage_frer(int'(SDR_TBL_SEQGEN), generator[k], sdr_frer_tb_pkg::encode_gen(
                   16'(next_number[k])));
        generator_writes++;
      end
    end
  endtask

  // ===========================================================================
  // Random rewrites for one commit
  // ===========================================================================

  task stage_random(longint now_ns);
    for (int k = 0; k < kind.size(); k++) begin
      if ($urandom_range(2, 0) != 0) continue;
      case (kind[k])
        KIND_FILTERED: begin
          int h = handle[k][$urandom_range(1, 0)];
          if ($urandom_range(1, 0)) stage_filter(h, random_filter(k));
          if ($urandom_range(1, 0))
            stage_meter(meter[k][$urandom_range(1, 0)], $urandom_range(5, 0) > METER_EDGE ?
                        METER_EDGE : $urandom_range(METER_EDGE, METER_OPEN));
          if ($urandom_range(2, 0) == 0) stage_sid(k, $urandom_range(5, 0) != 0, h);
          if ($urandom_range(1, 0)) stage_map(k, h, $urandom_range(1, 0), $urandom_range(1, 0));
          for (int i = 0; i < 2; i++) begin
            int g = gate[k][i];
            if (!gate_pending[g] && !gate_written[g] && $urandom_range(
                    2, 0
                ) == 0 && !fixed_gates) begin
              stage_gate(g, $urandom_range(2, 0) != 0, now_ns);
            end
          end
        end
        KIND_LISTENER: begin
          if ($urandom_range(1, 0)) begin
            stage_recovery(k, function_index[k] + $urandom_range(1, 0) * RCVY_SPARE,
                           $urandom_range(3, 0) == 0);
          end
          if ($urandom_range(1, 0)) stage_listener_map(k, $urandom_range(1, 0));
        end
        default: begin
          if ($urandom_range(1, 0)) stage_map(k, handle[k][0], 1'b0, $urandom_range(1, 0));
          if (talker_quiet(k)) begin
            next_number[k] = $urandom_range(65_535, 0);
            stage_frer(int'(SDR_TBL_SEQGEN), generator[k], sdr_frer_tb_pkg::encode_gen(
                       16'(next_number[k])));
            generator_writes++;
          end
        end
      endcase
      if ($urandom_range(3, 0) == 0) stage_fdb(k);
    end
  endtask

  // No talker frame ends near the commit: those received are well past, and
  // the next one is not ready before the commit is long done.
  function bit talker_quiet(int k);
    longint now_ps = env.now_ps;
    foreach (talker_frames[k][i]) begin
      sdr_tb_frame frame = talker_frames[k][i];
      if (frame.ready_ps > now_ps + TALKER_QUIET * TB_PERIOD_PS) continue;
      if (frame.last_cycle == 0 || frame.last_cycle > env.cycle - 400) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Commits, gates and steps
  // ===========================================================================

  function bit gates_written();
    foreach (gate_written[g]) if (gate_written[g]) return 1'b1;
    return 1'b0;
  endfunction

  // the first boundary of the latched list at or after a reference time
  function longint boundary(int g, longint reference);
    longint base = gate_base_ns[g];
    longint cycle = gate_cycle_ns[g];
    if (base >= reference) return base;
    return base + (reference - base + cycle - 1) / cycle * cycle;
  endfunction

  // change times of the banks latched by the commit that ended at a time
  function void commit_time(longint commit_ns);
    foreach (gate_latched[i]) begin
      int g = gate_latched[i];
      gate_due[g]    = boundary(g, commit_ns + longint'(TB_CFG.config_change_lead_ns));
      gate_change[g] = gate_due[g];
    end
    gate_latched.delete();
  endfunction

  // A step recomputes a pending change from the time after it, taken at the
  // latest landing. The walker may reach the gate only at the end of its
  // realignment, so the change is not late before then. The change itself
  // is the first boundary after the time the step landed at plus the lead,
  // and a landing anywhere in its window gives one of two boundaries.
  function void step_landed(longint now_ns, longint landed_low_ns, longint landed_high_ns);
    longint lead = longint'(TB_CFG.config_change_lead_ns);
    foreach (gate_pending[g]) begin
      longint due;
      longint realigned;
      if (!gate_pending[g] || !gate_due.exists(g)) continue;
      due            = boundary(g, now_ns + lead);
      realigned      = now_ns + REALIGN_NS;
      gate_due[g]    = due > realigned ? due : realigned;
      gate_change[g] = -1;
      gate_stops[g]  = '{boundary(g, landed_low_ns + lead), boundary(g, landed_high_ns + lead)};
    end
  endfunction

  function longint mono_of(longint cycle);
    return env.gm.free_fp(cycle) >>> 32;
  endfunction

  function void commit_request();
    owned_filter = staged_filter;
    owned_fcfg   = staged_fcfg;
    owned_meter  = staged_meter;
    owned_mword  = staged_mword;
    staged_filter.delete();
    staged_fcfg.delete();
    staged_meter.delete();
    staged_mword.delete();
    meters.commit_request(owned_meter, owned_mword, mono_of(env.cycle));
    listeners_request(env.cycle);
    foreach (gate_written[g]) begin
      if (!gate_written[g]) continue;
      gate_written[g] = 1'b0;
      gate_pending[g] = 1'b1;
      gate_from[g]    = env.cycle;
      gate_late[g]    = 1'b0;
      gate_change[g]  = NEVER;
      gate_stops.delete(g);
      gate_latched.push_back(g);
    end
    open       = 1'b1;
    open_cycle = env.cycle;
  endfunction

  function void commit_done();
    foreach (owned_filter[i]) filter_now[owned_filter[i]] = owned_fcfg[i];
    meters.commit_done(mono_of(env.cycle));
    listeners_done(env.cycle);
    owned_filter.delete();
    owned_fcfg.delete();
    owned_meter.delete();
    owned_mword.delete();
    open = 1'b0;
  endfunction

  // A commit that moves a listener's handle restarts its recovery. While the
  // handle has no function or one with MATCH, a late copy passes again, and
  // a switch back to vector recovery marks every position seen, so a number
  // whose copies all come late is lost (6.6).
  function bit loose(int r);
    if (r < 0) return 1'b1;
    return match_now.exists(r) && match_now[r];
  endfunction

  function bit loose_after(int r);
    if (r < 0) return 1'b1;
    if (match_staged.exists(r)) return match_staged[r];
    return loose(r);
  endfunction

  function void listeners_request(longint cycle);
    for (int k = 0; k < kind.size(); k++) begin
      int r_old;
      int r_new;
      if (kind[k] != KIND_LISTENER) continue;
      r_old = rcvy_now.exists(k) ? rcvy_now[k] : -1;
      r_new = rcvy_staged.exists(k) ? rcvy_staged[k] : r_old;
      if (trace) begin
        $display("TRACE cycle %0d listener %0d recovery function %0d (match %0b) to %0d (match %0b)",
                 cycle, k, r_old, loose(r_old), r_new, loose_after(r_new));
      end
      if (r_old != r_new) begin
        restart_from[k].push_back(cycle);
        restart_to[k].push_back(NEVER);
        remaps++;
      end
      if (!loose(r_old) && loose_after(r_new)) begin
        loose_from[k].push_back(cycle);
        loose_to[k].push_back(NEVER);
      end
      if (r_old == r_new && loose(r_old) && !loose_after(r_new)) begin
        switch_from[k].push_back(cycle);
        switch_to[k].push_back(NEVER);
      end
    end
  endfunction

  function void listeners_done(longint cycle);
    for (int k = 0; k < kind.size(); k++) begin
      int r_old;
      int r_new;
      if (kind[k] != KIND_LISTENER) continue;
      r_old = rcvy_now.exists(k) ? rcvy_now[k] : -1;
      r_new = rcvy_staged.exists(k) ? rcvy_staged[k] : r_old;
      if (loose(r_old) && !loose_after(r_new) && loose_to[k].size() > 0 &&
          loose_to[k][$] == NEVER) begin
        loose_to[k][$] = cycle;
      end
      if (restart_to[k].size() > 0 && restart_to[k][$] == NEVER) restart_to[k][$] = cycle;
      if (switch_to[k].size() > 0 && switch_to[k][$] == NEVER) switch_to[k][$] = cycle;
      rcvy_now[k] = r_new;
    end
    foreach (match_staged[r]) match_now[r] = match_staged[r];
    rcvy_staged.delete();
    match_staged.delete();
  endfunction

  // PENDING falls after the new list has taken over, so frames ending after
  // the read meet the new state.
  task poll_gates(longint now_ns);
    foreach (gate_pending[g]) begin
      bit [31:0] status;
      if (!gate_pending[g]) continue;
      env.read_reg(REG_GATE + 20'(g) * 20'h80 + GATE_STATUS, status);
      if (status[0] && gate_due.exists(
              g
          ) && !gate_late[g] && now_ns > gate_due[g] + REFILL_NS) begin
        gate_late[g] = 1'b1;
        env.report.error($sformatf(
                         "stream gate %0d still reads PENDING at %0d ns, its change was due by %0d ns",
                         g,
                         now_ns,
                         gate_due[g]
                         ));
      end
      if (status[0]) continue;
      if (!gate_now.exists(g)) gate_now[g] = new();
      gate_prev[g]       = gate_now[g];
      gate_prev_loose[g] = gate_change[g] < 0;
      gate_prev_until[g] = gate_change[g] < 0 ? gate_due[g] : gate_change[g];
      gate_prev_cycle[g] = NEVER;
      gate_prev_stops.delete(g);
      if (gate_change[g] < 0 && gate_stops.exists(g)) gate_prev_stops[g] = gate_stops[g];
      gate_stops.delete(g);
      gate_now[g]        = gate_next[g];
      gate_pending[g]    = 1'b0;
      if (trace) $display("TRACE cycle %0d stream gate %0d no longer pending", env.cycle, g);
    end
  endtask

  // A pending change moves with the step, so until it takes over either
  // list may meet a frame. A takeover is never undone by a step, so a
  // backward step to before it leaves the new list in force.
  function void step_written(longint write_cycle);
    realign_from.push_back(write_cycle - GATE_AGE_CYCLES);
    realign_to.push_back(-1);
    foreach (gate_pending[g]) if (gate_pending[g] && gate_change.exists(g)) gate_change[g] = -1;
    foreach (gate_prev[g]) begin
      if (gate_prev_cycle[g] > write_cycle + STEP_LAND_CYCLES)
        gate_prev_cycle[g] = write_cycle + STEP_LAND_CYCLES;
    end
  endfunction

  function void realign_done(longint cycle);
    foreach (realign_to[i]) if (realign_to[i] < 0) realign_to[i] = cycle;
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function sdr_tb_frame frame_of(int k, int src, int length, bit rtag, int number, longint ready);
    sdr_tb_frame frame = new();
    frame.src_port = src;
    frame.fill(da[k], env.station[src], length, 1'b1, 12'd1, 3'($urandom_range(7, 4)), 16'h88B5,
               rtag, SDR_RTAG_ETYPE_DEFAULT, 16'(number));
    frame.ready_ps = ready;
    return frame;
  endfunction

  // the stream frame that takes this slot of a port, if any
  function sdr_tb_frame next_frame(int port, longint at_ps);
    for (int k = 0; k < kind.size(); k++) begin
      sdr_tb_frame frame;
      case (kind[k])
        KIND_FILTERED: begin
          if (source[k] != port || at_ps < last_ps[k] + FILTERED_GAP * TB_PERIOD_PS) continue;
          frame = frame_of(
              k,
              port,
              $urandom_range(
                  420, 60
              ),
              $urandom_range(
                  1, 0
              ),
              $urandom_range(
                  65_535, 0
              ),
              at_ps
          );
        end
        KIND_LISTENER: begin
          if (second[k] == port && copy_number[k].size() > 0 && copy_due_ps[k][0] <= at_ps) begin
            int number = copy_number[k].pop_front();
            void'(copy_due_ps[k].pop_front());
            if (number < 0) continue;
            frame = frame_of(k, port, $urandom_range(200, 60), 1'b1, number, at_ps);
            listener_seen[k].push_back(frame);
            return frame;
          end
          if (source[k] != port || at_ps < last_ps[k] + LISTENER_GAP * TB_PERIOD_PS) continue;

          // one copy in ten is lost on one of the paths
          copy_due_ps[k].push_back(at_ps + LISTENER_DELAY * TB_PERIOD_PS);
          if ($urandom_range(9, 0) == 0) begin
            copy_number[k].push_back(next_number[k] & 16'hFFFF);
            last_ps[k] = at_ps;
            next_number[k]++;
            continue;
          end
          copy_number[k].push_back($urandom_range(9, 0) == 0 ? -1 : next_number[k] & 16'hFFFF);
          frame =
              frame_of(k, port, $urandom_range(200, 60), 1'b1, next_number[k] & 16'hFFFF, at_ps);
          next_number[k]++;
          listener_seen[k].push_back(frame);
        end
        default: begin
          if (source[k] != port || at_ps < last_ps[k] + TALKER_GAP * TB_PERIOD_PS) continue;
          frame = frame_of(k, port, $urandom_range(300, 60), 1'b0, 0, at_ps);
          talker_frames[k].push_back(frame);
          while (talker_frames[k].size() > 8) void'(talker_frames[k].pop_front());
        end
      endcase
      last_ps[k] = at_ps;
      return frame;
    end
    return null;
  endfunction

  // ===========================================================================
  // Outcomes
  // ===========================================================================

  function filter_t filter_of(int set, int h);
    filter_t cfg = '{default: 0};
    if (filter_now.exists(h)) cfg = filter_now[h];
    if (set == 1) foreach (owned_filter[i]) if (owned_filter[i] == h) cfg = owned_fcfg[i];
    return cfg;
  endfunction

  function sdr_frer_tb_pkg::frer_map_t map_of(int set, int h);
    sdr_frer_tb_pkg::frer_map_t map = env.model.stream.frer.map[h];
    if (set == 0) return map;
    foreach (env.model.stream.frer_owned_tbl[i]) begin
      bit [127:0] data = env.model.stream.frer_owned_data[i];
      if (env.model.stream.frer_owned_tbl[i] != int'(SDR_TBL_FRER_MAP)) continue;
      if (env.model.stream.frer_owned_index[i] != h) continue;
      map.gen_en     = data[0];
      map.gen        = int'(data[15:8]);
      map.pop        = data[16];
      map.ind_en     = data[32];
      map.ind        = int'(data[47:40]);
      map.rcvy_en    = data[48];
      map.rcvy       = int'(data[63:56]);
      map.split_mask = data[74:64];
      map.split_en   = data[95];
    end
    return map;
  endfunction

  // States of an old list at t, which may be stretched when it ends at a
  // change time within its extension of a boundary. Which of the two a
  // boundary near the commit gives is free, so both are taken. A state is
  // {OPEN, IPV_VALID, IPV}.
  function void old_states(sdr_tb_reconf_gate list, longint stop_ns, longint t,
                           ref bit [4:0] states[$]);
    bit       is_open;
    bit       has_ipv;
    bit [2:0] value;
    longint   boundary_time;
    list.state(t, is_open, has_ipv, value);
    states.push_back({is_open, has_ipv, value});
    if (!list.enable || list.entry_ns.size() == 0 || stop_ns == NEVER || list.ext_ns == 0) return;
    boundary_time = list.boundary_before(stop_ns);
    if (stop_ns == boundary_time || stop_ns - boundary_time >= list.ext_ns || t < boundary_time)
      return;
    list.state(boundary_time - 1, is_open, has_ipv, value);
    states.push_back({is_open, has_ipv, value});
  endfunction

  // states of an old list at t when a step left its end at one of several change times
  function void old_states_after_step(sdr_tb_reconf_gate list, longint stops[$], longint t,
                                      ref bit [4:0] states[$]);
    foreach (stops[i]) old_states(list, stops[i], t, states);
  endfunction

  function void new_state(sdr_tb_reconf_gate list, longint t, ref bit [4:0] states[$]);
    bit       is_open;
    bit       has_ipv;
    bit [2:0] value;
    list.state(t, is_open, has_ipv, value);
    states.push_back({is_open, has_ipv, value});
  endfunction

  // states gate g may show at schedule time t for a frame ending at a cycle
  function void gate_states(int g, longint t, longint cycle, ref bit [4:0] states[$]);
    sdr_tb_reconf_gate now = gate_now.exists(g) ? gate_now[g] : null;
    if (now == null) begin
      now          = new();
      gate_now[g] = now;
    end
    // A frame of a step window may meet the record that the realignment
    // builds from the oper list, which runs the new list before its change
    // time too (6.3).
    if (gate_prev.exists(g) && t < gate_prev_until[g] && cycle <= gate_prev_cycle[g]) begin
      if (gate_prev_loose[g] && gate_prev_stops.exists(g)) begin
        old_states_after_step(gate_prev[g], gate_prev_stops[g], t, states);
      end else begin
        old_states(gate_prev[g], gate_prev_until[g], t, states);
      end
      if (!gate_prev_loose[g] && !realigning(cycle)) return;
    end
    if (!gate_pending.exists(g) || !gate_pending[g] || cycle < gate_from[g]) begin
      new_state(now, t, states);
    end else if (gate_change[g] < 0 && gate_stops.exists(g)) begin
      old_states_after_step(now, gate_stops[g], t, states);
      new_state(gate_next[g], t, states);
    end else if (gate_change[g] < 0) begin
      old_states(now, gate_due.exists(g) ? gate_due[g] : NEVER, t, states);
      new_state(gate_next[g], t, states);
    end else if (t >= gate_change[g]) begin
      new_state(gate_next[g], t, states);
    end else begin
      old_states(now, gate_change[g], t, states);
    end
  endfunction

  // Drop reasons a stream gate may give a frame ending at a cycle, at both
  // ends of the schedule time the frame may have been stamped with, each
  // with the class an IPV gives a passed frame, or -1.
  function void gate_results(int g, longint cycle, ref sdr_drop_e results[$], ref int classes[$]);
    bit     [4:0] states[$];
    longint       early;
    longint       late;
    env.sb.clock.bounds(cycle, early, late);
    gate_states(g, early - TOLERANCE_NS, cycle, states);
    gate_states(g, late + TOLERANCE_NS, cycle, states);
    if (trace) begin
      string text = "";
      foreach (states[i]) text = {text, $sformatf(" %02h", states[i])};
      $display("TRACE cycle %0d stream gate %0d at %0d to %0d ns: pending %0b, change %0d ns, realigning %0b, states%s",
               cycle, g, early, late, gate_pending.exists(g) && gate_pending[g],
               gate_change.exists(g) ? gate_change[g] : -2, realigning(cycle), text);
    end
    foreach (states[i]) begin
      results.push_back(states[i][4] ? SDR_DROP_NONE : SDR_DROP_GATE_CLOSED);
      classes.push_back(states[i][4] && states[i][3] ? int'(states[i][2:0]) : -1);
    end
    if (realigning(cycle)) begin
      results.push_back(SDR_DROP_GATE_REALIGN);
      classes.push_back(-1);
    end
  endfunction

  // whether a frame ending at a cycle may meet a stale or realigned record
  function bit realigning(longint cycle);
    foreach (realign_from[i]) begin
      if (cycle >= realign_from[i] && (realign_to[i] < 0 || cycle <= realign_to[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void add_unique(ref sdr_tb_outcome list[$], input sdr_tb_outcome outcome);
    foreach (list[i]) if (list[i].same(outcome)) return;
    list.push_back(outcome);
  endfunction

  function sdr_tb_outcome copy_of(sdr_tb_outcome from);
    sdr_tb_outcome to = new();
    to.dest         = from.dest;
    to.deliver      = from.deliver;
    to.cls          = from.cls;
    to.reason       = from.reason;
    to.drop         = from.drop;
    to.refused      = from.refused;
    to.handle_valid = from.handle_valid;
    to.handle       = from.handle;
    to.rtag_push    = from.rtag_push;
    to.rtag_pop     = from.rtag_pop;
    to.rtag_rewrite = from.rtag_rewrite;
    to.seq          = from.seq;
    to.split        = from.split;
    return to;
  endfunction

  // Meter verdicts of a frame, per table set: bit 0 when the meter may pass
  // it, bit 1 when it may drop it. The states move once, when the frame is
  // first classified, and once more when a commit request may overtake it.
  function void meter_verdicts(sdr_tb_frame frame, bit was_classified, int meter_at[2],
                               bit gate_pass[2], bit gate_drop[2], output bit [1:0] verdict[2]);
    longint mono = mono_of(frame.last_cycle);
    int     used[$];
    verdict = '{2'b00, 2'b00};
    for (int set = 0; set < 2; set++) begin
      bit known = 1'b0;
      if (meter_at[set] < 0) continue;
      foreach (used[i]) known |= used[i] == meter_at[set];
      if (!known) used.push_back(meter_at[set]);
    end
    if (!was_classified) begin
      foreach (used[i]) begin
        int       m = used[i];
        bit       reach [2];
        bit       skip  [2];
        bit [1:0] result[2];
        for (int set = 0; set < 2; set++) begin
          bit possible = set == 0 || open;
          reach[set] = possible && meter_at[set] == m && gate_pass[set];
          skip[set]  = possible && (meter_at[set] != m || gate_drop[set]);
        end
        meters.update(m, frame, mono, reach, skip, result);
        for (int set = 0; set < 2; set++) if (meter_at[set] == m) verdict[set] = result[set];
      end
      metered_old[frame.id] = verdict[0];
      if (open) metered_new[frame.id] = verdict[1];
      return;
    end
    if (metered_old.exists(frame.id)) verdict[0] = metered_old[frame.id];
    if (metered_new.exists(frame.id)) begin
      verdict[1] = metered_new[frame.id];
    end else if (open && !overtaken.exists(frame.id)) begin
      overtaken[frame.id] = 1'b1;
      foreach (used[i]) begin
        bit [1:0] result;
        result = meters.overtaken(used[i], frame, mono, meter_at[1] == used[i] && gate_pass[1],
                                  meter_at[1] != used[i] || gate_drop[1]);
        if (meter_at[1] == used[i]) verdict[1] = result;
      end
      metered_new[frame.id] = verdict[1];
    end
  endfunction

  // The outcomes of each set, in order, appended to those the frame has.
  virtual function void classify(sdr_tb_frame frame);
    sdr_tb_outcome        result         [$];
    sdr_tb_outcome        first;
    bit                   has_tag;
    bit                   ptp;
    bit            [11:0] vid;
    int                   pcp;
    bit                   has_rtag;
    bit                   was_classified;
    bit                   listener;
    sdr_tb_outcome        plain          [2];
    filter_t              cfg            [2];
    sdr_drop_e            gated          [2]   [$];
    int                   gate_class     [2]   [$];
    int                   meter_at       [2] = '{-1, -1};
    bit                   gate_pass      [2] = '{1'b0, 1'b0};
    bit                   gate_drop      [2] = '{1'b0, 1'b0};
    bit            [ 1:0] verdict        [2];
    int                   delivered_class;
    bit                   was_open;
    if (!stream_of_da.exists(frame.da()) || frame.ingress_drop != SDR_DROP_NONE) return;
    if (frame.outcomes.size() == 0) return;
    was_classified = base.exists(frame.id);
    if (!was_classified) base[frame.id] = frame.outcomes[0];
    first = base[frame.id];
    env.model.parse(frame, has_tag, vid, pcp, ptp);
    has_rtag = env.model.rtag_offset(frame.data) >= 0;
    listener = kind[stream_of_da[frame.da()]] == KIND_LISTENER;

    // the stream the frame meets in each set: filter, gate and meter
    for (int set = 0; set < (open ? 2 : 1); set++) begin
      sdr_fdb_entry_t entry;
      bit             hit;
      hit = env.model.lookup(frame.da(), vid, set == 1, entry);
      plain[set] = env.model.forward(frame, hit, entry, ptp, pcp);
      plain[set].handle_valid =
          env.model.stream.lookup(set == 1, frame.da(), frame.sa(), vid, plain[set].handle);
      if (!plain[set].handle_valid) continue;
      cfg[set] = filter_of(set, int'(plain[set].handle));
      if (!cfg[set].valid) begin
        gated[set].push_back(SDR_DROP_NONE);
        gate_class[set].push_back(-1);
      end else if (cfg[set].max_sdu != 0 && frame.len() > cfg[set].max_sdu) begin
        gated[set].push_back(SDR_DROP_MAX_SDU);
        gate_class[set].push_back(-1);
      end else begin
        if (cfg[set].gate_en) begin
          gate_results(cfg[set].gate, frame.last_cycle, gated[set], gate_class[set]);
        end else begin
          gated[set].push_back(SDR_DROP_NONE);
          gate_class[set].push_back(-1);
        end
        if (cfg[set].meter_en) meter_at[set] = cfg[set].meter;
      end
      foreach (gated[set][i]) begin
        if (gated[set][i] == SDR_DROP_NONE) gate_pass[set] = 1'b1;
        else gate_drop[set] = 1'b1;
      end
    end
    meter_verdicts(frame, was_classified, meter_at, gate_pass, gate_drop, verdict);

    for (int set = 0; set < (open ? 2 : 1); set++) begin
      sdr_drop_e                  reasons[$];
      int                         classes[$];
      sdr_frer_tb_pkg::frer_map_t map;
      if (!plain[set].handle_valid) begin
        add_unique(result, plain[set]);
        continue;
      end
      foreach (gated[set][i]) begin
        bit [1:0] colours = verdict[set] == 2'b00 ? 2'b11 : verdict[set];
        if (gated[set][i] != SDR_DROP_NONE || meter_at[set] < 0) begin
          reasons.push_back(gated[set][i]);
          classes.push_back(gate_class[set][i]);
          continue;
        end
        if (colours[0]) begin
          reasons.push_back(SDR_DROP_NONE);
          classes.push_back(gate_class[set][i]);
        end
        if (colours[1]) begin
          reasons.push_back(SDR_DROP_METER);
          classes.push_back(-1);
        end
      end

      // A listener frame may pass recovery or be a duplicate, whatever
      // function it meets. Other streams take the recovery result and the
      // number from the model, and the tag action and split by set.
      map = map_of(set, int'(plain[set].handle));
      if (listener) begin
        int count = reasons.size();
        for (int i = 0; i < count; i++) begin
          if (reasons[i] != SDR_DROP_NONE) continue;
          reasons.push_back(SDR_DROP_FRER_DUP);
          classes.push_back(-1);
        end
      end
      foreach (reasons[i]) begin
        sdr_tb_outcome outcome = copy_of(plain[set]);
        if (!listener && reasons[i] == SDR_DROP_NONE && (first.drop == SDR_DROP_FRER_DUP ||
                                                         first.drop == SDR_DROP_FRER_ROGUE)) begin
          reasons[i] = first.drop;
        end
        if (reasons[i] != SDR_DROP_NONE) begin
          outcome.drop    = reasons[i];
          outcome.dest    = '0;
          outcome.deliver = '0;
        end else begin
          if (classes[i] >= 0) outcome.cls = classes[i];
          outcome.rtag_push    = first.rtag_push;
          outcome.rtag_rewrite = first.rtag_rewrite;
          outcome.seq          = first.seq;
          outcome.rtag_pop     = !map.gen_en && map.pop && has_rtag;
          if (map.split_en) begin
            outcome.split = 1'b1;
            outcome.dest = map.split_mask & TB_ALL_PORTS & ~(SDR_MAX_PORTS'(1) << frame.src_port);
            outcome.deliver = outcome.dest;
            outcome.drop = outcome.dest == '0 ? SDR_DROP_NO_DEST : SDR_DROP_NONE;
            frames_split++;
          end
        end
        add_unique(result, outcome);
      end
    end
    if (listener) env.model.stream.pass_key.delete(frame.id);
    if (listener && trace && !was_classified) begin
      $display("TRACE %s number %0d, model recovery verdict %s", frame.describe(),
               {frame.data[20], frame.data[21]}, first.drop.name());
    end

    // outcomes already given keep their place, since copies may have used them
    if (!was_classified) begin
      frame.outcomes = result;
    end else begin
      foreach (result[i]) add_unique(frame.outcomes, result[i]);
    end
    if (frame.outcomes.size() > 1) frames_in_flight++;

    // an IPV near a gate edge or a change may leave the class open
    was_open        = frame.cls_open;
    delivered_class = -1;
    frame.cls_open  = 1'b0;
    foreach (frame.outcomes[i]) begin
      if (frame.outcomes[i].deliver == '0) continue;
      if (delivered_class >= 0 && frame.outcomes[i].cls != delivered_class) frame.cls_open = 1'b1;
      if (delivered_class < 0) delivered_class = frame.outcomes[i].cls;
    end
    if (delivered_class >= 0) frame.cls = delivered_class;
    if (frame.cls_open && !was_open) open_class_frames++;
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  // every stream frame that was not delivered, with the drops it was allowed
  function void trace_drops();
    foreach (base[id]) begin
      sdr_tb_frame frame = env.sb.frames[id];
      string       reasons = "";
      if (frame.delivered != '0) continue;
      foreach (frame.outcomes[i]) begin
        reasons = {reasons, " ", frame.outcomes[i].drop.name()};
      end
      $display("TRACE %s last beat at cycle %0d dropped, allowed%s", frame.describe(),
               frame.last_cycle, reasons);
    end
  endfunction

  // A frame reaches recovery within the descriptor age of its last beat,
  // and a commit acts between its request and done.
  function bit may_straddle(longint first, longint second, longint from, longint to);
    return first < to && second + GATE_AGE_CYCLES >= from;
  endfunction

  function bit may_meet(longint cycle, longint from, longint to);
    return cycle <= to && cycle + GATE_AGE_CYCLES >= from;
  endfunction

  // Each listener number leaves the sink once: its first copy passes and the
  // other is a duplicate. A number may pass again only across a commit that
  // restarts the stream's recovery, or when a copy may have met it without
  // a function or with MATCH. It may be lost only when its copies may have
  // met a switch back to vector recovery.
  function void check_listeners(sdr_tb_report report, output int numbers, output int duplicates);
    numbers    = 0;
    duplicates = 0;
    foreach (listener_seen[k]) begin
      longint passes[int] [$];
      longint copies[int] [$];
      foreach (listener_seen[k][i]) begin
        sdr_tb_frame frame = listener_seen[k][i];
        int          number;
        if (frame.last_cycle == 0) continue;
        number = int'({frame.data[20], frame.data[21]});
        copies[number].push_back(frame.last_cycle);
        if (frame.delivered != '0) passes[number].push_back(frame.last_cycle);
      end
      foreach (copies[number]) begin
        numbers++;
        if (!passes.exists(number)) begin
          bit excused = 1'b0;
          foreach (copies[number][c]) begin
            foreach (switch_from[k][w]) begin
              excused |= may_meet(copies[number][c], switch_from[k][w],
                                  switch_to[k][w] + LISTENER_DELAY);
            end
          end
          if (!excused) report.error($sformatf("listener stream %0d never released number %0d", k, number));
          continue;
        end
        passes[number].sort();
        for (int i = 1; i < passes[number].size(); i++) begin
          longint a = passes[number][i-1];
          longint b = passes[number][i];
          bit     excused = 1'b0;
          duplicates++;
          foreach (restart_from[k][w]) excused |= may_straddle(a, b, restart_from[k][w], restart_to[k][w]);
          foreach (loose_from[k][w]) begin
            excused |= may_meet(a, loose_from[k][w], loose_to[k][w]);
            excused |= may_meet(b, loose_from[k][w], loose_to[k][w]);
          end
          if (!excused) begin
            report.error($sformatf(
                         "listener stream %0d released number %0d again, copies ending at cycles %0d and %0d",
                         k,
                         number,
                         a,
                         b
                         ));
          end
        end
      end
    end
  endfunction

endclass
