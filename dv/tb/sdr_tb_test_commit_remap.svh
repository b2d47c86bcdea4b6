// =============================================================================
// sdr_tb_test_commit_remap.svh : recovery functions that lose and regain a handle
// =============================================================================

class sdr_tb_test_commit_remap extends sdr_tb_test_commit_recovery;

  localparam int OTHER_FUNCTION = 11;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // no reset timeout, so only the take-any rule of a commit restarts a function
  task plain_recovery(int index);
    cfg         = '{default: 0};
    cfg.valid   = 1'b1;
    cfg.history = 8;
    cfg.paths   = 2;
    frer_entry(int'(SDR_TBL_RECOVERY), index, sdr_frer_tb_pkg::encode_rcvy(cfg));
  endtask

  task unmap();
    map     = '{default: 0};
    map.pop = 1'b1;
    frer_entry(int'(SDR_TBL_FRER_MAP), HANDLE, sdr_frer_tb_pkg::encode_map(map));
  endtask

  // One handle moves between two functions and back, and is left without
  // recovery for one commit. At every move the function it lands on had no
  // mapped handle before the commit, so it takes any number (10.3), and
  // each run of numbers far from the last one passes whole.
  virtual task body();
    bit [47:0] listener;
    int        paths[$];
    int        first = 100;

    env.watchdog = 2_000_000;
    env.learn_stations();
    for (int p = 0; p < TB_NMAC; p++)
      if (TB_CFG.port_10g[p] && paths.size() < 2) paths.push_back(p);
    listener = {8'h02, 8'hF5, 32'($urandom)};
    static_to(listener, SDR_MAX_PORTS'(1) << TB_CPU);
    null_stream(listener, HANDLE);
    map_to(FUNCTION);
    plain_recovery(FUNCTION);
    plain_recovery(OTHER_FUNCTION);
    env.commit();
    env.wait_drain();

    for (int step = 0; step < 5; step++) begin
      numbered(paths, listener, first, 8, 0);
      env.wait_drain();
      case (step)
        0: map_to(OTHER_FUNCTION);
        1: map_to(FUNCTION);
        2: unmap();
        3: map_to(OTHER_FUNCTION);
        default: map_to(FUNCTION);
      endcase
      env.commit();
      env.wait_drain();
      first += 3_000;
    end
    numbered(paths, listener, first, 8, 0);
    env.wait_drain();
    check_counts(FUNCTION);
    check_counts(OTHER_FUNCTION);
  endtask

endclass
