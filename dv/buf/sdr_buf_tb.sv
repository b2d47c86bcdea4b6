// =============================================================================
// sdr_buf_tb.sv : unit testbench of the shared buffer
// =============================================================================

module sdr_buf_tb;

  import sdr_pkg::*;
  import sdr_buf_tb_pkg::*;
  import sdr_buf_tb_env_pkg::*;
  import sdr_buf_tb_tests_pkg::*;

  // ===========================================================================
  // Clock and interface
  // ===========================================================================

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sdr_buf_tb_if tb_if (.clk(clk));

  // ===========================================================================
  // Design under test
  // ===========================================================================

  sdr_buf #(
      .CFG(sdr_pkg::SDR_CFG_ZONE)
  ) u_dut (
      .clk         (clk),
      .rst_n       (tb_if.rst_n),
      .init_done_o (tb_if.init_done),
      .rcfg_i      (tb_if.rcfg),
      .free_valid_o(tb_if.free_valid),
      .free_cell_o (tb_if.free_cell),
      .free_take_i (tb_if.free_take),
      .wr_valid_i  (tb_if.wr_valid),
      .wr_ready_o  (tb_if.wr_ready),
      .wr_i        (tb_if.wr),
      .link_valid_i(tb_if.link_valid),
      .link_ready_o(tb_if.link_ready),
      .link_i      (tb_if.link),
      .rel_valid_i (tb_if.rel_valid),
      .rel_ready_o (tb_if.rel_ready),
      .rel_i       (tb_if.rel),
      .vd_valid_i  (tb_if.vd_valid),
      .vd_ready_o  (tb_if.vd_ready),
      .vd_i        (tb_if.vd),
      .hoq_valid_o (tb_if.hoq_valid),
      .hoq_o       (tb_if.hoq),
      .deq_valid_i (tb_if.deq_valid),
      .deq_ready_o (tb_if.deq_ready),
      .deq_i       (tb_if.deq),
      .ctx_idle_o  (tb_if.ctx_idle),
      .rd_valid_o  (tb_if.rd_valid),
      .rd_o        (tb_if.rd),
      .eg_credit_i (tb_if.eg_credit),
      .free_cells_o(tb_if.free_cells),
      .cnt_o       (tb_if.cnt)
  );

  // ===========================================================================
  // Test control
  // ===========================================================================

  sdr_buf_tb_report report;
  sdr_buf_tb_env    env;
  sdr_buf_tb_tests  tests;
  longint unsigned  max_cycles;

  initial begin
    string       name;
    int unsigned seed;

    tb_if.rst_n = 1'b0;
    tb_if.rcfg = '0;
    tb_if.free_take = 1'b0;
    tb_if.wr_valid = 1'b0;
    tb_if.link_valid = 1'b0;
    tb_if.rel_valid = 1'b0;
    tb_if.vd_valid = 1'b0;
    tb_if.deq_valid = 1'b0;
    tb_if.eg_credit = '0;

    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    process::self().srandom(seed);

    report = new();
    report.name = name;
    report.seed = seed;
    env = new(tb_if, report);
    tests = new(env);
    env.model.trace = $test$plusargs("trace");

    fork
      env.run();
    join_none
    fork
      tests.run(name);
      begin
        while (!report.failed && env.cycle < max_cycles) @(posedge clk);
        if (!report.failed) report.fail($sformatf("watchdog at %0d cycles", max_cycles));
      end
    join_any

    $display("SUMMARY %s", env.model.summary());
    $display("SUMMARY cycles %0d, ingress cuts %0d, frames made %0d", env.cycle, env.ingress_cuts,
             env.next_id);
    if (report.failed) begin
      $display("TEST FAILED %s buf seed=%0d: %s", name, seed, report.reason);
    end else begin
      $display("TEST PASSED %s buf seed=%0d", name, seed);
    end
    $finish;
  end

endmodule
