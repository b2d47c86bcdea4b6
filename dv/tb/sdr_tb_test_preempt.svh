// =============================================================================
// sdr_tb_test_preempt.svh : preemptable traffic in pieces and MAC merge pauses
// =============================================================================

class sdr_tb_test_preempt extends sdr_tb_test;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] oper;
    int        preemptions;

    env.learn_stations();

    // classes 0 to 3 preemptable on every MAC port, preemption active on
    // two ports of three
    for (int p = 0; p < TB_NMAC; p++) begin
      env.set_preempt_map(p, 8'h0F);
      env.tx[p].pmac = p % 3 != 2;
      env.rx[p].split_preemptable = 1'b1;
    end
    env.commit();
    for (int p = 0; p < TB_NMAC; p++) begin
      env.read_reg(env.port_reg(p, TB_PORT_PREEMPT_OPER), oper);
      if (oper != 32'h0F)
        env.report.error($sformatf("PREEMPT_MAP_OPER of port %0d reads %0h", p, oper));
    end

    // Two sources of the same speed feed every egress port, so an express
    // frame can finish reception while a preemptable one is on the wire. With
    // one source per egress, store and forward never lets them overlap.
    env.watchdog = 800_000;
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (TB_CFG.port_10g[p]) begin
        offer(p, peer(p, 1), 60, 40, 60, 1518, 1'b1);
        offer(p, peer(p, 2), 60, 40, 60, 1518, 1'b1);
      end else begin
        offer(p, peer(p, 1), 10, 40, 60, 700, 1'b1);
        offer(p, peer(p, 2), 10, 40, 60, 700, 1'b1);
      end
    end
    env.wait_drain();
    preemptions = 0;
    for (int p = 0; p < TB_NMAC; p++) preemptions += env.tx[p].preemptions;
    if (preemptions == 0) begin
      int waits = 0;
      for (int p = 0; p < TB_NMAC; p++) waits += env.tx[p].express_behind;
      env.report.error($sformatf(
                       "no preemptable frame was preempted (%0d cycles of express frames waiting behind one)",
                       waits
                       ));
    end
    env.report.figure("preemptions", real'(preemptions));

    // the map changes under traffic and takes effect between frames
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (TB_CFG.port_10g[p]) offer(p, peer(p), 60, 45, 60, 1518, 1'b1);
      else offer(p, peer(p), 8, 45, 60, 700, 1'b1);
    end
    env.wait_cycles(3000);
    for (int p = 0; p < TB_NMAC; p++) env.set_preempt_map(p, 8'hF0);
    env.commit();
    env.wait_drain();
  endtask

endclass
