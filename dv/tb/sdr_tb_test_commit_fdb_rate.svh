// =============================================================================
// sdr_tb_test_commit_fdb_rate.svh : full FDB commits at line rate
// =============================================================================

class sdr_tb_test_commit_fdb_rate extends sdr_tb_commit_rate_test;

  localparam int COMMITS = 3;
  localparam int ENTRIES = 64;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog = 100_000;
    env.learn_stations();

    start_traffic();
    env.wait_cycles(LEAD_CYCLES);

    // each set is staged under traffic once the previous commit is done
    for (int k = 0; k < COMMITS; k++) begin
      stage_spare_fdb(ENTRIES);
      timed_commit($sformatf("%0d static FDB entries", ENTRIES));
    end
    stop_traffic();

    env.wait_drain();
    foreach (spare_fdb[i]) env.check_fdb(spare_fdb[i]);
  endtask

endclass
