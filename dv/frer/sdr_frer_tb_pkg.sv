// =============================================================================
// sdr_frer_tb_pkg.sv : FRER recovery reference model and table encodings
// =============================================================================

package sdr_frer_tb_pkg;

  import sdr_pkg::*;

  localparam int NUM_HANDLES = 512;
  localparam int NUM_GEN = 256;
  localparam int NUM_RCVY = 256;
  localparam int NUM_STATS = 8;
  localparam int MARKER = -1;

  // ===========================================================================
  // Table entries
  // ===========================================================================

  typedef struct {
    bit                     gen_en;
    int                     gen;
    bit                     pop;
    bit                     ind_en;
    int                     ind;
    bit                     rcvy_en;
    int                     rcvy;
    bit                     split_en;
    bit [SDR_MAX_PORTS-1:0] split_mask;
  } frer_map_t;

  typedef struct {
    bit valid;
    bit match;
    bit latent_en;
    int history;
    int paths;
    int reset_timeout_us;
    int latent_diff;
    int latent_period_ms;
  } frer_rcvy_cfg_t;

  function automatic bit [127:0] encode_map(frer_map_t map);
    bit [127:0] data = '0;
    data[0]     = map.gen_en;
    data[15:8]  = 8'(map.gen);
    data[16]    = map.pop;
    data[32]    = map.ind_en;
    data[47:40] = 8'(map.ind);
    data[48]    = map.rcvy_en;
    data[63:56] = 8'(map.rcvy);
    data[74:64] = map.split_mask;
    data[95]    = map.split_en;
    return data;
  endfunction

  function automatic bit [127:0] encode_rcvy(frer_rcvy_cfg_t cfg);
    bit [127:0] data = '0;
    data[0]     = cfg.valid;
    data[1]     = cfg.match;
    data[2]     = cfg.latent_en;
    data[13:8]  = 6'(cfg.history);
    data[19:16] = 4'(cfg.paths);
    data[55:32] = 24'(cfg.reset_timeout_us);
    data[79:64] = 16'(cfg.latent_diff);
    data[95:80] = 16'(cfg.latent_period_ms);
    return data;
  endfunction

  function automatic bit [127:0] encode_gen(bit [15:0] next_seq);
    return 128'(next_seq);
  endfunction

  // ===========================================================================
  // Model
  // ===========================================================================

  // the verdict of one frame, with what the output descriptor must carry
  class frer_verdict;
    bit                            drop;
    sdr_drop_e                     reason;
    bit                            push;
    bit                            pop;
    bit                            rewrite;
    bit        [             15:0] seq;
    bit                            split;
    bit        [SDR_MAX_PORTS-1:0] split_mask;
    // vector recovery function met, and whether it took any number
    int                            rcvy            = -1;
    bit                            restart;
    // functions taking any number after a commit token
    int                            fresh      [$];
  endclass

  class frer_model;

    // operational tables
    frer_map_t              map          [  NUM_HANDLES];
    bit             [ 15:0] next_seq     [      NUM_GEN];
    frer_rcvy_cfg_t         cfg          [     NUM_RCVY];

    // recovery state
    bit             [ 15:0] recov_seq    [     NUM_RCVY];
    bit                     take_any     [     NUM_RCVY];
    bit             [ 31:0] history      [     NUM_RCVY];
    longint                 last_pass    [     NUM_RCVY];
    longint                 latent_passed[     NUM_RCVY];
    longint                 latent_dups  [     NUM_RCVY];

    // counters, by function and id, and drops by port and reason
    longint                 stat         [     NUM_RCVY] [    NUM_STATS];
    longint                 drops        [SDR_MAX_PORTS] [SDR_NUM_DROPS];

    // staged entries in write order, with MARKER standing for a commit marker
    int                     staged_tbl   [            $];
    int                     staged_index [            $];
    bit             [127:0] staged_data  [            $];

    // functions whose MATCH changed at the last commit
    int                     switched     [            $];

    function new();
      reset();
    endfunction

    function void reset();
      for (int h = 0; h < NUM_HANDLES; h++) map[h] = '{default: 0};
      for (int g = 0; g < NUM_GEN; g++) next_seq[g] = '0;
      for (int r = 0; r < NUM_RCVY; r++) begin
        cfg[r]           = '{default: 0};
        recov_seq[r]     = '0;
        take_any[r]      = 1'b1;
        history[r]       = '0;
        last_pass[r]     = 0;
        latent_passed[r] = 0;
        latent_dups[r]   = 0;
        for (int i = 0; i < NUM_STATS; i++) stat[r][i] = 0;
      end
      for (int p = 0; p < SDR_MAX_PORTS; p++) begin
        for (int d = 0; d < SDR_NUM_DROPS; d++) drops[p][d] = 0;
      end
      staged_tbl.delete();
      staged_index.delete();
      staged_data.delete();
      switched.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Commits
    // -------------------------------------------------------------------------

    function void stage(int tbl, int index, bit [127:0] data);
      staged_tbl.push_back(tbl);
      staged_index.push_back(index);
      staged_data.push_back(data);
    endfunction

    // entries staged from here on belong to the commit after this one
    function void mark();
      stage(MARKER, 0, '0);
    endfunction

    // a host reset drops the entries behind the last marker only
    function void drop_staged();
      while (staged_tbl.size() > 0 && staged_tbl[$] != MARKER) begin
        void'(staged_tbl.pop_back());
        void'(staged_index.pop_back());
        void'(staged_data.pop_back());
      end
    endfunction

    function bit mapped(int r);
      for (int h = 0; h < NUM_HANDLES; h++) begin
        if ((map[h].ind_en && map[h].ind == r) || (map[h].rcvy_en && map[h].rcvy == r)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void apply_rcvy(int r, bit [127:0] data);
      frer_rcvy_cfg_t next;
      next.valid            = data[0];
      next.match            = data[1];
      next.latent_en        = data[2];
      next.history          = int'(data[13:8]);
      next.paths            = int'(data[19:16]);
      next.reset_timeout_us = int'(data[55:32]);
      next.latent_diff      = int'(data[79:64]);
      next.latent_period_ms = int'(data[95:80]);

      // A shorter history forgets its oldest numbers, a longer one marks the
      // new positions as seen, so no duplicate is released. Match recovery
      // keeps no history, so a switch to vector marks every position seen.
      for (int i = cfg[r].history; i < next.history; i++) history[r][i] = 1'b1;
      if (cfg[r].match && !next.match) history[r] = '1;
      if (next.history < 32) history[r] &= (32'h1 << next.history) - 1;
      if (cfg[r].match != next.match) switched.push_back(r);
      cfg[r]           = next;
      latent_passed[r] = 0;
      latent_dups[r]   = 0;
    endfunction

    // applies the entries ahead of the first marker, or all without one
    function void commit();
      bit was_mapped[NUM_RCVY];
      for (int r = 0; r < NUM_RCVY; r++) was_mapped[r] = mapped(r);
      switched.delete();
      while (staged_tbl.size() > 0) begin
        int         tbl = staged_tbl.pop_front();
        int         index = staged_index.pop_front();
        bit [127:0] data = staged_data.pop_front();
        if (tbl == MARKER) break;
        case (tbl)
          int'(SDR_TBL_FRER_MAP): begin
            map[index].gen_en     = data[0];
            map[index].gen        = int'(data[15:8]);
            map[index].pop        = data[16];
            map[index].ind_en     = data[32];
            map[index].ind        = int'(data[47:40]);
            map[index].rcvy_en    = data[48];
            map[index].rcvy       = int'(data[63:56]);
            map[index].split_mask = data[74:64];
            map[index].split_en   = data[95];
          end
          int'(SDR_TBL_SEQGEN): next_seq[index] = data[15:0];
          default: apply_rcvy(index, data);
        endcase
      end
      for (int r = 0; r < NUM_RCVY; r++) begin
        if (!was_mapped[r]) take_any[r] = 1'b1;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Timeouts and the background scan
    // -------------------------------------------------------------------------

    // the timeout runs only while the function does not take any number
    function bit timed_out(int r, longint mono);
      longint limit = longint'(cfg[r].reset_timeout_us) * 1000;
      return cfg[r].valid && limit > 0 && !take_any[r] && mono - last_pass[r] >= limit;
    endfunction

    function void expire(int r);
      take_any[r] = 1'b1;
      stat[r][SDR_RF_RESETS]++;
    endfunction

    // every function whose timeout has run out by mono is reset and counted
    function void scan(longint mono);
      for (int r = 0; r < NUM_RCVY; r++) if (timed_out(r, mono)) expire(r);
    endfunction

    // one latent error test of function r
    function void latent_test(int r);
      longint difference;
      if (!cfg[r].valid || !cfg[r].latent_en || cfg[r].latent_period_ms == 0) return;
      difference = longint'(cfg[r].paths - 1) * latent_passed[r] - latent_dups[r];
      if (difference < 0) difference = -difference;
      if (difference > longint'(cfg[r].latent_diff)) stat[r][SDR_RF_LATENT_ERRORS]++;
      latent_passed[r] = 0;
      latent_dups[r]   = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Recovery of one frame by one function
    // -------------------------------------------------------------------------

    // returns the drop reason, or SDR_DROP_NONE when the frame passes
    function sdr_drop_e recover(int r, bit has_tag, bit [15:0] s, longint mono);
      int d;
      int length;
      bit any;
      if (!cfg[r].valid) return SDR_DROP_NONE;
      if (!has_tag) begin
        stat[r][SDR_RF_TAGLESS]++;
        return SDR_DROP_NONE;
      end
      if (timed_out(r, mono)) expire(r);
      d      = int'($signed(16'(s - recov_seq[r])));
      length = cfg[r].history;
      any    = take_any[r];

      if (cfg[r].match) begin
        if (!any && d == 0) return discard(r);
        if (!any && d != 1) stat[r][SDR_RF_OUT_OF_ORDER]++;
        recov_seq[r] = s;
        take_any[r]  = 1'b0;
        return pass(r, mono);
      end

      if (any) begin
        recov_seq[r] = s;
        history[r]   = 32'h1;
        take_any[r]  = 1'b0;
        return pass(r, mono);
      end
      if (d >= length || d <= -length) begin
        stat[r][SDR_RF_ROGUE]++;
        return SDR_DROP_FRER_ROGUE;
      end
      if (d <= 0) begin
        if (history[r][-d]) return discard(r);
        history[r][-d] = 1'b1;
        if (d < 0) stat[r][SDR_RF_OUT_OF_ORDER]++;
        return pass(r, mono);
      end
      for (int i = length - d; i < length; i++) begin
        if (!history[r][i]) stat[r][SDR_RF_LOST]++;
      end
      history[r] = history[r] << d;
      if (length < 32) history[r] &= (32'h1 << length) - 1;
      history[r][0] = 1'b1;
      recov_seq[r]  = s;
      if (d > 1) stat[r][SDR_RF_OUT_OF_ORDER]++;
      return pass(r, mono);
    endfunction

    function sdr_drop_e pass(int r, longint mono);
      stat[r][SDR_RF_PASSED]++;
      latent_passed[r]++;
      last_pass[r] = mono;
      return SDR_DROP_NONE;
    endfunction

    function sdr_drop_e discard(int r);
      stat[r][SDR_RF_DISCARDED]++;
      latent_dups[r]++;
      return SDR_DROP_FRER_DUP;
    endfunction

    // -------------------------------------------------------------------------
    // One descriptor
    // -------------------------------------------------------------------------

    function frer_verdict process(sdr_cdesc_t in);
      frer_verdict verdict = new();
      frer_map_t   entry;
      sdr_drop_e   reason;
      int          src;

      verdict.reason = SDR_DROP_NONE;
      if (in.desc.token) begin
        for (int r = 0; r < NUM_RCVY; r++) if (take_any[r]) verdict.fresh.push_back(r);
        foreach (switched[i]) verdict.fresh.push_back(switched[i]);
        return verdict;
      end
      if (!in.stream.handle_valid || in.stream.drop) return verdict;
      entry  = map[in.stream.handle];
      src    = int'(in.desc.src_port);
      reason = SDR_DROP_NONE;
      if (entry.ind_en)
        reason = recover(entry.ind, in.desc.rtag, in.desc.rtag_seq, in.desc.rx_mono);
      if (reason == SDR_DROP_NONE && entry.rcvy_en) begin
        if (cfg[entry.rcvy].valid && !cfg[entry.rcvy].match) begin
          verdict.rcvy    = entry.rcvy;
          verdict.restart = take_any[entry.rcvy] || timed_out(entry.rcvy, in.desc.rx_mono);
        end
        reason = recover(entry.rcvy, in.desc.rtag, in.desc.rtag_seq, in.desc.rx_mono);
      end
      if (reason != SDR_DROP_NONE) begin
        verdict.drop   = 1'b1;
        verdict.reason = reason;
        drops[src][int'(reason)]++;
        return verdict;
      end

      if (entry.gen_en) begin
        verdict.seq = next_seq[entry.gen];
        next_seq[entry.gen]++;
        if (in.desc.rtag) verdict.rewrite = 1'b1;
        else verdict.push = 1'b1;
      end else if (entry.pop && in.desc.rtag) begin
        verdict.pop = 1'b1;
      end
      verdict.split      = entry.split_en;
      verdict.split_mask = entry.split_mask;
      return verdict;
    endfunction

  endclass

endpackage
