// =============================================================================
// sdr_tb_test_stream_gate_cancel.svh : cancel of a stream gate change
// =============================================================================

class sdr_tb_test_stream_gate_cancel extends sdr_tb_stream_test;

  localparam int GATE = 9;
  localparam int HANDLE = 131;
  localparam longint CYCLE_NS = 40_000;
  localparam longint SPACING_NS = 5_000;
  localparam int REBUILD_CYCLES = 2_048;
  localparam int GATE_CMD = 'h4C;
  localparam int CHANGE_TIME_LO = 'h44;
  localparam int CHANGE_TIME_HI = 'h48;
  localparam int OPER_LIST_LEN = 'h24;
  localparam bit [31:0] IRQ_GATE_CHANGE = 32'h80;
  localparam bit [31:0] IRQ_HOST_ERROR = 32'h4;
  localparam bit [31:0] ERR_BANK_LATCHED = 32'h4;

  int        src;
  int        sink;
  bit [47:0] da;
  bit [31:0] lead;
  bit [19:0] regs;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // the first list, open then closed, and its inverse in three entries
  task first_list(longint base);
    gate_bank(GATE, base, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{20_000, 20_000});
  endtask

  task second_list(longint base);
    gate_bank(GATE, base, CYCLE_NS, '{1'b0, 1'b1, 1'b0}, '{-1, -1, -1}, '{10_000, 20_000, 10_000});
  endtask

  // frames every 5 us from one time to another, away from every edge of
  // both lists
  task frames(longint from_ns, longint to_ns);
    for (longint at = from_ns; at < to_ns; at += SPACING_NS) begin
      longint phase = (at % 10_000 + 10_000) % 10_000;
      if (phase < 1_500 || phase > 8_500) at += 2_500;
      if (at < sched_ns() + 15_000) continue;
      void'(frame_at(src, da, at, 100, 0));
    end
  endtask

  task check_status(string part, bit pending);
    bit [31:0] status;
    env.read_reg(regs + GATE_STATUS, status);
    if (status[0] != pending) begin
      env.report.error(
          $sformatf("%s: GATE_STATUS.PENDING reads %0b, expected %0b", part, status[0], pending));
    end
  endtask

  task check_list_len(string part, int entries);
    bit [31:0] value;
    env.read_reg(regs + OPER_LIST_LEN, value);
    if (value[6:0] != 7'(entries)) begin
      env.report.error($sformatf(
                       "%s: OPER_LIST_LEN reads %0d, expected %0d", part, value[6:0], entries));
    end
  endtask

  task check_irq(string part, bit expected);
    bit [31:0] value;
    env.read_reg(TB_REG_IRQ_STATUS, value);
    if ((value & IRQ_GATE_CHANGE) != (expected ? IRQ_GATE_CHANGE : 32'h0)) begin
      env.report.error(
          $sformatf("%s: IRQ_STATUS.GATE_CHANGE reads %0b, expected %0b", part, value[7], expected
          ));
    end
    env.write_reg(TB_REG_IRQ_STATUS, IRQ_GATE_CHANGE);
  endtask

  virtual task body();
    longint    base;
    longint    change;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] value;
    longint    cancel_cycle;

    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src  = TB_NMAC > 4 ? 8 : 0;
    sink = TB_NMAC > 4 ? 9 : 1;
    regs = REG_GATE + 20'(GATE) * 20'h80;
    env.read_reg(TB_REG_CONFIG_LEAD, lead);

    // the first list runs
    static_da(SDR_MAX_PORTS'(1) << sink, da, 8'h5A);
    null_stream(da, HANDLE);
    filter(HANDLE, 0, 1'b0, GATE);
    base = sched_ns() + 2 * longint'(lead) + 40_000;
    base -= base % CYCLE_NS;
    first_list(base);
    gate_commit(GATE, base);
    check_irq("first list", 1'b1);

    // A change 40 us past the reference time is pending, and the bank is
    // latched until it is cancelled.
    change = sched_ns() + 2 * longint'(lead) + 40_000;
    change -= change % 10_000;
    second_list(change);
    env.commit();
    check_status("pending", 1'b1);
    env.expect_write(regs + 'h0C, 32'd0, SDR_RESP_SLVERR);
    env.expect_write(REG_GATE_LIST + 20'(GATE) * 20'h200 + 20'h4, 32'd20_000, SDR_RESP_SLVERR);
    env.expect_write(REG_GATE_LIST + 20'(GATE) * 20'h200, 32'h1, SDR_RESP_SLVERR);
    env.read_reg(TB_REG_ERR_STATUS, value);
    if (!value[2])
      env.report.error("pending: ERR_STATUS.BANK_LATCHED is clear after a refused write");
    env.write_reg(TB_REG_ERR_STATUS, ERR_BANK_LATCHED);
    env.write_reg(TB_REG_IRQ_STATUS, IRQ_HOST_ERROR);
    env.wait_cycles(REBUILD_CYCLES + 100);
    env.read_reg(regs + CHANGE_TIME_LO, low);
    env.read_reg(regs + CHANGE_TIME_HI, high);
    if ({high, low} != 64'(change)) begin
      env.report.error($sformatf("pending: CHANGE_TIME reads %0d, expected %0d", {high, low}, change
                       ));
    end

    // Frames run across the change time. The cancel lands 4 us before it,
    // so the first list runs on, and frames met in the rebuild may be
    // dropped as realigning.
    frames(sched_ns() + 15_000, change + 2 * CYCLE_NS);
    while (sched_ns() < change - 4_000) env.wait_cycles(8);
    env.write_reg(regs + GATE_CMD, 32'h1);
    cancel_cycle = env.cycle;
    env.model.stream.gate_cancel(GATE);
    env.model.stream.stale_from.push_back(cancel_cycle - 64);
    env.model.stream.stale_to.push_back(cancel_cycle + REBUILD_CYCLES + 64);
    check_status("cancelled", 1'b0);
    env.write_reg(regs + 'h0C, 32'd0);
    env.wait_drain();
    while (sched_ns() < change + 2 * CYCLE_NS) env.wait_cycles(64);
    check_list_len("cancelled", 2);
    check_irq("cancelled", 1'b0);
    check_filter("cancelled", HANDLE, env.model.stream.ambiguous);

    // a cancel with no change pending has no effect
    env.write_reg(regs + GATE_CMD, 32'h1);
    check_status("idle cancel", 1'b0);
    frames(sched_ns() + 15_000, sched_ns() + 2 * CYCLE_NS);
    env.wait_drain();
    check_list_len("idle cancel", 2);

    // The bank written again after the cancel takes over, and a cancel
    // after the takeover changes nothing.
    change = sched_ns() + 2 * longint'(lead) + 40_000;
    change -= change % 10_000;
    second_list(change);
    gate_commit(GATE, change);
    check_irq("taken over", 1'b1);
    env.write_reg(regs + GATE_CMD, 32'h1);
    check_status("late cancel", 1'b0);
    frames(sched_ns() + 15_000, sched_ns() + 2 * CYCLE_NS);
    env.wait_drain();
    check_list_len("late cancel", 3);
    check_filter("late cancel", HANDLE, env.model.stream.ambiguous);
  endtask

endclass
