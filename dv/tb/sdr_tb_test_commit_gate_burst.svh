// =============================================================================
// sdr_tb_test_commit_gate_burst.svh : stream gate commit burst at line rate
// =============================================================================

class sdr_tb_test_commit_gate_burst extends sdr_tb_commit_rate_test;

  localparam int FIRST_GATES = 250;
  localparam int LATER_GATES = 6;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog = 100_000;
    env.learn_stations();

    // no stream filter names these gates, so no frame meets them
    for (int g = 0; g < FIRST_GATES; g++) stream_gate_bank(g);

    start_traffic();
    env.wait_cycles(LEAD_CYCLES);
    timed_commit($sformatf("%0d stream gate banks", FIRST_GATES));

    // one more bank per commit, each written once the previous one is done
    for (int k = 0; k < LATER_GATES; k++) begin
      stream_gate_bank(FIRST_GATES + k);
      timed_commit($sformatf("stream gate %0d", FIRST_GATES + k));
    end
    stop_traffic();
  endtask

endclass
