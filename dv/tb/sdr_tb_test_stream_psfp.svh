// =============================================================================
// sdr_tb_test_stream_psfp.svh : stream filters, meters and stream gates
// =============================================================================

class sdr_tb_test_stream_psfp extends sdr_tb_test;

  localparam bit [19:0] REG_FILTER = 20'h4_8000;
  localparam bit [19:0] REG_METER = 20'h4_C000;
  localparam bit [19:0] REG_GATE = 20'h6_0000;
  localparam bit [19:0] REG_GATE_LIST = 20'hC_0000;
  localparam bit [19:0] REG_FILTER_COUNTERS = 20'h1_8000;
  localparam int GATE_STATUS = 'h40;
  localparam int CHANGE_TIME_LO = 'h44;
  localparam int CHANGE_TIME_HI = 'h48;
  localparam int OPER_LIST_LEN = 'h24;
  localparam int GATE = 3;
  localparam longint GATE_CYCLE_NS = 100_000;
  localparam int FRAME_BYTES = 500;

  string counter_names[6] = '{
      "MATCHING",
      "PASSING",
      "SDU_DROPS",
      "GATE_DROPS",
      "METER_DROPS",
      "YELLOW"
  };

  int src;
  int sink;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Configuration helpers
  // ===========================================================================

  task write_entry(bit [19:0] base, int index, bit [127:0] data);
    env.write_reg(base + 20'(index) * 20'h10 + 20'h4, data[63:32]);
    env.write_reg(base + 20'(index) * 20'h10 + 20'h8, data[95:64]);
    env.write_reg(base + 20'(index) * 20'h10 + 20'hC, data[127:96]);
    env.write_reg(base + 20'(index) * 20'h10, data[31:0]);
  endtask

  task filter(int handle, int max_sdu, bit block, bit gate_en, int meter = -1);
    bit [127:0] data = '0;
    data[11:0]  = 12'(max_sdu);
    data[12]    = block;
    data[16]    = gate_en;
    data[31:24] = 8'(GATE);
    data[40:32] = 9'(meter < 0 ? 0 : meter);
    data[44]    = meter >= 0;
    data[63]    = 1'b1;
    write_entry(REG_FILTER, handle, data);
    env.model.stream.psfp_stage(0, handle, data);
  endtask

  task meter(int index, int cir, int eir, int cbs, int ebs, bit drop_yellow, bit mark_red);
    bit [127:0] data = '0;
    data[23:0]   = 24'(cir);
    data[25]     = drop_yellow;
    data[26]     = mark_red;
    data[31]     = 1'b1;
    data[55:32]  = 24'(eir);
    data[87:64]  = 24'(cbs);
    data[119:96] = 24'(ebs);
    write_entry(REG_METER, index, data);
    env.model.stream.psfp_stage(1, index, data);
  endtask

  // a null stream on a new DA, sent to the sink by a static entry
  task stream(int handle, output bit [47:0] da);
    int index;
    do begin
      da    = {8'h02, 8'h5F, 32'($urandom)};
      index = env.model.free_way(da, 12'd1);
    end while (index < 0);
    env.fdb_stage(index,
                  '{
                      valid: 1'b1,
                      is_static: 1'b1,
                      age: 2'd0,
                      vid: 12'd1,
                      mac: da,
                      mask: SDR_MAX_PORTS'(1) << sink
                  });
    sdr_tb_stream_host::sid_stage(env, sdr_tb_stream_host::set_index(da, 12'd1, 1'b0, 0), 1'b1, da,
                                  12'd1, 1'b0, handle);
  endtask

  function longint sched_ns();
    return longint'(real'(env.cycle - env.model.stream.zero_cycle) * TB_INCR_NS);
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // frames of one stream at line rate, starting at a given time
  function void burst(bit [47:0] da, int lengths[$], longint start_ps, int gap_bytes = 0);
    longint at = start_ps;
    foreach (lengths[i]) begin
      sdr_tb_frame frame = env.make(src, da, lengths[i], 0, 1'b1, 12'd1);
      frame.ready_ps = at;
      at += longint'(lengths[i] + SDR_WIRE_OVERHEAD + gap_bytes) * byte_ps(src);
      env.send(frame);
    end
  endfunction

  // one frame whose last beat lands at a schedule time
  function void frame_at(bit [47:0] da, longint at_ns);
    sdr_tb_frame frame = env.make(src, da, 100, 0, 1'b1, 12'd1);
    longint      start_ns;
    start_ns       = at_ns - longint'(100 + SDR_WIRE_OVERHEAD) * byte_ps(src) / 1000;
    frame.ready_ps = (start_ns + longint'(real'(env.model.stream.zero_cycle) * TB_INCR_NS)) * 1000;
    env.send(frame);
  endfunction

  task check_filter_counters(string part, int handle, longint slack = 0);
    bit     [31:0] low;
    bit     [31:0] high;
    longint        seen;
    longint        expected;
    string         line = "";
    for (int id = 0; id < 6; id++) begin
      env.read_reg(REG_FILTER_COUNTERS + 20'(handle) * 20'h40 + 20'(id) * 20'h8, low);
      env.read_reg(REG_FILTER_COUNTERS + 20'(handle) * 20'h40 + 20'(id) * 20'h8 + 20'h4, high);
      seen     = longint'({high, low});
      expected = env.model.stream.filter_cnt[handle][id];
      line     = {line, $sformatf(" %s %0d", counter_names[id], seen)};
      if (seen > expected + slack || seen < expected - slack) begin
        env.report.error($sformatf(
                         "%s: filter %0d counter %s reads %0d, expected %0d",
                         part,
                         handle,
                         counter_names[id],
                         seen,
                         expected
                         ));
      end
    end
    $display("NOTE %s: filter %0d%s", part, handle, line);
  endtask

  task check_ambiguous(string part);
    if (env.model.stream.ambiguous != 0) begin
      $display("NOTE %s: %0d frames within %0d ns of a colour or gate edge", part,
               env.model.stream.ambiguous, env.model.stream.tolerance_ns);
    end
  endtask

  // ===========================================================================
  // Stream filters
  // ===========================================================================

  task filters();
    bit [47:0] plain;
    bit [47:0] blocking;
    bit [31:0] value;

    stream(10, plain);
    stream(11, blocking);
    filter(10, 200, 1'b0, 1'b0);
    filter(11, 200, 1'b1, 1'b0);
    env.commit();

    // oversize frames dropped one by one
    burst(plain, '{100, 200, 201, 150, 400, 60, 1000, 199}, env.now_ps, 200);
    env.wait_drain();

    // one oversize frame blocks the stream
    burst(blocking, '{100, 180}, env.now_ps, 200);
    env.wait_drain();
    burst(blocking, '{300}, env.now_ps);
    env.wait_drain();
    burst(blocking, '{100, 60, 150}, env.now_ps, 200);
    env.wait_drain();

    env.read_reg(TB_REG_IRQ_STATUS, value);
    if (!value[8]) env.report.error("filter: IRQ_STATUS.STREAM_BLOCKED is clear after a block");
    env.write_reg(TB_REG_IRQ_STATUS, 32'h100);
    env.read_reg(REG_FILTER + 20'(11) * 20'h10 + 20'hC, value);
    if (!value[0]) env.report.error("filter: word 3 of filter 11 does not read BLOCKED");
    check_filter_counters("filter", 10);
    check_filter_counters("filter", 11);

    // a commit write of the filter leaves the blocked state
    filter(11, 200, 1'b1, 1'b0);
    env.commit();
    env.read_reg(REG_FILTER + 20'(11) * 20'h10 + 20'hC, value);
    if (value[0]) env.report.error("filter: filter 11 still reads BLOCKED after its commit");
    burst(blocking, '{100, 120}, env.now_ps, 200);
    env.wait_drain();
    check_filter_counters("filter", 11);
  endtask

  // ===========================================================================
  // Meters
  // ===========================================================================

  // Three meters below the line rate of the source. The committed and
  // excess rates are set well below one frame per frame time, so every
  // colour is reached within a short burst.
  task meters();
    bit     [47:0] da                                                        [3];
    int            lengths                                                   [$];
    longint        line_kbps = TB_CFG.port_10g[src] ? 10_000_000 : 1_000_000;
    for (int i = 0; i < 3; i++) stream(20 + i, da[i]);
    meter(20, int'(line_kbps / 4), int'(line_kbps / 8), 4 * FRAME_BYTES, 3 * FRAME_BYTES, 1'b0,
          1'b0);
    meter(21, int'(line_kbps / 4), int'(line_kbps / 8), 4 * FRAME_BYTES, 3 * FRAME_BYTES, 1'b1,
          1'b0);
    meter(22, int'(line_kbps / 3), int'(line_kbps / 4), 2 * FRAME_BYTES, 2 * FRAME_BYTES, 1'b0,
          1'b1);
    for (int i = 0; i < 3; i++) filter(20 + i, 0, 1'b0, 1'b0, 20 + i);
    env.commit();

    for (int i = 0; i < 40; i++) lengths.push_back(FRAME_BYTES);
    for (int i = 0; i < 3; i++) begin
      burst(da[i], lengths, env.now_ps);
      env.wait_drain();
    end

    // the all-red meter stays red after an idle time that refills it
    env.wait_cycles(20_000);
    burst(da[2], '{FRAME_BYTES, 60}, env.now_ps, 1000);
    env.wait_drain();

    check_ambiguous("meter");
    for (int i = 0; i < 3; i++) check_filter_counters("meter", 20 + i, env.model.stream.ambiguous);
    if (env.model.stream.filter_cnt[20][5] == 0 || env.model.stream.filter_cnt[20][4] == 0) begin
      env.report.error("meter: the stimulus gave meter 20 no yellow or no red frame");
    end
  endtask

  // ===========================================================================
  // Stream gates
  // ===========================================================================

  task gate_bank(bit open_first, bit [2:0] ipv, longint first_ns, longint base_ns);
    sdr_tb_stream_gate        bank = new();
    bit                [19:0] regs = REG_GATE + 20'(GATE) * 20'h80;
    bit                [19:0] list = REG_GATE_LIST + 20'(GATE) * 20'h200;
    bank.enable   = 1'b1;
    bank.open     = 1'b1;
    bank.base_ns  = base_ns;
    bank.cycle_ns = GATE_CYCLE_NS;
    bank.entry_open.push_back(open_first);
    bank.entry_ipv_valid.push_back(open_first);
    bank.entry_ipv.push_back(ipv);
    bank.entry_ns.push_back(first_ns);
    bank.entry_open.push_back(!open_first);
    bank.entry_ipv_valid.push_back(!open_first);
    bank.entry_ipv.push_back(ipv);
    bank.entry_ns.push_back(GATE_CYCLE_NS - first_ns);
    for (int i = 0; i < 2; i++) begin
      env.write_reg(list + 20'(i) * 20'h8 + 20'h4, 32'(bank.entry_ns[i]));
      env.write_reg(list + 20'(i) * 20'h8, {
                    24'h0, bank.entry_ipv[i], bank.entry_ipv_valid[i], 3'b000, bank.entry_open[i]});
    end
    env.write_reg(regs + 'h04, 32'd2);
    env.write_reg(regs + 'h08, 32'(GATE_CYCLE_NS));
    env.write_reg(regs + 'h0C, 32'd0);
    env.write_reg(regs + 'h10, 32'(base_ns % 1_000_000_000));
    env.write_reg(regs + 'h14, 32'(base_ns / 1_000_000_000));
    env.write_reg(regs + 'h18, 32'd0);
    env.write_reg(regs + 'h00, 32'h3);
    env.model.stream.gate_admin(GATE, bank);
  endtask

  // a commit of the bank, the change time read back and PENDING until then
  task gate_commit(longint base_ns);
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] status;
    bit [19:0] regs = REG_GATE + 20'(GATE) * 20'h80;
    env.commit();
    env.model.stream.gate_change_at(GATE, base_ns);
    env.read_reg(regs + GATE_STATUS, status);
    if (!status[0]) env.report.error("gate: GATE_STATUS.PENDING is clear before the change time");

    // a stream gate may take 2,048 cycles to compute its change time
    env.wait_cycles(2_100);
    env.read_reg(regs + CHANGE_TIME_LO, low);
    env.read_reg(regs + CHANGE_TIME_HI, high);
    if ({high, low} != 64'(base_ns)) begin
      env.report.error($sformatf("gate: change time reads %0d, expected %0d", {high, low}, base_ns
                       ));
    end
  endtask

  task gate_wait_takeover(longint base_ns);
    bit [31:0] status;
    bit [19:0] regs = REG_GATE + 20'(GATE) * 20'h80;
    while (sched_ns() < base_ns + 2_000) env.wait_cycles(64);
    env.wait_cycles(1_100);
    env.read_reg(regs + GATE_STATUS, status);
    if (status[0]) env.report.error("gate: GATE_STATUS.PENDING still set after the takeover");
    env.read_reg(regs + OPER_LIST_LEN, status);
    if (status[6:0] != 7'd2) env.report.error("gate: OPER_LIST_LEN does not read 2");
    env.model.stream.gate_retire(GATE);
  endtask

  // Frames land a quarter interval inside each interval, far from every
  // edge, and the class IPV is the only preemptable class on the sink.
  task gates();
    bit [47:0] da;
    bit [31:0] lead;
    longint    base_ns;
    longint    next_ns;
    longint    at_ns;

    stream(30, da);
    filter(30, 0, 1'b0, 1'b1);
    env.set_preempt_map(sink, 8'h40);
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    base_ns = sched_ns() + 2 * longint'(lead) + 200_000;
    base_ns -= base_ns % GATE_CYCLE_NS;
    gate_bank(1'b1, 3'd6, 50_000, base_ns);
    gate_commit(base_ns);

    // the disabled gate is open until the change time
    burst(da, '{100, 200}, env.now_ps, 200);
    gate_wait_takeover(base_ns);

    // frames across four cycles in both intervals
    at_ns = base_ns + (sched_ns() - base_ns) / GATE_CYCLE_NS * GATE_CYCLE_NS + GATE_CYCLE_NS;
    for (int i = 0; i < 16; i++) frame_at(da, at_ns + 12_500 + 25_000 * longint'(i));
    env.wait_drain();
    check_ambiguous("gate");
    check_filter_counters("gate", 30);

    // a new list with a closed first interval takes over at a boundary of
    // the old one, while frames flow
    next_ns = sched_ns() + 2 * longint'(lead) + 300_000;
    next_ns -= (next_ns - base_ns) % GATE_CYCLE_NS;
    gate_bank(1'b0, 3'd6, 30_000, next_ns);
    at_ns = base_ns + (sched_ns() - base_ns) / GATE_CYCLE_NS * GATE_CYCLE_NS + GATE_CYCLE_NS;
    gate_commit(next_ns);
    for (int i = 0; i < 24; i++) begin
      longint target = at_ns + 12_500 + 25_000 * longint'(i);
      if (target - next_ns < 2_000 && next_ns - target < 2_000) continue;
      if (target < sched_ns() + 20_000) continue;
      frame_at(da, target);
    end
    gate_wait_takeover(next_ns);
    env.wait_drain();
    check_ambiguous("gate");
    check_filter_counters("gate", 30);
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = pick_port(TB_CPU);
    sink = peer(src);
    if (sink == src) sink = pick_port(src);
    while (sink == TB_CPU || sink == src) sink = pick_port(src);
    $display("NOTE stream_psfp: source port %0d, sink port %0d, band %0d ns", src, sink,
             env.model.stream.tolerance_ns);

    $display("NOTE stream_psfp: filters");
    filters();
    $display("NOTE stream_psfp: meters");
    meters();
    $display("NOTE stream_psfp: gates");
    gates();
  endtask

endclass
