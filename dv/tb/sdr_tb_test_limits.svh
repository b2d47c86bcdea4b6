// =============================================================================
// sdr_tb_test_limits.svh : egress, class and pool admission thresholds
// =============================================================================

class sdr_tb_test_limits extends sdr_tb_test;

  localparam int LENGTH = 300;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // frames of 5 cells, spaced so that admission of one ends before the next
  task spaced(int src, bit [47:0] da, int count, int pcp);
    for (int i = 0; i < count; i++) begin
      sdr_tb_frame frame = env.make(src, da, LENGTH, pcp);
      frame.ready_ps = env.now_ps + longint'(i) * 600 * TB_PERIOD_PS;
      env.send(frame);
    end
    while (!env.rx[src].idle()) env.wait_cycles(50);
    env.wait_cycles(600);
  endtask

  virtual task body();
    int dst;
    int src;

    env.learn_stations();
    dst = pick_port();
    src = pick_port(dst);

    // The destination is stopped, so no copy is read and every threshold
    // is met exactly.
    env.tx[dst].blocked = 1'b1;
    env.model.adm_exact = 1'b1;

    // port limit: 17 cells hold three frames of five
    env.set_egress_limit(dst, 17);
    spaced(src, env.station[dst], 6, 0);

    // class limit: 12 cells of class 5 hold two frames
    env.set_egress_limit(dst, SDR_NUM_CELLS);
    env.set_class_limit(dst, 5, 12);
    spaced(src, env.station[dst], 4, 5);
    spaced(src, env.station[dst], 2, 4);

    // pool limit 0 refuses every copy, including those to running ports
    env.set_pool_limit(0);
    spaced(src, 48'hFFFF_FFFF_FFFF, 2, 1);
    spaced(src, env.station[peer(src)], 2, 1);
    env.set_pool_limit(SDR_NUM_CELLS);

    // the port limit again while the queue still holds earlier copies
    env.set_egress_limit(dst, 45);
    spaced(src, env.station[dst], 4, 2);

    env.tx[dst].blocked = 1'b0;
    env.wait_drain();
    env.model.adm_exact = 1'b0;
    env.set_egress_limit(dst, SDR_NUM_CELLS);
    env.set_class_limit(dst, 5, SDR_NUM_CELLS);
    spaced(src, env.station[dst], 3, 5);
    env.wait_drain();
  endtask

endclass
