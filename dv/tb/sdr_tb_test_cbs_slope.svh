// =============================================================================
// sdr_tb_test_cbs_slope.svh : shaped classes drain at their idle slope
// =============================================================================

class sdr_tb_test_cbs_slope extends sdr_tb_test_sched;

  localparam longint SLACK_NS = 150;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Section 8.3 bounds a backlogged shaped class to its idle slope plus one
  // frame over any window, taken here between first beats. The first beat
  // of a frame may wait behind another class on the wire, so a single early
  // gap is allowed within that frame. Over the whole burst the rate must be
  // the idle slope.
  function void check_class(int port, int cls, longint slope_kbps);
    longint cycles[$];
    real    bits  [$];
    real    allowance;
    real    worst = 0.0;
    real    sent;
    real    rate;
    foreach (env.gm.sent_class[port][i]) begin
      if (env.gm.sent_class[port][i] != cls) continue;
      cycles.push_back(env.gm.sent_cycle[port][i]);
      bits.push_back(8.0 * real'(env.gm.sent_length[port][i] + SDR_WIRE_OVERHEAD));
    end
    if (cycles.size() < 4) begin
      env.report.error($sformatf("port %0d class %0d: only %0d shaped frames seen", port, cls,
                                 cycles.size()));
      return;
    end
    allowance = 8.0 * real'(SDR_MAX_FRAME + SDR_WIRE_OVERHEAD) +
        real'(slope_kbps) * real'(SLACK_NS) / 1.0e6;
    foreach (cycles[k]) begin
      sent = 0.0;
      for (int i = k; i >= 0; i--) begin
        real window_ns = real'(env.gm.sched_of_cycle(cycles[k]) - env.gm.sched_of_cycle(cycles[i]));
        real excess;
        sent += bits[i];
        excess = sent - real'(slope_kbps) * window_ns / 1.0e6 - allowance;
        if (excess > worst) worst = excess;
      end
    end
    sent = 0.0;
    for (int i = 0; i < cycles.size() - 1; i++) sent += bits[i];
    rate = sent / real'(env.gm.sched_of_cycle(cycles[$]) - env.gm.sched_of_cycle(cycles[0])) * 1.0e6;
    env.report.figure($sformatf("cbs_rate_percent_class%0d", cls), 100.0 * rate / real'(slope_kbps));
    if (worst > 0.0) begin
      env.report.error($sformatf(
                       "port %0d class %0d: %0.0f bits above the idle slope plus one frame in a window",
                       port,
                       cls,
                       worst
                       ));
    end
    if (rate < 0.97 * real'(slope_kbps) || rate > 1.03 * real'(slope_kbps)) begin
      env.report.error($sformatf("port %0d class %0d: %0.0f kbit/s against an idle slope of %0d",
                                 port, cls, rate, slope_kbps));
    end
  endfunction

  virtual task body();
    int     egress = TB_NMAC > 4 ? 8 : 0;
    int     first_source = peer(egress, 1);
    int     second_source = peer(egress, 2);
    longint slopes[2] = '{2_000_000, 1_000_000};

    env.watchdog = 2_000_000;
    env.learn_stations();
    set_shaper(egress, 5, 1'b1, int'(slopes[0]));
    set_shaper(egress, 6, 1'b1, int'(slopes[1]));

    // bursts far above the slopes, with unshaped class 0 beside them
    offer_classes(first_source, egress, 40, 95, 500, 500, 8'h20);
    offer_classes(second_source, egress, 20, 95, 500, 500, 8'h40);
    offer_classes(first_source, egress, 60, 30, 60, 1518, 8'h01,
                  env.now_ps + 20_000_000);
    env.wait_drain();
    check_class(egress, 5, slopes[0]);
    check_class(egress, 6, slopes[1]);
    set_shaper(egress, 5, 1'b0, 0);
    set_shaper(egress, 6, 1'b0, 0);
  endtask

endclass
