// =============================================================================
// sdr_tb_test_gate_long_frame.svh : head frame longer than every window
// =============================================================================

// A port gate list opens one class for a short window in every cycle. A frame
// of that class that no window holds is queued ahead of five short frames of
// the class. The long frame must be sent within a window or be discarded and
// counted once at the egress port, and the short frames must leave in their
// windows. Which drop counter takes the discard is left open here.
class sdr_tb_test_gate_long_frame extends sdr_tb_test_sched;

  localparam longint CYCLE_NS = 10_000;
  localparam longint WINDOW_1G_NS = 2_000;
  localparam longint WINDOW_10G_NS = 1_000;
  localparam int EXTRA_BYTES = 100;
  localparam int SHORT_FRAMES = 5;
  localparam int SHORT_BYTES = 60;
  localparam int WAIT_LIST_CYCLES = 8;
  localparam int FIRST_ID = TB_CNT_DROP + 1;
  localparam int LAST_ID = 31;

  int          gated [$];
  int          cls;
  sdr_tb_frame long_frame [TB_NPORTS];
  sdr_tb_frame short_frame[TB_NPORTS] [$];
  longint      drops_before[TB_NPORTS] [32];
  bit          mapped      [TB_NPORTS] [32];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function longint window_ns(int port);
    return TB_CFG.port_10g[port] ? WINDOW_10G_NS : WINDOW_1G_NS;
  endfunction

  // the wire bytes of one window, less the overhead, plus the excess
  function int long_bytes(int port);
    return int'(window_ns(port) * 1000 / byte_ps(port)) - SDR_WIRE_OVERHEAD + EXTRA_BYTES;
  endfunction

  // Unmapped counter ids return SLVERR and are skipped, so a drop counter
  // added past the listed reasons is still read.
  task read_drops(int port, output longint value[32], output bit present[32]);
    bit [31:0] low;
    bit [31:0] high;
    bit [ 1:0] resp;
    for (int id = FIRST_ID; id <= LAST_ID; id++) begin
      bit [19:0] addr = TB_REG_COUNTERS + 20'(port) * 20'h100 + 20'(id) * 20'h8;
      value[id]   = 0;
      present[id] = 1'b0;
      env.host.read(addr, low, resp);
      if (resp != SDR_RESP_OKAY) continue;
      env.host.read(addr + 20'h4, high, resp);
      if (resp != SDR_RESP_OKAY) continue;
      value[id]   = {high, low};
      present[id] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Verdict per gated port
  // ===========================================================================

  task judge(int port);
    longint value  [32];
    bit     present[32];
    int     risen  [$];
    foreach (short_frame[port][i]) begin
      if (!short_frame[port][i].delivered[port]) begin
        env.report.error($sformatf(
                         "port %0d: %s of class %0d behind a %0d-byte frame was not sent within %0d list cycles",
                         port,
                         short_frame[port][i].describe(),
                         cls,
                         long_frame[port].len(),
                         WAIT_LIST_CYCLES
                         ));
      end
    end
    if (long_frame[port].delivered[port]) return;

    read_drops(port, value, present);
    for (int id = FIRST_ID; id <= LAST_ID; id++) begin
      if (!present[id] && !mapped[port][id]) continue;
      if (present[id] != mapped[port][id]) begin
        env.report.error($sformatf("port %0d: counter id %0d changed between mapped and unmapped",
                                   port, id));
        continue;
      end
      if (value[id] != drops_before[port][id]) risen.push_back(id);
    end
    if (risen.size() == 0) begin
      env.report.error($sformatf(
                       "port %0d: %s of class %0d, longer than its %0d ns window, was neither sent nor counted in a drop counter of the port",
                       port,
                       long_frame[port].describe(),
                       cls,
                       window_ns(
                           port
                       )
                       ));
      return;
    end
    if (risen.size() > 1 || value[risen[0]] != drops_before[port][risen[0]] + 1) begin
      foreach (risen[i]) begin
        env.report.error($sformatf(
                         "port %0d: drop counter id %0d rose from %0d to %0d for one discarded frame",
                         port,
                         risen[i],
                         drops_before[port][risen[i]],
                         value[risen[i]]
                         ));
      end
      return;
    end
    $display("NOTE port %0d: the %0d-byte frame of class %0d was counted in drop counter id %0d",
             port, long_frame[port].len(), cls, risen[0]);
    account(port, risen[0]);
  endtask

  // The discard becomes the outcome of the long frame, so the end checks
  // balance it. An admission reason or NO_WINDOW (section 12) is a refused
  // copy, any other id is taken as a copy that was not due.
  function void account(int port, int id);
    sdr_tb_outcome outcome = long_frame[port].outcomes[$];
    int            code = id - TB_CNT_DROP;
    if ((code >= int'(SDR_DROP_POOL) && code <= int'(SDR_DROP_NO_QENTRY)) ||
        code == int'(SDR_DROP_NO_WINDOW)) begin
      outcome.refused[port] = sdr_drop_e'(code);
      return;
    end
    outcome.dest[port] = 1'b0;
    if (id < 32) env.model.cnt[port][id]++;
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    bit     [31:0] free_idle;
    bit     [31:0] free_after;
    longint        deadline;
    bit            waiting;

    env.watchdog = 600_000;
    env.learn_stations();
    cls = $urandom_range(7, 0);
    if (TB_NMAC > 4) begin
      gated.push_back($urandom_range(7, 0));
      gated.push_back($urandom_range(9, 8));
    end else begin
      gated.push_back($urandom_range(TB_NMAC - 1, 0));
    end

    // class cls open for one window at the start of every cycle
    start_gate_checks();
    foreach (gated[i]) begin
      sdr_tb_gate_list list = new();
      list.enable = 1'b1;
      list.add(8'h01 << cls, window_ns(gated[i]));
      list.add(~(8'h01 << cls), CYCLE_NS - window_ns(gated[i]));
      list.cycle_time = CYCLE_NS;
      list.set_base(0);
      write_bank(gated[i], list);
    end
    commit_gates();
    wait_takeover();

    env.read_reg(TB_REG_FREE_CELLS, free_idle);
    foreach (gated[i]) read_drops(gated[i], drops_before[gated[i]], mapped[gated[i]]);

    // one long frame, then the short ones, from a port of the same speed
    foreach (gated[i]) begin
      int port = gated[i];
      int src = peer(port);
      long_frame[port] = env.make(src, env.station[port], long_bytes(port), cls, 1'b1);
      env.send(long_frame[port]);
      for (int k = 0; k < SHORT_FRAMES; k++) begin
        sdr_tb_frame frame = env.make(src, env.station[port], SHORT_BYTES, cls, 1'b1);
        short_frame[port].push_back(frame);
        env.send(frame);
      end
    end

    // A discard of the long frame is a second outcome, with no copy sent.
    foreach (gated[i]) begin
      int            port = gated[i];
      sdr_tb_outcome discard;
      while (long_frame[port].outcomes.size() == 0) env.wait_cycles(1);
      discard = long_frame[port].outcomes[0].copy();
      discard.deliver[port] = 1'b0;
      long_frame[port].outcomes.push_back(discard);
      env.sb.update(long_frame[port]);
    end

    // the short frames leave within a few list cycles after the last arrival
    while (1) begin
      bit idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
      if (idle) break;
      env.wait_cycles(8);
    end
    deadline = env.cycle + WAIT_LIST_CYCLES * CYCLE_NS * 1000 / TB_PERIOD_PS;
    do begin
      waiting = 1'b0;
      foreach (gated[i]) begin
        foreach (short_frame[gated[i]][k]) waiting |= !short_frame[gated[i]][k].delivered[gated[i]];
      end
      if (waiting) env.wait_cycles(64);
    end while (waiting && env.cycle < deadline);

    // counters trail their decision by up to 512 cycles
    env.wait_cycles(600);
    foreach (gated[i]) judge(gated[i]);
    env.read_reg(TB_REG_FREE_CELLS, free_after);
    if (free_after[13:0] != free_idle[13:0]) begin
      env.report.error($sformatf(
                       "FREE_CELLS reads %0d after the frames, %0d cells below its idle value %0d",
                       free_after[13:0],
                       int'(free_idle[13:0]) - int'(free_after[13:0]),
                       free_idle[13:0]
                       ));
    end
    finish_gate_checks();

    // a queue still blocked would only run the drain into its limit
    if (waiting) env.report.fail("the queue of the gated class is still blocked, so the test ends here");
  endtask

endclass
