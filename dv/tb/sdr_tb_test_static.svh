// =============================================================================
// sdr_tb_test_static.svh : static and multicast entries committed under traffic
// =============================================================================

class sdr_tb_test_static extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function sdr_fdb_entry_t entry(bit [47:0] mac, bit [SDR_MAX_PORTS-1:0] mask, bit valid = 1'b1);
    return '{valid: valid, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: mac, mask: mask};
  endfunction

  // multicast frames to the groups, spread over the window of the commits
  function void group_traffic(bit [47:0] groups[$], int count, int spacing);
    longint at = env.now_ps;
    for (int i = 0; i < count; i++) begin
      sdr_tb_frame frame = env.make(
          pick_port(), groups[$urandom_range(groups.size()-1, 0)], pick_length(60, 200)
      );
      frame.ready_ps = at;
      at += longint'(spacing) * TB_PERIOD_PS;
      env.send(frame);
    end
  endfunction

  virtual task body();
    bit [             47:0] groups      [$];
    int                     index       [$];
    bit [SDR_MAX_PORTS-1:0] masks       [$];
    int                     moved;
    int                     moved_index;
    int                     away;
    bit [             31:0] version;

    env.learn_stations();

    // groups in sets that no station uses
    while (groups.size() < 6) begin
      bit [47:0] mac = {8'h01, 8'h00, 8'h5E, 8'h00, 16'($urandom)};
      int        slot = env.model.free_way(mac, 12'd1);
      if (slot < 0 || slot % 4 != 0) continue;
      groups.push_back(mac);
      index.push_back(slot + $urandom_range(3, 0));
      masks.push_back(SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS);
    end

    // traffic through both commits
    for (int p = 0; p < TB_NPORTS; p++) offer(p, peer(p), TB_CFG.port_10g[p] ? 60 : 8, 30, 60, 400);
    group_traffic(groups, 60, 400);
    env.wait_cycles(2000);

    // first commit: the groups, and a static entry that takes over a station
    foreach (groups[i]) env.fdb_stage(index[i], entry(groups[i], masks[i]));
    moved       = pick_port();
    away        = peer(moved);
    moved_index = env.model.find(env.station[moved], 12'd1);
    moved_index = moved_index - moved_index % 4 + $urandom_range(3, 0);
    env.fdb_stage(moved_index, entry(env.station[moved], SDR_MAX_PORTS'(1) << away));
    env.commit();
    foreach (index[i]) env.check_fdb(index[i]);
    for (int w = 0; w < 4; w++) env.check_fdb(moved_index - moved_index % 4 + w);
    env.wait_cycles(8000);

    // second commit: two groups deleted, one changed, the station entry deleted
    env.fdb_stage(index[0], entry(groups[0], '0, 1'b0));
    env.fdb_stage(index[1], entry(groups[1], '0, 1'b0));
    masks[2] = ~masks[2] & TB_ALL_PORTS;
    env.fdb_stage(index[2], entry(groups[2], masks[2]));
    env.fdb_stage(moved_index, entry(env.station[moved], '0, 1'b0));
    env.commit();
    foreach (index[i]) env.check_fdb(index[i]);
    env.read_reg(TB_REG_CONFIG_VERSION, version);
    if (version != 2)
      env.report.error($sformatf("CONFIG_VERSION reads %0d after 2 commits", version));
    env.wait_drain();
    group_traffic(groups, 20, 300);
    env.wait_drain();
  endtask

endclass
