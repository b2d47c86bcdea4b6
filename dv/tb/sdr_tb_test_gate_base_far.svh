// =============================================================================
// sdr_tb_test_gate_base_far.svh : port gate bases 2^63 ns or more ahead
// =============================================================================

class sdr_tb_test_gate_base_far extends sdr_tb_test_sched;

  localparam int IRQ_GATE_CHANGE = 7;
  localparam longint ENTRY_NS = 5_000;
  localparam longint WATCH_CYCLES = 20_000;
  localparam longint POLL_CYCLES = 800;
  localparam longint QUIET_CYCLES = 5_000;
  localparam longint FAR_SEC_LOW = 64'd9_300_000_000;
  localparam longint FAR_SEC_HIGH = 64'd10_000_000_000;
  localparam longint SHORT_LOW_NS = 100_000;
  localparam longint SHORT_HIGH_NS = 10_000_000;
  localparam bit [63:0] HALF_RANGE = 64'h8000_0000_0000_0000;

  bit     [63:0] far_base     [TB_NMAC];
  int            watch_polls = 0;
  int            far_commits = 0;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Lists
  // ===========================================================================

  // two 5,000 ns entries with hold and release, based at b modulo 2^64
  function sdr_tb_gate_list far_list(bit [63:0] b);
    sdr_tb_gate_list list = new();
    list.enable = 1'b1;
    list.add(8'h0F, ENTRY_NS, sdr_tb_gate_list::OP_HOLD);
    list.add(8'hF0, ENTRY_NS, sdr_tb_gate_list::OP_RELEASE);
    list.cycle_time = 2 * ENTRY_NS;
    list.base_sec   = 48'(b / 64'd1_000_000_000);
    list.base_ns    = 30'(b % 64'd1_000_000_000);
    return list;
  endfunction

  function bit [63:0] ptp_base(sdr_tb_gate_list list);
    return 64'(list.base_sec) * 64'd1_000_000_000 + 64'(list.base_ns);
  endfunction

  // a running list with a hold in each cycle and room for every frame
  function sdr_tb_gate_list near_list(int port);
    longint          scale = byte_ps(port) / 800;
    sdr_tb_gate_list list = random_list(port, $urandom_range(3, 1), guard_ns(port), 200 * scale,
                                        1_200 * scale, 0);
    list.op[0]      = sdr_tb_gate_list::OP_HOLD;
    list.op[$]      = sdr_tb_gate_list::OP_RELEASE;
    list.gates[0]   = list.gates[0] | 8'h80;
    return list;
  endfunction

  // ===========================================================================
  // Far commit
  // ===========================================================================

  // The far banks are kept from the gate model, which holds schedule times
  // as signed numbers, so the model runs the old list on as the core must.
  task write_far(int port, sdr_tb_gate_list list);
    env.gm.host_from[port].push_back(env.cycle);
    write_params(port, list);
    for (int i = 0; i < list.length(); i++) begin
      write_entry(port, i, list.gates[i], list.op[i], list.interval[i]);
    end
    env.gm.host_to[port].push_back(env.cycle + 16);
  endtask

  task commit_far(string name, bit at_least_half);
    bit     [31:0] low;
    bit     [31:0] high;
    bit     [31:0] status;
    bit     [63:0] reference;
    bit     [63:0] seen;
    longint        change;
    env.write_reg(TB_REG_IRQ_STATUS, 32'(1 << IRQ_GATE_CHANGE));
    env.commit_request();
    env.commit_wait();
    env.wait_cycles(CHANGE_TIME_CYCLES);
    env.read_reg(REG_COMMIT_TIME_LO, low);
    env.read_reg(REG_COMMIT_TIME_HI, high);
    reference = {high, low} + 64'(TB_CFG.config_change_lead_ns);
    far_commits++;
    for (int p = 0; p < TB_NMAC; p++) begin
      bit [63:0] ahead = far_base[p] - reference;
      if (at_least_half ? ahead < HALF_RANGE : far_base[p] <= reference) begin
        env.report.error($sformatf("%s: port %0d base %0d ns is not far enough after R = %0d ns",
                                   name, p, far_base[p], reference));
      end
      read_change_time(p, change);
      seen = 64'(change);
      if (seen != far_base[p]) begin
        env.report.error($sformatf("%s: port %0d CHANGE_TIME reads %0d ns, expected the base %0d ns (R = %0d ns)",
                                   name, p, seen, far_base[p], reference));
      end
      env.read_reg(gate_reg(p, GATE_STATUS), status);
      if (!status[STATUS_PENDING]) begin
        env.report.error($sformatf("%s: port %0d GATE_STATUS.PENDING is clear after the commit",
                                   name, p));
      end
    end
    $display("NOTE gate_base_far: %s committed with R = %0d ns, port 0 base %0d ns, %0d ns after R",
             name, reference, far_base[0], far_base[0] - reference);
  endtask

  // Nothing may take over while the far change waits. The oper registers
  // keep the old list and the gates and hold follow it in the gate model.
  task watch(string name, longint cycles, bit pending);
    bit     [31:0] status;
    bit     [31:0] irq;
    bit     [31:0] value;
    longint        change;
    longint        stop_cycle = env.cycle + cycles;
    while (env.cycle < stop_cycle) begin
      watch_polls++;

      // gates and hold so far against the old list
      env.gm.check_range(env.gm.epoch_from, env.cycle - 4);
      env.gm.epoch_from = env.cycle - 3;
      env.read_reg(TB_REG_IRQ_STATUS, irq);
      if (irq[IRQ_GATE_CHANGE]) begin
        env.report.error($sformatf("%s: IRQ_STATUS.GATE_CHANGE is set at schedule time %0d ns",
                                   name, now_sched()));
        env.write_reg(TB_REG_IRQ_STATUS, 32'(1 << IRQ_GATE_CHANGE));
      end
      for (int p = 0; p < TB_NMAC; p++) begin
        sdr_tb_gate_list old = env.gm.spans[p][$].list;
        env.read_reg(gate_reg(p, GATE_STATUS), status);
        if (status[STATUS_PENDING] != pending) begin
          env.report.error($sformatf("%s: port %0d GATE_STATUS.PENDING reads %0b at schedule time %0d ns, expected %0b",
                                     name, p, status[STATUS_PENDING], now_sched(), pending));
        end
        env.read_reg(gate_reg(p, GATE_OPER_CYCLE_TIME), value);
        if (value != 32'(old.cycle_time)) begin
          env.report.error($sformatf("%s: port %0d OPER_CYCLE_TIME reads %0d ns, the old list has %0d ns",
                                     name, p, value, old.cycle_time));
        end
        env.read_reg(gate_reg(p, GATE_OPER_CTRL), value);
        if (value[0] != old.enable) begin
          env.report.error($sformatf("%s: port %0d OPER_CTRL.ENABLE reads %0b, the old list has %0b",
                                     name, p, value[0], old.enable));
        end
      end
      env.wait_cycles(int'(POLL_CYCLES));
    end
    if (pending) begin
      for (int p = 0; p < TB_NMAC; p++) begin
        read_change_time(p, change);
        if (64'(change) != far_base[p]) begin
          env.report.error($sformatf("%s: port %0d CHANGE_TIME reads %0d ns at the end, expected %0d ns",
                                     name, p, 64'(change), far_base[p]));
        end
      end
    end
  endtask

  task traffic(longint span_ns);
    for (int p = 0; p < TB_NPORTS; p++) begin
      offer_classes(p, peer(p), frames_for(p, span_ns, 30, 600), 30, 60, 1200, 8'hFF);
    end
  endtask

  task cancel_far(string name);
    bit [31:0] status;
    for (int p = 0; p < TB_NMAC; p++) begin
      env.write_reg(gate_reg(p, GATE_CMD), 32'h1);
      env.read_reg(gate_reg(p, GATE_STATUS), status);
      if (status[STATUS_PENDING]) begin
        env.report.error($sformatf("%s: port %0d GATE_STATUS.PENDING still set after the cancel",
                                   name, p));
      end
      env.expect_write(gate_reg(p, GATE_ADMIN_CYCLE_EXT), 32'h0, SDR_RESP_OKAY);
    end
  endtask

  // a list from a past base, through the gate model, must take over
  task near_commit(string name);
    bit [31:0] irq;
    bit [31:0] value;
    env.write_reg(TB_REG_IRQ_STATUS, 32'(1 << IRQ_GATE_CHANGE));
    for (int p = 0; p < TB_NMAC; p++) write_bank(p, near_list(p));
    commit_gates();
    traffic(TB_CFG.config_change_lead_ns + 20_000);
    wait_takeover();
    env.read_reg(TB_REG_IRQ_STATUS, irq);
    if (!irq[IRQ_GATE_CHANGE]) begin
      env.report.error($sformatf("%s: IRQ_STATUS.GATE_CHANGE is clear after the takeover", name));
    end
    env.write_reg(TB_REG_IRQ_STATUS, 32'(1 << IRQ_GATE_CHANGE));
    for (int p = 0; p < TB_NMAC; p++) begin
      env.read_reg(gate_reg(p, GATE_OPER_CYCLE_TIME), value);
      if (value != 32'(env.gm.spans[p][$].list.cycle_time)) begin
        env.report.error($sformatf("%s: port %0d OPER_CYCLE_TIME reads %0d ns after the takeover, expected %0d ns",
                                   name, p, value, env.gm.spans[p][$].list.cycle_time));
      end
    end
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  // A base 9.3e9 to 1.0e10 s ahead, committed from the disabled engines
  // soon after reset, is cancelled and followed by a normal list. A base
  // 0.1 to 10 ms short of 2^64 ns then waits behind that list, is
  // cancelled, and another normal list takes over.
  virtual task body();
    env.watchdog = 600_000;
    start_gate_checks();

    // B - R at least 2^63 ns
    for (int p = 0; p < TB_NMAC; p++) begin
      longint seconds = FAR_SEC_LOW + longint'($urandom_range(
          int'((FAR_SEC_HIGH - FAR_SEC_LOW) / 1_000), 0)) * 1_000 + longint'($urandom_range(999, 0));
      sdr_tb_gate_list list = far_list(64'(seconds) * 64'd1_000_000_000 +
                                       64'($urandom_range(999_999_999, 0)));
      far_base[p] = ptp_base(list);
      write_far(p, list);
    end
    commit_far("far base", 1'b1);
    watch("far base", WATCH_CYCLES / 2, 1'b1);
    env.learn_stations();
    traffic(WATCH_CYCLES);
    watch("far base under traffic", WATCH_CYCLES / 2, 1'b1);
    cancel_far("far base");
    watch("far base cancelled", QUIET_CYCLES, 1'b0);
    env.wait_drain();
    near_commit("first list");

    // B 0.1 to 10 ms short of 2^64 ns
    for (int p = 0; p < TB_NMAC; p++) begin
      longint short_ns = longint'($urandom_range(int'(SHORT_HIGH_NS), int'(SHORT_LOW_NS)));
      sdr_tb_gate_list list = far_list(64'h0 - 64'(short_ns));
      far_base[p] = ptp_base(list);
      write_far(p, list);
    end
    commit_far("base near 2^64", 1'b0);
    traffic(WATCH_CYCLES * 2);
    watch("base near 2^64", WATCH_CYCLES, 1'b1);
    cancel_far("base near 2^64");
    watch("base near 2^64 cancelled", QUIET_CYCLES, 1'b0);
    env.wait_drain();
    near_commit("second list");
    env.wait_drain();
    finish_gate_checks();
    env.report.figure("base_far_commits", real'(far_commits));
    env.report.figure("base_far_polls", real'(watch_polls));
  endtask

endclass
