// =============================================================================
// sdr_tb_test_stream_id_spill.svh : full sets spilling into the CAM
// =============================================================================

class sdr_tb_test_stream_id_spill extends sdr_tb_stream_test;

  localparam int CAM_BASE = TB_CFG.sid_sets * TB_CFG.sid_ways;
  localparam int KEYS = 7;

  bit [47:0] keys[$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // DAs whose null-stream keys share one set
  function void colliding_keys();
    int        members[int][$];
    bit [47:0] macs   [$];
    int        set;
    while (1) begin
      bit [47:0] mac = {8'h02, 8'h5A, 32'($urandom)};
      set = int'(sdr_sid_hash(mac, 12'd1, 1'b0));
      macs.push_back(mac);
      members[set].push_back(macs.size() - 1);
      if (members[set].size() == KEYS) break;
    end
    foreach (members[set][i]) keys.push_back(macs[members[set][i]]);
  endfunction

  // frames from every port but the CPU to the given DAs, spaced out
  task to_cpu(bit [47:0] da[$], int rounds);
    longint at = env.now_ps;
    for (int r = 0; r < rounds; r++) begin
      foreach (da[i]) begin
        sdr_tb_frame frame = env.make(
            pick_port(TB_CPU), da[i], pick_length(60, 200), $urandom_range(7, 0), 1'b1, 12'd1
        );
        frame.ready_ps = at;
        at += 600 * TB_PERIOD_PS;
        env.send(frame);
      end
    end
    env.wait_drain();
  endtask

  virtual task body();
    int        set;
    int        index;
    bit [47:0] plain;

    env.learn_stations();
    colliding_keys();
    set = int'(sdr_sid_hash(keys[0], 12'd1, 1'b0));
    $display("NOTE stream_id_spill: %0d keys in set %0d", KEYS, set);

    // every key forwarded to the CPU, which reports the handle
    foreach (keys[i]) begin
      index = env.model.free_way(keys[i], 12'd1);
      if (index < 0) env.report.fail("no free FDB way for a stream DA");
      env.fdb_stage(index,
                    '{
                        valid: 1'b1,
                        is_static: 1'b1,
                        age: 2'd0,
                        vid: 12'd1,
                        mac: keys[i],
                        mask: SDR_MAX_PORTS'(1) << TB_CPU
                    });
    end
    static_da(SDR_MAX_PORTS'(1) << TB_CPU, plain);
    env.commit();

    // Four keys fill the set and three spill into the CAM. A key held by
    // the set and by the CAM takes the set entry, and a key held by two CAM
    // entries takes the lower one.
    for (int w = 0; w < 4; w++) null_stream(keys[w], 100 + w, w);
    sdr_tb_stream_host::sid_stage(env, CAM_BASE + 20, 1'b1, keys[4], 12'd1, 1'b0, 104);
    sdr_tb_stream_host::sid_stage(env, CAM_BASE + 3, 1'b1, keys[5], 12'd1, 1'b0, 105);
    sdr_tb_stream_host::sid_stage(env, CAM_BASE + 31, 1'b1, keys[5], 12'd1, 1'b0, 115);
    sdr_tb_stream_host::sid_stage(env, CAM_BASE + 0, 1'b1, keys[1], 12'd1, 1'b0, 111);

    // the rest of the CAM holds source keys of the stations, which a DA
    // match of the set or of the CAM wins over
    for (int p = 0; p < TB_NPORTS; p++) begin
      sdr_tb_stream_host::sid_stage(env, CAM_BASE + 4 + p, 1'b1, env.station[p], 12'd1, 1'b1,
                                    200 + p);
    end
    env.commit();
    to_cpu(keys, 3);
    to_cpu('{plain}, 2 * TB_NPORTS);

    // a full CAM: every remaining entry takes a key of the set
    index = 4 + TB_NPORTS;
    for (int k = 0; k < 32; k++) begin
      if (k == 0 || k == 3 || k == 20 || k == 31 || (k >= 4 && k < index)) continue;
      sdr_tb_stream_host::sid_stage(env, CAM_BASE + k, 1'b1, keys[6], 12'd1, 1'b0, 300 + k);
    end
    env.commit();
    to_cpu(keys, 2);

    // a way of the set deleted and its key moved into the CAM, then the
    // set entry written back over a live CAM entry of the same key
    sdr_tb_stream_host::sid_stage(env, set * TB_CFG.sid_ways + 2, 1'b0, keys[2], 12'd1, 1'b0, 0);
    sdr_tb_stream_host::sid_stage(env, CAM_BASE + 31, 1'b1, keys[2], 12'd1, 1'b0, 402);
    env.commit();
    to_cpu(keys, 2);
    null_stream(keys[2], 502, 2);
    env.commit();
    to_cpu(keys, 2);

    // an SA entry in the set and a DA entry in the CAM: the DA wins
    sdr_tb_stream_host::sid_stage(env, set * TB_CFG.sid_ways + 3, 1'b0, keys[3], 12'd1, 1'b0, 0);
    env.commit();
    for (int p = 0; p < TB_NPORTS; p++) begin
      index = sdr_tb_stream_host::set_index(env.station[p], 12'd1, 1'b1, 3);
      sdr_tb_stream_host::sid_stage(env, index, 1'b1, env.station[p], 12'd1, 1'b1, 250 + p);
    end
    env.commit();
    to_cpu('{keys[4], keys[5], keys[3], plain}, 3);
  endtask

endclass
