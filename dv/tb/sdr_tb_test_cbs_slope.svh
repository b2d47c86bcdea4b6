// =============================================================================
// sdr_tb_test_cbs_slope.svh : shaped classes drain at their idle slope
// =============================================================================

class sdr_tb_test_cbs_slope extends sdr_tb_test_sched;

  localparam longint SLACK_NS = 150;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // Replays the credit of section 8.3 from the first beats of a backlogged
  // class: it grows at the idle slope between dispatches and each frame
  // costs its bits, so the credit before every dispatch must not be
  // negative and the long-run rate must be the idle slope.
  function void check_class(int port, int cls, longint slope_kbps);
    longint first = -1;
    longint last;
    real    bits = 0.0;
    real    credit;
    real    worst = 0.0;
    real    rate;
    int     count = 0;
    foreach (env.gm.sent_class[port][i]) begin
      real elapsed_ns;
      if (env.gm.sent_class[port][i] != cls) continue;
      if (first < 0) first = env.gm.sent_cycle[port][i];
      last       = env.gm.sent_cycle[port][i];
      elapsed_ns = real'(env.gm.sched_of_cycle(last) - env.gm.sched_of_cycle(first));
      credit     = real'(slope_kbps) * elapsed_ns / 1.0e6 - bits;
      if (credit < worst) worst = credit;
      bits += 8.0 * real'(env.gm.sent_length[port][i] + SDR_WIRE_OVERHEAD);
      count++;
    end
    if (count < 4) begin
      env.report.error($sformatf("port %0d class %0d: only %0d shaped frames seen", port, cls, count));
      return;
    end
    rate = (bits - 8.0 * real'(env.gm.sent_length[port][$] + SDR_WIRE_OVERHEAD)) /
        real'(env.gm.sched_of_cycle(last) - env.gm.sched_of_cycle(first)) * 1.0e6;
    env.report.figure($sformatf("cbs_rate_percent_class%0d", cls), 100.0 * rate / real'(slope_kbps));
    if (worst < -real'(slope_kbps) * real'(SLACK_NS) / 1.0e6) begin
      env.report.error($sformatf("port %0d class %0d: dispatched with a credit of %0.0f bits", port,
                                 cls, worst));
    end
    if (rate < 0.95 * real'(slope_kbps) || rate > 1.02 * real'(slope_kbps)) begin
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
