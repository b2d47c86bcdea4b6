// =============================================================================
// sdr_tb_test_commit_drain.svh : FDB writes while a commit drains
// =============================================================================

class sdr_tb_test_commit_drain extends sdr_tb_test;

  localparam int KEYS = 6;
  localparam int FILL_NOW = 30;
  localparam int FILL_NEXT = 18;
  localparam int TRAFFIC_CYCLES = 24_000;
  localparam int COMMIT_LIMIT = 4096;
  localparam int OLD = 0;
  localparam int NEW = 1;
  localparam int NEXT = 2;

  bit          [             47:0] key_mac     [     KEYS];
  int                              key_index   [     KEYS];
  bit          [SDR_MAX_PORTS-1:0] key_mask    [        3] [KEYS];
  bit                              slow_taken  [TB_NPORTS];
  bit          [             47:0] filler_mac  [        $];
  int                              filler_index[        $];
  int                              used_set    [        $];
  sdr_tb_frame                     tracked     [        $];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Keys and destination sets
  // ===========================================================================

  function sdr_fdb_entry_t entry(bit [47:0] mac, bit [SDR_MAX_PORTS-1:0] mask, bit valid = 1'b1);
    return '{valid: valid, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: mac, mask: mask};
  endfunction

  // a random way of a set that holds nothing yet
  function int empty_slot(bit [47:0] mac);
    int set = int'(sdr_fdb_hash(mac, 12'd1));
    for (int w = 0; w < 4; w++) if (env.model.fdb[set*4+w].valid) return -1;
    foreach (used_set[i]) if (used_set[i] == set) return -1;
    used_set.push_back(set);
    return set * 4 + $urandom_range(3, 0);
  endfunction

  function int new_slot(bit [7:0] tag, output bit [47:0] mac);
    int slot;
    do begin
      mac  = {8'h02, tag, 32'($urandom)};
      slot = empty_slot(mac);
    end while (slot < 0);
    return slot;
  endfunction

  // the three sets of a key, seen from any source port, are nonempty and
  // pairwise different
  function bit distinct(int key);
    for (int src = 0; src < TB_NPORTS; src++) begin
      bit [SDR_MAX_PORTS-1:0] seen[3];
      for (int c = 0; c < 3; c++) begin
        seen[c] = key_mask[c][key] & TB_ALL_PORTS & ~(SDR_MAX_PORTS'(1) << src);
        if (seen[c] == '0) return 1'b0;
      end
      if (seen[0] == seen[1] || seen[0] == seen[2] || seen[1] == seen[2]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sets are two fast ports, sometimes with one slow port that no other set
  // names, so that no 1 GbE port carries more than a share of the offered load.
  function void pick_masks(int key);
    int fast[$];
    int slow[$];
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (TB_CFG.port_10g[p]) fast.push_back(p);
      else if (!slow_taken[p]) slow.push_back(p);
    end
    do begin
      slow.shuffle();
      for (int c = 0; c < 3; c++) begin
        fast.shuffle();
        key_mask[c][key] = (SDR_MAX_PORTS'(1) << fast[0]) | (SDR_MAX_PORTS'(1) << fast[1]);
        if (slow.size() > c && $urandom_range(2, 0) == 0) begin
          key_mask[c][key] |= SDR_MAX_PORTS'(1) << slow[c];
        end
      end
    end while (!distinct(
        key
    ));
    for (int c = 0; c < 3; c++) begin
      for (int p = 0; p < TB_NPORTS; p++) begin
        if (key_mask[c][key][p] && !TB_CFG.port_10g[p]) slow_taken[p] = 1'b1;
      end
    end
  endfunction

  function int key_of(bit [47:0] mac);
    for (int k = 0; k < KEYS; k++) if (key_mac[k] == mac) return k;
    return -1;
  endfunction

  // ===========================================================================
  // Host steps
  // ===========================================================================

  task hold_words(int index, sdr_fdb_entry_t value);
    bit [127:0] data = 128'(value);
    for (int w = 1; w < 4; w++) begin
      env.write_reg(TB_REG_FDB + 20'(index) * 20'h10 + 20'(4 * w), data[32*w+:32]);
    end
  endtask

  task send_word0(int index, sdr_fdb_entry_t value);
    bit [127:0] data = 128'(value);
    env.write_reg(TB_REG_FDB + 20'(index) * 20'h10, data[31:0]);
    env.model.stage(index, value);
  endtask

  task check_version(int expected);
    env.check_reg(TB_REG_CONFIG_VERSION, 32'(expected), '1, "CONFIG_VERSION");
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function void key_traffic(int cycles, bit track);
    for (int src = 0; src < TB_NPORTS; src++) begin
      longint at = env.now_ps;
      longint stop = env.now_ps + longint'(cycles) * TB_PERIOD_PS;
      int     load = TB_CFG.port_10g[src] ? (TB_NMAC > 4 ? 25 : 30) : 30;
      while (at < stop) begin
        int          length = $urandom_range(200, 60);
        int          pcp = $urandom_range(7, 0);
        sdr_tb_frame frame;
        frame = env.make(
            src,
            key_mac[$urandom_range(
                KEYS-1, 0
            )],
            length,
            pcp,
            1'b1,
            12'd1,
            pcp < 4 && $urandom_range(
                1, 0) == 1
        );
        frame.ready_ps = at;
        at += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(src) * 100 / load;
        env.send(frame);
        if (track) tracked.push_back(frame);
      end
    end
  endfunction

  // Within one receive context the frames switch from the old sets to the
  // new ones once and never back.
  task check_order();
    int first_new[2*TB_NPORTS];
    int both;
    int switched;
    int checked;

    foreach (first_new[i]) first_new[i] = -1;
    both     = 0;
    switched = 0;
    checked  = 0;
    tracked.sort(f) with (f.order);
    foreach (tracked[i]) begin
      sdr_tb_frame                     frame = tracked[i];
      int                              source_context = 2 * frame.src_port + int'(frame.src_pre);
      int                              key = key_of(frame.da());
      bit          [SDR_MAX_PORTS-1:0] old_set;
      bit          [SDR_MAX_PORTS-1:0] new_set;
      bit          [SDR_MAX_PORTS-1:0] not_source;

      if (frame.lost || frame.ingress_drop != SDR_DROP_NONE) continue;
      not_source = TB_ALL_PORTS & ~(SDR_MAX_PORTS'(1) << frame.src_port);
      old_set    = key_mask[OLD][key] & not_source;
      new_set    = key_mask[NEW][key] & not_source;
      if (frame.outcomes.size() > 1) both++;
      checked++;
      if (frame.delivered == new_set) begin
        if (first_new[source_context] < 0) begin
          first_new[source_context] = int'(frame.id);
          switched++;
        end
      end else if (frame.delivered == old_set) begin
        if (first_new[source_context] >= 0) begin
          env.report.error($sformatf(
                           "%s met the old set %0h after frame %0d of its context met the new one",
                           frame.describe(),
                           old_set,
                           first_new[source_context]
                           ));
        end
      end else begin
        env.report.error($sformatf(
                         "%s reached ports %0h, neither the old set %0h nor the new set %0h",
                         frame.describe(),
                         frame.delivered,
                         old_set,
                         new_set
                         ));
      end
    end
    env.report.figure("commit_drain_frames", real'(checked));
    env.report.figure("commit_drain_either", real'(both));
    env.report.figure("commit_drain_switched_contexts", real'(switched));
    if (both == 0) env.report.error("no frame was in flight between the request and DONE");
    if (switched == 0) env.report.error("no receive source_context met the new sets");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    int                    next_index [$];
    sdr_fdb_entry_t        next_entry [$];
    bit             [31:0] status;
    longint                requested;
    longint                done_cycle;
    int                    overlapped;
    bit                    done;

    env.learn_stations();

    for (int k = 0; k < KEYS; k++) begin
      key_index[k] = new_slot(8'h5A, key_mac[k]);
      pick_masks(k);
    end
    for (int i = 0; i < FILL_NOW + FILL_NEXT / 2; i++) begin
      bit [47:0] mac;
      filler_index.push_back(new_slot(8'h7E, mac));
      filler_mac.push_back(mac);
    end

    // old sets
    for (int k = 0; k < KEYS; k++) env.fdb_stage(key_index[k], entry(key_mac[k], key_mask[OLD][k]));
    env.commit();
    check_version(1);
    for (int k = 0; k < KEYS; k++) env.check_fdb(key_index[k]);

    // traffic across the second commit
    key_traffic(TRAFFIC_CYCLES, 1'b1);
    env.wait_cycles(TRAFFIC_CYCLES / 3);

    // new sets, with fillers so that the drain takes a while
    for (int k = 0; k < KEYS; k++) env.fdb_stage(key_index[k], entry(key_mac[k], key_mask[NEW][k]));
    for (int i = 0; i < FILL_NOW; i++) begin
      env.fdb_stage(filler_index[i], entry(filler_mac[i], SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS));
    end

    // entries of the third commit: keys first, then deletes and new fillers
    for (int k = 0; k < KEYS; k++) begin
      next_index.push_back(key_index[k]);
      next_entry.push_back(entry(key_mac[k], key_mask[NEXT][k]));
    end
    for (int i = 0; i < FILL_NEXT / 2; i++) begin
      next_index.push_back(filler_index[i]);
      next_entry.push_back(entry(filler_mac[i], '0, 1'b0));
      next_index.push_back(filler_index[FILL_NOW+i]);
      next_entry.push_back(entry(filler_mac[FILL_NOW+i], SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS));
    end

    // The holding words of the first entry go ahead of the request, so its
    // word 0 lands a few cycles behind the marker.
    hold_words(next_index[0], next_entry[0]);
    env.commit_request();
    requested  = env.cycle;
    done       = 1'b0;
    done_cycle = 0;
    overlapped = 0;
    foreach (next_index[i]) begin
      if (i > 0) hold_words(next_index[i], next_entry[i]);
      send_word0(next_index[i], next_entry[i]);
      if (!done) begin
        env.read_reg(TB_REG_COMMIT_STATUS, status);
        if (status[0]) begin
          done       = 1'b1;
          done_cycle = env.cycle;
          env.write_reg(TB_REG_COMMIT_STATUS, 32'h1);
          env.model.commit_done();
        end else begin
          overlapped++;
        end
      end
    end
    if (!done) begin
      env.commit_wait();
      done_cycle = env.cycle;
    end
    env.report.figure("commit_drain_overlapped_writes", real'(overlapped));
    env.report.figure("commit_drain_commit_cycles", real'(done_cycle - requested));
    if (overlapped == 0) begin
      env.report.error("the commit was done before any entry of the next commit was written");
    end
    if (done_cycle - requested > COMMIT_LIMIT + 64) begin
      env.report.error($sformatf(
                       "commit took %0d cycles from the request to DONE", done_cycle - requested));
    end

    // the table in operation holds the new sets, never the next ones
    check_version(2);
    for (int k = 0; k < KEYS; k++) env.check_fdb(key_index[k]);
    env.wait_drain();
    check_order();

    // third commit applies the entries written during the drain
    env.commit();
    check_version(3);
    foreach (next_index[i]) env.check_fdb(next_index[i]);
    key_traffic(6000, 1'b0);
    env.wait_drain();
  endtask

endclass
