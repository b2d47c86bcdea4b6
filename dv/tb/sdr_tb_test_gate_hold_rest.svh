// =============================================================================
// sdr_tb_test_gate_hold_rest.svh : remainder of a frame stopped by a hold
// =============================================================================

class sdr_tb_test_gate_hold_rest extends sdr_tb_test_sched;

  localparam longint CYCLE_NS = 20_000;
  localparam longint CLOSED_AT = 3_000;
  localparam int WINDOWS = 6;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Class 2 is preemptable and closes at a set-and-hold entry whose hold
  // rises T(124) plus 150 ns ahead, and the release comes while class 2 is
  // still closed. The frames queued in the closed entries fill each class 2
  // window, so a frame is on the wire when the hold rises, and its rest
  // must wait for the next class 2 window.
  virtual task body();
    env.watchdog = 1_500_000;
    env.learn_stations();
    start_gate_checks();
    for (int p = 0; p < TB_NMAC; p++) begin
      sdr_tb_gate_list list = new();
      if (!TB_CFG.port_10g[p]) continue;
      list.enable = 1'b1;
      list.add(8'h04, CLOSED_AT);
      list.add(8'h00, 5_000, sdr_tb_gate_list::OP_HOLD);
      list.add(8'h20, 5_000, sdr_tb_gate_list::OP_RELEASE);
      list.add(8'h20, 7_000);
      list.cycle_time      = CYCLE_NS;
      list.hold_advance    = frame_ns(p, 124) + 150;
      list.release_advance = 0;
      list.set_base(0);
      write_bank(p, list);
      set_tx_latency(p, 0);
      env.set_preempt_map(p, 8'h04);
      env.tx[p].pmac = 1'b1;
    end
    commit_gates();
    wait_takeover();

    // four frames of 600 to 1,500 bytes outlast the 3,000 ns window
    for (int w = 0; w < WINDOWS; w++) begin
      longint queue_at = (now_sched() / CYCLE_NS + 1) * CYCLE_NS + CLOSED_AT + 6_000;
      while (now_sched() < queue_at) env.wait_cycles(16);
      for (int p = 0; p < TB_NMAC; p++) begin
        if (!TB_CFG.port_10g[p]) continue;
        for (int i = 0; i < 4; i++) begin
          env.send(env.make(mac_peer(p), env.station[p], $urandom_range(1_500, 600), 2, 1'b1,
                            12'd1, 1'b1));
        end
      end
    end
    env.wait_drain(400_000);
    finish_gate_checks();
    report_express_wait();
    env.report.figure("preemptions", real'(preemptions()));
    if (preemptions() == 0) begin
      env.report.error("no preemptable frame was stopped by the hold, so the case was not reached");
    end
  endtask

  function int preemptions();
    int count = 0;
    for (int p = 0; p < TB_NMAC; p++) count += env.tx[p].preemptions;
    return count;
  endfunction

endclass
