// =============================================================================
// sdr_tb_test_latency.svh : minimum frame latency on an idle path
// =============================================================================

class sdr_tb_test_latency extends sdr_tb_test;

  localparam int TARGET = 64;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint worst;
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) env.tx[p].check_underrun = 1'b1;

    // one 64-byte frame (60 bytes at the client) at a time on every path
    worst = 0;
    for (int src = 0; src < TB_NPORTS; src++) begin
      for (int step = 1; step < 3; step++) begin
        env.sb.latency_max = 0;
        env.send(env.make(src, env.station[peer(src, step)], 60, 7));
        env.wait_drain();
        if (env.sb.latency_max > worst) worst = env.sb.latency_max;
      end
    end
    env.report.figure("latency_cycles", real'(worst));
    if (worst > TARGET)
      env.report.error($sformatf("latency %0d cycles, target %0d", worst, TARGET));
  endtask

endclass
