// =============================================================================
// sdr_tb_test_egress_ts.svh : egress timestamps under a steering servo
// =============================================================================

class sdr_tb_test_egress_ts extends sdr_tb_test_sched;

  localparam bit [19:0] REG_TS = 20'h0_1C00;
  localparam int TS_STATUS = 'h0;
  localparam int TS_POP = 'h4;
  localparam int TS_NS = 'h8;
  localparam int TS_SEC = 'hC;
  localparam int FIFO_DEPTH = 16;
  localparam int FRAMES = 160;
  localparam int OVERFLOW_FRAMES = FIFO_DEPTH + 4;
  localparam bit [31:0] IRQ_TS_READY = 32'h20;
  localparam bit [31:0] IRQ_TS_OVERFLOW = 32'h40;
  // a rate change lands a few cycles before the testbench records it
  localparam real ADJUST_SLACK_NS = 0.01;
  localparam real BASE_SLACK_NS = 0.1;

  sdr_tb_stream_servo servo;
  int                 tx_latency  [TB_NMAC];
  bit                 popping;
  bit                 sweeping;
  bit                 pop_stop;
  bit          [15:0] next_cookie;

  // popped entries per port, in pop order
  bit          [15:0] seen_cookie [TB_NMAC] [$];
  longint             seen_time   [TB_NMAC] [$];

  int                 stamps_checked;
  longint             worst_early;
  longint             worst_late;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function bit [19:0] ts_reg(int port, int offset);
    return REG_TS + 20'(port) * 20'h10 + 20'(offset);
  endfunction

  // ===========================================================================
  // Time model
  // ===========================================================================

  // PTP time of a cycle in whole ns plus the latency, as a window. The rates
  // are summed in 2^-32 ns, as the time base counts, and the steps that may
  // or may not have landed by then widen the window.
  function void stamp_window(longint cycle, longint latency_ns, output longint low,
                             output longint high);
    sdr_tb_stream_clock clock = servo.clock;
    longint             free_fp = 0;
    longint             slack_fp;
    real                slack_ns = BASE_SLACK_NS;
    for (int i = 0; i < clock.rate_cycle.size(); i++) begin
      longint from = clock.rate_cycle[i];
      longint to = i + 1 < clock.rate_cycle.size() ? clock.rate_cycle[i+1] : cycle;
      if (from >= cycle) break;
      if (to > cycle) to = cycle;
      free_fp += (to - from) * longint'(clock.rate_ns[i] * 4294967296.0);
      if (i > 0) slack_ns += ADJUST_SLACK_NS;
    end
    slack_fp = longint'(slack_ns * 4294967296.0);
    low      = (free_fp - slack_fp) >>> 32;
    high     = (free_fp + slack_fp) >>> 32;
    foreach (clock.step_ns[i]) begin
      if (cycle >= clock.step_high[i]) begin
        low += clock.step_ns[i];
        high += clock.step_ns[i];
      end else if (cycle >= clock.step_low[i]) begin
        if (clock.step_ns[i] < 0) low += clock.step_ns[i];
        else high += clock.step_ns[i];
      end
    end
    low += latency_ns;
    high += latency_ns;
  endfunction

  // ===========================================================================
  // Host side
  // ===========================================================================

  task pop_port(int port, int limit);
    bit [31:0] status;
    bit [31:0] word;
    bit [31:0] ns;
    bit [31:0] sec;
    env.read_reg(ts_reg(port, TS_STATUS), status);
    if (status[4:0] > FIFO_DEPTH) begin
      env.report.error($sformatf("port %0d: TS_STATUS shows %0d entries in a FIFO of %0d", port,
                                 status[4:0], FIFO_DEPTH));
    end
    for (int i = 0; i < int'(status[4:0]) && i < limit; i++) begin
      env.read_reg(ts_reg(port, TS_POP), word);
      if (!word[31]) begin
        env.report.error($sformatf("port %0d: TS_POP reads %08h with %0d entries shown", port,
                                   word, status[4:0]));
        break;
      end
      env.read_reg(ts_reg(port, TS_NS), ns);
      env.read_reg(ts_reg(port, TS_SEC), sec);
      if (ns[31:30] != 2'b00 || ns[29:0] >= 30'd1_000_000_000) begin
        env.report.error($sformatf("port %0d: TS_NS reads %08h", port, ns));
      end
      seen_cookie[port].push_back(word[15:0]);
      seen_time[port].push_back(longint'(sec) * 64'd1_000_000_000 + longint'(ns[29:0]));
    end
  endtask

  // The servo's run() starts with a step whose unsized literal Verilator
  // reads as a negative 33-bit number, so the same steering is driven from
  // here with a sized first step.
  task steer();
    servo.step(64'sd5_000_000_000);
    while (!servo.stop) begin
      env.wait_cycles($urandom_range(8_000, 2_000));
      if (servo.stop) break;
      if ($urandom_range(2, 0) != 0) begin
        int ppm = sdr_tb_stream_servo::MAX_PPM;
        servo.adjust($urandom_range(2 * ppm, 0) - ppm);
      end else begin
        longint delta = longint'($urandom_range(sdr_tb_stream_servo::MAX_STEP_NS, 1));
        if ($urandom_range(1, 0)) delta = -delta;
        servo.step(delta);
      end
    end
  endtask

  task pop_loop();
    while (!pop_stop) begin
      if (popping) begin
        sweeping = 1'b1;
        for (int p = 0; p < TB_NMAC; p++) pop_port(p, FIFO_DEPTH);
        sweeping = 1'b0;
      end
      env.wait_cycles(32);
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function void send_stamped(bit [SDR_MAX_PORTS-1:0] mask, int length, bit ts_req, longint at);
    sdr_tb_frame frame = env.make(TB_CPU, {8'h02, 40'($urandom)}, length);
    frame.directed  = 1'b1;
    frame.cpu_mask  = mask;
    frame.cpu_class = $urandom_range(7, 0);
    frame.ts_req    = ts_req;
    frame.cookie    = next_cookie++;
    frame.ready_ps  = at;
    env.send(frame);
  endfunction

  function bit [SDR_MAX_PORTS-1:0] random_mask();
    bit [SDR_MAX_PORTS-1:0] mask = '0;
    int                     copies = $urandom_range(3, 1);
    for (int i = 0; i < copies; i++) mask[$urandom_range(TB_NMAC - 1, 0)] = 1'b1;
    return mask;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every copy sent with ts_req on port p comes out of its FIFO once, in the
  // order of the first beats, with the time of its first beat. The last
  // copies, which found the FIFO full, are lost.
  function void check_port(int port, int lost);
    sdr_tb_tx_port tx = env.tx[port];
    int            order[$];
    foreach (tx.ts_cycle[i]) order.push_back(i);
    order.sort with (tx.ts_cycle[item]);
    repeat (lost) void'(order.pop_back());
    if (seen_cookie[port].size() != order.size()) begin
      env.report.error($sformatf("port %0d: %0d egress timestamps popped, %0d copies asked for one",
                                 port, seen_cookie[port].size(), order.size()));
    end
    foreach (seen_cookie[port][i]) begin
      int     k;
      longint low;
      longint high;
      if (i >= order.size()) break;
      k = order[i];
      if (seen_cookie[port][i] != tx.ts_cookie[k]) begin
        env.report.error($sformatf(
                         "port %0d: timestamp %0d carries cookie %04h, expected %04h (first beat at cycle %0d)",
                         port,
                         i,
                         seen_cookie[port][i],
                         tx.ts_cookie[k],
                         tx.ts_cycle[k]
                         ));
        continue;
      end
      stamp_window(tx.ts_cycle[k] - 1, longint'(tx_latency[port]), low, high);
      stamps_checked++;
      if (seen_time[port][i] - high > worst_late) worst_late = seen_time[port][i] - high;
      if (low - seen_time[port][i] > worst_early) worst_early = low - seen_time[port][i];
      if (seen_time[port][i] < low || seen_time[port][i] > high) begin
        env.report.error($sformatf(
                         "port %0d: %s copy with cookie %04h stamped %0d ns, expected %0d to %0d ns",
                         port,
                         tx.ts_preemptable[k] ? "preemptable" : "express",
                         tx.ts_cookie[k],
                         seen_time[port][i],
                         low,
                         high
                         ));
      end
    end
  endfunction

  task expect_bits(bit [19:0] addr, bit [31:0] mask, bit [31:0] want, string what);
    bit [31:0] value;
    env.read_reg(addr, value);
    if ((value & mask) != want) begin
      env.report.error($sformatf("%s reads %08h, expected %08h under mask %08h", what, value, want,
                                 mask));
    end
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    longint at;
    int     full_port = 0;
    int     counted   [TB_NMAC];

    env.watchdog = 2_000_000;
    env.learn_stations();
    for (int p = 0; p < TB_NMAC; p++) begin
      tx_latency[p] = $urandom_range(1000, 0);
      set_tx_latency(p, tx_latency[p]);
      env.tx[p].pmac = $urandom_range(1, 0);
      env.set_preempt_map(p, 8'($urandom));
    end
    env.commit();
    env.write_reg(TB_REG_IRQ_STATUS, IRQ_TS_READY | IRQ_TS_OVERFLOW);

    // the servo steps the time 5 s ahead first, then steers and steps it
    servo = new(env);
    fork
      steer();
      pop_loop();
    join_none
    env.wait_cycles(200);
    popping = 1'b1;

    // stamped and unstamped copies from the CPU, with traffic between MAC ports
    at = env.now_ps;
    for (int i = 0; i < FRAMES; i++) begin
      send_stamped(random_mask(), pick_length(60, 300), $urandom_range(3, 0) != 0, at);
      at += 1_500_000;
    end
    for (int p = 0; p < TB_NMAC; p++) begin
      offer_classes(p, peer(p), frames_for(p, 240_000, 20, 600), 20, 60, 1518, 8'hFF);
    end
    env.wait_drain();
    env.wait_cycles(400);

    // TS_NS and TS_SEC hold the last pop of a port, so pops never interleave
    popping = 1'b0;
    while (sweeping) env.wait_cycles(1);
    for (int p = 0; p < TB_NMAC; p++) pop_port(p, FIFO_DEPTH);
    expect_bits(TB_REG_IRQ_STATUS, IRQ_TS_READY | IRQ_TS_OVERFLOW, IRQ_TS_READY, "IRQ_STATUS");
    for (int p = 0; p < TB_NMAC; p++) begin
      expect_bits(ts_reg(p, TS_STATUS), 32'h11F, 32'h0, $sformatf("port %0d TS_STATUS", p));
      counted[p] = env.tx[p].ts_cookie.size();
    end

    // a FIFO left full loses the later stamps and flags the overflow
    at = env.now_ps;
    for (int i = 0; i < OVERFLOW_FRAMES; i++) begin
      send_stamped(SDR_MAX_PORTS'(1) << full_port, 64, 1'b1, at);
      at += 2_000_000;
    end
    env.wait_drain();
    env.wait_cycles(400);
    expect_bits(ts_reg(full_port, TS_STATUS), 32'h11F, 32'h100 | FIFO_DEPTH,
                "TS_STATUS of the full FIFO");
    expect_bits(TB_REG_IRQ_STATUS, IRQ_TS_OVERFLOW, IRQ_TS_OVERFLOW, "IRQ_STATUS");
    pop_port(full_port, FIFO_DEPTH);
    expect_bits(ts_reg(full_port, TS_POP), 32'h8000_0000, 32'h0, "TS_POP of the empty FIFO");
    env.write_reg(ts_reg(full_port, TS_STATUS), 32'h100);
    expect_bits(ts_reg(full_port, TS_STATUS), 32'h11F, 32'h0, "TS_STATUS after clearing OVERFLOW");
    pop_stop   = 1'b1;
    servo.stop = 1'b1;

    for (int p = 0; p < TB_NMAC; p++) begin
      check_port(p, p == full_port ? OVERFLOW_FRAMES - FIFO_DEPTH : 0);
      if (counted[p] == 0) env.report.error($sformatf("port %0d sent no stamped copy", p));
    end
    env.report.figure("egress_stamps_checked", real'(stamps_checked));
    env.report.figure("egress_stamp_early_ns", real'(worst_early));
    env.report.figure("egress_stamp_late_ns", real'(worst_late));
    env.report.figure("servo_steps", real'(servo.steps));
    env.report.figure("servo_adjusts", real'(servo.adjusts));
  endtask

endclass
