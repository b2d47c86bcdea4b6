// =============================================================================
// sdr_tb_test_commit_recovery.svh : recovery across commits, wrap and timeout
// =============================================================================

class sdr_tb_test_commit_recovery extends sdr_tb_test_stream_frer;

  localparam int HANDLE = 50;
  localparam int FUNCTION = 9;
  localparam int FRESH_FUNCTION = 10;
  localparam int TIMEOUT_US = 40;

  sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg;
  sdr_frer_tb_pkg::frer_map_t      map;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  task recovery(int index, int history);
    cfg                  = '{default: 0};
    cfg.valid            = 1'b1;
    cfg.history          = history;
    cfg.paths            = 2;
    cfg.reset_timeout_us = TIMEOUT_US;
    frer_entry(int'(SDR_TBL_RECOVERY), index, sdr_frer_tb_pkg::encode_rcvy(cfg));
  endtask

  task map_to(int index);
    map         = '{default: 0};
    map.rcvy_en = 1'b1;
    map.rcvy    = index;
    map.pop     = 1'b1;
    frer_entry(int'(SDR_TBL_FRER_MAP), HANDLE, sdr_frer_tb_pkg::encode_map(map));
  endtask

  // The counters that do not depend on when a commit changed the history
  // length. LOST may count a number lost on both paths at another shift.
  task check_counts(int r);
    int ids[$] = '{SDR_RF_PASSED, SDR_RF_DISCARDED, SDR_RF_ROGUE, SDR_RF_TAGLESS, SDR_RF_RESETS};
    bit [31:0] low;
    bit [31:0] high;
    foreach (ids[i]) begin
      env.read_reg(REG_FRER_COUNTERS + 20'(r) * 20'h40 + 20'(ids[i]) * 20'h8, low);
      env.read_reg(REG_FRER_COUNTERS + 20'(r) * 20'h40 + 20'(ids[i]) * 20'h8 + 20'h4, high);
      if ({high, low} != 64'(env.model.stream.frer.stat[r][ids[i]])) begin
        env.report.error($sformatf(
                         "recovery function %0d counter %0d reads %0d, expected %0d",
                         r,
                         ids[i],
                         {
                           high, low
                         },
                         env.model.stream.frer.stat[r][ids[i]]
                         ));
      end
    end
  endtask

  // Numbers wrap at 16 bits inside the history while commits rewrite the
  // function between the two copies of a number. After an idle time past
  // the reset timeout a far number is taken, and a commit that maps the
  // stream to a function with no mapped handle lets it take any number.
  virtual task body();
    bit [47:0] listener;
    int        sink;
    int        paths    [$];
    int        rewrites;

    env.watchdog = 2_000_000;
    env.learn_stations();
    for (int p = 0; p < TB_NMAC; p++)
      if (TB_CFG.port_10g[p] && paths.size() < 2) paths.push_back(p);
    sink = TB_CPU;
    listener = {8'h02, 8'hF4, 32'($urandom)};
    static_to(listener, SDR_MAX_PORTS'(1) << sink);
    null_stream(listener, HANDLE);
    map_to(FUNCTION);
    recovery(FUNCTION, 8);
    recovery(FRESH_FUNCTION, 8);
    env.commit();
    env.wait_drain();

    // wrap through 65,535 with a rewrite of the function in flight
    numbered(paths, listener, 65_528, 16, 0);
    rewrites = 0;
    for (int i = 0; i < 4; i++) begin
      env.wait_cycles(SPACING + $urandom_range(SPACING, 0));
      recovery(FUNCTION, i % 2 == 0 ? 16 : 12);
      env.commit();
      rewrites++;
    end
    env.wait_drain();
    check_counts(FUNCTION);

    // idle past the timeout, then a far number, its copy and its successors
    env.wait_cycles(3 * TIMEOUT_US * 1000 * 1000 / int'(TB_PERIOD_PS));
    numbered(paths, listener, 30_000, 6, 0);
    env.wait_drain();
    check_counts(FUNCTION);
    if (env.model.stream.frer.stat[FUNCTION][SDR_RF_RESETS] == 0) begin
      env.report.error("the idle time gave the recovery function no reset in the model");
    end

    // a function with no mapped handle takes any number after the commit
    map_to(FRESH_FUNCTION);
    env.commit();
    env.wait_drain();
    numbered(paths, listener, 12, 6, 0);
    env.wait_drain();
    check_counts(FUNCTION);
    check_counts(FRESH_FUNCTION);
    env.report.figure("commit_recovery_rewrites_in_flight", real'(rewrites));
    env.report.figure("commit_recovery_resets",
                      real'(env.model.stream.frer.stat[FUNCTION][SDR_RF_RESETS]));
  endtask

endclass
