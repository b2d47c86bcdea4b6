// =============================================================================
// sdr_tb_test_reset_fence.svh : one-domain resets against host writes
// =============================================================================

class sdr_tb_test_reset_fence extends sdr_tb_test;

  localparam bit [19:0] REG_TIME_INCR_FRAC = 20'h0_0050;
  localparam bit [19:0] REG_TIME_INCR_NS = 20'h0_0054;
  localparam bit [31:0] FRAC_RESET = 32'hBD37_A6F5;
  localparam int WINDOW = 1200;
  localparam int WAIT_LIMIT = 20_000;

  bit [ 1:0] write_resp;
  bit        write_done;
  bit [ 7:0] incr_ns;
  bit [31:0] incr_frac;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function real incr_of(bit [7:0] ns, bit [31:0] frac);
    return real'(ns) + real'(frac) / 4294967296.0;
  endfunction

  function bit any_rx_ready();
    return (env.vif.rx_exp_ready_seen[TB_NMAC-1:0] | env.vif.rx_pre_ready_seen[TB_NMAC-1:0]) != '0 ||
        env.vif.cpu_rx_ready_seen;
  endfunction

  task timed_read(bit [19:0] addr, output bit [31:0] data, output longint issued,
                  output longint latency);
    sdr_tb_axil_op op = new();
    op.write = 1'b0;
    op.addr  = addr;
    env.host.access(op);
    if (op.aborted || op.resp != SDR_RESP_OKAY) begin
      env.report.error($sformatf("read of 0x%05h returned response %0d", addr, op.resp));
    end
    data    = op.data;
    issued  = op.issue_cycle;
    latency = env.cycle - op.issue_cycle;
  endtask

  // The time base is read twice, WINDOW cycles apart, and the advance is
  // matched against each candidate increment. The slack covers a change of
  // read latency between the two reads.
  task measure(real candidate[2], output int which, output real rate);
    bit     [31:0] first;
    bit     [31:0] second;
    longint        first_issue;
    longint        second_issue;
    longint        first_latency;
    longint        second_latency;
    longint        cycles;
    longint        slack;
    real           advance;

    timed_read(TB_REG_TIME_NS, first, first_issue, first_latency);
    env.wait_cycles(WINDOW);
    timed_read(TB_REG_TIME_NS, second, second_issue, second_latency);
    advance = real'(second[29:0]) - real'(first[29:0]);
    if (advance < 0.0) advance += 1.0e9;
    cycles = second_issue - first_issue;
    slack  = (second_latency > first_latency ? second_latency - first_latency :
                                               first_latency - second_latency) + 1;
    rate = advance / real'(cycles);
    which = -1;
    for (int c = 1; c >= 0; c--) begin
      real error = advance - candidate[c] * real'(cycles);
      if (error < 0.0) error = -error;
      if (error <= real'(slack) * candidate[c] + 2.0) which = c;
    end
  endtask

  task write_task(bit [19:0] addr, bit [31:0] data, int delay);
    repeat (delay) @(posedge env.vif.clk);
    #1;
    env.host.write(addr, data, write_resp);
    write_done = 1'b1;
  endtask

  // The write and the pin fall are placed so that the rising edges that
  // first sample them lie offset cycles apart (negative: the pin first).
  task pulse_against_write(bit core, bit [19:0] addr, bit [31:0] data, int offset, int hold,
                           output longint rise_cycle);
    int write_at = offset < 0 ? -offset : 0;
    int reset_at = offset < 0 ? 0 : offset;

    write_done = 1'b0;
    @(posedge env.vif.clk);
    #1;
    fork
      write_task(addr, data, write_at);
    join_none
    repeat (reset_at) @(posedge env.vif.clk);
    #1;
    if (core) env.vif.rst_core_n = 1'b0;
    else env.vif.rst_host_n = 1'b0;

    env.wait_cycles(TB_RESET_ENTRY_EDGES);
    if (core) begin
      env.core_cut();
      env.core_down = 1'b1;
    end else begin
      env.host.host_reset();
      env.model.reset_host();
      env.host_down = 1'b1;
    end
    env.wait_cycles(hold);

    if (core) env.vif.rst_core_n = 1'b1;
    else env.vif.rst_host_n = 1'b1;
    rise_cycle = env.cycle;
    if (core) env.core_up();
    else env.host_down = 1'b0;
  endtask

  // A read presented in the first cycle after the domain leaves reset, 3
  // rising edges after the pin. No transfer may happen before then.
  task first_access(bit host_domain, bit [19:0] addr, output sdr_tb_axil_op op,
                    output bit ready_during);
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      @(posedge env.vif.clk);
      #1;
      if (host_domain && (env.vif.aw_fire || env.vif.w_fire || env.vif.ar_fire || env.vif.b_fire ||
                          env.vif.r_fire)) begin
        env.report.error($sformatf(
                         "AXI4-Lite transfer at edge %0d after rst_host_n rose, with the domain in reset",
                         edge_count
                         ));
      end
    end
    op       = new();
    op.write = 1'b0;
    op.addr  = addr;
    env.host.queue.push_back(op);
    ready_during = any_rx_ready();
    while (!op.done) begin
      @(negedge env.vif.clk);
      ready_during |= any_rx_ready();
    end
  endtask

  task wait_write();
    for (int i = 0; i < WAIT_LIMIT && !write_done; i++) env.wait_cycles(1);
    if (!write_done) env.report.fail("the write against the reset never completed");
  endtask

  // ===========================================================================
  // Host reset against a TIME_INCR_NS write
  // ===========================================================================

  task host_phases();
    int                   offsets        [] = '{-9, -4, -3, -2, -1, 0, 1, 2, 3, 5};
    bit            [31:0] fractions      [] = '{FRAC_RESET, 32'h4000_0000, 32'hC000_0000};
    real                  candidate      [2                                               ];
    real                  rate;
    int                   which;
    longint               rise_cycle;
    longint               counted_before;
    longint               counted_after;
    sdr_tb_axil_op        probe;
    bit                   ready_during;
    bit            [31:0] data;
    int                   landed;

    incr_ns   = 8'd1;
    incr_frac = FRAC_RESET;
    landed    = 0;
    candidate = '{incr_of(incr_ns, incr_frac), 0.0};
    measure(candidate, which, rate);
    if (which != 0) begin
      env.report.error($sformatf("time base advances %0.4f ns a cycle after reset", rate));
    end
    env.read_counter(TB_NPORTS - 1, TB_CNT_RX_FRAMES, counted_before);

    foreach (offsets[i]) begin
      bit [ 7:0] next_ns;
      bit [31:0] next_frac;

      // a new pair that changes the rate
      next_ns = incr_ns == 8'd1 ? 8'd2 : 8'd1;
      do
      next_frac = fractions[$urandom_range(fractions.size()-1, 0)];
      while (next_frac == incr_frac);
      env.write_reg(REG_TIME_INCR_FRAC, next_frac);
      if (i == 0) begin
        candidate = '{incr_of(incr_ns, incr_frac), incr_of(incr_ns, next_frac)};
        measure(candidate, which, rate);
        if (which != 0) begin
          env.report.error($sformatf("TIME_INCR_FRAC alone changed the increment to %0.4f ns", rate
                           ));
        end
      end
      env.write_reg(TB_REG_IRQ_MASK, 32'h100 | 32'($urandom_range(255, 0)));

      pulse_against_write(1'b0, REG_TIME_INCR_NS, 32'(next_ns), offsets[i], $urandom_range(8, 4),
                          rise_cycle);
      first_access(1'b1, TB_REG_IRQ_MASK, probe, ready_during);
      if (probe.resp != SDR_RESP_OKAY || probe.data != 32'h0) begin
        env.report.error($sformatf(
                         "first read of IRQ_MASK after a host reset (offset %0d) returned %08h, response %0d",
                         offsets[i],
                         probe.data,
                         probe.resp
                         ));
      end
      wait_write();

      // old or new increment as a whole, and new once acknowledged
      candidate = '{incr_of(incr_ns, incr_frac), incr_of(next_ns, next_frac)};
      measure(candidate, which, rate);
      if (which < 0) begin
        env.report.error($sformatf(
                         "after a host reset at offset %0d the time base advances %0.4f ns a cycle, neither %0.4f nor %0.4f",
                         offsets[i],
                         rate,
                         candidate[0],
                         candidate[1]
                         ));
      end else if (which == 0 && write_resp == SDR_RESP_OKAY) begin
        env.report.error($sformatf(
                         "TIME_INCR_NS write acknowledged across a host reset at offset %0d did not apply",
                         offsets[i]
                         ));
      end
      if (write_resp != SDR_RESP_OKAY && write_resp != TB_RESP_ABORTED) begin
        env.report.error(
            $sformatf("TIME_INCR_NS write across a host reset returned response %0d", write_resp));
      end
      if (which == 1) begin
        incr_ns   = next_ns;
        incr_frac = next_frac;
        landed++;
      end
      env.check_reg(REG_TIME_INCR_NS, 32'(incr_ns), 32'hFF, "TIME_INCR_NS");
      env.check_reg(REG_TIME_INCR_FRAC, next_frac, '1, "TIME_INCR_FRAC");
    end

    env.read_counter(TB_NPORTS - 1, TB_CNT_RX_FRAMES, counted_after);
    if (counted_after <= counted_before) begin
      env.report.error(
          $sformatf(
          "RX_FRAMES of port %0d stayed at %0d across the host resets", TB_NPORTS - 1, counted_after
          ));
    end
    env.report.figure("reset_fence_writes_landed", real'(landed));
  endtask

  // ===========================================================================
  // Core reset against an IRQ_MASK write
  // ===========================================================================

  // Every core reset empties the FDB, and the model cannot know which of two
  // ports learns first, so these frames go to an address nobody sends from.
  function void flood_traffic();
    for (int p = 0; p < TB_NPORTS; p++) begin
      longint at = env.now_ps;
      for (int i = 0; i < (TB_CFG.port_10g[p] ? 3 : 1); i++) begin
        int          length = pick_length(60, 300);
        sdr_tb_frame frame = env.make(p, 48'h02EE_0000_0001, length, $urandom_range(7, 0), 1'b1);
        frame.ready_ps = at;
        at += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(p) * 10;
        env.send(frame);
      end
    end
  endfunction

  task core_phases();
    int                   offsets      [] = '{-6, -3, -1, 0, 1, 2, 4};
    bit            [31:0] mask;
    bit            [31:0] next_mask;
    bit            [31:0] seen;
    bit            [31:0] status;
    longint               rise_cycle;
    sdr_tb_axil_op        probe;
    bit                   ready_during;
    bit                   any_error;
    int                   refused;

    mask    = 32'h155;
    refused = 0;
    env.write_reg(TB_REG_IRQ_MASK, mask);
    env.write_reg(TB_REG_ERR_STATUS, 32'h7F);

    foreach (offsets[i]) begin
      do next_mask = 32'($urandom_range(511, 1)); while (next_mask == mask);
      flood_traffic();
      env.wait_cycles($urandom_range(900, 300));

      pulse_against_write(1'b1, TB_REG_IRQ_MASK, next_mask, offsets[i], $urandom_range(16, 4),
                          rise_cycle);

      // STATUS answers while the core is not ready, every other access fails
      any_error = 1'b0;
      first_access(1'b0, i % 2 == 0 ? TB_REG_IRQ_MASK : TB_REG_STATUS, probe, ready_during);
      if (i % 2 == 0) begin
        any_error = probe.resp == SDR_RESP_SLVERR;
        if (!ready_during && probe.resp != SDR_RESP_SLVERR) begin
          env.report.error($sformatf(
                           "read of IRQ_MASK in the first cycle after a core reset returned %0d, expected SLVERR",
                           probe.resp
                           ));
        end
      end else if (probe.resp != SDR_RESP_OKAY || (!ready_during && probe.data[0])) begin
        env.report.error($sformatf(
                         "read of STATUS in the first cycle after a core reset returned %08h, response %0d",
                         probe.data,
                         probe.resp
                         ));
      end
      wait_write();
      env.wait_ready();

      // the host register holds the old or the new value, as its response says
      env.read_reg(TB_REG_IRQ_MASK, seen);
      if (seen != mask && seen != next_mask) begin
        env.report.error($sformatf(
                         "IRQ_MASK reads %03h after a core reset at offset %0d, neither %03h nor %03h",
                         seen,
                         offsets[i],
                         mask,
                         next_mask
                         ));
      end else if (write_resp == SDR_RESP_OKAY && seen != next_mask) begin
        env.report.error(
            $sformatf(
            "IRQ_MASK write acknowledged across a core reset at offset %0d was lost", offsets[i]));
      end else if (write_resp == SDR_RESP_SLVERR && seen != mask) begin
        env.report.error(
            $sformatf(
            "IRQ_MASK write refused across a core reset at offset %0d took effect", offsets[i]));
      end
      if (write_resp != SDR_RESP_OKAY && write_resp != SDR_RESP_SLVERR) begin
        env.report.error($sformatf("IRQ_MASK write across a core reset returned %0d", write_resp));
      end
      any_error |= write_resp == SDR_RESP_SLVERR;
      if (write_resp == SDR_RESP_SLVERR) refused++;
      mask = seen;

      // refused accesses leave NOT_READY, and irq follows status and mask
      env.read_reg(TB_REG_ERR_STATUS, status);
      if (any_error && status != 32'h08) begin
        env.report.error($sformatf(
                         "ERR_STATUS reads %02h after accesses refused as not ready", status));
      end
      env.write_reg(TB_REG_ERR_STATUS, 32'h7F);
      env.read_reg(TB_REG_IRQ_STATUS, status);
      if (env.vif.irq != |(status[8:0] & mask[8:0])) begin
        env.report.error(
            $sformatf(
            "irq_o is %0b with IRQ_STATUS %03h and IRQ_MASK %03h", env.vif.irq, status, mask));
      end
    end
    env.report.figure("reset_fence_core_writes_refused", real'(refused));
  endtask

  // frame counters kept counting through the host resets
  task check_frame_counters();
    int     ids   [2] = '{TB_CNT_RX_FRAMES, TB_CNT_TX_FRAMES};
    longint value;
    for (int p = 0; p < TB_NPORTS; p++) begin
      foreach (ids[n]) begin
        env.read_counter(p, ids[n], value);
        if (value != env.model.cnt[p][ids[n]]) begin
          env.report.error($sformatf(
                           "%s of port %0d reads %0d after the host resets, expected %0d",
                           counter_name(
                               ids[n]
                           ),
                           p,
                           value,
                           env.model.cnt[p][ids[n]]
                           ));
        end
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task body();
    env.learn_stations();

    // Receive timestamps are not checked while the increment moves.
    env.sb.time_known = 1'b0;
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer(p, peer(p), TB_CFG.port_10g[p] ? 24 : 3, 12, 60, 400);
    end
    host_phases();
    env.wait_drain();
    check_frame_counters();
    core_phases();
    env.wait_drain();
  endtask

endclass
