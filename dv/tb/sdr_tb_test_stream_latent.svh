// =============================================================================
// sdr_tb_test_stream_latent.svh : latent error detection at the ports
// =============================================================================

class sdr_tb_test_stream_latent extends sdr_tb_stream_test;

  localparam int FAULTY = 33;
  localparam int HEALTHY = 34;
  localparam longint PERIOD_NS = 1_000_000;
  localparam int SPACING_CYCLES = 600;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function sdr_frer_tb_pkg::frer_rcvy_cfg_t latent(int paths);
    sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg = vector(16);
    cfg.latent_en        = 1'b1;
    cfg.paths            = paths;
    cfg.latent_diff      = 2;
    cfg.latent_period_ms = 1;
    return cfg;
  endfunction

  virtual task body();
    bit     [47:0] da     [2];
    int            path   [2];
    int            sink;
    longint        at;
    longint        errors;
    bit     [31:0] word;
    env.watchdog = 2_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    path[0] = 0;
    path[1] = 1;
    sink    = TB_NMAC - 1;

    // Function 33 sees one of its two paths only, so every test finds D = P
    // above LATENT_DIFF. Function 34 sees both paths, so D stays 0.
    for (int k = 0; k < 2; k++) begin
      bit [47:0] mac;
      static_da(SDR_MAX_PORTS'(1) << sink, mac);
      da[k] = mac;
      null_stream(mac, 110 + k);
    end
    frer_map(110, map_rcvy(FAULTY));
    frer_map(111, map_rcvy(HEALTHY));
    recovery(FAULTY, latent(2));
    recovery(HEALTHY, latent(2));
    env.write_reg(TB_REG_IRQ_STATUS, 32'h10);
    env.commit();

    at = env.now_ps;
    for (int n = 0; n < 20; n++) begin
      sdr_tb_frame frame = numbered(path[0], da[0], n, at);
      at += longint'(SPACING_CYCLES) * TB_PERIOD_PS;
      for (int k = 0; k < 2; k++) begin
        frame = numbered(path[k], da[1], n, at);
        at += longint'(SPACING_CYCLES) * TB_PERIOD_PS;
      end
    end
    env.wait_drain();

    // the first test falls on the first millisecond boundary after the commit
    while (longint'(real'(env.cycle - env.model.stream.zero_cycle) * TB_INCR_NS) <
           PERIOD_NS + 10_000) begin
      env.wait_cycles(1_000);
    end
    env.model.stream.frer.latent_test(FAULTY);
    env.model.stream.frer.latent_test(HEALTHY);
    env.wait_cycles(600);

    read_counter64(REG_FRER_COUNTERS + 20'(FAULTY) * 20'h40 + 20'(7) * 20'h8, errors);
    $display("NOTE stream_latent: function %0d counts %0d latent errors", FAULTY, errors);
    env.read_reg(REG_LATENT_STATUS + 20'((FAULTY / 32) * 4), word);
    if (!word[FAULTY%32] || word[HEALTHY%32]) begin
      env.report.error(
          $sformatf(
          "LATENT_STATUS %0d reads %08h, expected bit %0d only", FAULTY / 32, word, FAULTY % 32));
    end
    env.read_reg(TB_REG_IRQ_STATUS, word);
    if (!word[4]) env.report.error("IRQ_STATUS.LATENT_ERROR is clear after a latent error");
    check_function("latent", FAULTY);
    check_function("latent", HEALTHY);

    // the status bit is cleared by a write of one
    env.write_reg(REG_LATENT_STATUS + 20'((FAULTY / 32) * 4), 32'(1) << (FAULTY % 32));
    env.check_reg(REG_LATENT_STATUS + 20'((FAULTY / 32) * 4), 32'h0, '1, "LATENT_STATUS");
  endtask

endclass
