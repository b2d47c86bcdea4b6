// =============================================================================
// sdr_tb_test_throughput.svh : every port at line rate without drops
// =============================================================================

class sdr_tb_test_throughput extends sdr_tb_test;

  localparam longint SPAN_NS = 100_000;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // back-to-back frames for about SPAN_NS on every port, to a permutation
  task phase(string name, int step, int low, int high);
    longint start_cycle;
    longint rx_end;
    longint drain;
    longint delivered;
    longint bound;
    int     overruns;
    longint released;

    start_cycle = env.cycle;
    void'(sdr_tb_release_log::take_worst());
    for (int p = 0; p < TB_NPORTS; p++) begin
      longint span = 0;
      while (span < SPAN_NS * 1000) begin
        int length = pick_length(low, high);
        env.send(env.make(p, env.station[peer(p, step)], length, $urandom_range(7, 0)));
        span += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(p);
      end
    end
    delivered = 0;
    for (int p = 0; p < TB_NPORTS; p++) delivered -= env.sb.tx_wire[p];

    while (1) begin
      bit idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
      if (idle) break;
      env.wait_cycles(10);
    end
    rx_end = env.cycle;
    env.wait_drain();
    drain = env.sb.last_tx_cycle - rx_end;
    for (int p = 0; p < TB_NPORTS; p++) delivered += env.sb.tx_wire[p];

    // A switch that keeps up ends one longest frame after the last arrival.
    bound = (longint'(high + SDR_WIRE_OVERHEAD) * 8000) / TB_PERIOD_PS + 200;
    overruns = 0;
    for (int p = 0; p < TB_NPORTS; p++) overruns += env.rx[p].overruns;
    env.report.figure({"throughput_gbps_", name},
                      real'(delivered) * 8.0 / (real'(env.sb.last_tx_cycle - start_cycle) *
                                                 real'(TB_PERIOD_PS) / 1000.0));
    env.report.figure({"throughput_drain_cycles_", name}, real'(drain));

    // last beat of a frame's last copy read to its cells on the free list
    released = sdr_tb_release_log::count;
    if (!sdr_tb_release_log::bound || released == 0)
      env.report.error($sformatf("%s: the release probe on sdr_buf saw no release", name));
    env.report.figure({"release_wait_cycles_", name}, real'(sdr_tb_release_log::take_worst()));
    if (overruns != 0)
      env.report.error($sformatf("%s: receive beats held %0d times", name, overruns));
    if (drain > bound)
      env.report.error(
          $sformatf(
          "%s: last copy left %0d cycles after the last arrival (bound %0d)", name, drain, bound));
  endtask

  virtual task body();
    env.watchdog = 800_000;
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) env.tx[p].check_underrun = 1'b1;
    phase("min", 1, 60, 60);
    phase("mixed", 2, 60, 1518);
  endtask

endclass
