// =============================================================================
// sdr_tb_test_learn.svh : flooding, learning, station moves and aging
// =============================================================================

class sdr_tb_test_learn extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function int third(int first, int second);
    int port;
    do port = pick_port(first); while (port == second);
    return port;
  endfunction

  virtual task body();
    bit [47:0] unknown;
    bit [47:0] stranger;
    bit [47:0] crowd    [$];
    int        set;
    int        mover;
    int        target;
    int        quiet;
    int        keep;
    bit [31:0] irq;

    // unknown unicast floods and teaches every station
    unknown = {8'h02, 8'hEE, 32'($urandom)};
    for (int p = 0; p < TB_NPORTS; p++) env.send(env.make(p, unknown, pick_length(60, 300)));
    env.wait_drain();
    for (int p = 0; p < TB_NPORTS; p++) env.check_set(env.station[p]);
    for (int i = 0; i < 30; i++) begin
      int src = pick_port();
      env.send(env.make(src, env.station[pick_port(src)], pick_length(60, 600)));
    end
    env.wait_drain();

    // station move
    mover  = pick_port();
    target = pick_port(mover);
    env.send(env.make_from(target, env.station[mover], env.station[third(mover, target)], 80));
    env.wait_drain();
    env.check_set(env.station[mover]);
    // The old port of the station sends nothing here: its frames would move
    // the station back, racing the others in an order the model cannot know.
    for (int i = 0; i < 10; i++) env.send(env.make(third(mover, target), env.station[mover], 120));
    env.wait_drain();

    // a frame whose DA is its own SA is forwarded by the old entry and moves it
    env.send(env.make_from(mover, env.station[mover], env.station[mover], 80));
    env.wait_drain();
    env.check_set(env.station[mover]);
    for (int i = 0; i < 4; i++) env.send(env.make(pick_port(mover), env.station[mover], 120));
    env.wait_drain();

    // no learning on a port with LEARN_EN clear
    quiet = pick_port();
    env.set_port_ctrl(quiet, 12'd1, 3'd0, 1'b0, 1'b0);
    stranger = {8'h02, 8'hDD, 32'($urandom)};
    env.send(env.make_from(quiet, stranger, env.station[pick_port(quiet)], 90));
    env.wait_drain();
    env.send(env.make(pick_port(quiet), stranger, 90));
    env.wait_drain();
    env.set_port_ctrl(quiet, 12'd1, 3'd0, 1'b1, 1'b0);

    // five addresses of one set: the fifth fails to learn
    crowd.push_back({8'h02, 8'hCC, 32'($urandom)});
    set = int'(sdr_fdb_hash(crowd[0], 12'd1));
    for (int unsigned candidate = 0; crowd.size() < 5; candidate++) begin
      bit [47:0] mac = {8'h02, 8'hCB, candidate};
      if (int'(sdr_fdb_hash(mac, 12'd1)) == set) crowd.push_back(mac);
    end
    foreach (crowd[i]) begin
      env.send(env.make_from(quiet, crowd[i], env.station[pick_port(quiet)], 70));
      env.wait_cycles(400);
    end
    env.wait_drain();
    for (int w = 0; w < 4; w++) env.check_fdb(set * 4 + w);
    env.read_reg(TB_REG_IRQ_STATUS, irq);
    if (!irq[3]) env.report.error("IRQ_STATUS.LEARN_FAIL not set after a failed learn");
    env.send(env.make(pick_port(quiet), crowd[4], 100));
    env.wait_drain();

    // aging: one station kept alive by broadcasts, every other entry goes
    keep = pick_port();
    env.set_aging_period(8);
    for (int t = 0; t < 5 * 2048 * 8 + 2000; t += 2000) begin
      env.send(env.make(keep, 48'hFFFF_FFFF_FFFF, 64));
      env.wait_cycles(2000);
    end
    env.set_aging_period(0);
    env.wait_drain();
    env.model.age_all_but(env.station[keep]);
    for (int p = 0; p < TB_NPORTS; p++) begin
      int index = int'(sdr_fdb_hash(env.station[p], 12'd1)) * 4;
      for (int w = 0; w < 4; w++) env.check_fdb(index + w);
    end
    for (int w = 0; w < 4; w++) env.check_fdb(set * 4 + w);
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (p != keep) env.send(env.make(keep, env.station[p], 100));
    end
    env.wait_drain();
  endtask

endclass
