// =============================================================================
// sdr_tb_test_reset_host.svh : host reset alone in mid-traffic
// =============================================================================

class sdr_tb_test_reset_host extends sdr_tb_test;

  bit [31:0] probe_data;
  bit [ 1:0] probe_resp;
  bit        probe_done;
  bit [31:0] cut_data;
  bit [ 1:0] cut_resp;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  task probe();
    env.host.read(TB_REG_ID, probe_data, probe_resp);
    probe_done = 1'b1;
  endtask

  task cut_read();
    env.host.read(TB_REG_COUNTERS + 20'h10, cut_data, cut_resp);
  endtask

  virtual task body();
    bit [47:0] pinned;
    int        index;
    bit [31:0] data;

    env.learn_stations();
    env.set_max_frame_len(1700);
    env.write_reg(TB_REG_IRQ_MASK, 32'h0F);
    env.expect_read(20'h0_0FF0, SDR_RESP_SLVERR, data);
    pinned = {8'h02, 8'h6B, 32'($urandom)};
    index  = env.model.free_way(pinned, 12'd1);
    env.fdb_stage(
        index,
        '{valid: 1'b1, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: pinned, mask: 11'h1});
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer(p, peer(p), TB_CFG.port_10g[p] ? 100 : 12, 40, 60, TB_CFG.port_10g[p] ? 1518 : 400);
    end
    env.wait_cycles($urandom_range(12_000, 4_000));

    // a read in progress meets the reset, and a probe waits through it
    fork
      cut_read();
    join_none
    env.wait_cycles($urandom_range(2, 0));
    @(negedge env.vif.clk);
    env.vif.rst_host_n = 1'b0;
    env.wait_cycles(TB_RESET_ENTRY_EDGES);
    env.host.host_reset();
    env.model.reset_host();
    env.host_down = 1'b1;
    env.wait_cycles(2);
    fork
      probe();
    join_none
    env.wait_cycles($urandom_range(30, 4));
    env.vif.rst_host_n = 1'b1;
    env.host_down = 1'b0;
    while (!probe_done) env.wait_cycles(1);
    if (probe_resp != SDR_RESP_OKAY || probe_data != 32'h5344_5254) begin
      env.report.error(
          $sformatf(
          "first read after a host reset returned %08h, response %0d", probe_data, probe_resp));
    end

    // host registers at reset, core registers and staged-but-owned state kept
    env.check_reg(TB_REG_IRQ_MASK, 32'h0, '1, "IRQ_MASK after a host reset");
    env.check_reg(TB_REG_ERR_STATUS, 32'h0, '1, "ERR_STATUS after a host reset");
    env.check_reg(TB_REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after a host reset");
    env.check_reg(TB_REG_COMMIT_STATUS, 32'h0, '1, "COMMIT_STATUS after a host reset");
    env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd1700, '1, "MAX_FRAME_LEN after a host reset");

    // the staged entry went with the reset
    env.commit();
    env.check_fdb(index);
    env.check_reg(TB_REG_CONFIG_VERSION, 32'd1, '1, "CONFIG_VERSION");
    env.wait_drain();
  endtask

endclass
