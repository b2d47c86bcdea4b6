// =============================================================================
// sdr_tb_test_reconfig.svh : random commits under full traffic
// =============================================================================

class sdr_tb_test_reconfig extends sdr_tb_test;

  localparam int NUM_KEYS = 12;
  localparam longint HORIZON_NS = 20_000;
  localparam int FEED_CYCLES = 2_000;

  sdr_tb_stream_servo                     servo;
  bit                                     stop;
  int                                     commits;
  longint                                 next_ps    [TB_NPORTS];

  // keys rewritten by the commits, each at a fixed FDB index
  bit                 [             47:0] key_mac    [ NUM_KEYS];
  int                                     key_index  [ NUM_KEYS];
  bit                 [SDR_MAX_PORTS-1:0] key_mask   [ NUM_KEYS];
  bit                                     key_valid  [ NUM_KEYS];
  int                                     fdb_writes;
  int                                     map_writes;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Bulk traffic is a same-speed permutation below line rate. Frames to the
  // rewritten keys come from fast ports at a rate that still fits when a
  // deleted key floods to every 1 GbE port.
  function int bulk_load(int port);
    return TB_CFG.port_10g[port] ? 85 : 80;
  endfunction

  function int key_permille(int port);
    if (!TB_CFG.port_10g[port]) return 0;
    return TB_NMAC > 4 ? 5 : 20;
  endfunction

  function void feed(longint until_ps);
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (next_ps[p] < env.now_ps) next_ps[p] = env.now_ps;
      while (next_ps[p] < until_ps) begin
        sdr_tb_frame frame;
        int          length;
        int          pcp = $urandom_range(7, 0);
        int          share = bulk_load(p) * 10 + key_permille(p);
        if ($urandom_range(share - 1, 0) < key_permille(p)) begin
          length = pick_length(60, 256);
          frame = env.make(p, key_mac[$urandom_range(NUM_KEYS-1, 0)], length, pcp, 1'b1, 12'd1,
                           pcp < 4);
        end else begin
          length = pick_length(60, 1518);
          frame  = env.make(p, env.station[peer(p)], length, pcp, 1'b1, 12'd1, pcp < 4);
        end
        frame.ready_ps = next_ps[p];
        next_ps[p] += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(p) * 1000 / share;
        env.send(frame);
      end
    end
  endfunction

  task feeder();
    while (!stop) begin
      feed(env.now_ps + HORIZON_NS * 1000);
      env.wait_cycles(FEED_CYCLES);
    end
  endtask

  // ===========================================================================
  // Configuration kinds
  // ===========================================================================

  function sdr_fdb_entry_t key_entry(int k);
    return
    '{
        valid: key_valid[k],
        is_static: 1'b1,
        age: 2'd0,
        vid: 12'd1,
        mac: key_mac[k],
        mask: key_mask[k]
    }
    ;
  endfunction

  function void pick_keys();
    for (int k = 0; k < NUM_KEYS; k++) begin
      bit taken;
      do begin
        key_mac[k]   = k % 3 == 0 ? {8'h01, 8'h00, 8'h5E, 8'h7F, 16'($urandom)} :
                                    {8'h02, 8'hC0, 32'($urandom)};
        key_index[k] = env.model.free_way(key_mac[k], 12'd1);
        taken = key_index[k] < 0;
        for (int j = 0; j < k; j++) taken |= key_index[j] == key_index[k];
      end while (taken);
      key_valid[k] = 1'b0;
      key_mask[k]  = '0;
    end
  endfunction

  task stage_keys();
    int count = $urandom_range(4, 1);
    for (int i = 0; i < count; i++) begin
      int k = $urandom_range(NUM_KEYS - 1, 0);
      key_valid[k] = $urandom_range(4, 0) != 0;
      key_mask[k]  = SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS;
      env.fdb_stage(key_index[k], key_entry(k));
      fdb_writes++;
    end
  endtask

  task stage_maps();
    for (int p = 0; p < TB_NMAC; p++) begin
      if ($urandom_range(3, 0) != 0) continue;
      env.set_preempt_map(p, 8'($urandom));
      map_writes++;
    end
  endtask

  // ===========================================================================
  // Host
  // ===========================================================================

  task host_commits(int total);
    bit [31:0] version;
    for (int i = 0; i < total; i++) begin
      env.wait_cycles($urandom_range(2_500, 200));
      if ($urandom_range(7, 0) != 0) stage_keys();
      if ($urandom_range(2, 0) == 0) stage_maps();
      env.commit();
      commits++;
      if (i % 10 == 9) begin
        env.read_reg(TB_REG_CONFIG_VERSION, version);
        if (version != 32'(commits))
          env.report.error($sformatf("CONFIG_VERSION reads %0d after %0d commits", version, commits
                           ));
      end
    end
  endtask

  virtual task body();
    int total;
    if (!$value$plusargs("commits=%d", total)) total = 50;
    env.watchdog = longint'(total) * 12_000 + 400_000;
    env.learn_stations();
    pick_keys();
    for (int p = 0; p < TB_NMAC; p++) begin
      env.tx[p].pmac              = 1'b1;
      env.rx[p].split_preemptable = 1'b1;
    end
    servo = new(env);

    fork
      feeder();
      servo.run();
    join_none
    host_commits(total);
    stop       = 1'b1;
    servo.stop = 1'b1;
    env.wait_drain();

    env.report.figure("reconfig_commits", real'(commits));
    env.report.figure("reconfig_frames_checked", real'(env.sb.rx_frames));
    env.report.figure("reconfig_copies_checked", real'(env.sb.tx_copies));
    env.report.figure("reconfig_fdb_writes", real'(fdb_writes));
    env.report.figure("reconfig_class_map_writes", real'(map_writes));
    env.report.figure("reconfig_servo_adjusts", real'(servo.adjusts));
    env.report.figure("reconfig_servo_steps", real'(servo.steps));
  endtask

endclass
