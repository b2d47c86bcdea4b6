// =============================================================================
// sdr_tb_test_reset_core.svh : core reset alone in mid-traffic
// =============================================================================

class sdr_tb_test_reset_core extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  task drain_port(int port, int limit = 400_000);
    int quiet = 0;
    for (int i = 0; i < limit; i++) begin
      bit idle = env.rx[port].idle() && env.sb.pending() == 0;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.tx[p].idle();
      quiet = idle ? quiet + 1 : 0;
      if (quiet >= 300) return;
      env.wait_cycles(1);
    end
    env.report.fail($sformatf("port %0d did not drain after the core reset", port));
  endtask

  virtual task body();
    bit             [31:0] data;
    longint                value;
    sdr_fdb_entry_t        entry;
    int                    index;

    env.watchdog = 1_000_000;
    env.learn_stations();
    env.write_reg(TB_REG_MAX_FRAME_LEN, 32'd1600);
    env.model.max_frame_len = 1600;
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer(p, peer(p), TB_CFG.port_10g[p] ? 100 : 12, 40, 60, TB_CFG.port_10g[p] ? 1518 : 400);
    end
    env.wait_cycles($urandom_range(15_000, 5_000));

    // core reset with host accesses while it is held
    @(negedge env.vif.clk);
    env.vif.rst_core_n = 1'b0;
    env.wait_cycles(TB_RESET_ENTRY_EDGES);
    env.core_cut();
    env.core_down = 1'b1;
    env.check_reg(TB_REG_ID, 32'h5344_5254, '1, "ID during a core reset");
    env.check_reg(TB_REG_STATUS, 32'h0, 32'h1, "STATUS.READY during a core reset");
    env.expect_read(TB_REG_COUNTERS, SDR_RESP_SLVERR, data);
    env.expect_write(TB_REG_MAX_FRAME_LEN, 32'd100, SDR_RESP_SLVERR);
    env.wait_cycles($urandom_range(40, 4));

    // the MACs stay quiet until the reset values have been read
    for (int p = 0; p < TB_NPORTS; p++) env.rx[p].paused = 1'b1;
    env.vif.rst_core_n = 1'b1;
    env.core_up();

    // the first accesses after READY see reset values
    env.wait_ready();
    env.read_counter(0, TB_CNT_RX_FRAMES, value);
    if (value != 0)
      env.report.error($sformatf("RX_FRAMES of port 0 reads %0d after a core reset", value));
    env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd1522, '1, "MAX_FRAME_LEN after a core reset");
    env.check_reg(TB_REG_CONFIG_VERSION, 32'd0, '1, "CONFIG_VERSION after a core reset");
    env.check_reg(TB_REG_ERR_STATUS, 32'h08, 32'h08, "ERR_STATUS.NOT_READY");
    index = int'(sdr_fdb_hash(env.station[0], 12'd1)) * 4;
    for (int w = 0; w < 4; w++) env.check_fdb(index + w);

    // Traffic resumes one port at a time, cut frames first, and each port
    // drains before the next starts. The table is empty again and frames of
    // different ports may be classified in either order, so a station
    // learned on one port while another port sends to it could go either way.
    for (int p = TB_NPORTS - 1; p >= 0; p--) begin
      env.rx[p].paused = 1'b0;
      drain_port(p);
    end
    env.wait_drain(200_000);
    env.learn_stations();
    for (int i = 0; i < 20; i++) begin
      int src = pick_port();
      env.send(env.make(src, env.station[peer(src)], pick_length(60, 400)));
    end
    env.wait_drain();
  endtask

endclass
