// =============================================================================
// sdr_tb_cover.svh : cover points of the test plan
// =============================================================================

class sdr_tb_cover;

  localparam int NP = TB_NPORTS;
  localparam int FDB_POLL = 1024;

  // ===========================================================================
  // Covergroups
  // ===========================================================================

  covergroup cg_drop with function sample (int reason);
    cp_reason: coverpoint reason {
      bins mac_err = {SDR_DROP_MAC_ERR};
      bins runt = {SDR_DROP_RUNT};
      bins oversize = {SDR_DROP_OVERSIZE};
      bins no_cell = {SDR_DROP_NO_CELL};
      bins cut = {SDR_DROP_CUT};
      bins pool = {SDR_DROP_POOL};
      bins port_limit = {SDR_DROP_PORT_LIMIT};
      bins class_limit = {SDR_DROP_CLASS_LIMIT};
      bins no_qentry = {SDR_DROP_NO_QENTRY};
    }
  endgroup

  covergroup cg_tail_cell with function sample (int port);
    cp_port: coverpoint port {bins port[] = {[0 : NP - 1]};}
  endgroup

  covergroup cg_mcast_end with function sample (int copies);
    cp_copies: coverpoint copies {bins same_cycle = {[2 : NP]};}
  endgroup

  covergroup cg_fdb with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins learn_full = {0};
      bins station_move = {1};
      bins aging_removal = {2};
    }
  endgroup

  covergroup cg_commit with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins frames_waiting = {0};
      bins core_reset = {1};
      bins host_reset = {2};
    }
  endgroup

  covergroup cg_resume with function sample (int port);
    cp_port: coverpoint port {bins port[] = {[0 : NP - 2]};}
  endgroup

  // ===========================================================================
  // Port watchers
  // ===========================================================================

  int           rx_bytes     [NP] [2];
  bit           rx_bad       [NP] [2];
  int           last_port    [bit [47:0]];
  bit    [47:0] rx_sa        [NP] [2];
  int           fdb_dynamic;
  int           fdb_version;
  int           fdb_resets;
  bit           resume_seen  [NP];

  function new();
    cg_drop      = new();
    cg_tail_cell = new();
    cg_mcast_end = new();
    cg_fdb       = new();
    cg_commit    = new();
    cg_resume    = new();
    fdb_dynamic  = -1;
  endfunction

  function void rx_beat(int port, int side, bit [63:0] data, bit [7:0] keep, bit last, bit sof,
                        bit err);
    if (sof) begin
      rx_bytes[port][side] = 0;
      rx_bad[port][side]   = 1'b0;
    end
    if (rx_bytes[port][side] < 16) begin
      for (int b = 0; b < 8; b++) begin
        if (rx_bytes[port][side] + b >= 6 && rx_bytes[port][side] + b < 12) begin
          rx_sa[port][side][8*(11-rx_bytes[port][side]-b)+:8] = data[8*b+:8];
        end
      end
    end
    rx_bytes[port][side] += $countones(keep);
    rx_bad[port][side] |= err;
    if (!last || rx_bad[port][side]) return;

    if (rx_bytes[port][side] >= SDR_CELL_BYTES + 1 &&
        rx_bytes[port][side] <= SDR_CELL_BYTES + SDR_BEAT_BYTES) begin
      cg_tail_cell.sample(port);
    end
    if (rx_bytes[port][side] >= 60 && !rx_sa[port][side][40]) begin
      if (last_port.exists(rx_sa[port][side]) && last_port[rx_sa[port][side]] != port) begin
        cg_fdb.sample(1);
      end
      last_port[rx_sa[port][side]] = port;
    end
  endfunction

  // copies of one frame end with the same last beat, and payloads are random
  function void tx_ends(sdr_tb_vif vif);
    int        count[bit [71:0]];
    bit [71:0] key;
    if (vif.tx_exp_fire == 0 && vif.tx_pre_fire == 0) return;
    for (int p = 0; p < NP - 1; p++) begin
      if (vif.tx_exp_fire[p] && vif.tx_exp_seen[p].tlast) begin
        key = {vif.tx_exp_seen[p].tkeep, vif.tx_exp_seen[p].tdata};
        count[key] = count.exists(key) ? count[key] + 1 : 1;
      end
      if (vif.tx_pre_fire[p] && vif.tx_pre_seen[p].tlast) begin
        key = {vif.tx_pre_seen[p].tkeep, vif.tx_pre_seen[p].tdata};
        count[key] = count.exists(key) ? count[key] + 1 : 1;
      end
    end
    foreach (count[k]) if (count[k] > 1) cg_mcast_end.sample(count[k]);
  endfunction

  // Aging removes dynamic entries from the model only, so a drop in their
  // number with no commit or core reset in between is an aging removal.
  function void fdb_poll(longint cycle, sdr_tb_model model, int core_resets);
    int dynamic = 0;
    if (cycle % FDB_POLL != 0) return;
    foreach (model.fdb[i]) dynamic += int'(model.fdb[i].valid && !model.fdb[i].is_static);
    if (fdb_dynamic >= 0 && dynamic < fdb_dynamic && model.version == fdb_version &&
        core_resets == fdb_resets) begin
      cg_fdb.sample(2);
    end
    fdb_dynamic = dynamic;
    fdb_version = model.version;
    fdb_resets  = core_resets;
  endfunction

  function void counter(int id, longint value);
    if (value <= 0) return;
    if (id == TB_CNT_LEARN_FAIL) cg_fdb.sample(0);
    if (id >= TB_CNT_DROP) cg_drop.sample(id - TB_CNT_DROP);
  endfunction

  function void commit(int frames_waiting);
    if (frames_waiting > 0) cg_commit.sample(0);
  endfunction

  function void reset_during_commit(bit core, bit commit_open);
    if (commit_open) cg_commit.sample(core ? 1 : 2);
  endfunction

  function void resumed(int port, int preemptions);
    if (preemptions > 0 && !resume_seen[port]) begin
      cg_resume.sample(port);
      resume_seen[port] = 1'b1;
    end
  endfunction

endclass
