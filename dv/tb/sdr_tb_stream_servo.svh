// =============================================================================
// sdr_tb_stream_servo.svh : servo that steers and steps the time base
// =============================================================================

class sdr_tb_stream_servo;

  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;
  localparam bit [19:0] REG_ADJ_NS = 20'h0_0070;
  localparam bit [19:0] REG_ADJ_SEC_LO = 20'h0_0074;
  localparam bit [19:0] REG_ADJ_SEC_HI = 20'h0_0078;
  localparam bit [19:0] REG_TIME_CMD = 20'h0_007C;
  localparam int MAX_PPM = 200;
  localparam longint MAX_STEP_NS = 50_000;

  sdr_tb_env          env;
  sdr_tb_stream_clock clock;
  bit                 stop;
  int                 adjusts;
  int                 steps;

  function new(sdr_tb_env env);
    this.env = env;
    this.clock = new(env.sb.time_zero_cycle);
    env.sb.clock = clock;
  endfunction

  task adjust(int ppm);
    real        incr;
    bit  [39:0] fixed;
    incr  = TB_INCR_NS * (1.0 + real'(ppm) * 1.0e-6);
    fixed = 40'(longint'(incr * 4294967296.0));
    env.write_reg(REG_TIME_INCR_FRAC, fixed[31:0]);
    env.write_reg(REG_TIME_INCR_NS, 32'(fixed[39:32]));
    clock.rate_change(env.cycle, real'(fixed) / 4294967296.0);
    adjusts++;
  endtask

  task step(longint delta_ns);
    longint seconds = delta_ns / 1_000_000_000;
    longint rest = delta_ns % 1_000_000_000;
    env.write_reg(REG_ADJ_NS, 32'(rest));
    env.write_reg(REG_ADJ_SEC_LO, seconds[31:0]);
    env.write_reg(REG_ADJ_SEC_HI, 32'(seconds[47:32]));
    env.write_reg(REG_TIME_CMD, 32'h1);
    clock.step(env.cycle, delta_ns);
    steps++;
  endtask

  // Steps go backward only while the time stays well above zero, since a
  // negative PTP time is outside the model.
  task run();
    step(64'd5_000_000_000);
    while (!stop) begin
      env.wait_cycles($urandom_range(8_000, 2_000));
      if (stop) break;
      if ($urandom_range(2, 0) != 0) begin
        adjust($urandom_range(2 * MAX_PPM, 0) - MAX_PPM);
      end else begin
        longint delta = longint'($urandom_range(MAX_STEP_NS, 1));
        if ($urandom_range(1, 0) && clock.now_ns(env.cycle) > 1_000_000_000) delta = -delta;
        step(delta);
      end
    end
  endtask

endclass
