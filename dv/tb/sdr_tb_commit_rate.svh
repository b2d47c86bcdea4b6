// =============================================================================
// sdr_tb_commit_rate.svh : commits under minimum frames at line rate
// =============================================================================

// Every port receives 60-byte frames (64 with FCS) back to back at exactly
// its line rate on its express side, each to the next port of its speed.
class sdr_tb_commit_rate_test extends sdr_tb_stream_test;

  localparam int FRAME_LEN = 60;
  localparam int NCTX = 2 * TB_NPORTS;
  localparam int LEAD_CYCLES = 1_500;
  localparam int TRAFFIC_CYCLES = 9_000;
  localparam int TAIL_CYCLES = 500;
  localparam int DONE_LIMIT = 4_096;
  localparam int DONE_WAIT = 20_000;
  localparam int BUSY_POLLS = 1_000;
  localparam bit [19:0] REG_PORT_GATES = 20'h8_0000;
  localparam bit [19:0] REG_COMMIT_TIME_LO = 20'h0_0088;
  localparam bit [19:0] REG_COMMIT_TIME_HI = 20'h0_008C;

  bit     feeding;
  bit     watching;
  longint traffic_start;
  longint checked_cycles;

  // receive tready per context
  longint low_cycles     [NCTX];
  longint longest        [NCTX];
  longint run            [NCTX];
  longint first_cycle    [NCTX];
  int     first_commit   [NCTX];

  // one row per commit
  string  commit_label   [   $];
  longint request_cycle  [   $];
  longint done_cycle     [   $];
  longint low_after      [   $];
  longint low_before;

  int     spare_fdb      [   $];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Receive contexts
  // ===========================================================================

  function bit is_context(int ctx);
    return ctx != 2 * TB_CPU + 1;
  endfunction

  function string context_name(int ctx);
    int    port = ctx / 2;
    string side = "express";
    if (port == TB_CPU) return $sformatf("CPU port %0d receive", port);
    if (ctx % 2) side = "preemptable";
    return $sformatf("port %0d %s receive", port, side);
  endfunction

  function bit ready_seen(int ctx);
    int port = ctx / 2;
    if (port == TB_CPU) return env.vif.cpu_rx_ready_seen;
    return ctx % 2 ? env.vif.rx_pre_ready_seen[port] : env.vif.rx_exp_ready_seen[port];
  endfunction

  task watch();
    while (watching) begin
      @(negedge env.vif.clk);
      checked_cycles++;
      for (int ctx = 0; ctx < NCTX; ctx++) begin
        if (!is_context(ctx)) continue;
        if (ready_seen(ctx)) begin
          run[ctx] = 0;
          continue;
        end
        if (first_cycle[ctx] < 0) begin
          first_cycle[ctx]  = env.cycle;
          first_commit[ctx] = commit_label.size() - 1;
        end
        low_cycles[ctx]++;
        run[ctx]++;
        if (run[ctx] > longest[ctx]) longest[ctx] = run[ctx];
        if (commit_label.size() == 0) low_before++;
        else low_after[commit_label.size()-1]++;
      end
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Two frames stay queued behind the one on the wire, so no wire idles.
  task feed();
    while (feeding) begin
      for (int p = 0; p < TB_NPORTS; p++) begin
        while (env.rx[p].backlog() < 2) begin
          env.send(env.make(p, env.station[peer(p)], FRAME_LEN, 0, 1'b1));
        end
      end
      env.wait_cycles(1);
    end
  endtask

  task start_traffic();
    for (int ctx = 0; ctx < NCTX; ctx++) begin
      low_cycles[ctx]   = 0;
      longest[ctx]      = 0;
      run[ctx]          = 0;
      first_cycle[ctx]  = -1;
      first_commit[ctx] = -1;
    end
    for (int p = 0; p < TB_NPORTS; p++) env.rx[p].overruns = 0;
    checked_cycles = 0;
    low_before     = 0;

    // COMMIT_DONE alone drives irq_o, which times each commit
    env.write_reg(TB_REG_IRQ_STATUS, 32'h1FF);
    env.write_reg(TB_REG_IRQ_MASK, 32'h1);

    // each port starts at its own phase within one frame time
    for (int p = 0; p < TB_NPORTS; p++) begin
      sdr_tb_frame frame = env.make(p, env.station[peer(p)], FRAME_LEN, 0, 1'b1);
      frame.ready_ps = env.now_ps +
          longint'($urandom_range(FRAME_LEN + SDR_WIRE_OVERHEAD - 1, 0)) * byte_ps(p);
      env.send(frame);
    end

    traffic_start = env.cycle;
    feeding       = 1'b1;
    watching      = 1'b1;
    fork
      feed();
      watch();
    join_none
  endtask

  task stop_traffic();
    longint stop_cycle = traffic_start + TRAFFIC_CYCLES;
    bit     idle;
    int     overruns = 0;

    if (done_cycle.size() > 0 && done_cycle[$] + TAIL_CYCLES > stop_cycle) begin
      stop_cycle = done_cycle[$] + TAIL_CYCLES;
    end
    while (env.cycle < stop_cycle) env.wait_cycles(1);
    feeding = 1'b0;
    do begin
      env.wait_cycles(1);
      idle = 1'b1;
      for (int p = 0; p < TB_NPORTS; p++) idle &= env.rx[p].idle();
    end while (!idle);
    env.wait_cycles(2);
    watching = 1'b0;

    report_commits();
    for (int ctx = 0; ctx < NCTX; ctx++) begin
      if (!is_context(ctx) || low_cycles[ctx] == 0) continue;
      env.report.error($sformatf(
                       "%s: tready low in %0d of %0d cycles, longest run %0d, first at cycle %0d %s",
                       context_name(
                           ctx
                       ),
                       low_cycles[ctx],
                       checked_cycles,
                       longest[ctx],
                       first_cycle[ctx],
                       when(
                           first_commit[ctx]
                       )
                       ));
    end
    for (int p = 0; p < TB_NPORTS; p++) overruns += env.rx[p].overruns;
    if (overruns != 0) env.report.error($sformatf("receive beats held %0d times", overruns));
  endtask

  function string when(int commit);
    if (commit < 0) return "before the first commit";
    return $sformatf("after request %0d (%s)", commit + 1, commit_label[commit]);
  endfunction

  function void report_commits();
    string  test = env.report.test_name;
    longint longest_done = 0;
    longint total_low = low_before;
    longint longest_run = 0;
    $display(
        "NOTE %s: %0d cycles of traffic, tready low in %0d context cycles before the first commit",
        test, checked_cycles, low_before);
    foreach (commit_label[k]) begin
      longint taken = done_cycle[k] - request_cycle[k];
      $display(
          "NOTE %s: commit %0d (%s) requested at cycle %0d, done after %0d cycles, tready low in %0d context cycles until the next request",
          test, k + 1, commit_label[k], request_cycle[k], taken, low_after[k]);
      total_low += low_after[k];
      if (taken > longest_done) longest_done = taken;
    end
    foreach (longest[ctx]) if (longest[ctx] > longest_run) longest_run = longest[ctx];
    env.report.figure({test, "_done_cycles_max"}, real'(longest_done));
    env.report.figure({test, "_ready_low_cycles"}, real'(total_low));
    env.report.figure({test, "_ready_longest_run"}, real'(longest_run));
  endfunction

  // ===========================================================================
  // Timed commits
  // ===========================================================================

  // A request while COMMIT_STATUS.BUSY is high returns SLVERR, and BUSY may
  // stay up to 256 cycles past DONE.
  task wait_not_busy();
    bit [31:0] status;
    for (int i = 0; i < BUSY_POLLS; i++) begin
      env.read_reg(TB_REG_COMMIT_STATUS, status);
      if (!status[2]) return;
    end
    env.report.fail("COMMIT_STATUS.BUSY stayed high after a commit was done");
  endtask

  // The time runs from the cycle in which the request write is issued to the
  // first cycle with irq_o high.
  task timed_commit(string label);
    longint        requested;
    longint        done = -1;
    bit            latched    [TB_NMAC];
    bit            any = 1'b0;
    bit     [31:0] low;
    bit     [31:0] high;

    wait_not_busy();
    for (int p = 0; p < TB_NMAC; p++) begin
      latched[p] = env.gm.written[p];
      any |= latched[p];
    end
    env.gm.commit_request();
    commit_label.push_back(label);
    low_after.push_back(0);
    requested = env.cycle;
    fork
      begin
        while (!env.vif.irq) @(negedge env.vif.clk);
        done = env.cycle;
      end
    join_none
    env.commit_request();
    while (done < 0 && env.cycle - requested < DONE_WAIT) env.wait_cycles(1);
    if (done < 0)
      env.report.fail($sformatf("commit %s not done after %0d cycles", label, DONE_WAIT));
    request_cycle.push_back(requested);
    done_cycle.push_back(done);
    if (done - requested > DONE_LIMIT) begin
      env.report.error($sformatf(
                       "commit %0d (%s) done %0d cycles after its request, limit %0d",
                       commit_label.size(),
                       label,
                       done - requested,
                       DONE_LIMIT
                       ));
    end
    env.commit_wait();

    if (!any) return;
    env.read_reg(REG_COMMIT_TIME_LO, low);
    env.read_reg(REG_COMMIT_TIME_HI, high);
    for (int p = 0; p < TB_NMAC; p++) begin
      if (latched[p]) void'(env.gm.commit_done(p, longint'({high, low})));
    end
  endtask

  // ===========================================================================
  // Entries that no frame uses
  // ===========================================================================

  function bit station_set(int set);
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (int'(sdr_fdb_hash(env.station[p], 12'd1)) == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit listed(int index, const ref int used[$]);
    foreach (used[i]) if (used[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  // static entries in sets that hold no station
  task stage_spare_fdb(int count);
    int batch[$];
    for (int i = 0; i < count; i++) begin
      bit             [47:0] mac;
      int                    index;
      sdr_fdb_entry_t        entry;
      do begin
        mac   = {8'h02, 8'hB9, 32'($urandom)};
        index = env.model.free_way(mac, 12'd1);
      end while (index < 0 || station_set(
          index / 4
      ) || listed(
          index, batch
      ));
      entry = '{
          valid: 1'b1,
          is_static: 1'b1,
          age: 2'd0,
          vid: 12'd1,
          mac: mac,
          mask: SDR_MAX_PORTS'($urandom) & TB_ALL_PORTS
      };
      batch.push_back(index);
      spare_fdb.push_back(index);
      env.fdb_stage(index, entry);
    end
  endtask

  // Two intervals of 10,000 to 12,000 ns, open then closed, from base 0,
  // which rolls forward to the first boundary after the reference time.
  task stream_gate_bank(int gate);
    bit [19:0] regs = REG_GATE + 20'(gate) * 20'h80;
    bit [19:0] list = REG_GATE_LIST + 20'(gate) * 20'h200;
    int        open_ns = $urandom_range(12_000, 10_000);
    int        closed_ns = $urandom_range(12_000, 10_000);
    env.write_reg(list + 20'h4, 32'(open_ns));
    env.write_reg(list, 32'h1);
    env.write_reg(list + 20'hC, 32'(closed_ns));
    env.write_reg(list + 20'h8, 32'h0);
    env.write_reg(regs + 'h04, 32'd2);
    env.write_reg(regs + 'h08, 32'(open_ns + closed_ns));
    env.write_reg(regs + 'h0C, 32'd0);
    env.write_reg(regs + 'h10, 32'd0);
    env.write_reg(regs + 'h14, 32'd0);
    env.write_reg(regs + 'h18, 32'd0);
    env.write_reg(regs + 'h00, 32'h1);
  endtask

endclass
