// =============================================================================
// sdr_tb_test_smoke.svh : identity, host errors and unicast after learning
// =============================================================================

class sdr_tb_test_smoke extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] data;
    int        src;

    // identity
    env.check_reg(TB_REG_ID, 32'h5344_5254, '1, "ID");
    env.check_reg(TB_REG_BUILD, TB_NPORTS == 11 ? 32'h0058_15AA : 32'h0028_0944, '1, "BUILD");
    env.check_reg(TB_REG_CONFIG_LEAD, TB_NPORTS == 11 ? 32'd40_000 : 32'd10_000, '1, "CONFIG_LEAD");
    env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd1522, '1, "MAX_FRAME_LEN");
    env.check_reg(TB_REG_PCP_CLASS, 32'h00FA_C688, '1, "PCP_CLASS");
    env.check_reg(env.port_reg(0, TB_PORT_CTRL), 32'h0001_0001, '1, "PORT_CTRL");
    env.check_reg(env.port_reg(TB_CPU, TB_PORT_PS_PER_BYTE), 32'd800, '1, "PS_PER_BYTE");

    // host errors, each with its own sticky bit
    env.expect_read(20'h0_0FFC, SDR_RESP_SLVERR, data);
    env.check_reg(TB_REG_ERR_STATUS, 32'h01, '1, "ERR_STATUS after an unmapped read");
    env.check_reg(TB_REG_IRQ_STATUS, 32'h04, 32'h04, "IRQ_STATUS.HOST_ERROR");
    env.write_reg(TB_REG_IRQ_MASK, 32'h04);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b1) env.report.error("irq_o low with HOST_ERROR set and enabled");
    env.write_reg(TB_REG_ERR_STATUS, 32'hFF);
    env.write_reg(TB_REG_IRQ_STATUS, 32'hFFFF);
    env.wait_cycles(2);
    if (env.vif.irq !== 1'b0) env.report.error("irq_o high after IRQ_STATUS was cleared");
    env.write_reg(TB_REG_IRQ_MASK, 32'h0);
    env.expect_write(TB_REG_ID, 32'h1, SDR_RESP_SLVERR);
    env.expect_write(TB_REG_MAX_FRAME_LEN, 32'd100, SDR_RESP_SLVERR, 4'h3);
    env.check_reg(TB_REG_ERR_STATUS, 32'h10, '1, "ERR_STATUS after bad writes");
    env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd1522, '1, "MAX_FRAME_LEN after a bad write");
    env.write_reg(TB_REG_ERR_STATUS, 32'hFF);
    env.expect_read(TB_REG_COUNTERS + 20'h28, SDR_RESP_SLVERR, data);
    env.expect_read(env.port_reg(TB_NPORTS, TB_PORT_CTRL), SDR_RESP_SLVERR, data);
    env.check_reg(TB_REG_ERR_STATUS, 32'h01, '1, "ERR_STATUS after unmapped counter reads");
    env.write_reg(TB_REG_ERR_STATUS, 32'hFF);
    env.expect_read(TB_REG_COMMIT_CTRL, SDR_RESP_OKAY, data);
    if (data != 0) env.report.error("COMMIT_CTRL, a write-only register, reads nonzero");
    env.write_reg(TB_REG_MAX_FRAME_LEN, 32'd3000);
    env.check_reg(TB_REG_MAX_FRAME_LEN, 32'd2048, '1, "MAX_FRAME_LEN above 2048");
    env.write_reg(TB_REG_MAX_FRAME_LEN, 32'd1522);
    env.write_reg(TB_REG_IRQ_STATUS, 32'hFFFF);

    // learning, then unicast between random pairs
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) env.check_fdb(env.model.find(env.station[p], 12'd1));
    for (int i = 0; i < 40; i++) begin
      src = pick_port();
      env.send(env.make(
               src,
               env.station[pick_port(
                   src
               )],
               pick_length(),
               $urandom_range(
                   7, 0
               ),
               $urandom_range(
                   1, 0)
               ));
    end
    env.wait_drain();
  endtask

endclass
