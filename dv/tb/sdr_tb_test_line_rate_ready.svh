// =============================================================================
// sdr_tb_test_line_rate_ready.svh : receive tready at exact line rate
// =============================================================================

// Every port receives equal frames back to back at exactly its line rate,
// all ports starting in one cycle, and sends to a port of its own speed. The
// transmit MACs take beats ahead of their wire, so every read engine runs
// as fast as the buffer lets it.
class sdr_tb_test_line_rate_ready extends sdr_tb_test;

  localparam longint SPAN_NS = 30_000;
  localparam int WIRE_LEAD_BYTES = 256;
  localparam int NCTX = 2 * TB_NPORTS;

  bit     watching;
  longint checked_cycles;
  longint stalls        [NCTX];
  longint longest       [NCTX];
  longint first_cycle   [NCTX];
  int     first_beat    [NCTX];
  longint run           [NCTX];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function string context_name(int ctx);
    int    port = ctx / 2;
    string side = "express";
    if (port == TB_CPU) return "CPU port receive";
    if (ctx % 2) side = "preemptable";
    return $sformatf("port %0d %s receive", port, side);
  endfunction

  function bit ready_seen(int ctx);
    int port = ctx / 2;
    if (port == TB_CPU) return env.vif.cpu_rx_ready_seen;
    return ctx % 2 ? env.vif.rx_pre_ready_seen[port] : env.vif.rx_exp_ready_seen[port];
  endfunction

  // ===========================================================================
  // tready watch
  // ===========================================================================

  task watch();
    while (watching) begin
      @(negedge env.vif.clk);
      checked_cycles++;
      for (int ctx = 0; ctx < NCTX; ctx++) begin
        if (ctx == 2 * TB_CPU + 1) continue;
        if (ready_seen(ctx)) begin
          run[ctx] = 0;
          continue;
        end
        if (run[ctx] == 0) begin
          stalls[ctx]++;
          if (first_cycle[ctx] < 0) begin
            first_cycle[ctx] = env.cycle;
            first_beat[ctx]  = env.rx[ctx/2].next_beat[ctx%2];
          end
        end
        run[ctx]++;
        if (run[ctx] > longest[ctx]) longest[ctx] = run[ctx];
      end
    end
  endtask

  // ===========================================================================
  // One phase
  // ===========================================================================

  task phase(int length);
    string name = $sformatf("%0d-byte frames", length);
    int    overruns;

    for (int ctx = 0; ctx < NCTX; ctx++) begin
      stalls[ctx]      = 0;
      longest[ctx]     = 0;
      first_cycle[ctx] = -1;
      first_beat[ctx]  = -1;
      run[ctx]         = 0;
      env.rx[ctx/2].overruns = 0;
    end
    checked_cycles = 0;

    // equal frames from every port in the same cycle
    for (int p = 0; p < TB_NPORTS; p++) begin
      longint frame_ps = longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(p);
      int     count = int'((SPAN_NS * 1000 + frame_ps - 1) / frame_ps);
      for (int i = 0; i < count; i++) env.send(env.make(p, env.station[peer(p)], length, 0, 1'b1));
    end
    watching = 1'b1;
    fork
      watch();
    join_none
    while (1) begin
      bit idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
      if (idle) break;
      env.wait_cycles(1);
    end
    watching = 1'b0;
    env.wait_cycles(2);
    env.wait_drain();

    overruns = 0;
    for (int ctx = 0; ctx < NCTX; ctx++) begin
      if (stalls[ctx] == 0) continue;
      env.report.error($sformatf(
                       "%s: %s tready fell %0d times in %0d cycles at the line rate, longest %0d cycles, first at cycle %0d (beat %0d of a frame)",
                       name,
                       context_name(
                           ctx
                       ),
                       stalls[ctx],
                       checked_cycles,
                       longest[ctx],
                       first_cycle[ctx],
                       first_beat[ctx]
                       ));
    end
    for (int p = 0; p < TB_NPORTS; p++) overruns += env.rx[p].overruns;
    if (overruns != 0) env.report.error($sformatf("%s: receive beats held %0d times", name, overruns));
    env.report.figure($sformatf("line_rate_ready_checked_cycles_%0d", length), real'(checked_cycles));
  endtask

  virtual task body();
    env.watchdog = 600_000;
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) begin
      env.tx[p].wire_lead_bytes = WIRE_LEAD_BYTES;
      env.tx[p].check_underrun  = 1'b1;
    end
    phase(600);
    phase(1522);
  endtask

endclass
