// =============================================================================
// sdr_tb_test_commit_reset.svh : each reset alone in the middle of a commit
// =============================================================================

class sdr_tb_test_commit_reset extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // static entries for addresses no frame uses, in ways free in the model
  task stage_many(int count, ref int index[$]);
    index.delete();
    while (index.size() < count) begin
      bit [47:0] mac = {8'h02, 8'h3C, 32'($urandom)};
      int        slot = env.model.free_way(mac, 12'd1);
      bit        used = 1'b0;
      foreach (index[i]) used |= index[i] / 4 == slot / 4;
      if (slot < 0 || used) continue;
      index.push_back(slot);
      env.fdb_stage(slot,
                    '{
                        valid: 1'b1,
                        is_static: 1'b1,
                        age: 2'd0,
                        vid: 12'd1,
                        mac: mac,
                        mask: SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS
                    });
    end
  endtask

  task wait_version(int expected);
    bit [31:0] version;
    for (int i = 0; i < 2000; i++) begin
      env.read_reg(TB_REG_CONFIG_VERSION, version);
      if (version == expected) return;
    end
    env.report.fail($sformatf("CONFIG_VERSION stays at %0d, expected %0d", version, expected));
  endtask

  task light_traffic();
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer(p, peer(p), TB_CFG.port_10g[p] ? 40 : 4, 10, 60, 300);
    end
  endtask

  virtual task body();
    int        index  [$];
    bit [31:0] status;

    env.learn_stations();
    light_traffic();

    // core reset: the commit is aborted as a whole
    stage_many(TB_CFG.stage_fdb, index);
    env.commit_request();
    env.wait_cycles($urandom_range(6, 1));
    env.core_reset($urandom_range(20, 4));
    env.wait_ready();
    env.check_reg(TB_REG_COMMIT_STATUS, 32'h2, 32'h3, "COMMIT_STATUS after an aborted commit");
    env.check_reg(TB_REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS.COMMIT_ABORTED");
    env.check_reg(TB_REG_CONFIG_VERSION, 32'd0, '1, "CONFIG_VERSION after an aborted commit");
    foreach (index[i]) if (i % 8 == 0) env.check_fdb(index[i]);
    env.write_reg(TB_REG_COMMIT_STATUS, 32'h3);
    env.wait_drain();

    // a commit right after it works
    env.learn_stations();
    light_traffic();
    stage_many(8, index);
    env.commit();
    foreach (index[i]) env.check_fdb(index[i]);
    env.check_reg(TB_REG_CONFIG_VERSION, 32'd1, '1, "CONFIG_VERSION");

    // host reset: the requested commit completes, staged entries behind it go.
    // DONE shows only when the commit ends after the reset, which is free.
    stage_many(TB_CFG.stage_fdb, index);
    env.commit_request();
    env.wait_cycles($urandom_range(6, 1));
    env.host_reset($urandom_range(20, 4));
    wait_version(2);
    env.model.commit_done();
    do env.read_reg(TB_REG_STATUS, status); while (status[1]);
    foreach (index[i]) if (i % 4 == 0) env.check_fdb(index[i]);

    stage_many(6, index);
    env.host_reset($urandom_range(20, 4));
    env.commit();
    foreach (index[i]) env.check_fdb(index[i]);
    env.check_reg(TB_REG_CONFIG_VERSION, 32'd3, '1, "CONFIG_VERSION");
    env.wait_drain();
  endtask

endclass
