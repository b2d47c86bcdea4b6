// =============================================================================
// sdr_tb_test_reset_commit_access.svh : resets during a commit under load
// =============================================================================

class sdr_tb_test_reset_commit_access extends sdr_tb_test_commit_reset;

  localparam int LOAD_PERCENT = 50;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function bit any_rx_ready();
    return (env.vif.rx_exp_ready_seen[TB_NMAC-1:0] | env.vif.rx_pre_ready_seen[TB_NMAC-1:0]) != '0 ||
        env.vif.cpu_rx_ready_seen;
  endfunction

  task traffic();
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer(p, peer(p), TB_CFG.port_10g[p] ? 60 : 8, LOAD_PERCENT, 60, 600);
    end
  endtask

  // a read presented at once, which completes whenever the slave takes it
  task probe(bit [19:0] addr, output sdr_tb_axil_op op);
    op       = new();
    op.write = 1'b0;
    op.addr  = addr;
    env.host.queue.push_back(op);
    while (!op.done) @(negedge env.vif.clk);
  endtask

  // Core reset while the commit holds the pipeline. A read in the first
  // cycle after the domain leaves reset is refused, and reads from the first
  // cycle with READY see the reset state with the commit aborted.
  task core_part();
    int            index        [$];
    sdr_tb_axil_op op;
    bit            ready_during;

    traffic();
    env.wait_cycles(2_000);
    stage_many(TB_CFG.stage_fdb, index);
    env.commit_request();
    env.wait_cycles($urandom_range(6, 1));
    env.core_reset($urandom_range(12, 4));

    // Frames not yet started are withdrawn, because after the reset the
    // table is empty and frames of different ports would race to learn.
    for (int p = 0; p < TB_NPORTS; p++) begin
      env.rx[p].paused = 1'b1;
      env.rx[p].queue[0].delete();
      env.rx[p].queue[1].delete();
    end
    repeat (3) @(posedge env.vif.clk);
    #1;
    ready_during = any_rx_ready();
    probe(TB_REG_CONFIG_VERSION, op);
    if (op.resp != SDR_RESP_SLVERR && !ready_during) begin
      env.report.error(
          $sformatf(
          "read in the first cycle after a core reset returned %0d, expected SLVERR", op.resp));
    end

    for (int i = 0; i < 8_000 && !any_rx_ready(); i++) @(negedge env.vif.clk);
    if (!any_rx_ready()) env.report.fail("receive tready stayed low after the core reset");
    probe(TB_REG_CONFIG_VERSION, op);
    if (op.resp != SDR_RESP_OKAY || op.data != 32'd0) begin
      env.report.error($sformatf(
                       "CONFIG_VERSION in the first cycle with READY reads %0d with response %0d, expected 0",
                       op.data,
                       op.resp
                       ));
    end
    env.check_reg(TB_REG_COMMIT_STATUS, 32'h2, 32'h3, "COMMIT_STATUS after an aborted commit");
    env.check_reg(TB_REG_IRQ_STATUS, 32'h2, 32'h2, "IRQ_STATUS.COMMIT_ABORTED");
    env.check_reg(TB_REG_ERR_STATUS, 32'h8, 32'h8, "ERR_STATUS.NOT_READY");
    foreach (index[i]) if (i % 8 == 0) env.check_fdb(index[i]);
    env.write_reg(TB_REG_COMMIT_STATUS, 32'h3);
    env.write_reg(TB_REG_IRQ_STATUS, 32'h1FF);
    env.write_reg(TB_REG_ERR_STATUS, 32'h7F);
    for (int p = 0; p < TB_NPORTS; p++) env.rx[p].paused = 1'b0;
    env.wait_drain();
  endtask

  // Host reset while the commit holds the pipeline. The commit completes,
  // and the first access after the reset sees the host registers at reset.
  task host_part();
    int                   index   [$];
    sdr_tb_axil_op        op;
    bit            [31:0] version;

    env.read_reg(TB_REG_CONFIG_VERSION, version);
    env.write_reg(TB_REG_IRQ_MASK, 32'h1FF);
    traffic();
    env.wait_cycles(2_000);
    stage_many(TB_CFG.stage_fdb, index);
    env.commit_request();
    env.wait_cycles($urandom_range(6, 1));
    env.host_reset($urandom_range(12, 4));
    repeat (3) @(posedge env.vif.clk);
    #1;
    probe(TB_REG_IRQ_MASK, op);
    if (op.resp != SDR_RESP_OKAY || op.data != 32'h0) begin
      env.report.error($sformatf(
                       "IRQ_MASK in the first access after a host reset reads %08h with response %0d",
                       op.data,
                       op.resp
                       ));
    end
    probe(TB_REG_CONFIG_VERSION, op);
    if (op.resp != SDR_RESP_OKAY || (op.data != version && op.data != version + 1)) begin
      env.report.error($sformatf(
                       "CONFIG_VERSION after a host reset reads %0d with response %0d, expected %0d or %0d",
                       op.data,
                       op.resp,
                       version,
                       version + 1
                       ));
    end
    wait_version(int'(version) + 1);
    env.model.commit_done();
    foreach (index[i]) if (i % 4 == 0) env.check_fdb(index[i]);
    env.write_reg(TB_REG_COMMIT_STATUS, 32'h3);
    env.write_reg(TB_REG_IRQ_STATUS, 32'h1FF);
    env.wait_drain();
  endtask

  virtual task body();
    int index[$];
    env.watchdog = 1_500_000;
    env.learn_stations();
    core_part();

    // a commit right after the core reset works
    env.learn_stations();
    stage_many(8, index);
    env.commit();
    foreach (index[i]) env.check_fdb(index[i]);
    host_part();
  endtask

endclass
