// =============================================================================
// sdr_tb_test_commit_hold.svh : full staged commit hold and host reads
// =============================================================================

// Longest run of cycles in which a commit token held the lookup stage of
// stream identification and of the FDB, longest stall of the classification
// fork, the most descriptors queued ahead of it and the longest wait of a
// commit for a reference slot, sampled by the testbench top.
class sdr_tb_commit_hold_log;

  static int sid_run;
  static int sid_max;
  static int fdb_run;
  static int fdb_max;
  static int fork_run;
  static int fork_max;
  static int queued_max;
  static int slot_run;
  static int slot_max;

  static function void sample (bit sid_held, bit fdb_held, bit fork_held, int queued,
                               bit slot_wait);
    sid_run  = sid_held ? sid_run + 1 : 0;
    fdb_run  = fdb_held ? fdb_run + 1 : 0;
    fork_run = fork_held ? fork_run + 1 : 0;
    if (sid_run > sid_max) sid_max = sid_run;
    if (fdb_run > fdb_max) fdb_max = fdb_run;
    if (fork_run > fork_max) fork_max = fork_run;
    if (queued > queued_max) queued_max = queued;
    slot_run = slot_wait ? slot_run + 1 : 0;
    if (slot_run > slot_max) slot_max = slot_run;
  endfunction

  static function void clear();
    sid_max    = 0;
    fdb_max    = 0;
    fork_max   = 0;
    queued_max = 0;
    slot_max   = 0;
  endfunction

endclass

class sdr_tb_test_commit_hold extends sdr_tb_stream_test;

  localparam int ENTRIES = 64;
  localparam int FRER_MAPS = 24;
  localparam int CAM_ENTRIES = 4;
  localparam int SAMPLES = 6;
  localparam int HOLD_BUDGET = 64;
  localparam int READ_LIMIT = 64;
  localparam int PSFP_COMMIT_WAIT = 196;
  localparam int TRAFFIC_CYCLES = 6_000;
  localparam bit [19:0] REG_SID = 20'h4_0000;

  int                     sid_index        [$];
  bit             [127:0] sid_data         [$];
  int                     fdb_index        [$];
  sdr_fdb_entry_t         fdb_entry        [$];
  int                     map_handle       [$];
  bit             [127:0] map_data         [$];
  bit             [127:0] meter_data       [$];

  // table words read while the commit runs, with the values before and after
  bit             [ 19:0] probe_addr       [$];
  bit             [ 31:0] probe_old        [$];
  bit             [ 31:0] probe_new        [$];
  string                  probe_table      [$];
  int                     read_max[string];
  int                     reads[string];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Staged entries
  // ===========================================================================

  function bit taken(int index, const ref int used[$]);
    foreach (used[i]) if (used[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  // Identification entries in free set slots, the last few in the CAM, so
  // the last write of the commit is a CAM write.
  task stage_identification();
    for (int i = 0; i < ENTRIES; i++) begin
      bit                 [47:0] mac;
      int                        index;
      sdr_tb_stream_entry        entry = new();
      do begin
        mac = {8'h02, 8'hB7, 32'($urandom)};
        index = i < ENTRIES - CAM_ENTRIES ?
            sdr_tb_stream_host::set_index(mac, 12'd1, 1'b0, $urandom_range(3, 0)) :
            sdr_tb_stream_host::CAM_BASE + i - (ENTRIES - CAM_ENTRIES);
      end while (taken(
          index, sid_index
      ));
      entry.valid  = 1'b1;
      entry.mac    = mac;
      entry.vid    = 12'd1;
      entry.source = 1'b0;
      entry.handle = SDR_HANDLE_W'($urandom_range(255, 0));
      sid_index.push_back(index);
      sid_data.push_back(entry.data());
      sdr_tb_stream_host::sid_stage(env, index, 1'b1, mac, 12'd1, 1'b0, int'(entry.handle));
    end
  endtask

  task stage_forwarding();
    for (int i = 0; i < ENTRIES; i++) begin
      bit             [47:0] mac;
      int                    index;
      sdr_fdb_entry_t        entry;
      do begin
        mac   = {8'h02, 8'hB8, 32'($urandom)};
        index = env.model.free_way(mac, 12'd1);
      end while (index < 0 || taken(
          index, fdb_index
      ));
      entry = '{
          valid: 1'b1,
          is_static: 1'b1,
          age: 2'd0,
          vid: 12'd1,
          mac: mac,
          mask: SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS
      };
      fdb_index.push_back(index);
      fdb_entry.push_back(entry);
      env.fdb_stage(index, entry);
    end
  endtask

  // map entries of handles that no frame of the test carries
  task stage_maps();
    for (int i = 0; i < FRER_MAPS; i++) begin
      sdr_frer_tb_pkg::frer_map_t map = '{default: 0};
      int                         handle = 300 + i;
      map.pop        = 1'b1;
      map.split_en   = $urandom_range(1, 0);
      map.split_mask = SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS;
      map_handle.push_back(handle);
      map_data.push_back(sdr_frer_tb_pkg::encode_map(map));
      frer_map(handle, map);
    end
  endtask

  // meters that no filter names
  task stage_meters();
    for (int i = 0; i < ENTRIES; i++) begin
      int         cir = $urandom_range(100_000, 1);
      int         cbs = $urandom_range(20_000, 2_000);
      bit [127:0] data = '0;
      data[23:0]  = 24'(cir);
      data[31]    = 1'b1;
      data[87:64] = 24'(cbs);
      meter_data.push_back(data);
      meter(i, cir, 0, cbs, 0);
    end
  endtask

  // ===========================================================================
  // Reads during the commit
  // ===========================================================================

  task add_probe(string table_name, bit [19:0] addr, bit [31:0] value_new);
    bit [31:0] value_old;
    env.read_reg(addr, value_old);
    probe_table.push_back(table_name);
    probe_addr.push_back(addr);
    probe_old.push_back(value_old);
    probe_new.push_back(value_new);
  endtask

  task timed_read(int probe);
    longint        start = env.cycle;
    bit     [31:0] value;
    int            taken_cycles;
    string         name = probe_table[probe];
    env.read_reg(probe_addr[probe], value);
    taken_cycles = int'(env.cycle - start);
    if (!read_max.exists(name) || taken_cycles > read_max[name]) read_max[name] = taken_cycles;
    reads[name] = reads.exists(name) ? reads[name] + 1 : 1;
    if (value != probe_old[probe] && value != probe_new[probe]) begin
      env.report.error($sformatf(
                       "%s word at 0x%05h reads %08h during the commit, not %08h or %08h",
                       name,
                       probe_addr[probe],
                       value,
                       probe_old[probe],
                       probe_new[probe]
                       ));
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    bit [31:0] status;
    int        probe = 0;
    bit        done = 1'b0;

    env.learn_stations();
    stage_identification();
    stage_forwarding();
    stage_maps();
    stage_meters();

    for (int i = 0; i < SAMPLES; i++) begin
      add_probe("fdb", TB_REG_FDB + 20'(fdb_index[ENTRIES-1-i]) * 20'h10,
                32'(fdb_entry[ENTRIES-1-i]));
      add_probe("frer_map", REG_FRER_MAP + 20'(map_handle[FRER_MAPS-1-i]) * 20'h10,
                map_data[FRER_MAPS-1-i][31:0]);
      add_probe("streamid", REG_SID + 20'(sid_index[ENTRIES-1-i]) * 20'h10,
                sid_data[ENTRIES-1-i][31:0]);
      add_probe("psfp_meter", REG_METER + 20'(ENTRIES - 1 - i) * 20'h10,
                meter_data[ENTRIES-1-i][31:0]);
    end

    // unicast between stations keeps lookups in flight when the token comes
    for (int p = 0; p < TB_NPORTS; p++) offer(p, peer(p), TB_CFG.port_10g[p] ? 60 : 8, 40, 60, 300);
    env.wait_cycles(TRAFFIC_CYCLES / 3);
    sdr_tb_commit_hold_log::clear();

    env.commit_request();
    while (!done) begin
      timed_read(probe);
      probe = (probe + 1) % probe_addr.size();
      env.read_reg(TB_REG_COMMIT_STATUS, status);
      done = status[0];
    end
    env.commit_wait();
    env.wait_drain();

    foreach (fdb_index[i]) env.check_fdb(fdb_index[i]);
    foreach (probe_addr[i]) env.check_reg(probe_addr[i], probe_new[i], '1, probe_table[i]);

    env.report.figure("commit_hold_streamid_cycles", real'(sdr_tb_commit_hold_log::sid_max));
    env.report.figure("commit_hold_fdb_cycles", real'(sdr_tb_commit_hold_log::fdb_max));
    env.report.figure("commit_hold_fork_cycles", real'(sdr_tb_commit_hold_log::fork_max));
    env.report.figure("commit_hold_queued_max", real'(sdr_tb_commit_hold_log::queued_max));
    foreach (read_max[name]) begin
      int limit = name == "psfp_meter" ? READ_LIMIT + PSFP_COMMIT_WAIT : READ_LIMIT;
      env.report.figure($sformatf("commit_hold_read_cycles_%s", name), real'(read_max[name]));
      if (read_max[name] > limit) begin
        env.report.error(
            $sformatf(
            "a %s read took %0d cycles during a commit, limit %0d", name, read_max[name], limit));
      end
    end
    if (sdr_tb_commit_hold_log::sid_max < ENTRIES) begin
      env.report.error($sformatf(
                       "stream identification held its token for %0d cycles, below its %0d entries",
                       sdr_tb_commit_hold_log::sid_max,
                       ENTRIES
                       ));
    end
    if (sdr_tb_commit_hold_log::sid_max > HOLD_BUDGET) begin
      env.report.error($sformatf(
                       "a commit of %0d entries held stream identification for %0d cycles, budget %0d",
                       ENTRIES,
                       sdr_tb_commit_hold_log::sid_max,
                       HOLD_BUDGET
                       ));
    end
  endtask

endclass
