// =============================================================================
// sdr_tb_test_backpressure.svh : random transmit backpressure on every port
// =============================================================================

class sdr_tb_test_backpressure extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.learn_stations();
    env.host.ready_delay_max = 3;
    for (int p = 0; p < TB_NPORTS; p++) env.tx[p].backpressure = $urandom_range(60, 20);
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (TB_CFG.port_10g[p]) offer(p, peer(p, 1 + p % 2), 60, 30, 60, 1518);
      else offer(p, peer(p, 1 + p % 3), 20, 30, 60, 300);
    end
    for (int i = 0; i < 10; i++) begin
      sdr_tb_frame frame = env.make(pick_port(), 48'hFFFF_FFFF_FFFF, 64, $urandom_range(7, 0));
      frame.ready_ps = env.now_ps + longint'(i) * 4000 * TB_PERIOD_PS;
      env.send(frame);
    end
    env.wait_drain();
  endtask

endclass
