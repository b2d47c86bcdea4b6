// =============================================================================
// sdr_tb_test_runt_flood.svh : one-beat runts on every context after a reset
// =============================================================================

class sdr_tb_test_runt_flood extends sdr_tb_test;

  localparam int RUNTS_PER_PORT = 400;
  localparam int FRAMES_AFTER = 4;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint saved_ps     [TB_NPORTS];
    longint start_cycle;
    longint flood_cycles;
    int     total;

    // The receive models drop their line-rate pacing, so every port offers
    // one beat per cycle, alternating its express and preemptable contexts.
    for (int p = 0; p < TB_NPORTS; p++) begin
      saved_ps[p] = env.rx[p].ps_per_byte;
      env.rx[p].ps_per_byte = 0;
    end

    // the runts wait at the pins through a core reset and start together
    @(negedge env.vif.clk);
    env.vif.rst_core_n = 1'b0;
    env.wait_cycles(TB_RESET_ENTRY_EDGES);
    env.core_cut();
    env.core_down = 1'b1;
    for (int p = 0; p < TB_NPORTS; p++) begin
      for (int i = 0; i < RUNTS_PER_PORT; i++) begin
        sdr_tb_frame frame;
        frame = env.make(p, env.station[peer(p)], $urandom_range(8, 1), 0, 1'b0, 12'd1,
                         p != TB_CPU && i % 2 == 1);
        env.send(frame);
        total++;
      end
    end
    env.wait_cycles($urandom_range(24, 4));
    env.vif.rst_core_n = 1'b1;
    env.core_up();
    env.wait_ready();

    // all runts must be taken and counted, however slowly the lane drains
    start_cycle = env.cycle;
    for (int i = 0; i < 100_000; i++) begin
      bit idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
      if (idle) break;
      env.wait_cycles(1);
    end
    flood_cycles = env.cycle - start_cycle;
    env.report.figure("runt_flood_cycles_per_runt", real'(flood_cycles) / real'(total));
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (!env.rx[p].idle()) begin
        env.report.fail($sformatf("port %0d still holds %0d runts", p, env.rx[p].backlog()));
      end
      env.rx[p].ps_per_byte = saved_ps[p];
    end

    // forwarding carries on after the flood
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) begin
      for (int i = 0; i < FRAMES_AFTER; i++) begin
        env.send(env.make(p, env.station[peer(p)], pick_length(60, 600), i % 8, 1'b1));
      end
    end
  endtask

endclass
