// =============================================================================
// sdr_sched_tb.sv : unit testbench of the transmission scheduler
// =============================================================================

`timescale 1ps / 1ps

module sdr_sched_tb;

  import sdr_pkg::*;
  import sdr_sched_tb_pkg::*;

  localparam sdr_cfg_t CFG = SDR_CFG_ZONE;
  localparam int NMAC = CFG.num_mac_ports;
  localparam int NPORT = CFG.num_ports;
  localparam int NCTX = CFG.num_ctx;
  localparam int NQ = CFG.num_queues;
  localparam int CPU = CFG.cpu_port;
  localparam int CPU_CTX = 2 * CPU;
  localparam logic [SDR_TTC_W-1:0] TTC_NONE = '1;
  localparam longint SCHED_BASE = 64'h0000_0001_FFFF_0000;
  localparam longint MONO_BASE = 64'h0000_0000_1234_0000;

  // 10 GbE port of the preemption tests
  localparam int PRE_PORT = 8;

  // allowances of the checks, in cycles
  localparam int PRIO_RUN = 8;
  localparam int REACT = 16;
  localparam int GATE_AGE = 16;

  // ===========================================================================
  // Clock and design under test
  // ===========================================================================

  logic                 clk;
  logic                 rst_n;
  sdr_rcfg_t            rcfg;
  sdr_now_t             now;
  logic      [  NQ-1:0] hoq_valid;
  sdr_hoq_t  [  NQ-1:0] hoq;
  sdr_gate_t [NMAC-1:0] gate;
  logic      [NMAC-1:0] pmac_active;
  logic                 deq_valid;
  logic                 deq_ready;
  sdr_deq_t             deq;
  logic      [NCTX-1:0] ctx_idle;
  logic      [NCTX-1:0] tx_done;
  logic      [NMAC-1:0] hold_req;
  logic      [NPORT-1:0] discarded;

  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  sdr_sched #(
      .CFG(sdr_pkg::SDR_CFG_ZONE)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rcfg_i       (rcfg),
      .now_i        (now),
      .hoq_valid_i  (hoq_valid),
      .hoq_i        (hoq),
      .gate_i       (gate),
      .pmac_active_i(pmac_active),
      .deq_valid_o  (deq_valid),
      .deq_ready_i  (deq_ready),
      .deq_o        (deq),
      .ctx_idle_i   (ctx_idle),
      .tx_done_i    (tx_done),
      .hold_req_o   (hold_req),
      .discarded_o  (discarded)
  );

  // A class is settled while it is quiet after a dispatch with its charge
  // and every growth segment folded into the credit.
  for (genvar gp = 0; gp < NPORT; gp++) begin : g_probe
    for (genvar gc = 0; gc < 8; gc++) begin : g_class
      always_comb begin
        bit in_fold;
        in_fold = 1'b0;
        for (int i = 0; i < 3; i++)
        in_fold |= u_dut.g_port[gp].u_port.u_cbs.fold_valid_q[i] &&
              u_dut.g_port[gp].u_port.u_cbs.fold_class_q[i] == 3'(gc);
        rtl_credit[gp][gc] = longint'($signed(u_dut.g_port[gp].u_port.u_cbs.credit_q[gc]));
        rtl_settled[gp][gc] = !u_dut.g_port[gp].u_port.u_cbs.busy_q[gc] &&
            u_dut.g_port[gp].u_port.u_cbs.quiet_q[gc] != '0 &&
            u_dut.g_port[gp].u_port.u_cbs.seg_valid_q[gc] == '0 && !in_fold &&
            !(u_dut.g_port[gp].u_port.u_cbs.hold_valid_q &&
              u_dut.g_port[gp].u_port.u_cbs.hold_class_q == 3'(gc));
      end
    end
  end

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  string                      test_name;
  int unsigned                seed;
  longint                     cycle;
  longint                     watchdog;
  longint                     time_ps;
  longint                     now_ns;
  bit                         running;
  bit                         trace;
  longint unsigned            model_state;

  // queues
  sdr_sched_tb_frame_t        frames           [   NQ] [$];
  bit                         head_visible     [   NQ];
  int                         head_wait        [   NQ];
  int unsigned                next_id;
  int unsigned                pushed;
  int unsigned                dispatched;
  int unsigned                completed;

  // gates, close time in schedule ns, -1 for no close
  bit                         gate_enable      [ NMAC] [8];
  longint                     gate_close       [ NMAC] [8];
  bit                         hold_in          [ NMAC];
  int                         closed_run       [ NMAC] [8];

  // contexts and wires
  sdr_sched_tb_flight_t       flight           [ NCTX] [$];
  bit                         ctx_busy         [ NCTX];
  int                         wire_ctx         [NPORT];
  longint                     wire_free_ps     [NPORT];
  int unsigned                port_seq         [NPORT];
  int                         class_flight     [NPORT] [8] [2];
  int unsigned                class_order      [NPORT] [8] [$];
  int unsigned                pres_low;
  int unsigned                pres_high;

  // dequeue handshake and priority tracking
  int unsigned                ready_pct;
  bit                         pend_valid;
  sdr_deq_t                   pend_deq;
  int                         elig_run         [   NQ];
  int                         hold_run         [ NMAC];
  int unsigned                contended;
  int unsigned                express_over_pre;

  // class map tracking
  logic                 [7:0] map_seen         [ NMAC];
  longint                     map_change       [ NMAC] [8];
  bit                         map_settled      [ NMAC] [8];

  // wire occupancy window
  longint                     win_low_ps;
  longint                     win_high_ps;
  longint                     busy_ps          [NPORT];

  // fit trial
  bit                         trial_on;
  int                         trial_queue;
  longint                     trial_offer;
  bit                         trial_required;
  bit                         trial_done;
  longint                     trial_fit;

  // gate windows of the one_at_a_time and pre_close tests
  bit                         gate_cycling;
  bit                         windows_pre_only;
  bit                         check_pre_close;

  // MAC merge lead, overrun holds and preemptable fragments checked
  int                         mac_lead_bytes;
  int unsigned                overrun_cycles;
  int unsigned                overrun_rises;
  int unsigned                segments_checked;
  int unsigned                resumes;
  int unsigned                hold_cuts;
  bit                         hold_seen        [ NMAC];
  int                         pmac_low_run     [ NMAC];
  longint                     win_reopen       [ NMAC];

  // longest windows given to the design, -1 for a gate that never closes,
  // and the discards seen
  longint                     win_in           [ NMAC] [8];
  longint                     win_hold_in      [ NMAC] [8];
  int unsigned                discards;
  int unsigned                discard_pulses;
  int unsigned                discard_either;
  bit                         periodic_on;
  longint                     periodic_open    [ NMAC] [8];

  // gate list of the preemptable port, repeated every list_cycle ns, with
  // the cycle start and takeover marks of the gate engine
  bit                         list_on;
  longint                     list_base;
  longint                     list_cycle;
  longint                     list_len         [$];
  logic                 [7:0] list_gates       [$];
  longint                     list_round;
  bit                         list_takeover;
  bit                         cycle_mark;
  bit                         takeover_mark;

  // Close search of the gate engine: the time to close of a class of the
  // preemptable port reads 0 for this many cycles after it opens.
  int                         search_cycles;
  bit                         open_seen        [8];
  longint                     opened_cycle     [8];

  // set-and-hold closes and the hold level
  bit                         hold_close_in    [ NMAC] [8];

  // cycles for which a class reads a time to close of 0 that is not final,
  // as before the close search delivers it, and the last request of a queue
  int                         ttc_hide         [ NMAC] [8];
  longint                     req_cycle        [   NQ];
  bit                         hold_drv1        [ NMAC];
  int unsigned                pre_held_starts;
  int unsigned                pre_free_starts;

  // shaper model, credit in microbits
  longint                     cbs_credit       [NPORT] [8];
  longint                     cbs_quiet_end    [NPORT] [8];
  longint                     cbs_sent_bits    [NPORT] [8];
  longint                     cbs_open_ns      [NPORT] [8];
  longint                     cbs_prev_ns;
  int unsigned                cbs_checked;
  bit                         cbs_unsettled    [NPORT] [8];
  int unsigned                cbs_compared;
  longint                     cbs_last_rtl;

  // shaper state of the design, read where its credit holds every fold
  longint                     rtl_credit       [NPORT] [8];
  bit                         rtl_settled      [NPORT] [8];

  // ===========================================================================
  // Reporting
  // ===========================================================================

  task automatic fail(input string reason);
    $display("TEST FAILED %s sched seed=%0d: %s", test_name, seed, reason);
    $finish;
  endtask

  task automatic pass();
    $display("TEST PASSED %s sched seed=%0d", test_name, seed);
    $finish;
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Model randomness comes from its own generator, because the model runs in
  // a process of its own that the seed of the test process does not reach.
  function automatic int unsigned model_rand(input int unsigned low, input int unsigned high);
    model_state ^= model_state << 13;
    model_state ^= model_state >> 7;
    model_state ^= model_state << 17;
    return low + 32'(model_state % 64'(high - low + 1));
  endfunction

  function automatic int port_of_ctx(input int ctx);
    return ctx / 2;
  endfunction

  function automatic int ctx_of(input int port, input int cls);
    if (port == CPU) return CPU_CTX;
    return 2 * port + int'(rcfg.port[port].preempt_map[cls]);
  endfunction

  function automatic longint ps_per_byte(input int port);
    return longint'(rcfg.port[port].ps_per_byte);
  endfunction

  function automatic longint ttc_of(input int port, input int cls);
    if (gate_close[port][cls] < 0) return -1;
    return gate_close[port][cls] - now_ns;
  endfunction

  function automatic bit gate_is_open(input int port, input int cls);
    if (port == CPU) return 1'b1;
    return gate_enable[port][cls] && (gate_close[port][cls] < 0 || now_ns < gate_close[port][cls]);
  endfunction

  function automatic int queued(input int port);
    int total;
    total = 0;
    for (int c = 0; c < 8; c++) total += frames[8*port+c].size();
    return total;
  endfunction

  function automatic int in_flight(input int port);
    if (port == CPU) return flight[CPU_CTX].size();
    return flight[2*port].size() + flight[2*port+1].size();
  endfunction

  task automatic push_frame(input int queue, input int unsigned len, input bit vlan_tagged,
                            input bit rtag_push, input bit rtag_pop);
    sdr_sched_tb_frame_t frame;
    frame.id = next_id;
    frame.len = len;
    frame.vlan_tagged = vlan_tagged;
    frame.rtag_push = rtag_push;
    frame.rtag_pop = rtag_pop;
    next_id++;
    pushed++;
    if (frames[queue].size() == 0) head_wait[queue] = 1;
    frames[queue].push_back(frame);
  endtask

  task automatic push_random(input int queue, input int unsigned low, input int unsigned high);
    int unsigned edit;
    edit = $urandom_range(0, 5);
    push_frame(queue, rand_range(low, high), edit[0], edit == 2, edit == 4);
  endtask

  task automatic gates_all_open();
    for (int p = 0; p < NMAC; p++) begin
      for (int c = 0; c < 8; c++) begin
        gate_enable[p][c] = 1'b1;
        gate_close[p][c]  = -1;
      end
    end
  endtask

  // ===========================================================================
  // Dequeue checks and acceptance
  // ===========================================================================

  task automatic check_request();
    int port, cls, ctx, side;
    bit hold_block;
    port = int'(deq.queue) / 8;
    cls  = int'(deq.queue) % 8;
    ctx  = int'(deq.ctx);
    if (port >= NPORT || ctx >= NCTX)
      fail($sformatf("dequeue out of range q=%0d ctx=%0d", port, ctx));
    if (deq.discard) return;
    req_cycle[deq.queue] = cycle;

    // context of the queue
    if (port == CPU) begin
      if (ctx != CPU_CTX) fail($sformatf("CPU queue %0d dequeued on context %0d", deq.queue, ctx));
    end else begin
      if (port_of_ctx(ctx) != port)
        fail($sformatf("queue %0d dequeued on context %0d of another port", deq.queue, ctx));
      side = ctx % 2;
      if (map_settled[port][cls] && side != int'(rcfg.port[port].preempt_map[cls]))
        fail($sformatf(
             "port %0d class %0d on side %0d against map %02h",
             port,
             cls,
             side,
             rcfg.port[port].preempt_map
             ));
    end

    // strict priority over the classes that stayed eligible
    for (int c = 0; c < 8; c++) begin
      int other;
      other = 8 * port + c;
      if (c == cls || elig_run[other] < PRIO_RUN) continue;
      if (port == CPU || !pmac_active[port] || (ctx_of(port, c) == ctx)) begin
        if (c > cls)
          fail($sformatf(
               "port %0d class %0d started while class %0d waited %0d cycles",
               port,
               cls,
               c,
               elig_run[other]
               ));
        contended++;
      end else if (ctx % 2 == 1 && ctx_of(port, c) == 2 * port) begin
        fail($sformatf(
             "port %0d preemptable class %0d started while express class %0d waited", port, cls, c
             ));
      end
    end
    hold_block = port != CPU && ctx % 2 == 1 && pmac_active[port] && hold_run[port] >= PRIO_RUN;
    if (hold_block) fail($sformatf("port %0d preemptable class %0d started under hold", port, cls));
    if (port != CPU && ctx % 2 == 1 && pmac_active[port]) begin
      if (hold_req[port]) pre_held_starts++;
      else pre_free_starts++;
    end
    cbs_dispatch(port, cls);
  endtask

  // ===========================================================================
  // Shaper model
  // ===========================================================================

  // The dispatch decision is taken up to an arbitration round before the
  // request is seen, so the credit check allows that many cycles of growth.
  function automatic longint cbs_tolerance(input int port, input int cls);
    return longint'(rcfg.port[port].idle_slope[cls]) * CBS_SLACK_CYCLES * CLK_PS / 1000 + 4096;
  endfunction

  // The cycle that ended spans cbs_prev_ns to now_ns, and a hold after a
  // dispatch ends inside it at cbs_quiet_end.
  task automatic cbs_step();
    longint elapsed, from_ns;
    for (int p = 0; p < NPORT; p++) begin
      for (int c = 0; c < 8; c++) begin
        longint grow;
        bit open;
        if (!rcfg.port[p].cbs_en[c]) begin
          cbs_credit[p][c] = 0;
          continue;
        end
        open = (p == CPU) ? 1'b1 : gate[p].open[c];
        elapsed = now_ns - cbs_prev_ns;
        if (open && time_ps >= win_low_ps && time_ps < win_high_ps) cbs_open_ns[p][c] += elapsed;
        from_ns = (cbs_quiet_end[p][c] > cbs_prev_ns) ? cbs_quiet_end[p][c] : cbs_prev_ns;
        if (!open || now_ns <= from_ns) continue;
        grow = longint'(rcfg.port[p].idle_slope[c]) * (now_ns - from_ns);
        if (hoq_valid[8*p+c]) cbs_credit[p][c] = cbs_clip(cbs_credit[p][c] + grow);
        else if (cbs_credit[p][c] > 0) cbs_credit[p][c] = 0;
        else begin
          cbs_credit[p][c] += grow;
          if (cbs_credit[p][c] > 0) cbs_credit[p][c] = 0;
        end
      end
    end
    cbs_prev_ns = now_ns;
  endtask

  function automatic longint cbs_clip(input longint credit);
    if (credit > CBS_CREDIT_MAX) return CBS_CREDIT_MAX;
    if (credit < CBS_CREDIT_MIN) return CBS_CREDIT_MIN;
    return credit;
  endfunction

  // Once per dispatch, the credit of the design is compared with the model
  // while both hold it over the transmission.
  task automatic cbs_compare();
    for (int p = 0; p < NPORT; p++) begin
      for (int c = 0; c < 8; c++) begin
        longint diff;
        if (!cbs_unsettled[p][c] || !rtl_settled[p][c] || !rcfg.port[p].cbs_en[c]) continue;
        if (now_ns >= cbs_quiet_end[p][c]) continue;
        cbs_unsettled[p][c] = 1'b0;
        diff = rtl_credit[p][c] - cbs_credit[p][c];
        if (diff < 0) diff = -diff;
        if (diff > cbs_tolerance(p, c))
          fail($sformatf(
               "port %0d class %0d credit %0d microbits against %0d in the model",
               p,
               c,
               rtl_credit[p][c],
               cbs_credit[p][c]
               ));
        cbs_last_rtl = rtl_credit[p][c];
        cbs_compared++;
      end
    end
  endtask

  task automatic cbs_dispatch(input int port, input int cls);
    longint len_e, tx, slope;
    if (!rcfg.port[port].cbs_en[cls]) return;
    if (frames[8*port+cls].size() == 0) return;
    len_e = edited_len(frames[8*port+cls][0], rcfg.port[port].vlan_strip);
    tx = tx_ns(len_e, ps_per_byte(port));
    slope = longint'(rcfg.port[port].idle_slope[cls]);
    if (cbs_credit[port][cls] < -cbs_tolerance(port, cls))
      fail($sformatf(
           "port %0d shaped class %0d started with credit %0d microbits",
           port,
           cls,
           cbs_credit[port][cls]
           ));
    cbs_credit[port][cls] =
        cbs_clip(cbs_credit[port][cls] + slope * tx - 8_000_000 * (len_e + SDR_WIRE_OVERHEAD));
    cbs_quiet_end[port][cls] = now_ns + tx;
    cbs_unsettled[port][cls] = 1'b1;
    if (time_ps >= win_low_ps && time_ps < win_high_ps)
      cbs_sent_bits[port][cls] += 8 * (len_e + SDR_WIRE_OVERHEAD);
    cbs_checked++;
  endtask

  task automatic accept();
    sdr_sched_tb_frame_t  frame;
    sdr_sched_tb_flight_t rec;
    int port, cls, ctx, queue, side, pres;
    longint fit, ttc;
    queue = int'(deq.queue);
    port  = queue / 8;
    cls   = queue % 8;
    ctx   = int'(deq.ctx);
    if (trace)
      $display(
          "%0d dequeue q=%0d ctx=%0d ttc=%0d waited %0d",
          cycle,
          queue,
          ctx,
          ttc_of(
              port, cls
          ),
          elig_run[queue]
      );
    if (!hoq_valid[queue]) fail($sformatf("dequeue of queue %0d without a valid head", queue));
    if (!ctx_idle[ctx]) fail($sformatf("dequeue on busy context %0d", ctx));
    if (frames[queue].size() == 0) fail($sformatf("dequeue of empty queue %0d", queue));
    frame = frames[queue].pop_front();
    side = (port == CPU) ? 0 : ctx % 2;
    if (deq.discard) begin
      check_discard(port, cls, side, frame);
      head_visible[queue] = 1'b0;
      head_wait[queue] = model_rand(2, 5);
      return;
    end
    if (window_verdict(port, cls, side, edited_len(frame, rcfg.port[port].vlan_strip)) == TOO_LONG)
      fail($sformatf("port %0d class %0d frame %0d dispatched, longer than every window", port,
                     cls, frame.id));

    // gate and fit at the handshake
    rec.len_e = edited_len(frame, rcfg.port[port].vlan_strip);
    rec.close_ns = -1;
    if (port != CPU) begin
      if (closed_run[port][cls] >= GATE_AGE)
        fail($sformatf(
             "port %0d class %0d dispatched under a gate closed %0d cycles",
             port,
             cls,
             closed_run[port][cls]
             ));
      ttc = ttc_of(port, cls);
      rec.close_ns = gate_close[port][cls];
      if (ttc >= 0 && gate[port].ttc[cls] != TTC_NONE) begin
        fit = DISPATCH_NS + longint'(rcfg.port[port].tx_latency_ns);
        if (pmac_active[port] && side == 1 && hold_close_in[port][cls]) begin
          fit +=
              tx_ns((rec.len_e < NONBLOCK_BYTES) ? rec.len_e : NONBLOCK_BYTES, ps_per_byte(port));
        end else begin
          fit += tx_ns(rec.len_e, ps_per_byte(port));
        end
        if (pmac_active[port] && side == 0 && flight[2*port+1].size() != 0 && !hold_in[port])
          fit += tx_ns(NONBLOCK_BYTES, ps_per_byte(port));
        if (fit > ttc + MARGIN_NS)
          fail($sformatf(
               "port %0d class %0d len %0d L_e %0d dispatched with ttc %0d ns, needs %0d ns",
               port,
               cls,
               frame.len,
               rec.len_e,
               ttc,
               fit
               ));
      end
    end

    // side of the class
    if (port != CPU && class_flight[port][cls][1-side] != 0)
      fail($sformatf(
           "port %0d class %0d dispatched on side %0d while in flight on the other", port, cls, side
           ));
    if (port != CPU && side == 0 && pmac_active[port] && wire_ctx[port] == 2 * port + 1)
      express_over_pre++;

    // record the flight
    pres = model_rand(pres_low, pres_high);
    rec.id = frame.id;
    rec.queue = queue;
    rec.ctx = ctx;
    rec.cls = cls;
    rec.seq = port_seq[port];
    rec.dispatch_ps = time_ps;
    rec.read_ps = time_ps + (pres + 2) * CLK_PS;
    rec.present_ps = time_ps + pres * CLK_PS + 1000 * longint'(rcfg.port[port].tx_latency_ns);
    rec.started = 1'b0;
    rec.paused = 1'b0;
    rec.seg_start_ps = 0;
    rec.end_ps = 0;
    rec.remaining_ps = 0;
    rec.pmac = (port == CPU) ? 1'b0 : pmac_active[port];
    rec.seg_close_ns = -1;
    rec.done = 1'b0;
    flight[ctx].push_back(rec);
    port_seq[port]++;
    class_flight[port][cls][side]++;
    class_order[port][cls].push_back(frame.id);
    ctx_busy[ctx] = 1'b1;
    head_visible[queue] = 1'b0;
    head_wait[queue] = model_rand(2, 5);
    dispatched++;
    if (trial_on && queue == trial_queue) trial_done = 1'b1;
  endtask

  // ===========================================================================
  // Discards
  // ===========================================================================

  // A head is too long when the dispatch latency, TX_LATENCY, 64 ns for the
  // age of the time to close and its transmission exceed the longest window
  // of its class. It must be discarded when it is too long even without the
  // 64 ns, and may go either way in between. A band of 4 ns covers the
  // rounding of the transmission time.
  localparam longint WINDOW_AGE_NS = 64;
  localparam longint WINDOW_BAND_NS = 4;

  typedef enum int {
    FITS,
    TOO_LONG,
    EITHER
  } window_verdict_e;

  function automatic window_verdict_e window_verdict(input int port, input int cls, input int side,
                                                     input int unsigned len_e);
    longint base, need, part;
    window_verdict_e full, partial;
    if (port == CPU || win_in[port][cls] < 0 || win_in[port][cls] == 0) return FITS;
    base = DISPATCH_NS + longint'(rcfg.port[port].tx_latency_ns) + WINDOW_AGE_NS;
    need = base + tx_ns(len_e, ps_per_byte(port));
    if (need - WINDOW_AGE_NS > win_in[port][cls] + WINDOW_BAND_NS) full = TOO_LONG;
    else if (need >= win_in[port][cls] - WINDOW_BAND_NS) full = EITHER;
    else full = FITS;
    if (full == FITS || !pmac_active[port] || side != 1) return full;
    if (win_hold_in[port][cls] < 0) return FITS;
    part = base + tx_ns((len_e < NONBLOCK_BYTES) ? len_e : NONBLOCK_BYTES, ps_per_byte(port));
    if (part - WINDOW_AGE_NS > win_hold_in[port][cls] + WINDOW_BAND_NS) partial = TOO_LONG;
    else if (part >= win_hold_in[port][cls] - WINDOW_BAND_NS) partial = EITHER;
    else partial = FITS;
    if (partial == FITS) return FITS;
    return (full == TOO_LONG && partial == TOO_LONG) ? TOO_LONG : EITHER;
  endfunction

  task automatic check_discard(input int port, input int cls, input int side,
                               input sdr_sched_tb_frame_t frame);
    int unsigned len_e;
    window_verdict_e verdict;
    len_e = edited_len(frame, rcfg.port[port].vlan_strip);
    verdict = window_verdict(port, cls, side, len_e);
    if (trace) $display("%0d discard port %0d class %0d L_e %0d", cycle, port, cls, len_e);
    if (verdict == FITS)
      fail($sformatf(
           "port %0d class %0d frame %0d of L_e %0d discarded, fits a window of %0d ns",
           port,
           cls,
           frame.id,
           len_e,
           win_in[port][cls]
           ));
    if (verdict == EITHER) discard_either++;
    discards++;
  endtask

  // ===========================================================================
  // Wire model
  // ===========================================================================

  task automatic add_busy(input int port, input longint seg_low, input longint seg_high);
    longint low, high;
    low  = (seg_low > win_low_ps) ? seg_low : win_low_ps;
    high = (seg_high < win_high_ps) ? seg_high : win_high_ps;
    if (high > low) busy_ps[port] += high - low;
  endtask

  task automatic finish_frame(input int port, input int ctx);
    sdr_sched_tb_flight_t rec;
    int side;
    rec  = flight[ctx].pop_front();
    side = (port == CPU) ? 0 : ctx % 2;
    add_busy(port, rec.seg_start_ps, rec.end_ps);
    if (!rec.done) tx_done[ctx] <= 1'b1;
    if (rec.pmac && side == 1) check_segment(port, rec, rec.end_ps);
    completed++;
    class_flight[port][rec.cls][side]--;
    if (class_order[port][rec.cls].size() == 0 || class_order[port][rec.cls][0] != rec.id)
      fail($sformatf("port %0d class %0d frame %0d left out of order", port, rec.cls, rec.id));
    void'(class_order[port][rec.cls].pop_front());
    if ((!rec.pmac || (check_pre_close && side == 0)) && rec.close_ns >= 0) begin
      longint end_ns;
      end_ns = SCHED_BASE + (rec.end_ps + 999) / 1000;
      if (end_ns > rec.close_ns + MARGIN_NS)
        fail($sformatf(
             "port %0d class %0d frame %0d on the wire %0d ns past its gate close",
             port,
             rec.cls,
             rec.id,
             end_ns - rec.close_ns
             ));
    end
    wire_ctx[port] = -1;
    wire_free_ps[port] = rec.end_ps;
  endtask

  task automatic start_frame(input int port, input int ctx);
    sdr_sched_tb_flight_t rec;
    rec = flight[ctx][0];
    if (rec.paused) begin
      // the new fragment adds a preamble, and the cut one its mCRC and gap
      rec.paused = 1'b0;
      rec.seg_start_ps = time_ps;
      rec.end_ps = time_ps + rec.remaining_ps + 1000 * tx_ns(0, ps_per_byte(port));
      resumes++;
    end else begin
      rec.started = 1'b1;
      rec.seg_start_ps = (rec.present_ps > wire_free_ps[port]) ? rec.present_ps : wire_free_ps[port];
      rec.end_ps = rec.seg_start_ps + 1000 * tx_ns(rec.len_e, ps_per_byte(port));
    end
    rec.seg_close_ns = segment_close(port, rec);
    flight[ctx][0] = rec;
    wire_ctx[port] = ctx;
  endtask

  function automatic bit waiting(input int ctx);
    return flight[ctx].size() != 0 && (!flight[ctx][0].started || flight[ctx][0].paused) &&
        flight[ctx][0].present_ps <= time_ps;
  endfunction

  task automatic wire_step(input int port);
    int express, pre;
    express = (port == CPU) ? CPU_CTX : 2 * port;
    pre = (port == CPU) ? -1 : 2 * port + 1;

    if (wire_ctx[port] >= 0 && time_ps >= flight[wire_ctx[port]][0].end_ps)
      finish_frame(port, wire_ctx[port]);

    // Express preempts a preemptable frame at once. A hold stops it once 60
    // bytes of the fragment are out, unless fewer than 64 would be left.
    if (pre >= 0 && pmac_active[port] && wire_ctx[port] == pre &&
        (waiting(express) || (hold_req[port] && hold_cut_legal(port, flight[pre][0])))) begin
      sdr_sched_tb_flight_t rec;
      rec = flight[pre][0];
      add_busy(port, rec.seg_start_ps, time_ps);
      check_segment(port, rec, time_ps);
      if (!waiting(express)) hold_cuts++;
      rec.paused = 1'b1;
      rec.remaining_ps = rec.end_ps - time_ps;
      flight[pre][0] = rec;
      wire_ctx[port] = -1;
      wire_free_ps[port] = time_ps;
    end

    if (wire_ctx[port] < 0) begin
      if (pre < 0) begin
        if (waiting(express)) start_frame(port, express);
      end else if (pmac_active[port]) begin
        if (waiting(express)) start_frame(port, express);
        else if (waiting(pre) && !hold_req[port]) start_frame(port, pre);
      end else begin
        // one frame at a time in dispatch order
        int first;
        first = -1;
        if (flight[pre].size() != 0 && flight[pre][0].paused) first = pre;
        else if (flight[express].size() != 0 && flight[pre].size() != 0)
          first = (flight[express][0].seq < flight[pre][0].seq) ? express : pre;
        else if (flight[express].size() != 0) first = express;
        else if (flight[pre].size() != 0) first = pre;
        if (first >= 0 && (flight[first][0].paused || waiting(first))) start_frame(port, first);
      end
    end
  endtask

  function automatic bit hold_cut_legal(input int port, input sdr_sched_tb_flight_t rec);
    longint rate;
    rate = ps_per_byte(port);
    return time_ps - rec.seg_start_ps >= 68 * rate && rec.end_ps - time_ps >= 64 * rate;
  endfunction

  // close in force when a fragment starts, -1 for none, -2 for a closed gate
  function automatic longint segment_close(input int port, input sdr_sched_tb_flight_t rec);
    if (port == CPU) return -1;
    if (!gate_enable[port][rec.cls]) return -2;
    return gate_close[port][rec.cls];
  endfunction

  // Every fragment of a preemptable frame must start under an open gate of
  // its class and end before that gate closes.
  task automatic check_segment(input int port, input sdr_sched_tb_flight_t rec,
                               input longint end_ps);
    longint end_ns;
    if (!check_pre_close) return;
    segments_checked++;
    if (rec.seg_close_ns == -2)
      fail($sformatf(
           "port %0d class %0d frame %0d fragment started at %0d ns under a closed gate",
           port,
           rec.cls,
           rec.id,
           SCHED_BASE + rec.seg_start_ps / 1000
           ));
    if (rec.seg_close_ns < 0) return;
    end_ns = SCHED_BASE + (end_ps + 999) / 1000;
    if (end_ns > rec.seg_close_ns + MARGIN_NS)
      fail($sformatf(
           "port %0d class %0d frame %0d fragment on the wire %0d ns past its gate close",
           port,
           rec.cls,
           rec.id,
           end_ns - rec.seg_close_ns
           ));
  endtask

  // A MAC with a lead takes the last beat of a frame once no more than that
  // many bytes wait for its wire.
  task automatic early_done();
    if (mac_lead_bytes == 0) return;
    for (int x = 0; x < NCTX; x++) begin
      sdr_sched_tb_flight_t rec;
      longint left_ps;
      if (x % 2 == 0 || x == CPU_CTX || flight[x].size() == 0) continue;
      rec = flight[x][0];
      if (!rec.started || rec.done || tx_done[x]) continue;
      left_ps = rec.paused ? rec.remaining_ps : rec.end_ps - time_ps;
      if (left_ps > longint'(mac_lead_bytes) * ps_per_byte(port_of_ctx(x))) continue;
      rec.done = 1'b1;
      flight[x][0] = rec;
      tx_done[x] <= 1'b1;
    end
  endtask

  // The read engine is done with the newest frame once its reads are issued,
  // which needs room in the context FIFO for the bytes not yet sent.
  function automatic bit ctx_free(input int ctx);
    int last;
    longint unsent, rate;
    last = flight[ctx].size() - 1;
    if (last < 0) return 1'b1;
    if (time_ps < flight[ctx][last].read_ps) return 1'b0;
    rate   = ps_per_byte(port_of_ctx(ctx));
    unsent = 0;
    for (int i = 0; i <= last; i++) begin
      longint left;
      if (!flight[ctx][i].started) left = flight[ctx][i].len_e;
      else if (flight[ctx][i].paused) left = flight[ctx][i].remaining_ps / rate - SDR_WIRE_OVERHEAD;
      else left = (flight[ctx][i].end_ps - time_ps) / rate - SDR_WIRE_OVERHEAD;
      if (left > 0) unsent += (left + SDR_BEAT_BYTES - 1) / SDR_BEAT_BYTES;
    end
    return unsent <= longint'(CFG.eg_fifo_beats);
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  task automatic update_runs();
    for (int q = 0; q < NQ; q++) begin
      int port, cls;
      bit ok;
      port = q / 8;
      cls  = q % 8;
      ok   = hoq_valid[q] && ctx_idle[ctx_of(port, cls)];
      if (rcfg.port[port].cbs_en[cls])
        ok = ok && now_ns >= cbs_quiet_end[port][cls] && cbs_credit[port][cls] >= cbs_tolerance(
            port, cls
        );
      if (port != CPU)
        ok = ok && gate[port].open[cls] && gate[port].ttc[cls] == TTC_NONE && map_settled[port][cls];
      elig_run[q] = ok ? elig_run[q] + 1 : 0;
    end
    for (int p = 0; p < NMAC; p++) begin
      hold_run[p] = hold_req[p] ? hold_run[p] + 1 : 0;
      for (int c = 0; c < 8; c++) closed_run[p][c] = gate[p].open[c] ? 0 : closed_run[p][c] + 1;
    end
  endtask

  task automatic update_map();
    for (int p = 0; p < NMAC; p++) begin
      for (int c = 0; c < 8; c++) begin
        if (rcfg.port[p].preempt_map[c] != map_seen[p][c]) begin
          map_settled[p][c] = 1'b0;
          map_change[p][c]  = cycle;
        end
        if (!map_settled[p][c] && cycle >= map_change[p][c] + GATE_AGE &&
            class_flight[p][c][0] == 0 && class_flight[p][c][1] == 0 &&
            !(deq_valid && int'(deq.queue) == 8 * p + c))
          map_settled[p][c] = 1'b1;
      end
      map_seen[p] = rcfg.port[p].preempt_map;
    end
  endtask

  task automatic drive();
    for (int q = 0; q < NQ; q++) begin
      sdr_hoq_t head;
      head = '0;
      if (frames[q].size() != 0) begin
        head.len = SDR_LEN_W'(frames[q][0].len);
        head.vlan_tagged = frames[q][0].vlan_tagged;
        head.rtag_push = frames[q][0].rtag_push;
        head.rtag_pop = frames[q][0].rtag_pop;
      end
      hoq_valid[q] <= head_visible[q];
      hoq[q] <= head;
    end
    for (int p = 0; p < NMAC; p++) begin
      sdr_gate_t g;
      g.hold = hold_in[p];
      g.hold_close = '0;
      g.takeover = (p == PRE_PORT) && takeover_mark;
      g.cycle_start = (p == PRE_PORT) && cycle_mark;
      for (int c = 0; c < 8; c++) begin
        longint ttc;
        g.open[c] = gate_is_open(p, c);
        g.hold_close[c] = hold_close_in[p][c];
        g.ttc_final[c] = g.open[c] && ttc_hide[p][c] == 0;
        ttc = ttc_of(p, c);
        if (ttc_hide[p][c] > 0) g.ttc[c] = '0;
        else if (ttc < 0) g.ttc[c] = TTC_NONE;
        else if (ttc >= longint'(TTC_NONE)) g.ttc[c] = TTC_NONE - 1;
        else g.ttc[c] = SDR_TTC_W'(ttc);
        if (p == PRE_PORT && g.open[c] && cycle - opened_cycle[c] < search_cycles) g.ttc[c] = '0;
        g.window[c] = (win_in[p][c] < 0) ? '1 : SDR_WIN_W'(win_in[p][c]);
        g.hold_window[c] = (win_hold_in[p][c] < 0) ? '1 : SDR_WIN_W'(win_hold_in[p][c]);
      end
      gate[p] <= g;
    end
    for (int x = 0; x < NCTX; x++) ctx_idle[x] <= !ctx_busy[x];
    now.sched <= SDR_TIME_W'(now_ns);
    now.mono <= SDR_TIME_W'(now_ns - SCHED_BASE + MONO_BASE);
    now.sec <= SDR_SEC_W'(now_ns / 1_000_000_000);
    now.ns <= SDR_NS_W'(now_ns % 1_000_000_000);
    now.step <= 1'b0;
    deq_ready <= (model_rand(0, 99) < ready_pct);
  endtask

  // The model steps on the rising edge, and tests act on the falling edge
  // between two steps.
  always @(posedge clk) step();

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic step();
    cycle++;
    if (cycle > watchdog) fail($sformatf("watchdog at cycle %0d", cycle));

    // handshake of the cycle that ended
    update_runs();
    cbs_step();
    cbs_compare();
    for (int p = 0; p < NMAC; p++) begin
      if (!rst_n && hold_req[p]) fail($sformatf("port %0d hold request high in reset", p));
      if (running && cycle > 4 && hold_drv1[p] && !hold_req[p])
        fail($sformatf("port %0d hold request low under a gate hold", p));
      if (running && cycle > 4 && hold_req[p] && !hold_drv1[p]) begin
        if (pmac_low_run[p] > 4)
          fail($sformatf("port %0d overrun hold without active preemption", p));
        overrun_cycles++;
        if (!hold_seen[p]) overrun_rises++;
      end
      hold_seen[p] = hold_req[p];
      pmac_low_run[p] = pmac_active[p] ? 0 : pmac_low_run[p] + 1;
    end
    if (running) begin
      if (pend_valid && !(deq_valid && deq == pend_deq))
        fail("dequeue request withdrawn or changed before acceptance");
      if (deq_valid && !pend_valid) check_request();
      if (deq_valid && deq_ready) accept();
      pend_valid = deq_valid && !deq_ready;
      pend_deq   = deq;
    end

    if (running) for (int p = 0; p < NPORT; p++) discard_pulses += int'(discarded[p]);

    // model of the next cycle
    time_ps += CLK_PS;
    now_ns = SCHED_BASE + time_ps / 1000;
    for (int x = 0; x < NCTX; x++) tx_done[x] <= 1'b0;
    for (int p = 0; p < NPORT; p++) wire_step(p);
    early_done();
    for (int x = 0; x < NCTX; x++) if (ctx_busy[x] && ctx_free(x)) ctx_busy[x] = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      if (!head_visible[q] && frames[q].size() != 0) begin
        if (head_wait[q] > 0) head_wait[q]--;
        if (head_wait[q] == 0) head_visible[q] = 1'b1;
      end
    end
    if (gate_cycling) step_windows();
    if (periodic_on) step_periodic();
    if (list_on) step_list();
    for (int c = 0; c < 8; c++) begin
      if (gate_is_open(PRE_PORT, c) && !open_seen[c]) opened_cycle[c] = cycle;
      open_seen[c] = gate_is_open(PRE_PORT, c);
    end
    update_map();
    if (trial_on && !trial_done && cycle == trial_offer + REACT)
      trial_required = trial_fit <= ttc_of(trial_queue / 8, trial_queue % 8) - MARGIN_NS;
    drive();
    cycle_mark = 1'b0;
    takeover_mark = 1'b0;
    for (int p = 0; p < NMAC; p++) begin
      hold_drv1[p] = hold_in[p];
      for (int c = 0; c < 8; c++) if (ttc_hide[p][c] > 0) ttc_hide[p][c]--;
    end
  endtask

  task automatic run(input int cycles);
    repeat (cycles) tick();
  endtask

  task automatic drain(input int limit);
    int waited;
    waited = 0;
    gates_all_open();
    for (int p = 0; p < NMAC; p++) begin
      hold_in[p] = 1'b0;
      for (int c = 0; c < 8; c++) begin
        win_in[p][c] = -1;
        win_hold_in[p][c] = -1;
      end
    end
    while (completed + discards != pushed) begin
      tick();
      waited++;
      if (waited > limit) begin
        string where;
        where = "";
        for (int q = 0; q < NQ; q++)
        if (frames[q].size() != 0) where = {where, $sformatf(" q%0d:%0d", q, frames[q].size())};
        for (int x = 0; x < NCTX; x++)
        if (flight[x].size() != 0)
          where = {
            where,
            $sformatf(
                " ctx%0d:%0d(%0d%0d %0d %0d)",
                x,
                flight[x].size(),
                flight[x][0].started,
                flight[x][0].paused,
                flight[x][0].present_ps - time_ps,
                wire_ctx[x/2]
            )
          };
        fail($sformatf(
             "%0d of %0d frames left after drain:%s", pushed - completed - discards, pushed, where
             ));
      end
    end
    run(20);
    if (dispatched + discards != pushed)
      fail($sformatf("%0d dispatched and %0d discarded of %0d", dispatched, discards, pushed));
    if (discard_pulses != discards)
      fail($sformatf("%0d discard reports for %0d discards", discard_pulses, discards));
    for (int x = 0; x < NCTX; x++) if (flight[x].size() != 0) fail("frame left in flight");
  endtask

  // ===========================================================================
  // Configuration and reset
  // ===========================================================================

  task automatic configure();
    rcfg = '0;
    rcfg.max_frame_len = 12'd1522;
    rcfg.rtag_etype = SDR_RTAG_ETYPE_DEFAULT;
    rcfg.pool_limit = '1;
    for (int p = 0; p < NPORT; p++) begin
      rcfg.port[p].egress_limit  = '1;
      rcfg.port[p].ingress_limit = '1;
      for (int c = 0; c < 8; c++) rcfg.port[p].class_limit[c] = '1;
      rcfg.port[p].ps_per_byte = CFG.port_10g[p] ? 16'd800 : 16'd8000;
    end
  endtask

  task automatic reset_all();
    cycle = 0;
    time_ps = 0;
    now_ns = SCHED_BASE;
    running = 1'b0;
    next_id = 0;
    pushed = 0;
    dispatched = 0;
    completed = 0;
    pend_valid = 1'b0;
    pend_deq = '0;
    contended = 0;
    express_over_pre = 0;
    trial_on = 1'b0;
    trial_done = 1'b0;
    trial_required = 1'b0;
    gate_cycling = 1'b0;
    windows_pre_only = 1'b0;
    check_pre_close = 1'b0;
    mac_lead_bytes = 0;
    overrun_cycles = 0;
    overrun_rises = 0;
    segments_checked = 0;
    resumes = 0;
    hold_cuts = 0;
    win_low_ps = 0;
    win_high_ps = 0;
    for (int q = 0; q < NQ; q++) begin
      frames[q].delete();
      head_visible[q] = 1'b0;
      head_wait[q] = 0;
      elig_run[q] = 0;
      req_cycle[q] = -1;
    end
    for (int x = 0; x < NCTX; x++) begin
      flight[x].delete();
      ctx_busy[x] = 1'b0;
    end
    for (int p = 0; p < NPORT; p++) begin
      wire_ctx[p] = -1;
      wire_free_ps[p] = 0;
      port_seq[p] = 0;
      busy_ps[p] = 0;
      for (int c = 0; c < 8; c++) begin
        class_flight[p][c][0] = 0;
        class_flight[p][c][1] = 0;
        class_order[p][c].delete();
      end
    end
    pre_held_starts = 0;
    pre_free_starts = 0;
    discards = 0;
    discard_pulses = 0;
    discard_either = 0;
    periodic_on = 1'b0;
    for (int p = 0; p < NMAC; p++) for (int c = 0; c < 8; c++) periodic_open[p][c] = 0;
    list_on = 1'b0;
    list_takeover = 1'b0;
    cycle_mark = 1'b0;
    takeover_mark = 1'b0;
    search_cycles = 0;
    for (int c = 0; c < 8; c++) begin
      open_seen[c] = 1'b0;
      opened_cycle[c] = 0;
    end
    cbs_checked = 0;
    cbs_compared = 0;
    cbs_prev_ns = SCHED_BASE;
    for (int p = 0; p < NPORT; p++) begin
      for (int c = 0; c < 8; c++) begin
        cbs_credit[p][c] = 0;
        cbs_quiet_end[p][c] = 0;
        cbs_unsettled[p][c] = 1'b0;
        cbs_sent_bits[p][c] = 0;
        cbs_open_ns[p][c] = 0;
      end
    end
    for (int p = 0; p < NMAC; p++) begin
      hold_in[p]   = 1'b0;
      hold_drv1[p] = 1'b0;
      hold_seen[p] = 1'b0;
      pmac_low_run[p] = 0;
      for (int c = 0; c < 8; c++) hold_close_in[p][c] = 1'b0;
      for (int c = 0; c < 8; c++) ttc_hide[p][c] = 0;
      for (int c = 0; c < 8; c++) begin
        win_in[p][c] = -1;
        win_hold_in[p][c] = -1;
      end
      hold_run[p] = 0;
      map_seen[p] = rcfg.port[p].preempt_map;
      for (int c = 0; c < 8; c++) begin
        closed_run[p][c]  = 0;
        map_settled[p][c] = 1'b1;
        map_change[p][c]  = 0;
      end
    end

    rst_n = 1'b1;
    hoq_valid = '0;
    hoq = '0;
    gate = '0;
    ctx_idle = '1;
    tx_done = '0;
    deq_ready = 1'b0;
    now = '0;
    now.sched = SDR_TIME_W'(SCHED_BASE);
    now.mono = SDR_TIME_W'(MONO_BASE);
    #1 rst_n = 1'b0;
    repeat (8) tick();
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    run(4);
  endtask

  // ===========================================================================
  // Test: priority
  // ===========================================================================

  task automatic test_priority();
    watchdog  = 100_000;
    ready_pct = 85;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = 16'($urandom_range(0, 200));
      rcfg.port[p].preempt_map = 8'($urandom());
      rcfg.port[p].vlan_strip = $urandom_range(0, 1);
      pmac_active[p] = $urandom_range(0, 1);
    end
    reset_all();
    gates_all_open();

    repeat (55_000) begin
      tick();
      if ($urandom_range(0, 59) == 0) begin
        int port;
        port = $urandom_range(0, NPORT - 1);
        if (queued(port) < 12) begin
          repeat ($urandom_range(
              1, 4
          )) begin
            if ($urandom_range(0, 9) == 0) push_random(8 * port + $urandom_range(0, 7), 60, 1522);
            else push_random(8 * port + $urandom_range(0, 7), 60, 200);
          end
        end
      end
    end
    drain(40_000);
    if (contended < 20) fail($sformatf("only %0d contended decisions", contended));
  endtask

  // ===========================================================================
  // Test: fit
  // ===========================================================================

  // With with_pmac set, each trial also draws preemption active, a
  // set-and-hold close for preemptable classes, and a long preemptable frame
  // in flight ahead of an express trial.
  task automatic test_fit(input bit with_pmac);
    longint idle_at[NMAC];
    int trials, required_seen, refused_seen, partial_seen, tail_seen;
    int deltas[14] = '{-80, -40, -29, -20, -10, 0, 10, 20, 27, 42, 56, 80, 200, 5000};
    logic [15:0] latencies[NMAC] = '{0, 48, 250, 1000, 0, 48, 250, 1000, 250, 0};
    watchdog  = 110_000;
    ready_pct = 100;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].preempt_map = (p % 2 == 0) ? 8'h0F : 8'h00;
      rcfg.port[p].tx_latency_ns = latencies[p];
      pmac_active[p] = 1'b0;
      idle_at[p] = 0;
    end
    reset_all();
    for (int p = 0; p < NMAC; p++) for (int c = 0; c < 8; c++) gate_enable[p][c] = 1'b0;
    trials = 0;
    required_seen = 0;
    refused_seen = 0;
    partial_seen = 0;
    tail_seen = 0;

    while (cycle < 95_000) begin
      int port, cls, queue, delta;
      int unsigned len, edit;
      bit vlan_on, rpush, rpop, strip, closed, partial, pre_ahead;
      longint fit, txl, wait_start;
      sdr_sched_tb_frame_t frame;

      // an idle port, alternating the speeds
      port = -1;
      for (int tries = 0; tries < 40 && port < 0; tries++) begin
        int p;
        p = (trials % 3 == 0) ? $urandom_range(8, 9) : $urandom_range(0, 7);
        if (in_flight(p) == 0 && queued(p) == 0 && time_ps >= idle_at[p]) port = p;
      end
      if (port < 0) begin
        tick();
        continue;
      end

      // frame and port settings
      cls = $urandom_range(0, 7);
      queue = 8 * port + cls;
      edit = $urandom_range(0, 6);
      vlan_on = edit inside {1, 2, 5, 6};
      strip = edit inside {1, 5, 6};
      rpush = edit inside {3, 5};
      rpop = edit inside {4, 6};
      if ($urandom_range(0, 4) == 0) len = rand_range(60, 70);
      else if (port >= 8 || $urandom_range(0, 5) == 0) len = rand_range(60, 1522);
      else len = rand_range(60, 300);
      txl = longint'(rcfg.port[port].tx_latency_ns);
      rcfg.port[port].vlan_strip = strip;
      frame.len = len;
      frame.vlan_tagged = vlan_on;
      frame.rtag_push = rpush;
      frame.rtag_pop = rpop;
      fit = DISPATCH_NS + txl + tx_ns(edited_len(frame, strip), ps_per_byte(port));
      partial = 1'b0;
      pre_ahead = 1'b0;
      if (with_pmac) begin
        pmac_active[port] = $urandom_range(0, 3) != 0;
        if (pmac_active[port] && rcfg.port[port].preempt_map[cls]) partial = $urandom_range(0, 1);
        else if (pmac_active[port] && rcfg.port[port].preempt_map[0])
          pre_ahead = $urandom_range(0, 1);
      end
      if (partial) begin
        int unsigned part;
        part = edited_len(frame, strip);
        if (part > NONBLOCK_BYTES) part = NONBLOCK_BYTES;
        fit = DISPATCH_NS + txl + tx_ns(part, ps_per_byte(port));
        partial_seen++;
      end
      if (pre_ahead) begin
        longint ahead_start;
        fit += tx_ns(NONBLOCK_BYTES, ps_per_byte(port));
        gate_enable[port][0] = 1'b1;
        gate_close[port][0]  = -1;
        push_frame(8 * port, 1500, 1'b0, 1'b0, 1'b0);
        ahead_start = cycle;
        while (flight[2*port+1].size() == 0) begin
          tick();
          if (cycle - ahead_start > 400)
            fail($sformatf("port %0d long preemptable frame not sent", port));
        end
        run(8);
        tail_seen++;
      end
      hold_close_in[port][cls] = partial;
      closed = $urandom_range(0, 15) == 0;
      if ($urandom_range(0, 2) == 0) delta = $urandom_range(0, 160) - 60;
      else delta = deltas[$urandom_range(0, 13)];
      run(40);

      // offer the frame with the gate opening in the same cycle
      push_frame(queue, len, vlan_on, rpush, rpop);
      head_wait[queue] = 0;
      head_visible[queue] = 1'b1;
      gate_enable[port][cls] = !closed;
      gate_close[port][cls] = SCHED_BASE + (time_ps + CLK_PS) / 1000 + fit + delta;
      if (closed) gate_close[port][cls] = -1;
      trial_on = 1'b1;
      trial_done = 1'b0;
      trial_required = 1'b0;
      trial_queue = queue;
      trial_fit = fit;
      trial_offer = cycle + 1;
      if (trace)
        $display(
            "%0d trial port %0d class %0d len %0d edit %0d fit %0d delta %0d closed %0d",
            cycle,
            port,
            cls,
            len,
            edit,
            fit,
            delta,
            closed
        );
      tick();

      // watch until dispatched or past the last legal cycle
      wait_start = cycle;
      while (!trial_done) begin
        tick();
        if (closed && cycle - wait_start > 200) break;
        if (!closed && cycle - wait_start > REACT + 4 && (gate_close[port][cls] - now_ns) < fit - MARGIN_NS)
          break;
        if (cycle - wait_start > 4000) break;
      end
      if (!trial_done && !closed && trial_required)
        fail($sformatf(
             "port %0d class %0d len %0d edit %0d txl %0d delta %0d: fitting frame not dispatched",
             port,
             cls,
             len,
             edit,
             txl,
             delta
             ));
      if (trace && !trial_done && !closed && trial_required)
        $display(
            "%0d MISS port %0d class %0d len %0d edit %0d txl %0d delta %0d",
            cycle,
            port,
            cls,
            len,
            edit,
            txl,
            delta
        );
      if (trial_done) required_seen++;
      else refused_seen++;

      // a refused frame waits under the closed gate, then leaves once it opens
      if (!trial_done) begin
        gate_close[port][cls]  = -1;
        gate_enable[port][cls] = 1'b0;
        run(GATE_AGE + 20);
        if (trial_done)
          fail($sformatf("port %0d class %0d dispatched under a closed gate", port, cls));
        gate_enable[port][cls] = 1'b1;
        wait_start = cycle;
        while (!trial_done) begin
          tick();
          if (cycle - wait_start > 4 * REACT)
            fail($sformatf("port %0d class %0d not dispatched after its gate opened", port, cls));
        end
      end
      trial_on = 1'b0;
      run(1);
      gate_enable[port][cls] = 1'b0;
      gate_close[port][cls] = -1;
      hold_close_in[port][cls] = 1'b0;
      gate_enable[port][0] = gate_enable[port][0] && !pre_ahead;
      idle_at[port] = time_ps + 1000 * (fit + 300);
      trials++;
    end
    drain(20_000);
    if (required_seen < 20 || refused_seen < 20)
      fail($sformatf("%0d dispatched and %0d refused trials, too few", required_seen, refused_seen
           ));
    if (with_pmac && (partial_seen < 20 || tail_seen < 20))
      fail($sformatf("%0d partial and %0d tail trials, too few", partial_seen, tail_seen));
    $display("fit: %0d trials, %0d dispatched, %0d refused, %0d partial, %0d behind a tail",
             trials, required_seen, refused_seen, partial_seen, tail_seen);
  endtask

  // ===========================================================================
  // Test: txl_change
  // ===========================================================================

  // One frame with no close, a gap, then TX_LATENCY set to 48 ns and a frame
  // with 300 ns of slack on the idle port.
  task automatic test_txl_change();
    int gaps[6] = '{200, 700, 1200, 1700, 2500, 6000};
    watchdog = 100_000;
    for (int p = 0; p < NMAC; p++) pmac_active[p] = 1'b0;
    reset_all();
    for (int p = 0; p < NMAC; p++) for (int c = 0; c < 8; c++) gate_enable[p][c] = 1'b0;
    foreach (gaps[i]) begin
      longint fit, wait_start;
      gate_enable[0][7] = 1'b1;
      gate_close[0][7] = -1;
      rcfg.port[0].tx_latency_ns = (i % 2 == 1) ? 16'd1000 : 16'd48;
      push_frame(7, 100, 1'b0, 1'b0, 1'b0);
      wait_start = cycle;
      while (completed != pushed) begin
        tick();
        if (cycle - wait_start > 5000) fail("first frame not sent");
      end
      gate_enable[0][7] = 1'b0;
      run(gaps[i]);
      rcfg.port[0].tx_latency_ns = 16'd48;
      run(40);
      fit = DISPATCH_NS + 48 + tx_ns(100, 8000);
      push_frame(7, 100, 1'b0, 1'b0, 1'b0);
      head_wait[7] = 0;
      head_visible[7] = 1'b1;
      gate_enable[0][7] = 1'b1;
      gate_close[0][7] = SCHED_BASE + (time_ps + CLK_PS) / 1000 + fit + 300;
      wait_start = cycle;
      while (dispatched != pushed) begin
        tick();
        if (cycle - wait_start > 150)
          fail($sformatf(
               "idle port refused a frame with 300 ns slack, %0d cycles after TX_LATENCY %0d",
               gaps[i],
               (i % 2 == 1) ? 1000 : 48
               ));
      end
      gate_close[0][7] = -1;
    end
    drain(10_000);
  endtask

  // ===========================================================================
  // Test: one_at_a_time
  // ===========================================================================

  task automatic step_windows();
    for (int p = 0; p < NMAC; p++) begin
      if (now_ns >= win_reopen[p]) begin
        longint open_len, closed_len, scale;
        scale      = windows_pre_only ? ps_per_byte(p) / 800 : 1;
        open_len   = scale * model_rand(3000, 8000);
        closed_len = scale * model_rand(300, 1500);
        for (int c = 0; c < 8; c++) begin
          gate_enable[p][c] = 1'b1;
          gate_close[p][c]  = now_ns + open_len;
          if (windows_pre_only && !rcfg.port[p].preempt_map[c]) gate_close[p][c] = -1;
        end
        win_reopen[p] = now_ns + open_len + closed_len;
      end
    end
  endtask

  task automatic load_ports(input int limit, input int unsigned low, input int unsigned high,
                            input int unsigned low_pre, input int unsigned high_pre);
    for (int p = 0; p < NPORT; p++) begin
      if (queued(p) < limit && $urandom_range(0, 3) == 0) begin
        int cls;
        cls = $urandom_range(0, 7);
        if (p != CPU && rcfg.port[p].preempt_map[cls]) push_random(8 * p + cls, low_pre, high_pre);
        else push_random(8 * p + cls, low, high);
      end
    end
  endtask

  task automatic test_one_at_a_time();
    watchdog  = 120_000;
    ready_pct = 90;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = 16'($urandom_range(0, 150));
      rcfg.port[p].preempt_map = 8'h0F;
      pmac_active[p] = 1'b0;
    end
    reset_all();

    // both sides loaded under gate windows, one frame at a time
    for (int p = 0; p < NMAC; p++) win_reopen[p] = now_ns + $urandom_range(0, 2000);
    gate_cycling = 1'b1;
    repeat (350) begin
      run(60);
      load_ports(8, 60, 400, 60, 400);
    end
    gate_cycling = 1'b0;
    drain(30_000);

    // preemption active, long preemptable and short express frames
    for (int p = 0; p < NMAC; p++) pmac_active[p] = 1'b1;
    run(4);
    repeat (350) begin
      run(60);
      load_ports(4, 60, 128, 400, 1000);
      for (int p = 0; p < NMAC; p++) begin
        if ($urandom_range(0, 9) == 0) hold_in[p] = !hold_in[p];
      end
    end
    drain(40_000);
    if (express_over_pre == 0) fail("no express frame dispatched over a preemptable one");
  endtask

  // ===========================================================================
  // Test: pre_close
  // ===========================================================================

  // Preemptable classes run in gate windows while express classes stay open,
  // so express frames keep arriving while preemptable frames near their
  // close. No preemptable frame may be pushed past its close.
  task automatic test_pre_close();
    watchdog  = 150_000;
    ready_pct = 90;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = 16'($urandom_range(0, 150));
      rcfg.port[p].preempt_map = 8'h0F;
      pmac_active[p] = 1'b1;
    end
    reset_all();
    gates_all_open();
    windows_pre_only = 1'b1;
    check_pre_close  = 1'b1;
    for (int p = 0; p < NMAC; p++) win_reopen[p] = now_ns + $urandom_range(0, 2000);
    gate_cycling = 1'b1;
    repeat (1600) begin
      run(60);
      load_ports(6, 60, 400, 300, 1500);
    end
    gate_cycling = 1'b0;
    drain(40_000);
    if (express_over_pre < 50)
      fail($sformatf("only %0d express frames dispatched over a preemptable one", express_over_pre
           ));
    $display("pre_close: %0d express frames dispatched over a preemptable one", express_over_pre);
  endtask

  // ===========================================================================
  // Test: window
  // ===========================================================================

  localparam longint PERIOD_NS = 10_000;

  // Classes with a window open at the start of every 10 us cycle.
  task automatic step_periodic();
    longint phase;
    phase = (now_ns - SCHED_BASE) % PERIOD_NS;
    for (int p = 0; p < NMAC; p++) begin
      for (int c = 0; c < 8; c++) begin
        if (periodic_open[p][c] == 0) continue;
        gate_enable[p][c] = phase < periodic_open[p][c];
        gate_close[p][c]  = gate_enable[p][c] ? now_ns - phase + periodic_open[p][c] : -1;
      end
    end
  endtask

  task automatic window_class(input int port, input int cls, input longint open_ns);
    periodic_open[port][cls] = open_ns;
    win_in[port][cls] = open_ns;
    win_hold_in[port][cls] = hold_close_in[port][cls] ? open_ns : 0;
  endtask

  // Heads longer than every window of their class are discarded and the
  // frames behind them leave in their windows. A head that fits stays,
  // including one whose gate never opens, until a shorter window makes it
  // too long.
  task automatic test_window();
    int wait_start;
    watchdog  = 200_000;
    ready_pct = 90;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = (p < 2 || p == 8) ? 16'd0 : 16'($urandom_range(0, 150));
      rcfg.port[p].preempt_map = 8'h00;
      pmac_active[p] = 1'b0;
    end
    rcfg.port[2].preempt_map = 8'h02;
    rcfg.port[3].preempt_map = 8'h02;
    pmac_active[2] = 1'b1;
    reset_all();
    gates_all_open();
    hold_close_in[2][1] = 1'b1;
    hold_close_in[3][1] = 1'b1;
    window_class(0, 5, 2000);
    window_class(8, 3, 1000);
    window_class(1, 6, 2000);
    window_class(2, 1, 2000);
    window_class(3, 1, 2000);
    gate_enable[4][7] = 1'b0;
    win_in[4][7] = 0;
    gate_enable[5][7] = 1'b0;
    win_in[5][7] = 8000;
    periodic_on = 1'b1;
    run(10);

    // a long head, then five short frames
    push_frame(8 * 0 + 5, 350, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 8 + 3, 1350, 1'b0, 1'b0, 1'b0);
    repeat (5) begin
      push_frame(8 * 0 + 5, 60, 1'b0, 1'b0, 1'b0);
      push_frame(8 * 8 + 3, 60, 1'b0, 1'b0, 1'b0);
    end

    // lengths about the limit, and a long preemptable frame that fits in
    // part where preemption is active
    push_frame(8 * 1 + 6, 150, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 1 + 6, 240, 1'b0, 1'b0, 1'b0);
    repeat (3) push_random(8 * 1 + 6, 60, 300);
    push_frame(8 * 2 + 1, 1000, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 2 + 1, 60, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 3 + 1, 1000, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 3 + 1, 60, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 4 + 7, 100, 1'b0, 1'b0, 1'b0);
    push_frame(8 * 5 + 7, 700, 1'b0, 1'b0, 1'b0);

    // six list cycles
    run(int'(6 * PERIOD_NS * 1000 / CLK_PS));
    for (int q = 0; q < NQ; q++) begin
      int expect_left;
      expect_left = (q == 8 * 4 + 7 || q == 8 * 5 + 7) ? 1 : 0;
      if (frames[q].size() != expect_left)
        fail($sformatf("queue %0d holds %0d frames after six list cycles", q, frames[q].size()));
    end

    // a shorter window makes the waiting head too long
    win_in[5][7] = 2000;
    wait_start = int'(cycle);
    while (frames[8*5+7].size() != 0) begin
      tick();
      if (int'(cycle) - wait_start > 100) fail("head not discarded after its window shrank");
    end
    if (frames[8*4+7].size() != 1) fail("head of a gate that never opens left its queue");
    periodic_on = 1'b0;
    drain(20_000);
    if (discards < 5) fail($sformatf("only %0d discards", discards));
    $display("window: %0d discards, %0d within the band", discards, discard_either);
  endtask

  // ===========================================================================
  // Test: class_map
  // ===========================================================================

  task automatic test_class_map();
    watchdog  = 100_000;
    ready_pct = 90;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = 16'($urandom_range(0, 100));
      rcfg.port[p].preempt_map = 8'($urandom());
      pmac_active[p] = $urandom_range(0, 1);
    end
    reset_all();
    gates_all_open();
    repeat (1300) begin
      run(40);
      load_ports(10, 60, 600, 60, 600);
      if ($urandom_range(0, 7) == 0) begin
        int port;
        port = $urandom_range(0, NMAC - 1);
        rcfg.port[port].preempt_map = 8'($urandom());
      end
    end
    drain(40_000);
  endtask

  // ===========================================================================
  // Test: rate
  // ===========================================================================

  task automatic test_rate();
    longint worst;
    int worst_port;
    watchdog  = 100_000;
    ready_pct = 100;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = 16'd0;
      rcfg.port[p].preempt_map = 8'h0F;
      pmac_active[p] = 1'b0;
    end
    pres_low  = 8;
    pres_high = 16;
    reset_all();
    gates_all_open();
    win_low_ps  = time_ps + 3000 * CLK_PS;
    win_high_ps = win_low_ps + 60_000 * CLK_PS;
    while (time_ps < win_high_ps) begin
      for (int p = 0; p < NPORT; p++) begin
        if (frames[8*p+7].size() < 4) push_frame(8 * p + 7, 60, 1'b0, 1'b0, 1'b0);
        if (frames[8*p+3].size() < 4) push_frame(8 * p + 3, 60, 1'b0, 1'b0, 1'b0);
      end
      tick();
    end
    worst = 1000;
    worst_port = 0;
    for (int p = 0; p < NPORT; p++) begin
      longint permille;
      permille = busy_ps[p] * 1000 / (win_high_ps - win_low_ps);
      if (permille < worst) begin
        worst = permille;
        worst_port = p;
      end
    end
    $display("FIGURE sched rate: lowest wire occupancy %0d.%0d%% on port %0d", worst / 10,
             worst % 10, worst_port);
    if (worst < 950)
      fail($sformatf(
           "port %0d wire busy %0d.%0d%% of the window", worst_port, worst / 10, worst % 10));
    drain(20_000);
  endtask

  // ===========================================================================
  // Test: hold
  // ===========================================================================

  task automatic test_hold();
    int hold_left[NMAC];
    watchdog  = 120_000;
    ready_pct = 90;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].tx_latency_ns = 16'($urandom_range(0, 150));
      rcfg.port[p].preempt_map = 8'h0F;
      pmac_active[p] = 1'b1;
      hold_left[p] = $urandom_range(100, 2000);
    end
    reset_all();
    gates_all_open();
    repeat (1500) begin
      run(50);
      load_ports(6, 60, 200, 60, 600);
      for (int p = 0; p < NMAC; p++) begin
        hold_left[p] -= 50;
        if (hold_left[p] <= 0) begin
          hold_in[p]   = !hold_in[p];
          hold_left[p] = $urandom_range(100, 2000);
        end
      end
    end
    drain(40_000);
    if (pre_free_starts < 100) fail($sformatf("only %0d preemptable starts", pre_free_starts));
    $display("hold: %0d preemptable starts, %0d within the reaction time of a hold",
             pre_free_starts, pre_held_starts);
  endtask

  // ===========================================================================
  // Test: cbs
  // ===========================================================================

  // Classes 6 and 4 are shaped on every port and class 1 fills the rest of
  // the wire. On even MAC ports the class 6 gate opens and closes, and its
  // credit must hold while it is closed.
  // With sparse traffic the shaped queues run empty between frames, so the
  // credit also grows and stops at zero with no frame waiting.
  task automatic test_cbs(input bit sparse);
    longint rate_kbps, window_ns, worst_permille;
    longint next_push[NPORT][2];
    int shaped[2] = '{6, 4};
    watchdog  = 150_000;
    ready_pct = 95;
    for (int p = 0; p < NPORT; p++) begin
      longint share6, share4;
      rate_kbps = 64'd8_000_000_000 / longint'(rcfg.port[p].ps_per_byte);
      share6 = longint'($urandom_range(5, 40));
      share4 = longint'($urandom_range(5, 30));
      rcfg.port[p].tx_latency_ns = 16'($urandom_range(0, 100));
      rcfg.port[p].preempt_map = '0;
      rcfg.port[p].cbs_en = 8'b0101_0000;
      rcfg.port[p].idle_slope[6] = SDR_SLOPE_W'(rate_kbps * share6 / 100);
      rcfg.port[p].idle_slope[4] = SDR_SLOPE_W'(rate_kbps * share4 / 100);
      if (p < NMAC) pmac_active[p] = 1'b0;
    end
    reset_all();
    gates_all_open();
    win_low_ps  = time_ps + 3000 * CLK_PS;
    win_high_ps = win_low_ps + 100_000 * CLK_PS;
    for (int p = 0; p < NMAC; p++) win_reopen[p] = 0;
    for (int p = 0; p < NPORT; p++) next_push[p] = '{0, 0};
    while (time_ps < win_high_ps + 2000 * CLK_PS) begin
      for (int p = 0; p < NPORT; p++) begin
        foreach (shaped[i]) begin
          int queue;
          queue = 8 * p + shaped[i];
          if (!sparse && frames[queue].size() < 3) push_random(queue, 60, 400);
          if (sparse && frames[queue].size() == 0 && now_ns >= next_push[p][i]) begin
            push_random(queue, 60, 400);
            next_push[p][i] = now_ns + longint'($urandom_range(0, 6000));
          end
        end
        if (frames[8*p+1].size() < 3) push_random(8 * p + 1, 60, 400);
      end
      for (int p = 0; p < NMAC; p += 2) begin
        if (now_ns >= win_reopen[p]) begin
          gate_enable[p][6] = !gate_enable[p][6];
          win_reopen[p] = now_ns + model_rand(2000, 9000);
        end
      end
      tick();
    end

    // rate of every shaped class against its idle slope over its open time
    window_ns = (win_high_ps - win_low_ps) / 1000;
    worst_permille = 1000;
    for (int p = 0; p < NPORT; p++) begin
      foreach (shaped[i]) begin
        int c;
        longint expected, sent, frame_bits, tol;
        c = shaped[i];
        expected = longint'(rcfg.port[p].idle_slope[c]) * cbs_open_ns[p][c] / 1_000_000;
        sent = cbs_sent_bits[p][c];
        frame_bits = 8 * (400 + 6 + SDR_WIRE_OVERHEAD);
        tol = cbs_tolerance(p, c) / 1_000_000;
        $display(
            "cbs: port %0d class %0d slope %0d kbit/s open %0d of %0d ns, sent %0d bits, expected %0d",
            p, c, rcfg.port[p].idle_slope[c], cbs_open_ns[p][c], window_ns, sent, expected);
        if (expected > 50 * frame_bits && sent * 1000 / expected < worst_permille)
          worst_permille = sent * 1000 / expected;
        if (sent > expected + frame_bits + tol)
          fail($sformatf(
               "port %0d class %0d sent %0d bits, above %0d + one frame", p, c, sent, expected));
        if (!sparse && sent * 100 < expected * 95 - 200 * frame_bits)
          fail($sformatf("port %0d class %0d sent %0d bits, below 95%% of %0d", p, c, sent, expected
               ));
      end
    end
    if (!sparse)
      $display(
          "FIGURE sched cbs: lowest shaped rate %0d.%0d%% of the idle slope over the open time",
          worst_permille / 10,
          worst_permille % 10
      );
    for (int p = 0; p < NMAC; p++) gate_enable[p][6] = 1'b1;
    for (int p = 0; p < NPORT; p++) rcfg.port[p].cbs_en = '0;
    drain(40_000);
    if (cbs_checked < (sparse ? 200 : 500))
      fail($sformatf("only %0d shaped dispatches checked", cbs_checked));
    if (cbs_compared < (sparse ? 100 : 250))
      fail($sformatf("only %0d shaper credits compared", cbs_compared));
    $display("cbs: %0d shaped dispatches, %0d credits compared", cbs_checked, cbs_compared);
  endtask

  // ===========================================================================
  // Test: cbs_limit
  // ===========================================================================

  // A 4,071-byte frame at the slowest byte time and the largest idle slope
  // charges more than the credit can hold, so the credit must saturate at
  // its upper limit.
  task automatic test_cbs_limit();
    int queue;
    watchdog = 20_000;
    queue = 8 * 2 + 5;
    rcfg.port[2].ps_per_byte = 16'hFFFF;
    rcfg.port[2].preempt_map = '0;
    rcfg.port[2].cbs_en = 8'b0010_0000;
    rcfg.port[2].idle_slope[5] = '1;
    reset_all();
    gates_all_open();
    push_frame(queue, 4071, 1'b0, 1'b0, 1'b0);
    while (cbs_compared == 0) tick();
    if (cbs_credit[2][5] != CBS_CREDIT_MAX)
      fail($sformatf("model credit %0d did not reach the limit", cbs_credit[2][5]));
    if (cbs_last_rtl != CBS_CREDIT_MAX)
      fail($sformatf("credit %0d against the limit %0d", cbs_last_rtl, CBS_CREDIT_MAX));
  endtask

  // ===========================================================================
  // Tests: preemption against closes
  // ===========================================================================


  task automatic preempt_port(input logic [7:0] map);
    watchdog  = 80_000;
    ready_pct = 100;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].preempt_map = '0;
      pmac_active[p] = 1'b0;
    end
    rcfg.port[PRE_PORT].tx_latency_ns = 16'd0;
    rcfg.port[PRE_PORT].preempt_map = map;
    pmac_active[PRE_PORT] = 1'b1;
    reset_all();
    gates_all_open();
    for (int c = 0; c < 8; c++) gate_enable[PRE_PORT][c] = 1'b0;
    check_pre_close = 1'b1;
  endtask

  task automatic run_until(input longint sched_ns);
    while (now_ns < sched_ns) tick();
  endtask

  // A MAC that takes the last beat 256 bytes ahead of its wire still lets
  // express frames preempt those bytes. Class 0 opens for 3,000 ns, class 6
  // from 500 ns on, and three express frames follow a long class 0 frame.
  task automatic test_pre_lead();
    longint start;
    preempt_port(8'h01);
    mac_lead_bytes = 256;
    push_frame(8 * PRE_PORT + 0, 1500, 1'b0, 1'b0, 1'b0);
    repeat (3) push_frame(8 * PRE_PORT + 6, 1000, 1'b0, 1'b0, 1'b0);
    run(40);

    start = now_ns;
    gate_enable[PRE_PORT][0] = 1'b1;
    gate_close[PRE_PORT][0]  = start + 3000;
    run_until(start + 500);
    gate_enable[PRE_PORT][6] = 1'b1;
    gate_close[PRE_PORT][6]  = start + 13_000;
    run_until(start + 3000);
    gate_enable[PRE_PORT][0] = 1'b0;
    run_until(start + 13_000);
    gate_enable[PRE_PORT][6] = 1'b0;
    run_until(start + 20_000);
    gate_enable[PRE_PORT][0] = 1'b1;
    gate_close[PRE_PORT][0]  = start + 23_000;
    run_until(start + 23_000);
    drain(20_000);
    if (resumes == 0) fail("class 0 frame never preempted");
    $display("pre_lead: %0d fragments checked, %0d overrun holds", segments_checked, overrun_rises);
  endtask

  // Class 7 opens while long class 0 frames run, and class 0 closes 1,300 ns
  // later. The express frame must not wait for the preemptable frame.
  task automatic test_express_wait();
    int worst;
    preempt_port(8'h01);
    gate_enable[PRE_PORT][0] = 1'b1;
    gate_close[PRE_PORT][0]  = -1;
    worst = 0;
    for (int trial = 0; trial < 12; trial++) begin
      longint opening, began, start_wait;
      while (frames[8*PRE_PORT].size() < 3) push_frame(8 * PRE_PORT, 1500, 1'b0, 1'b0, 1'b0);

      // a class 0 frame some way into its wire time
      start_wait = cycle;
      while (!(wire_ctx[PRE_PORT] == 2 * PRE_PORT + 1 &&
               time_ps - flight[2*PRE_PORT+1][0].seg_start_ps >= 1000 * (40 + 60 * trial))) begin
        tick();
        if (cycle - start_wait > 5000) fail("no class 0 frame on the wire");
      end

      // the class 0 close is known 64 cycles ahead of the opening
      opening = now_ns + (65 * CLK_PS + 999) / 1000;
      gate_close[PRE_PORT][0] = opening + 1300;
      run(64);
      push_frame(8 * PRE_PORT + 7, 1000, 1'b0, 1'b0, 1'b0);
      head_wait[8*PRE_PORT+7] = 0;
      head_visible[8*PRE_PORT+7] = 1'b1;
      gate_enable[PRE_PORT][7] = 1'b1;
      gate_close[PRE_PORT][7] = opening + 5000;
      trial_on = 1'b1;
      trial_done = 1'b0;
      trial_queue = 8 * PRE_PORT + 7;
      began = cycle;
      while (!trial_done) begin
        tick();
        if (cycle - began > 2000) fail("express frame not dispatched");
      end
      trial_on = 1'b0;
      if (int'(cycle - began) > worst) worst = int'(cycle - began);
      if (cycle - began > 2 * REACT)
        fail($sformatf("express frame dispatched %0d cycles after its opening, trial %0d",
                       cycle - began, trial));

      // class 0 closes, then opens for good
      run_until(opening + 5000);
      gate_enable[PRE_PORT][7] = 1'b0;
      gate_enable[PRE_PORT][0] = 1'b0;
      run(200);
      gate_enable[PRE_PORT][0] = 1'b1;
      gate_close[PRE_PORT][0]  = -1;
    end
    drain(20_000);
    $display("FIGURE sched express_wait: dispatch at most %0d cycles after the opening", worst);
    $display("express_wait: %0d fragments checked, %0d overrun holds", segments_checked,
             overrun_rises);
  endtask

  // Express frames queued behind a parked rest do not make its window look
  // too short: the rest waits for the next class 0 window that holds it.
  task automatic test_rest_backlog();
    longint start;
    preempt_port(8'h01);
    win_in[PRE_PORT][0] = 2500;
    push_frame(8 * PRE_PORT + 0, 1500, 1'b0, 1'b0, 1'b0);
    repeat (3) push_frame(8 * PRE_PORT + 6, 1500, 1'b0, 1'b0, 1'b0);
    run(40);

    start = now_ns;
    gate_enable[PRE_PORT][0] = 1'b1;
    gate_close[PRE_PORT][0]  = start + 2500;
    run_until(start + 300);
    gate_enable[PRE_PORT][6] = 1'b1;
    gate_close[PRE_PORT][6]  = start + 13_000;
    run_until(start + 2500);
    gate_enable[PRE_PORT][0] = 1'b0;
    run_until(start + 13_000);
    gate_enable[PRE_PORT][6] = 1'b0;
    run_until(start + 20_000);
    gate_enable[PRE_PORT][0] = 1'b1;
    gate_close[PRE_PORT][0]  = start + 22_500;
    run_until(start + 22_500);
    drain(20_000);
    if (overrun_rises == 0) fail("no overrun hold raised");
    $display("rest_backlog: %0d fragments checked, %0d overrun holds", segments_checked,
             overrun_rises);
  endtask

  // A class 2 frame started shortly before a set-and-hold close is stopped
  // by the hold, and its rest must wait for the next class 2 window, or for
  // preemption to be turned off where the list no longer opens class 2.
  task automatic test_hold_rest(input bit never_again);
    longint start;
    preempt_port(8'h04);
    hold_close_in[PRE_PORT][2] = 1'b1;
    win_in[PRE_PORT][2] = 3000;
    win_hold_in[PRE_PORT][2] = 3000;
    repeat (2) begin
      for (int i = 0; i < 6; i++) push_random(8 * PRE_PORT + 2, 600, 1500);
      run(40);

      start = now_ns;
      gate_enable[PRE_PORT][2] = 1'b1;
      gate_close[PRE_PORT][2]  = start + 3000;
      run_until(start + 3000 - 269);
      hold_in[PRE_PORT] = 1'b1;
      run_until(start + 3000);
      gate_enable[PRE_PORT][2] = 1'b0;
      run_until(start + 8000);
      hold_in[PRE_PORT] = 1'b0;
      if (never_again) begin
        // The windows of class 2 read 0 with no takeover mark, so the rest
        // stays parked until preemption is turned off, which drops the
        // overrun hold at once.
        longint parked;
        win_in[PRE_PORT][2] = 0;
        win_hold_in[PRE_PORT][2] = 0;
        parked = cycle;
        while (cycle - parked < 6000) begin
          tick();
          if (!hold_req[PRE_PORT]) fail("rest released with no window for its class");
        end
        check_pre_close = 1'b0;
        pmac_active[PRE_PORT] = 1'b0;
        parked = cycle;
        while (hold_req[PRE_PORT]) begin
          tick();
          if (cycle - parked > 4) fail("overrun hold kept after preemption was turned off");
        end
        break;
      end
      run_until(start + 20_000);
      gate_enable[PRE_PORT][2] = 1'b1;
      gate_close[PRE_PORT][2]  = start + 23_000;
      run_until(start + 23_000);
      gate_enable[PRE_PORT][2] = 1'b0;
      run(20);
    end
    drain(20_000);
    if (hold_cuts == 0) fail("no preemptable frame stopped by the hold");
    $display("hold_rest: %0d fragments checked, %0d stopped by hold, %0d resumed", segments_checked,
             hold_cuts, resumes);
  endtask


  // ===========================================================================
  // Tests: parked rests against a repeating list
  // ===========================================================================

  // Gates of the preemptable port from the list entry in force. A class
  // closes at the first later entry without it, and never when every entry
  // holds it.
  task automatic step_list();
    longint phase, start, run_end;
    int entry;
    if ((now_ns - list_base) / list_cycle != list_round) begin
      list_round = (now_ns - list_base) / list_cycle;
      cycle_mark = 1'b1;
      takeover_mark = list_takeover;
      list_takeover = 1'b0;
    end
    phase = (now_ns - list_base) % list_cycle;
    start = 0;
    entry = 0;
    while (phase >= start + list_len[entry]) begin
      start += list_len[entry];
      entry++;
    end
    for (int c = 0; c < 8; c++) begin
      gate_enable[PRE_PORT][c] = list_gates[entry][c];
      gate_close[PRE_PORT][c]  = -1;
      if (!list_gates[entry][c]) continue;
      run_end = now_ns - phase + start;
      for (int k = 0; k < list_len.size(); k++) begin
        int at;
        at = (entry + k) % list_len.size();
        if (!list_gates[at][c]) begin
          gate_close[PRE_PORT][c] = run_end;
          break;
        end
        run_end += list_len[at];
      end
    end
  endtask

  // The list starts phase ns into its cycle, and every class gets its longest
  // window, joined across the cycle end.
  task automatic list_begin(input longint cycle_ns, input longint phase);
    int count;
    count = list_len.size();
    list_cycle = cycle_ns;
    list_base = now_ns - phase;
    for (int c = 0; c < 8; c++) begin
      longint best;
      bit always_open;
      best = 0;
      always_open = 1'b1;
      for (int e = 0; e < count; e++) if (!list_gates[e][c]) always_open = 1'b0;
      for (int e = 0; e < count && !always_open; e++) begin
        longint span;
        if (!list_gates[e][c] || list_gates[(e+count-1)%count][c]) continue;
        span = 0;
        for (int k = 0; k < count && list_gates[(e+k)%count][c]; k++) span += list_len[(e+k)%count];
        if (span > best) best = span;
      end
      win_in[PRE_PORT][c] = always_open ? -1 : best;
      win_hold_in[PRE_PORT][c] = 0;
    end
    list_round = -1;
    list_on = 1'b1;
    step_list();
  endtask

  task automatic express_now(input int unsigned len);
    push_frame(8 * PRE_PORT + 6, len, 1'b0, 1'b0, 1'b0);
    head_wait[8*PRE_PORT+6] = 0;
    head_visible[8*PRE_PORT+6] = 1'b1;
  endtask

  // Classes 2 and 1 open together for 1,700 ns, class 1 alone for 1,150 ns
  // more and again from 10,000 ns. Class 1 closes late enough for a class 1
  // frame to be dispatched behind a class 2 frame, and a 600-byte express
  // frame pushes it past that close. The rest must wait for a window of
  // both classes, never go in the class 1 window alone.
  task automatic test_rest_two_class();
    int trials;
    preempt_port(8'h06);
    watchdog   = 700_000;
    list_len   = '{3000, 1700, 1150, 4150, 6000, 4000};
    list_gates = '{8'h00, 8'h46, 8'h42, 8'h40, 8'h42, 8'h00};
    list_begin(20_000, 0);
    trials = 0;
    for (int round = 0; round < 24 && trials < 8; round++) begin
      longint origin;
      int first, second, pre;
      origin = list_base + longint'(round) * 20_000;
      pre = 2 * PRE_PORT + 1;
      run_until(origin + 1000);

      // a fresh pair only when the last one has left
      if (in_flight(PRE_PORT) == 0 && queued(PRE_PORT) == 0) begin
        first = int'(next_id);
        push_frame(8 * PRE_PORT + 2, 1500, 1'b0, 1'b0, 1'b0);
        second = int'(next_id);
        push_frame(8 * PRE_PORT + 1, 1500, 1'b0, 1'b0, 1'b0);

        // an express frame shortly after the class 1 dispatch
        while (now_ns < origin + 4500 && !(flight[pre].size() == 2 &&
                                           flight[pre][0].id == first && flight[pre][1].id == second))
        tick();
        if (now_ns >= origin + 4500)
          fail("class 1 frame never dispatched behind the class 2 frame");
        run(4 * trials);
        express_now(600);
        trials++;
      end
      run_until(origin + 20_000);
    end
    list_on = 1'b0;
    drain(40_000);
    if (trials < 8) fail($sformatf("only %0d rounds with a fresh pair", trials));
    if (overrun_rises < 8) fail($sformatf("only %0d overrun holds", overrun_rises));
    $display("rest_two_class: %0d fragments checked, %0d overrun holds", segments_checked,
             overrun_rises);
  endtask

  // A class 5 frame has left the wire, but its estimated end is still more
  // than T(51) ahead, when an express frame pushes the class 1 frame behind
  // it past its close. Class 1 stays open 200 ns after class 5 closes, so
  // that the class 1 frame may follow at the opening, and is open alone
  // again later, class 5 alone later still. The rest must wait for both.
  task automatic test_rest_gone_class();
    preempt_port(8'h22);
    watchdog   = 400_000;
    pres_low   = 15;
    pres_high  = 15;
    list_len   = '{1400, 200, 1400, 2000, 3000, 2000, 10_000};
    list_gates = '{8'h62, 8'h42, 8'h40, 8'h42, 8'h40, 8'h60, 8'h40};
    list_begin(20_000, 18_000);
    for (int trial = 0; trial < 4; trial++) begin
      longint origin;
      origin = list_base + longint'(2 * trial + 1) * 20_000;
      push_frame(8 * PRE_PORT + 5, 1000, 1'b0, 1'b0, 1'b0);
      push_frame(8 * PRE_PORT + 1, 458, 1'b0, 1'b0, 1'b0);
      while (now_ns < origin + 1400 &&
             !(class_flight[PRE_PORT][5][1] == 0 && class_flight[PRE_PORT][1][1] != 0 &&
               wire_ctx[PRE_PORT] == 2 * PRE_PORT + 1))
      tick();
      if (now_ns >= origin + 1400) fail("class 1 frame never followed the class 5 frame");
      run(4 * trial);
      express_now(600);
      run_until(origin + 38_000);
      if (in_flight(PRE_PORT) != 0) fail("rest still parked after a window of both classes");
    end
    list_on = 1'b0;
    drain(40_000);
    if (overrun_rises < 4) fail($sformatf("only %0d overrun holds", overrun_rises));
    $display("rest_gone_class: %0d fragments checked, %0d overrun holds", segments_checked,
             overrun_rises);
  endtask

  // A class 7 rest stopped by a set-and-hold hold is released into the next
  // class 7 window, while express frames fill the wire and the MAC keeps it.
  // The class must stay recorded, so that the next list hold parks the rest
  // again before class 7 closes for good.
  task automatic test_rest_release_keep();
    longint start;
    preempt_port(8'h80);
    mac_lead_bytes = 256;
    pres_low = 15;
    pres_high = 15;
    hold_close_in[PRE_PORT][7] = 1'b1;
    win_in[PRE_PORT][7] = 12_000;
    win_hold_in[PRE_PORT][7] = 12_000;
    gate_enable[PRE_PORT][6] = 1'b1;
    gate_close[PRE_PORT][6] = -1;
    run(40);

    start = now_ns;
    gate_enable[PRE_PORT][7] = 1'b1;
    gate_close[PRE_PORT][7] = start + 4550;
    run_until(start + 3350);
    push_frame(8 * PRE_PORT + 7, 903, 1'b0, 1'b0, 1'b0);
    run_until(start + 4065);
    hold_in[PRE_PORT] = 1'b1;
    run_until(start + 4550);
    gate_enable[PRE_PORT][7] = 1'b0;
    run_until(start + 4800);
    repeat (13) push_frame(8 * PRE_PORT + 6, 1500, 1'b0, 1'b0, 1'b0);
    run_until(start + 5050);
    hold_in[PRE_PORT] = 1'b0;
    run_until(start + 5094);
    gate_enable[PRE_PORT][7] = 1'b1;
    gate_close[PRE_PORT][7]  = start + 17_094;
    run_until(start + 16_609);
    hold_in[PRE_PORT] = 1'b1;
    run_until(start + 17_094);
    gate_enable[PRE_PORT][7] = 1'b0;
    run_until(start + 17_389);
    hold_in[PRE_PORT] = 1'b0;
    run_until(start + 18_000);
    if (hold_cuts == 0) fail("class 7 frame not stopped by the first list hold");
    if (!hold_req[PRE_PORT]) fail("class 7 rest not parked by the second list hold");
    run_until(start + 24_000);
    if (!hold_req[PRE_PORT]) fail("class 7 rest released with its class closed");

    // the next class 7 window takes the rest
    gate_enable[PRE_PORT][7] = 1'b1;
    gate_close[PRE_PORT][7]  = start + 30_000;
    run_until(start + 30_000);
    gate_enable[PRE_PORT][7] = 1'b0;
    drain(20_000);
    $display("rest_release_keep: %0d fragments checked, %0d stopped by hold, %0d resumed",
             segments_checked, hold_cuts, resumes);
  endtask


  // ===========================================================================
  // Tests: rests of two classes whose windows overlap briefly
  // ===========================================================================

  // Fails when a frame of the port is still queued or in flight.
  task automatic require_port_empty(input string what);
    if (in_flight(PRE_PORT) != 0 || queued(PRE_PORT) != 0)
      fail($sformatf("%s: %0d frames queued and %0d in flight", what, queued(PRE_PORT),
                     in_flight(PRE_PORT)));
  endtask

  // Class 2 is open from 520 to 2,000 ns of each 20,000 ns cycle and class 1
  // from 1,500 to 3,000 ns, and the time to close of a class reads 0 for 50
  // cycles after it opens, as while the close search runs. A 1,500-byte
  // class 2 frame and a 1,200-byte class 1 frame wait for their windows. An
  // express frame is queued just after the class 1 frame is dispatched, or
  // at 1,620 ns if it is not, and reaches the MAC in the last 250 ns of the
  // class 2 frame. Every rest and every frame behind it must leave while
  // the list runs, each fragment inside an open span of its class.
  task automatic test_rest_short_overlap();
    int trials;
    preempt_port(8'h06);
    watchdog = 700_000;
    mac_lead_bytes = 256;
    pres_low = 35;
    pres_high = 35;
    search_cycles = 50;
    list_len = '{520, 980, 500, 1000, 17_000};
    list_gates = '{8'h40, 8'h44, 8'h46, 8'h42, 8'h40};
    list_begin(20_000, 0);
    trials = 0;
    for (int round = 0; round < 24 && trials < 8; round++) begin
      longint origin;
      int pre;
      origin = list_base + longint'(round) * 20_000;
      pre = 2 * PRE_PORT + 1;
      run_until(origin + 100);

      // a fresh pair only when the last one has left
      if (in_flight(PRE_PORT) == 0 && queued(PRE_PORT) == 0) begin
        push_frame(8 * PRE_PORT + 2, 1500, 1'b0, 1'b0, 1'b0);
        push_frame(8 * PRE_PORT + 1, 1200, 1'b0, 1'b0, 1'b0);
        while (now_ns < origin + 1620 && frames[8*PRE_PORT+1].size() != 0) tick();
        if (flight[pre].size() == 0 || flight[pre][0].cls != 2)
          fail("class 2 frame not on the wire when the express frame is queued");
        express_now(300);
        trials++;
      end
      run_until(origin + 20_000);
    end
    if (trials < 8) fail($sformatf("only %0d rounds with a fresh pair", trials));
    run_until(list_base + 26 * 20_000);
    require_port_empty("frames left while the list runs");
    list_on = 1'b0;
    drain(40_000);
    if (overrun_rises < 8) fail($sformatf("only %0d overrun holds", overrun_rises));
    if (resumes < 8) fail($sformatf("only %0d preempted frames resumed", resumes));
    $display("rest_short_overlap: %0d fragments checked, %0d overrun holds, %0d resumed",
             segments_checked, overrun_rises, resumes);
  endtask

  // A class 2 frame and a class 1 frame wait for an opening of both. Where
  // class 2 closes 1,395 ns after the opening, the class 1 frame must wait
  // until the class 2 frame has left, and then follows it within twice the
  // dispatch latency. Where both stay open for 10,000 ns, the class 1 frame
  // follows at once. An express frame then pushes the class 1 frame of the
  // first case past its close, and that rest must leave in the next cycle.
  task automatic test_rest_class_switch();
    longint gap_worst;
    int near_seen, far_seen;
    preempt_port(8'h06);
    watchdog = 500_000;
    list_len = '{3000, 1395, 1405, 4200, 10_000};
    list_gates = '{8'h40, 8'h46, 8'h42, 8'h40, 8'h46};
    list_begin(20_000, 0);
    gap_worst = 0;
    near_seen = 0;
    far_seen = 0;
    for (int round = 0; round < 8; round++) begin
      longint origin, opening, close_end;
      int pre;
      bit near;
      origin = list_base + longint'(round) * 20_000;
      pre = 2 * PRE_PORT + 1;
      near = round % 2 == 0;
      opening = origin + (near ? 3000 : 10_000);
      run_until(opening - 1000);
      require_port_empty("frames left from the round before");
      push_frame(8 * PRE_PORT + 2, 1500, 1'b0, 1'b0, 1'b0);
      push_frame(8 * PRE_PORT + 1, 1500, 1'b0, 1'b0, 1'b0);

      // the class 1 dispatch, against the class 2 frame
      while (frames[8*PRE_PORT+1].size() != 0 && now_ns < opening + 4000) tick();
      if (frames[8*PRE_PORT+1].size() != 0) fail("class 1 frame never dispatched");
      if (near) begin
        sdr_sched_tb_flight_t rec;
        longint gap;
        if (class_flight[PRE_PORT][2][1] != 0)
          fail("class 1 frame dispatched while the class 2 frame near its close is on the wire");
        rec = flight[pre][flight[pre].size()-1];
        gap = (rec.present_ps - wire_free_ps[PRE_PORT]) / 1000;
        if (gap > gap_worst) gap_worst = gap;
        if (gap > 2 * DISPATCH_NS)
          fail($sformatf("class 1 frame starts %0d ns after the class 2 frame", gap));
        run(8);
        express_now(300);
        near_seen++;
      end else begin
        if (class_flight[PRE_PORT][2][1] == 0)
          fail("class 1 frame waited for the class 2 frame with no close near");
        far_seen++;
      end
      close_end = origin + 20_000;
      run_until(close_end);
    end
    run_until(list_base + 9 * 20_000);
    require_port_empty("frames left while the list runs");
    list_on = 1'b0;
    drain(40_000);
    if (overrun_rises < near_seen) fail($sformatf("only %0d overrun holds", overrun_rises));
    $display("FIGURE sched rest_class_switch: class 1 first beat at most %0d ns after the class 2 end",
             gap_worst);
    $display("rest_class_switch: %0d near and %0d far switches, %0d fragments checked", near_seen,
             far_seen, segments_checked);
  endtask

  // A list hold parks a rest, and a new list takes over. Where the new list
  // never opens class 2 (TAKE_SHUT), the rest of a class 2 frame must go at
  // once. Where it opens class 2 for 250 ns only (TAKE_SHORT), the rest must
  // go when class 2 opens. Where it opens classes 2 and 1 for 3,000 ns each
  // but never together (TAKE_APART), the rest of a class 2 and a class 1
  // frame must go at the second cycle start of the new list after the
  // takeover.
  typedef enum int {
    TAKE_SHUT,
    TAKE_SHORT,
    TAKE_APART
  } take_e;

  task automatic test_rest_takeover(input take_e mode);
    longint origin, takeover, cycle_ns, parked, let_go, low, high;
    string name;
    preempt_port(8'h06);
    watchdog = 200_000;
    list_len = '{4000, 16_000};
    list_gates = '{8'h46, 8'h40};
    list_begin(20_000, 0);
    origin = list_base + 20_000;
    run_until(origin - 1000);
    push_frame(8 * PRE_PORT + 2, 1500, 1'b0, 1'b0, 1'b0);
    if (mode == TAKE_APART) push_frame(8 * PRE_PORT + 1, 1500, 1'b0, 1'b0, 1'b0);

    // the list hold parks both frames, the class 2 frame in its last bytes
    run_until(origin + 900);
    if (class_flight[PRE_PORT][2][1] == 0) fail("class 2 frame not dispatched");
    while (mode == TAKE_APART && class_flight[PRE_PORT][1][1] == 0 && now_ns < origin + 3000)
      tick();
    if (mode == TAKE_APART && class_flight[PRE_PORT][1][1] == 0)
      fail("class 1 frame not dispatched");
    hold_in[PRE_PORT] = 1'b1;
    run(100);
    if (hold_cuts == 0) fail("class 2 frame not stopped by the list hold");

    // the new list, whose gates may show a class closed when the rest goes
    check_pre_close = 1'b0;
    takeover = now_ns;
    cycle_ns = 10_000;
    case (mode)
      TAKE_SHUT: begin
        name = "rest_takeover_shut";
        list_len = '{10_000};
        list_gates = '{8'h40};
        low = 0;
        high = 200;
      end
      TAKE_SHORT: begin
        name = "rest_takeover_short";
        list_len = '{5000, 250, 4750};
        list_gates = '{8'h40, 8'h44, 8'h40};
        low = 5000;
        high = 5100;
      end
      default: begin
        name = "rest_takeover_apart";
        list_len = '{3000, 2000, 3000, 2000};
        list_gates = '{8'h44, 8'h40, 8'h42, 8'h40};
        low = 2 * cycle_ns;
        high = 2 * cycle_ns + 200;
      end
    endcase
    list_takeover = 1'b1;
    list_begin(cycle_ns, 0);
    hold_in[PRE_PORT] = 1'b0;
    parked = cycle;
    while (hold_req[PRE_PORT]) begin
      tick();
      if (cycle - parked > 40_000) fail("rest still parked two cycles after the takeover");
    end
    let_go = now_ns - takeover;
    if (let_go < low || let_go > high)
      fail($sformatf("rest let go %0d ns after the takeover, expected %0d to %0d ns", let_go, low,
                     high));
    if (mode == TAKE_SHORT && !gate_is_open(PRE_PORT, 2))
      fail("rest let go with class 2 closed although the new list opens it");
    while (in_flight(PRE_PORT) != 0) begin
      tick();
      if (cycle - parked > 60_000) fail("rest let go but not sent");
    end
    list_on = 1'b0;
    drain(20_000);
    $display("FIGURE sched %s: rest let go %0d ns after the takeover", name, let_go);
  endtask

  // ===========================================================================
  // Test: classes opening together
  // ===========================================================================

  // Two classes of one side open in the same cycle with a 1,500-byte frame
  // each, and the time to close of each arrives some cycles later, the lower
  // class up to 7 cycles ahead or 2 behind. The higher class must go first.
  // In the last two rounds the higher class never gets a final time to
  // close, and the lower one must start once the wait has run out.
  localparam int PRIO_WAIT = 128;

  task automatic test_open_together();
    int ports[4] = '{8, 9, 0, 1};
    int deltas[5] = '{1, 3, 7, 0, -2};
    int pairs[2][2] = '{'{1, 2}, '{5, 6}};
    int worst, capped_min, capped_max;
    watchdog  = 600_000;
    ready_pct = 100;
    for (int p = 0; p < NMAC; p++) begin
      rcfg.port[p].preempt_map = 8'h06;
      rcfg.port[p].tx_latency_ns = CFG.port_10g[p] ? 16'd0 : 16'd100;
      pmac_active[p] = (p == 8 || p == 0);
    end
    reset_all();
    gates_all_open();
    foreach (ports[k]) for (int c = 0; c < 8; c++) gate_enable[ports[k]][c] = 1'b0;
    worst = 0;
    capped_min = 1 << 30;
    capped_max = 0;

    for (int round = 0; round < 22; round++) begin
      longint open_cycle;
      bit capped;
      int low, high;
      capped = round >= 20;
      low = pairs[round%2][0];
      high = pairs[round%2][1];

      // frames queued while the gates are closed, in either order
      foreach (ports[k]) begin
        int first, second;
        first  = ((round / 2) % 2 == 0) ? low : high;
        second = (first == low) ? high : low;
        push_frame(8 * ports[k] + first, 1500, 1'b0, 1'b0, 1'b0);
        push_frame(8 * ports[k] + second, 1500, 1'b0, 1'b0, 1'b0);
        req_cycle[8*ports[k]+low]  = -1;
        req_cycle[8*ports[k]+high] = -1;
      end
      run(40);

      // both gates open in one cycle
      open_cycle = cycle;
      foreach (ports[k]) begin
        int p, hide;
        p = ports[k];
        gate_enable[p][low]  = 1'b1;
        gate_enable[p][high] = 1'b1;
        gate_close[p][low]   = now_ns + (CFG.port_10g[p] ? 6000 : 28_000);
        gate_close[p][high]  = gate_close[p][low];
        hide = 14 + k;
        ttc_hide[p][low] = hide;
        ttc_hide[p][high] = capped ? 1_000_000 : hide + deltas[(round / 4 + k) % 5];
      end

      // the higher class first, or the lower one once the wait runs out
      while (1) begin
        bit done;
        tick();
        done = 1'b1;
        foreach (ports[k]) begin
          int p;
          p = ports[k];
          if (capped && req_cycle[8*p+low] >= 0) ttc_hide[p][high] = 0;
          if (req_cycle[8*p+low] < 0 || req_cycle[8*p+high] < 0) done = 1'b0;
        end
        if (done) break;
        if (cycle - open_cycle > 40_000) fail($sformatf("round %0d: frames not dispatched", round));
      end
      foreach (ports[k]) begin
        int p, delay;
        p = ports[k];
        if (!capped) begin
          delay = int'(req_cycle[8*p+high] - open_cycle - 2);
          if (req_cycle[8*p+low] < req_cycle[8*p+high])
            fail($sformatf("round %0d port %0d: class %0d started %0d cycles before class %0d",
                           round, p, low, req_cycle[8*p+high] - req_cycle[8*p+low], high));
          if (delay > worst) worst = delay;
        end else begin
          delay = int'(req_cycle[8*p+low] - open_cycle - 2);
          if (delay <= PRIO_WAIT || delay > PRIO_WAIT + REACT)
            fail($sformatf("round %0d port %0d: class %0d started %0d cycles after the opening",
                           round, p, low, delay));
          if (delay < capped_min) capped_min = delay;
          if (delay > capped_max) capped_max = delay;
        end
      end

      // both frames leave, then the gates close
      while (1) begin
        bit idle;
        tick();
        idle = 1'b1;
        foreach (ports[k]) if (in_flight(ports[k]) != 0 || queued(ports[k]) != 0) idle = 1'b0;
        if (idle) break;
        if (cycle - open_cycle > 60_000) fail($sformatf("round %0d: frames not sent", round));
      end
      foreach (ports[k]) begin
        gate_enable[ports[k]][low]  = 1'b0;
        gate_enable[ports[k]][high] = 1'b0;
      end
      run(40);
    end
    drain(20_000);
    $display("FIGURE sched open_together: higher class requested within %0d cycles", worst);
    $display("FIGURE sched open_together: lower class after the wait, %0d to %0d cycles",
             capped_min, capped_max);
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "priority";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    trace = $test$plusargs("trace");
    model_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    configure();
    pmac_active = '0;
    watchdog = 100_000;
    pres_low = 15;
    pres_high = 60;
    ready_pct = 100;
    case (test_name)
      "priority": test_priority();
      "fit": test_fit(1'b0);
      "fit_pmac": test_fit(1'b1);
      "hold": test_hold();
      "cbs": test_cbs(1'b0);
      "cbs_sparse": test_cbs(1'b1);
      "cbs_limit": test_cbs_limit();
      "txl_change": test_txl_change();
      "one_at_a_time": test_one_at_a_time();
      "class_map": test_class_map();
      "pre_close": test_pre_close();
      "rate": test_rate();
      "window": test_window();
      "pre_lead": test_pre_lead();
      "express_wait": test_express_wait();
      "hold_rest": test_hold_rest(1'b0);
      "hold_no_window": test_hold_rest(1'b1);
      "rest_backlog": test_rest_backlog();
      "rest_two_class": test_rest_two_class();
      "rest_gone_class": test_rest_gone_class();
      "rest_release_keep": test_rest_release_keep();
      "open_together": test_open_together();
      "rest_short_overlap": test_rest_short_overlap();
      "rest_class_switch": test_rest_class_switch();
      "rest_takeover_shut": test_rest_takeover(TAKE_SHUT);
      "rest_takeover_short": test_rest_takeover(TAKE_SHORT);
      "rest_takeover_apart": test_rest_takeover(TAKE_APART);
      default: fail("unknown test");
    endcase
    pass();
  end

endmodule
