// =============================================================================
// sdr_tb_test_gate_preempt_push.svh : express frames push a preemptable frame
// =============================================================================

class sdr_tb_test_gate_preempt_push extends sdr_tb_test_sched;

  localparam longint CYCLE_NS = 20_000;
  localparam longint CLOSED_AT = 13_000;
  localparam int WINDOWS = 4;
  localparam int LEAD_BYTES = 256;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Class 0 is preemptable and opens 500 ns ahead of express class 6, and
  // both close together. The MAC merge takes beats while fewer than 256
  // bytes wait for its wire and may still cut those bytes, so an express
  // frame dispatched after the last preemptable beat can push the rest of
  // that frame past its close.
  virtual task body();
    env.watchdog = 1_500_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h01, 500);
      list.add(8'h41, 2_500);
      list.add(8'h40, 10_000);
      list.add(8'h00, 7_000);
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      write_bank(p, list);
      set_tx_latency(p, 0);
      env.set_preempt_map(p, 8'h01);
      env.tx[p].pmac               = 1'b1;
      env.tx[p].wire_lead_bytes    = LEAD_BYTES;
      env.tx[p].check_express_wait = 1'b1;
    end
    commit_gates();
    wait_takeover();

    // one class 0 frame, then three class 6 frames, in each closed entry
    for (int w = 0; w < WINDOWS; w++) begin
      longint queue_at = (now_sched() / CYCLE_NS + 1) * CYCLE_NS + CLOSED_AT + 500;
      while (now_sched() < queue_at) env.wait_cycles(16);
      for (int p = 0; p < TB_NMAC; p++) begin
        int src = mac_peer(p);
        if (!TB_CFG.port_10g[p]) continue;
        env.send(env.make(src, env.station[p], 1_500, 0, 1'b1, 12'd1, 1'b1));
        for (int i = 0; i < 3; i++) env.send(env.make(src, env.station[p], 1_000, 6, 1'b1));
      end
    end
    env.wait_drain(400_000);
    finish_gate_checks();
    report_express_wait();
    env.report.figure("preemptions", real'(preemptions()));
    if (preemptions() == 0) begin
      env.report.error("no preemptable frame was preempted, so the case was not reached");
    end
  endtask

  function int preemptions();
    int count = 0;
    for (int p = 0; p < TB_NMAC; p++) count += env.tx[p].preemptions;
    return count;
  endfunction

endclass
