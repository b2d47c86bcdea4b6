// =============================================================================
// sdr_egress_tb.sv : unit testbench of the egress contexts
// =============================================================================

module sdr_egress_tb;

  import sdr_pkg::*;
  import sdr_egress_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and design under test
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  sdr_rcfg_t                    rcfg;
  logic                         rd_valid;
  sdr_rd_beat_t                 rd;
  logic             [ NCTX-1:0] eg_credit;
  sdr_mac_beat_t    [ NMAC-1:0] tx_exp;
  logic             [ NMAC-1:0] tx_exp_tready;
  sdr_mac_beat_t    [ NMAC-1:0] tx_pre;
  logic             [ NMAC-1:0] tx_pre_tready;
  sdr_cpu_tx_beat_t             cpu_tx;
  logic                         cpu_tx_tready;
  logic             [ NCTX-1:0] tx_done;
  sdr_cnt_evt_t     [NPORT-1:0] cnt;
  sdr_now_t                     now;
  sdr_ts_evt_t      [ NMAC-1:0] ts;

  initial begin
    clk = 1'b0;
    forever begin
      #869 clk = 1'b1;
      #870 clk = 1'b0;
    end
  end

  sdr_egress #(
      .CFG(sdr_pkg::SDR_CFG_ZONE)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg_i         (rcfg),
      .now_i          (now),
      .rd_valid_i     (rd_valid),
      .rd_i           (rd),
      .eg_credit_o    (eg_credit),
      .tx_exp_o       (tx_exp),
      .tx_exp_tready_i(tx_exp_tready),
      .tx_pre_o       (tx_pre),
      .tx_pre_tready_i(tx_pre_tready),
      .cpu_tx_o       (cpu_tx),
      .cpu_tx_tready_i(cpu_tx_tready),
      .tx_done_o      (tx_done),
      .discarded_i    ('0),
      .cnt_o          (cnt),
      .ts_o           (ts)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  string                      test_name;
  int unsigned                seed;
  longint unsigned            cycle;
  longint unsigned            max_cycles;
  bit                         failed;
  string                      fail_reason;

  // knobs, in percent per cycle unless named otherwise
  int unsigned                send_pct;
  int unsigned                exp_ready_pct;
  int unsigned                pre_ready_pct;
  int unsigned                cpu_ready_pct;
  int unsigned                stall_start_pct;
  int unsigned                stall_min;
  int unsigned                stall_max;
  bit                         hold_all;

  // buffer side
  rd_beat_q_t                 beats_q              [ NCTX];
  sdr_egress_tb_frame         expect_q             [ NCTX] [$];
  int                         credits              [ NCTX];
  int unsigned                beats_sent           [ NCTX];
  int unsigned                credits_back         [ NCTX];
  int unsigned                frames_made;

  // MAC side
  bit                         in_frame             [ NCTX];
  byte_q_t                    got                  [ NCTX];
  sdr_egress_tb_frame         current              [ NCTX];
  bit                         prev_stalled         [ NCTX];
  logic               [127:0] prev_beat            [ NCTX];
  int unsigned                frames_done          [ NCTX];
  int unsigned                done_pulses          [ NCTX];
  int unsigned                stall_left           [ NMAC];
  int unsigned                tx_bytes_due         [NPORT] [$];
  int unsigned                tx_events;

  // PTP time driven to the design, and the timestamps it owes
  longint unsigned            ptp_sec;
  longint unsigned            ptp_ns;
  longint unsigned            ptp_ps;
  sdr_ts_evt_t                ts_due               [ NMAC] [$];
  longint unsigned            ts_due_cycle         [ NMAC] [$];
  longint unsigned            ts_start_cycle       [ NMAC];
  int unsigned                ts_events;
  int unsigned                ts_wraps;
  int unsigned                ts_together;

  // resume statistics
  int unsigned                stalls_mid_frame;
  int unsigned                express_during_stall;
  int unsigned                resumed_mid_frame;
  bit                         was_stalled_mid      [ NMAC];

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
    end
  endfunction

  // ===========================================================================
  // Stimulus generation
  // ===========================================================================

  function automatic void add_frame(int unsigned ctx, int unsigned len, bit vlan, action_e action);
    sdr_egress_tb_frame frame;
    rd_beat_q_t         beats;

    frame = new();
    frame.make(ctx, frames_made, len, vlan, action, rcfg.rtag_etype);
    frame.edit(rcfg.port[frame.port].vlan_strip, rcfg.rtag_etype);
    frames_made++;
    expect_q[ctx].push_back(frame);
    beats = frame.beats();
    foreach (beats[i]) beats_q[ctx].push_back(beats[i]);
  endfunction

  // beat boundaries and the longest frame come up often
  function automatic int unsigned mixed_len(int unsigned long_pct);
    int unsigned edges[] = '{60, 61, 63, 64, 65, 95, 96, 97, 127, 128, 129, 2047, 2048};
    if ($urandom_range(99) < 15) return edges[$urandom_range(edges.size()-1)];
    if ($urandom_range(99) < long_pct) return $urandom_range(301, SDR_MAX_FRAME);
    return $urandom_range(SDR_MIN_FRAME, 300);
  endfunction

  // every tag combination in turn, so each context meets all of them
  function automatic void gen_edits(int unsigned per_ctx);
    for (int unsigned n = 0; n < per_ctx; n++) begin
      for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
        int unsigned combo;
        combo = (n + ctx) % (2 * NUM_ACTIONS);
        add_frame(ctx, mixed_len(15), combo[0], action_e'(combo / 2));
      end
    end
  endfunction

  // frames that shrink below the minimum after a strip or a pop
  function automatic void gen_pad(int unsigned per_ctx);
    for (int unsigned n = 0; n < per_ctx; n++) begin
      for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
        action_e action;
        case ($urandom_range(
            5
        ))
          0, 1, 2: action = ACT_POP;
          3: action = ACT_KEEP;
          4: action = ACT_REWRITE;
          default: action = n[0] ? ACT_NONE : ACT_PUSH;
        endcase
        add_frame(ctx, $urandom_range(SDR_MIN_FRAME, 70), $urandom_range(99) < 70, action);
      end
    end
  endfunction

  function automatic void gen_cpu(int unsigned cpu_frames, int unsigned others);
    for (int unsigned n = 0; n < cpu_frames; n++) begin
      add_frame(CPU_CTX, mixed_len(10), 1'($urandom_range(1)), action_e'($urandom_range(
                NUM_ACTIONS - 1)));
    end
    for (int unsigned n = 0; n < others; n++) begin
      add_frame($urandom_range(NCTX - 2), mixed_len(10), 1'($urandom_range(1)),
                action_e'($urandom_range(NUM_ACTIONS - 1)));
    end
  endfunction

  // long preemptable frames against a stream of short express ones
  function automatic void gen_resume(int unsigned pre_frames, int unsigned exp_frames);
    for (int unsigned p = 0; p < NMAC; p++) begin
      for (int unsigned n = 0; n < pre_frames; n++) begin
        add_frame(2 * p + 1, $urandom_range(400, 1600), 1'($urandom_range(1)),
                  action_e'($urandom_range(NUM_ACTIONS - 1)));
      end
      for (int unsigned n = 0; n < exp_frames; n++) begin
        add_frame(2 * p, $urandom_range(SDR_MIN_FRAME, 200), 1'($urandom_range(1)),
                  action_e'($urandom_range(NUM_ACTIONS - 1)));
      end
    end
    for (int unsigned n = 0; n < 10; n++) add_frame(CPU_CTX, mixed_len(10), 1'b0, ACT_NONE);
  endfunction

  // every length near the minimum and the maximum with every tag combination
  function automatic void gen_lengths();
    int unsigned n;
    n = 0;
    for (int unsigned len = SDR_MIN_FRAME; len <= SDR_MAX_FRAME; len++) begin
      if (len > 200 && len < SDR_MAX_FRAME - 40) continue;
      for (int unsigned combo = 0; combo < 2 * NUM_ACTIONS; combo++) begin
        add_frame(n % NCTX, len, combo[0], action_e'(combo / 2));
        n++;
      end
    end
  endfunction

  function automatic void gen_credits(int unsigned per_ctx);
    for (int unsigned n = 0; n < per_ctx; n++) begin
      for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
        add_frame(ctx, $urandom_range(SDR_MIN_FRAME, 600), 1'($urandom_range(1)),
                  action_e'($urandom_range(NUM_ACTIONS - 1)));
      end
    end
  endfunction

  function automatic void setup(string name);
    rcfg = '0;
    rcfg.max_frame_len = SDR_LEN_W'(SDR_MAX_FRAME);
    rcfg.rtag_etype = 1'($urandom_range(1)) ? SDR_RTAG_ETYPE_DEFAULT :
        16'($urandom_range(16'h0600, 16'hFFFF));
    if (rcfg.rtag_etype == SDR_TPID_CTAG) rcfg.rtag_etype = SDR_RTAG_ETYPE_DEFAULT;
    for (int unsigned p = 0; p < NPORT; p++) begin
      rcfg.port[p].vlan_strip = 1'($urandom_range(1));
      rcfg.port[p].tx_latency_ns = ($urandom_range(3) == 0) ? 16'd0 : 16'($urandom);
    end
    rcfg.port[0].vlan_strip = 1'b1;
    rcfg.port[1].vlan_strip = 1'b0;

    send_pct = 90;
    exp_ready_pct = $urandom_range(40, 95);
    pre_ready_pct = $urandom_range(40, 95);
    cpu_ready_pct = $urandom_range(40, 95);
    stall_start_pct = 1;
    stall_min = 20;
    stall_max = 200;
    hold_all = 1'b0;
    max_cycles = 120_000;

    case (name)
      "edits": begin
        if ($urandom_range(3) == 0) begin
          exp_ready_pct = 100;
          pre_ready_pct = 100;
          cpu_ready_pct = 100;
          send_pct = 100;
        end
        gen_edits(40);
      end
      "pad": begin
        for (int unsigned p = 0; p < NPORT; p++) rcfg.port[p].vlan_strip = p[0] == 1'b0;
        gen_pad(60);
      end
      "cpu": begin
        cpu_ready_pct = $urandom_range(30, 80);
        gen_cpu(300, 100);
      end
      "resume": begin
        exp_ready_pct = 90;
        pre_ready_pct = 90;
        stall_start_pct = 4;
        stall_min = 300;
        stall_max = 2500;
        // The preemptable sides of the 1 GbE ports share one bank read per
        // cycle, far below what this MAC model takes, so the run is longer.
        max_cycles = 600_000;
        gen_resume(5, 40);
      end
      "lengths": begin
        gen_lengths();
        max_cycles = 400_000;
      end
      "credits": begin
        send_pct = 100;
        exp_ready_pct = $urandom_range(10, 40);
        pre_ready_pct = $urandom_range(10, 40);
        cpu_ready_pct = $urandom_range(10, 40);
        hold_all = 1'b1;
        gen_credits(30);
      end
      default: fail($sformatf("unknown test %s", name));
    endcase
  endfunction

  // ===========================================================================
  // MAC side checks
  // ===========================================================================

  function automatic void watch(int unsigned ctx, logic [127:0] whole, bit valid,
                                logic [SDR_MAC_DATA_W-1:0] tdata, logic [7:0] tkeep, bit tlast,
                                bit sof, bit err, sdr_cpu_tx_user_t cpu_user, bit ready);
    sdr_egress_tb_frame frame;
    int unsigned        nkeep;

    // hold while stalled
    if (prev_stalled[ctx] && (!valid || whole != prev_beat[ctx])) begin
      fail($sformatf("ctx %0d changed or dropped a beat while tready was low", ctx));
    end
    prev_stalled[ctx] = valid && !ready;
    prev_beat[ctx] = whole;
    if (!(valid && ready)) return;

    if (err) fail($sformatf("ctx %0d tuser.err set", ctx));

    // frame boundaries
    if (!in_frame[ctx]) begin
      if (!sof) begin
        fail($sformatf("ctx %0d first beat without sof", ctx));
        return;
      end
      if (expect_q[ctx].size() == 0) begin
        fail($sformatf("ctx %0d sent a frame that was never read", ctx));
        return;
      end
      current[ctx]  = expect_q[ctx].pop_front();
      in_frame[ctx] = 1'b1;
      got[ctx].delete();
      if (ctx != CPU_CTX && current[ctx].meta.ts_req) owe_timestamp(ctx, current[ctx].meta.cookie);
      if (ctx == CPU_CTX) begin
        frame = current[ctx];
        if (cpu_user.src_port != frame.meta.src_port || cpu_user.reason != frame.meta.reason ||
            cpu_user.handle_valid != frame.meta.handle_valid ||
            cpu_user.handle != frame.meta.handle || cpu_user.rx_ts != frame.meta.rx_ts) begin
          fail($sformatf(
               "CPU first beat tuser src %0d reason %0d hv %0b handle %0d rx_ts %h, expected %0d %0d %0b %0d %h (%s)",
               cpu_user.src_port,
               cpu_user.reason,
               cpu_user.handle_valid,
               cpu_user.handle,
               cpu_user.rx_ts,
               frame.meta.src_port,
               frame.meta.reason,
               frame.meta.handle_valid,
               frame.meta.handle,
               frame.meta.rx_ts,
               frame.describe()
               ));
        end
      end
    end else begin
      if (sof) fail($sformatf("ctx %0d sof in mid-frame (%s)", ctx, current[ctx].describe()));
      if (ctx == CPU_CTX && (cpu_user.src_port != 0 || cpu_user.reason != 0 ||
                             cpu_user.handle_valid || cpu_user.handle != 0 || cpu_user.rx_ts != 0))
        fail("CPU tuser fields not zero after the first beat");
    end
    frame = current[ctx];

    // keep pattern
    nkeep = 0;
    while (nkeep < 8 && tkeep[nkeep]) nkeep++;
    if (tkeep != 8'((32'h1 << nkeep) - 1) || nkeep == 0) begin
      fail($sformatf("ctx %0d tkeep %b not contiguous from bit 0", ctx, tkeep));
    end
    if (!tlast && tkeep != 8'hFF) fail($sformatf("ctx %0d tkeep %b before tlast", ctx, tkeep));
    for (int unsigned i = 0; i < nkeep; i++) got[ctx].push_back(tdata[8*i+:8]);

    if (got[ctx].size() > frame.expected.size()) begin
      fail($sformatf(
           "ctx %0d frame longer than %0d bytes (%s)", ctx, frame.expected.size(), frame.describe()
           ));
      return;
    end
    if (!tlast) return;

    // whole frame
    if (got[ctx].size() != frame.expected.size()) begin
      fail($sformatf(
           "ctx %0d sent %0d bytes, expected %0d (%s)",
           ctx,
           got[ctx].size(),
           frame.expected.size(),
           frame.describe()
           ));
    end else begin
      foreach (got[ctx][k]) begin
        if (got[ctx][k] != frame.expected[k]) begin
          fail($sformatf(
               "ctx %0d byte %0d is %h, expected %h (%s)",
               ctx,
               k,
               got[ctx][k],
               frame.expected[k],
               frame.describe()
               ));
          break;
        end
      end
    end
    in_frame[ctx] = 1'b0;
    frames_done[ctx]++;
    tx_bytes_due[frame.port].push_back(frame.expected.size());
  endfunction

  // PTP time of the cycle that just ended plus TX_LATENCY, carried into the
  // seconds. The event is due one cycle later, or two for the preemptable
  // side when the express side of the port started in the same cycle.
  function automatic void owe_timestamp(int unsigned ctx, logic [SDR_COOKIE_W-1:0] cookie);
    sdr_ts_evt_t     evt;
    int unsigned     port;
    longint unsigned ns_sum, sec;
    port = ctx / 2;
    ns_sum = longint'(now.ns) + longint'(rcfg.port[port].tx_latency_ns);
    sec = longint'(now.sec);
    if (ns_sum >= 1_000_000_000) begin
      ns_sum -= 1_000_000_000;
      sec++;
      ts_wraps++;
    end
    evt.valid = 1'b1;
    evt.cookie = cookie;
    evt.sec = 32'(sec);
    evt.ns = SDR_NS_W'(ns_sum);
    ts_due[port].push_back(evt);
    if (ctx % 2 == 1 && ts_start_cycle[port] == cycle) begin
      ts_due_cycle[port].push_back(cycle + 2);
      ts_together++;
    end else begin
      ts_due_cycle[port].push_back(cycle + 1);
    end
    ts_start_cycle[port] = cycle;
  endfunction

  function automatic void check_timestamps();
    for (int unsigned p = 0; p < NMAC; p++) begin
      if (ts[p].valid) begin
        if (ts_due[p].size() == 0) begin
          fail($sformatf("port %0d timestamp for no frame with ts_req", p));
        end else begin
          if (ts[p] != ts_due[p][0] || ts_due_cycle[p][0] != cycle)
            fail($sformatf(
                 "port %0d timestamp cookie %h %0d s %0d ns at cycle %0d, expected %h %0d s %0d ns at %0d",
                 p,
                 ts[p].cookie,
                 ts[p].sec,
                 ts[p].ns,
                 cycle,
                 ts_due[p][0].cookie,
                 ts_due[p][0].sec,
                 ts_due[p][0].ns,
                 ts_due_cycle[p][0]
                 ));
          void'(ts_due[p].pop_front());
          void'(ts_due_cycle[p].pop_front());
          ts_events++;
        end
      end else if (ts_due[p].size() != 0 && ts_due_cycle[p][0] < cycle) begin
        fail($sformatf("port %0d timestamp due at cycle %0d missing", p, ts_due_cycle[p][0]));
      end
    end
  endfunction

  // The time jumps close to a second boundary now and then, with the low
  // seconds word near its wrap, so that TX_LATENCY carries often.
  function automatic void advance_time();
    if (cycle % 4000 == 1) begin
      ptp_ns = 1_000_000_000 - longint'($urandom_range(0, 80_000));
      if ($urandom_range(3) == 0) ptp_sec = 48'hABCD_FFFF_FFFF;
      else ptp_sec = {16'($urandom), 32'($urandom)};
    end
    ptp_ps += 1739;
    ptp_ns += ptp_ps / 1000;
    ptp_ps %= 1000;
    if (ptp_ns >= 1_000_000_000) begin
      ptp_ns -= 1_000_000_000;
      ptp_sec = (ptp_sec + 1) % (64'd1 << SDR_SEC_W);
    end
    now.sec <= SDR_SEC_W'(ptp_sec);
    now.ns  <= SDR_NS_W'(ptp_ns);
  endfunction

  function automatic void check_outputs();
    sdr_cpu_tx_user_t no_user;

    check_timestamps();

    no_user = '0;
    for (int unsigned p = 0; p < NMAC; p++) begin
      watch(2 * p, 128'(tx_exp[p]), tx_exp[p].tvalid, tx_exp[p].tdata, tx_exp[p].tkeep,
            tx_exp[p].tlast, tx_exp[p].tuser.sof, tx_exp[p].tuser.err, no_user, tx_exp_tready[p]);
      watch(2 * p + 1, 128'(tx_pre[p]), tx_pre[p].tvalid, tx_pre[p].tdata, tx_pre[p].tkeep,
            tx_pre[p].tlast, tx_pre[p].tuser.sof, tx_pre[p].tuser.err, no_user, tx_pre_tready[p]);
    end
    watch(CPU_CTX, 128'(cpu_tx), cpu_tx.tvalid, cpu_tx.tdata, cpu_tx.tkeep, cpu_tx.tlast,
          cpu_tx.tuser.sof, cpu_tx.tuser.err, cpu_tx.tuser, cpu_tx_tready);

    // resume statistics
    for (int unsigned p = 0; p < NMAC; p++) begin
      if (!tx_pre_tready[p] && in_frame[2*p+1]) begin
        if (tx_exp[p].tvalid && tx_exp_tready[p]) express_during_stall++;
        was_stalled_mid[p] = stall_left[p] > 0 || was_stalled_mid[p];
      end else if (tx_pre[p].tvalid && tx_pre_tready[p] && was_stalled_mid[p]) begin
        if (in_frame[2*p+1] || tx_pre[p].tlast) resumed_mid_frame++;
        was_stalled_mid[p] = 1'b0;
      end
    end

    // credits, completions and counters
    for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
      if (eg_credit[ctx]) begin
        credits[ctx]++;
        credits_back[ctx]++;
        if (credits[ctx] > int'(ctx_credits(ctx)) || credits_back[ctx] > beats_sent[ctx]) begin
          fail($sformatf(
               "ctx %0d credit returned for no beat (sent %0d, returned %0d)",
               ctx,
               beats_sent[ctx],
               credits_back[ctx]
               ));
        end
      end
      if (tx_done[ctx]) begin
        done_pulses[ctx]++;
        if (done_pulses[ctx] > frames_done[ctx]) begin
          fail($sformatf(
               "ctx %0d tx_done with no frame finished (%0d done, %0d pulses)",
               ctx,
               frames_done[ctx],
               done_pulses[ctx]
               ));
        end
      end
    end
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (cnt[p].valid) begin
        int found[$];
        if (cnt[p].kind != SDR_EVT_TX || cnt[p].port != SDR_PORT_W'(p)) begin
          fail($sformatf(
               "lane %0d event kind %0d port %0d, expected TX on port %0d",
               p,
               cnt[p].kind,
               cnt[p].port,
               p
               ));
        end
        found = tx_bytes_due[p].find_first_index(x) with (x == int'(cnt[p].bytes));
        if (found.size() == 0) begin
          fail($sformatf("port %0d TX event of %0d bytes matches no finished frame", p, cnt[p].bytes
               ));
        end else begin
          tx_bytes_due[p].delete(found[0]);
          tx_events++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Drive
  // ===========================================================================

  function automatic void drive_inputs();
    int unsigned candidates[$];

    // buffer reads within credits
    for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
      if (beats_q[ctx].size() > 0 && credits[ctx] > 0) candidates.push_back(ctx);
    end
    if (candidates.size() > 0 && $urandom_range(99) < send_pct) begin
      int unsigned ctx;
      ctx = candidates[$urandom_range(candidates.size()-1)];
      rd <= beats_q[ctx].pop_front();
      rd_valid <= 1'b1;
      credits[ctx]--;
      beats_sent[ctx]++;
    end else begin
      rd_valid <= 1'b0;
    end

    // MAC tready, with long stalls on the preemptable side
    for (int unsigned p = 0; p < NMAC; p++) begin
      tx_exp_tready[p] <= !hold_all && $urandom_range(99) < exp_ready_pct;
      if (stall_left[p] > 0) begin
        stall_left[p]--;
        tx_pre_tready[p] <= 1'b0;
      end else if (in_frame[2*p+1] && $urandom_range(99) < stall_start_pct) begin
        stall_left[p] = $urandom_range(stall_min, stall_max);
        stalls_mid_frame++;
        tx_pre_tready[p] <= 1'b0;
      end else begin
        tx_pre_tready[p] <= !hold_all && $urandom_range(99) < pre_ready_pct;
      end
    end
    cpu_tx_tready <= !hold_all && $urandom_range(99) < cpu_ready_pct;
    advance_time();
  endfunction

  task automatic step();
    @(posedge clk);
    cycle++;
    check_outputs();
    drive_inputs();
    if (cycle >= max_cycles) fail($sformatf("watchdog at %0d cycles", max_cycles));
  endtask

  function automatic bit all_sent();
    for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
      if (beats_q[ctx].size() > 0 || expect_q[ctx].size() > 0 || in_frame[ctx]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void final_checks();
    for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
      if (credits[ctx] != int'(ctx_credits(ctx))) begin
        fail($sformatf(
             "ctx %0d holds %0d credits after drain, expected %0d", ctx, credits[ctx], ctx_credits(ctx)));
      end
      if (done_pulses[ctx] != frames_done[ctx]) begin
        fail($sformatf(
             "ctx %0d gave %0d tx_done pulses for %0d frames",
             ctx,
             done_pulses[ctx],
             frames_done[ctx]
             ));
      end
    end
    for (int unsigned p = 0; p < NMAC; p++) begin
      if (ts_due[p].size() != 0) fail($sformatf("port %0d owes %0d timestamps", p, ts_due[p].size()));
    end
    if (ts_events == 0) fail("no egress timestamp taken");
    for (int unsigned p = 0; p < NPORT; p++) begin
      if (tx_bytes_due[p].size() != 0) begin
        fail($sformatf("port %0d has %0d frames without a TX event", p, tx_bytes_due[p].size()));
      end
    end
    if (test_name == "resume") begin
      if (stalls_mid_frame == 0 || express_during_stall == 0 || resumed_mid_frame == 0) begin
        fail($sformatf(
             "resume not exercised: %0d stalls, %0d express beats, %0d resumptions",
             stalls_mid_frame,
             express_during_stall,
             resumed_mid_frame
             ));
      end
    end
  endfunction

  // ===========================================================================
  // Test control
  // ===========================================================================

  initial begin
    rst_n = 1'b1;
    rd_valid = 1'b0;
    rd = '0;
    now = '0;
    ptp_sec = 0;
    ptp_ns = 0;
    ptp_ps = 0;
    ts_events = 0;
    ts_wraps = 0;
    ts_together = 0;
    for (int unsigned p = 0; p < NMAC; p++) ts_start_cycle[p] = '1;
    tx_exp_tready = '0;
    tx_pre_tready = '0;
    cpu_tx_tready = 1'b0;
    #1 rst_n = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "edits";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    for (int unsigned ctx = 0; ctx < NCTX; ctx++) begin
      credits[ctx] = ctx_credits(ctx);
      prev_stalled[ctx] = 1'b0;
    end
    setup(test_name);

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    // hold every MAC for a while so each context FIFO fills to its credits
    if (hold_all) begin
      repeat (300) step();
      hold_all = 1'b0;
    end

    while (!failed && !all_sent()) step();
    send_pct = 0;
    repeat (100) if (!failed) step();
    final_checks();

    if (failed) begin
      $display("TEST FAILED %s egress seed=%0d: %s", test_name, seed, fail_reason);
    end else begin
      $display("TEST PASSED %s egress seed=%0d", test_name, seed);
    end
    $display(
        "SUMMARY cycles %0d, frames %0d, TX events %0d, timestamps %0d (%0d carried, %0d on both sides at once)",
        cycle, frames_made, tx_events, ts_events, ts_wraps, ts_together);
    $display("SUMMARY preemptable stalls %0d, resumptions %0d, express beats in stalls %0d",
             stalls_mid_frame, resumed_mid_frame, express_during_stall);
    $finish;
  end

endmodule
