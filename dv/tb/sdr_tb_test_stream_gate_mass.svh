// =============================================================================
// sdr_tb_test_stream_gate_mass.svh : every stream gate taken over at once
// =============================================================================

class sdr_tb_test_stream_gate_mass extends sdr_tb_stream_test;

  localparam int GATES = 256;
  localparam int ENTRIES = 64;
  localparam longint INTERVAL_NS = 20_000;
  localparam longint CYCLE_NS = ENTRIES * INTERVAL_NS;
  localparam longint OLD_CYCLE_NS = 40_000;
  localparam int TAKEOVER_BOUND = 1_024;
  // the change time lies this far past the reference time, so that every
  // gate knows it before it comes
  localparam longint MARGIN_NS = 250_000;
  localparam int CHECKED = 3;
  int        checked_gate  [CHECKED] = '{0, 131, 255};
  int        checked_handle[CHECKED] = '{140, 141, 142};

  int        src;
  int        sink;
  bit [47:0] da            [CHECKED];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function bit open_at(int gate, longint t);
    bit       is_open;
    bit       has_ipv;
    bit [2:0] value;
    env.model.stream.gate_state(gate, t, is_open, has_ipv, value);
    return is_open;
  endfunction

  // frames of the checked gates every 3 us, skipped within 1.5 us of an edge
  task frames(longint from_ns, longint to_ns);
    for (longint at = from_ns; at < to_ns; at += 3_000) begin
      int k = int'((at / 3_000) % CHECKED);
      int gate = checked_gate[k];
      if (open_at(gate, at - 1_500) != open_at(gate, at) ||
          open_at(gate, at + 1_500) != open_at(gate, at))
        continue;
      if (at < sched_ns() + 10_000) continue;
      void'(frame_at(src, da[k], at, 100, 0));
    end
  endtask

  function bit entry_open(int gate, int entry);
    return ((entry + gate) % 3) != 0;
  endfunction

  function int entry_ipv(int gate, int entry);
    return (entry % 4 == 1) ? -1 : (entry + 2 * gate) % 8;
  endfunction

  // the list of every gate, then the parameters except the base time
  task write_lists();
    for (int g = 0; g < GATES; g++) begin
      bit [19:0] list = REG_GATE_LIST + 20'(g) * 20'h200;
      bit [19:0] regs = REG_GATE + 20'(g) * 20'h80;
      for (int i = 0; i < ENTRIES; i++) begin
        int ipv = entry_ipv(g, i);
        env.write_reg(list + 20'(i) * 20'h8 + 20'h4, 32'(INTERVAL_NS));
        env.write_reg(list + 20'(i) * 20'h8, {
                      24'h0, 3'(ipv < 0 ? 0 : ipv), ipv >= 0, 3'b000, entry_open(g, i)});
      end
      env.write_reg(regs + 'h04, 32'(ENTRIES));
      env.write_reg(regs + 'h08, 32'(CYCLE_NS));
      env.write_reg(regs + 'h0C, 32'd0);
      env.write_reg(regs + 'h00, 32'h1);
    end
  endtask

  task write_bases(longint base_ns);
    for (int g = 0; g < GATES; g++) begin
      bit [19:0] regs = REG_GATE + 20'(g) * 20'h80;
      env.write_reg(regs + 'h10, 32'(base_ns % 1_000_000_000));
      env.write_reg(regs + 'h14, 32'(base_ns / 1_000_000_000));
      env.write_reg(regs + 'h18, 32'((base_ns / 1_000_000_000) >> 32));
    end
  endtask

  function sdr_tb_stream_gate mass_bank(int gate, longint base_ns);
    sdr_tb_stream_gate bank = new();
    bank.enable   = 1'b1;
    bank.open     = 1'b1;
    bank.base_ns  = base_ns;
    bank.cycle_ns = CYCLE_NS;
    for (int i = 0; i < ENTRIES; i++) begin
      int ipv = entry_ipv(gate, i);
      bank.entry_open.push_back(entry_open(gate, i));
      bank.entry_ipv_valid.push_back(ipv >= 0);
      bank.entry_ipv.push_back(3'(ipv < 0 ? 0 : ipv));
      bank.entry_ns.push_back(INTERVAL_NS);
    end
    return bank;
  endfunction

  task read_status(int gate, output bit pending);
    bit [31:0] status;
    env.read_reg(REG_GATE + 20'(gate) * 20'h80 + GATE_STATUS, status);
    pending = status[0];
  endtask

  virtual task body();
    bit     [31:0] lead;
    longint        base;
    longint        change;
    longint        commit_time;
    longint        write_start;
    longint        tc_cycle;
    longint        last_pending;
    longint        first_clear;
    bit     [31:0] value;
    bit     [31:0] low;
    bit     [31:0] high;
    bit            pending;
    bit            seen_clear    [GATES];
    int            left;

    env.watchdog = 4_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = TB_NMAC > 4 ? 8 : 0;
    sink = TB_NMAC > 4 ? 9 : 1;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // the checked gates run a short list of their own first
    for (int k = 0; k < CHECKED; k++) begin
      static_da(SDR_MAX_PORTS'(1) << sink, da[k], 8'h60 + 8'(k));
      null_stream(da[k], checked_handle[k]);
      filter(checked_handle[k], 0, 1'b0, checked_gate[k]);
    end
    base = sched_ns() + 2 * longint'(lead) + OLD_CYCLE_NS;
    base -= base % OLD_CYCLE_NS;
    for (int k = 0; k < CHECKED; k++) begin
      gate_bank(checked_gate[k], base, OLD_CYCLE_NS, '{1'b1, 1'b0}, '{k, -1}, '{20_000, 20_000});
    end
    env.commit();
    for (int k = 0; k < CHECKED; k++) env.model.stream.gate_change_at(checked_gate[k], base);
    frames(sched_ns() + 10_000, base + 2 * OLD_CYCLE_NS);
    while (sched_ns() < base + 2 * OLD_CYCLE_NS) env.wait_cycles(64);
    env.wait_drain();
    for (int k = 0; k < CHECKED; k++) env.model.stream.gate_retire(checked_gate[k]);

    // Every gate gets 64 entries. The base times are written last, placed
    // the margin past the reference time of a commit that follows them by
    // as long as the list writes took per gate.
    write_start = env.cycle;
    write_lists();
    base = sched_ns() + longint'(real'(env.cycle - write_start) * TB_INCR_NS * 3.0 / 134.0) +
        longint'(lead) + MARGIN_NS;
    base -= base % OLD_CYCLE_NS;
    write_bases(base);
    for (int g = 0; g < GATES; g++) env.model.stream.gate_admin(g, mass_bank(g, base));
    env.commit();
    env.read_reg(20'h0_0088, low);
    env.read_reg(20'h0_008C, high);
    commit_time = longint'({high, low});
    change = base;
    if (commit_time + longint'(lead) > base) begin
      change = base + ((commit_time + longint'(lead) - base + CYCLE_NS - 1) / CYCLE_NS) * CYCLE_NS;
      env.report.error($sformatf(
                       "test setup: commit at %0d ns leaves the base %0d ns behind the reference time",
                       commit_time,
                       base
                       ));
    end
    for (int g = 0; g < GATES; g++) env.model.stream.gate_change_at(g, change);
    $display("NOTE stream_gate_mass: %0d gates committed at %0d ns, change at %0d ns", GATES,
             commit_time, change);

    // PENDING holds until the change time
    for (int k = 0; k < CHECKED; k++) begin
      read_status(checked_gate[k], pending);
      if (!pending)
        env.report.error($sformatf("gate %0d left PENDING before its change time", checked_gate[k]));
    end
    env.expect_write(REG_GATE_LIST + 20'(7) * 20'h200, 32'h1, SDR_RESP_SLVERR);
    env.write_reg(TB_REG_ERR_STATUS, 32'h4);
    env.write_reg(TB_REG_IRQ_STATUS, 32'h4);

    // Frames of the checked gates run across the change. From the change
    // time every gate is polled in turn until all have left PENDING, and a
    // poll later than the bound that finds PENDING fails.
    frames(sched_ns() + 10_000, change + 3 * INTERVAL_NS);
    while (sched_ns() < change) env.wait_cycles(1);
    tc_cycle = env.cycle;
    last_pending = 0;
    first_clear = 0;
    foreach (seen_clear[g]) seen_clear[g] = 1'b0;
    left = GATES;
    while (left != 0) begin
      for (int g = 0; g < GATES; g++) begin
        if (seen_clear[g]) continue;
        read_status(g, pending);
        if (pending) begin
          last_pending = env.cycle - tc_cycle;
          if (last_pending > TAKEOVER_BOUND) begin
            env.report.error($sformatf(
                             "gate %0d PENDING %0d cycles after the change time", g, last_pending));
            seen_clear[g] = 1'b1;
            left--;
          end
        end else begin
          seen_clear[g] = 1'b1;
          left--;
          first_clear = env.cycle - tc_cycle;
        end
      end
    end
    $display("NOTE stream_gate_mass: PENDING read high up to %0d cycles and every gate read low by %0d cycles after the change time",
             last_pending, first_clear);
    env.report.figure("stream_gate_mass_pending_seen_cycles", real'(last_pending));

    // admin and oper words of the checked gates
    for (int k = 0; k < CHECKED; k++) begin
      bit [19:0] regs = REG_GATE + 20'(checked_gate[k]) * 20'h80;
      env.read_reg(regs + 'h24, value);
      if (value != 32'(ENTRIES))
        env.report.error($sformatf("gate %0d OPER_LIST_LEN reads %0d", checked_gate[k], value));
      for (int i = 0; i < ENTRIES; i += 7) begin
        int ipv = entry_ipv(checked_gate[k], i);
        bit [31:0] word0 = {24'h0, 3'(ipv < 0 ? 0 : ipv), ipv >= 0, 3'b000,
                            entry_open(checked_gate[k], i)};
        for (int oper = 0; oper < 2; oper++) begin
          bit [19:0] list = (oper ? 20'hE_0000 : REG_GATE_LIST) + 20'(checked_gate[k]) * 20'h200 +
              20'(i) * 20'h8;
          env.read_reg(list, value);
          if (value != word0)
            env.report.error($sformatf(
                             "gate %0d %s entry %0d word 0 reads %h, expected %h",
                             checked_gate[k],
                             oper ? "oper" : "admin",
                             i,
                             value,
                             word0
                             ));
          env.read_reg(list + 20'h4, value);
          if (value != 32'(INTERVAL_NS))
            env.report.error($sformatf(
                             "gate %0d %s entry %0d word 1 reads %0d",
                             checked_gate[k],
                             oper ? "oper" : "admin",
                             i,
                             value
                             ));
        end
      end
    end

    while (sched_ns() < change + 3 * INTERVAL_NS) env.wait_cycles(64);
    env.wait_drain();
    for (int g = 0; g < GATES; g++) env.model.stream.gate_retire(g);
    for (int k = 0; k < CHECKED; k++) begin
      check_filter("mass", checked_handle[k], env.model.stream.ambiguous);
    end
  endtask

endclass
