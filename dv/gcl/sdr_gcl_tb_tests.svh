// =============================================================================
// sdr_gcl_tb_tests.svh : directed and random tests of the gate engines
// =============================================================================

// ============================================================================
// Registers
// ============================================================================

task automatic test_regs();
  logic [31:0] data;

  // reset values
  for (int p = 0; p < NMAC; p++) begin
    expect_reg(p, 'h000, 32'h0000_FF00);
    expect_reg(p, 'h040, 32'h0000_FF00);
    expect_reg(p, 'h080, 32'h0000_FF00);
    expect_reg(p, 'h008, 32'h0);
    expect_reg(p, 'h084, 32'h0);
    if (gate[p].open !== 8'hFF || gate[p].hold !== 1'b0) fail("gates not open after reset");
  end

  // field rules
  expect_write(0, 'h004, 32'd257, SDR_UREG_BAD_VALUE);
  expect_write(0, 'h010, 32'd1_000_000_000, SDR_UREG_BAD_VALUE);
  expect_write(0, 'h01C, 32'd5001, SDR_UREG_BAD_VALUE);
  expect_write(0, 'h020, 32'd5001, SDR_UREG_BAD_VALUE);
  expect_write(0, 'h1004, 32'd31, SDR_UREG_BAD_VALUE);
  write_ok(0, 'h1004, 32'd100);
  expect_write(0, 'h1000, 32'h0000_03FF, SDR_UREG_BAD_VALUE);
  expect_reg(0, 'h080, 32'h0000_FF00);
  write_ok(0, 'h004, 32'd256);
  write_ok(0, 'h01C, 32'd5000);
  expect_reg(0, 'h004, 32'd256);
  expect_reg(0, 'h01C, 32'd5000);
  expect_reg(0, 'h080, 32'h0000_FF04);

  // list words
  write_ok(1, 'h1004 + 8 * 7, 32'd4321);
  write_ok(1, 'h1000 + 8 * 7, 32'h0000_01A5);
  expect_reg(1, 'h1000 + 8 * 7, 32'h0000_01A5);
  expect_reg(1, 'h1004 + 8 * 7, 32'd4321);
  expect_reg(1, 'h2000 + 8 * 7, 32'h0);

  // RO and unmapped
  access(1'b1, port_reg(0, 'h040), 32'h1);
  if (!last_rsp.bad_write) fail("write to OPER_CTRL not refused");
  access(1'b1, port_reg(0, 'h080), 32'h1);
  if (!last_rsp.bad_write) fail("write to GATE_STATUS not refused");
  access(1'b1, port_reg(0, 'h2000), 32'h1);
  if (!last_rsp.bad_write) fail("write to the oper list not refused");
  for (int k = 0; k < 5; k++) begin
    logic [19:0] addr;
    unique case (k)
      0: addr = port_reg(NMAC, 'h000);
      1: addr = port_reg(0, 'h024);
      2: addr = port_reg(0, 'h3000);
      3: addr = port_reg(0, 'h1800);
      default: addr = port_reg(9, 'h090);
    endcase
    access(1'b0, addr, 32'h0);
    if (last_rsp.err != SDR_UREG_UNMAPPED) fail($sformatf("%05h is not unmapped", addr));
  end

  // GATE_CMD reads zero, a cancel with nothing pending does nothing
  expect_reg(0, 'h08C, 32'h0);
  write_ok(0, 'h08C, 32'h1);
  access(1'b0, port_reg(0, 'h084), 32'h0);
  if (!last_rsp.latch) fail("CHANGE_TIME_LO does not latch");

  // a written bank that is enabled needs a list and a cycle of 1,000 ns
  write_ok(2, 'h000, 32'h0000_FF01);
  @(negedge clk);
  if (!stat.bad_bank) fail("enabled bank with no list is not bad");
  write_ok(2, 'h004, 32'd1);
  write_ok(2, 'h008, 32'd999);
  @(negedge clk);
  if (!stat.bad_bank) fail("enabled bank with a short cycle is not bad");
  write_ok(2, 'h008, 32'd1000);
  @(negedge clk);
  if (stat.bad_bank) fail("good bank reported bad");
  write_ok(2, 'h008, 32'd0);
  @(negedge clk);
  host_fence = 1'b1;
  @(negedge clk);
  host_fence = 1'b0;
  @(negedge clk);
  if (stat.bad_bank) fail("host reset kept the written mark");
  read_reg(2, 'h080, data);
  if (data[2]) fail("WRITTEN survives a host reset");
endtask

// ============================================================================
// Holding register of the list entries
// ============================================================================

task automatic test_holding();
  write_ok(1, 'h1004 + 8 * 3, 32'd4321);
  expect_write(1, 'h1004 + 8 * 3, 32'd31, SDR_UREG_BAD_VALUE);

  // other accesses between the two words
  expect_reg(0, 'h008, 32'h0);
  expect_write(2, 'h004, 32'd257, SDR_UREG_BAD_VALUE);

  write_ok(1, 'h1000 + 8 * 3, 32'h0000_0155);
  expect_reg(1, 'h1000 + 8 * 3, 32'h0000_0155);
  expect_reg(1, 'h1004 + 8 * 3, 32'd4321);
endtask

// ============================================================================
// Random lists and a second commit with cut and stretch
// ============================================================================

task automatic test_lists();
  bit [NMAC-1:0] ports;
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < NMAC; p++) begin
      gcl_list list;
      list = random_list((round % 2 == 0) ? 12 : 40, 9000, 1'b0);
      if (round > 0) list.base = now.sched - longint'($urandom_range(0, 100_000));
      write_list(p, list);
      check_on[p] = 1'b1;
      ttc_on[p] = 1'b1;
    end
    ports = '1;
    commit_now(ports, $urandom_range(1, 20));
    run_us(40);
    for (int p = 0; p < NMAC; p++) wait_refill(p);
    // the refilled admin bank holds the new oper list
    for (int i = 0; i < admin[0].len; i++) begin
      logic [31:0] a, o;
      read_reg(0, 'h1000 + 8 * i, a);
      read_reg(0, 'h2000 + 8 * i, o);
      if (a !== o || o !== {22'h0, admin[0].entry_op[i], admin[0].entry_gates[i]})
        fail($sformatf("entry %0d: admin %08h oper %08h", i, a, o));
    end
  end
  run_us(20);
endtask

// ============================================================================
// Config change in detail
// ============================================================================

task automatic test_change();
  gcl_list first, second;
  longint unsigned tc, done_at, seen;
  logic [31:0] low, high, status;

  first = random_list(8, 4000, 1'b0);
  write_list(0, first);
  check_on[0] = 1'b1;
  ttc_on[0] = 1'b1;
  commit_now(1, 3);
  run_us(20);
  wait_refill(0);

  for (int round = 0; round < 6; round++) begin
    // a base in the past whose boundary falls on the commit itself
    second = random_list(8, 4000, 1'b0);
    second.ext = (round % 3 == 0) ? 0 : (round % 3 == 1) ? second.cycle : 2 * second.cycle;
    if (round % 2 == 0) second.cycle = 1250;
    done_at = now.sched + 2000;
    second.base = done_at - 20 * second.cycle;
    write_list(0, second);
    while (now.sched < done_at) @(negedge clk);
    tc = change_time(second, done_at + LEAD);

    // latch, then done with the commit time on the boundary
    @(negedge clk);
    commit.latch = 1'b1;
    @(negedge clk);
    commit.latch = 1'b0;
    commit.done = 1'b1;
    commit.done_time = done_at;
    model[0].take(second.copy(), tc);
    cap_from[0] = now.sched;
    cap_to[0] = tc;
    @(negedge clk);
    commit.done = 1'b0;

    read_reg(0, 'h080, status);
    if (!status[0]) fail("PENDING low after the commit");
    expect_write(0, 'h008, 32'd5000, SDR_UREG_LATCHED);
    expect_write(0, 'h1000, 32'h1, SDR_UREG_LATCHED);
    expect_write(0, 'h1004 + 8 * 9, 32'd777, SDR_UREG_LATCHED);
    repeat (300) @(negedge clk);
    read_reg(0, 'h084, low);
    high = last_rsp.rlatch;
    expect_reg(0, 'h088, high);
    if ({high, low} != tc) fail($sformatf("change time %0d, expected %0d", {high, low}, tc));

    // takeover at Tc, with the oper registers and GATE_CHANGE
    seen = 0;
    while (now.sched < tc + 100) begin
      @(negedge clk);
      if (stat.gate_change) seen = now.sched;
    end
    if (seen < tc || seen > tc + 4) fail($sformatf("gate change at %0d, Tc %0d", seen, tc));
    expect_reg(0, 'h048, second.cycle[31:0]);
    expect_reg(0, 'h04C, second.ext[31:0]);
    wait_refill(0);
    if (now.sched > tc + 2 * REFILL_CYCLES) fail("refill took too long");

    // the refused word 1 left the holding register alone
    write_ok(0, 'h1000 + 8 * 255, 32'h0000_0001);
    expect_reg(0, 'h1004 + 8 * 255, second.interval[second.len-1][31:0]);
    write_ok(0, 'h008, second.cycle[31:0]);
    run_us(10);
  end
endtask

// ============================================================================
// Cancel
// ============================================================================

task automatic test_cancel();
  gcl_list first, second;
  logic [31:0] status;

  first = random_list(8, 4000, 1'b0);
  write_list(1, first);
  check_on[1] = 1'b1;
  ttc_on[1] = 1'b1;
  commit_now(2, 3);
  run_us(15);
  wait_refill(1);

  for (int round = 0; round < 4; round++) begin
    second = random_list(8, 4000, 1'b0);
    second.ext = (round % 2 == 0) ? 0 : second.cycle;
    write_list(1, second);
    if (round == 0) begin
      // cancel between latch and done: the done starts nothing
      @(negedge clk);
      commit.latch = 1'b1;
      @(negedge clk);
      commit.latch = 1'b0;
      write_ok(1, 'h08C, 32'h1);
      commit.done = 1'b1;
      commit.done_time = now.sched;
      @(negedge clk);
      commit.done = 1'b0;
    end else begin
      commit_now(2, 2);
      repeat ((round == 1) ? 20 : 400) @(negedge clk);
      write_ok(1, 'h08C, 32'h1);
      // the old list runs on
      void'(model[1].lists.pop_back());
      model[1].lists[$].ends = NEVER;
      model[1].lists[$].stretched = 0;
      cap_from[1] = NEVER;
      cap_to[1] = 0;
    end
    read_reg(1, 'h080, status);
    if (status[0]) fail("PENDING high after a cancel");
    run_us(20);
    if (stat.gate_change) fail("takeover after a cancel");
  end
endtask

// ============================================================================
// Hold and release
// ============================================================================

// hold level from the model list: the latest hold or release time at or
// before t, over the cycles that can reach t
function automatic bit hold_model(input gcl_list list, input longint unsigned t,
                                  output bit known);
  longint unsigned cs, best, at;
  bit level;
  known = 0;
  best = 0;
  level = 0;
  cs = list.cycle_start(t);
  for (int k = -1; k <= 8; k++) begin
    longint unsigned start;
    start = cs + longint'(k) * list.cycle;
    if (start < list.takeover) continue;
    for (int i = 0; i < list.len; i++) begin
      if (list.start[i] >= list.cycle || list.entry_op[i] == 0) continue;
      at = start + list.start[i] - ((list.entry_op[i] == 1) ? list.hold_adv : list.release_adv);
      if (at <= t && (!known || at >= best)) begin
        known = 1;
        best  = at;
        level = (list.entry_op[i] == 1);
      end
    end
  end
  return level;
endfunction

task automatic test_hold();
  gcl_list list;
  longint unsigned tc;
  bit known, level;
  int checked;
  for (int round = 0; round < 3; round++) begin
    list = random_list(10, 9000, 1'b1);
    list.hold_adv = (round == 0) ? 0 : longint'($urandom_range(0, 5000));
    list.release_adv = list.hold_adv;
    list.ext = 0;
    if (round > 0) list.base = now.sched - longint'($urandom_range(0, 100_000));
    write_list(2, list);
    check_on[2] = 1'b1;
    ttc_on[2] = 1'b1;
    commit_now(4, 2);
    tc = model[2].lists[$].takeover;
    checked = 0;
    while (now.sched < tc + 60_000) begin
      @(negedge clk);
      if (now.sched >= tc + 6000) begin
        level = hold_model(model[2].lists[$], now.sched, known);
        if (known) begin
          checked++;
          if (gate[2].hold !== level) begin
            gcl_list l;
            l = model[2].lists[$];
            $display("DBG adv %0d/%0d base %0d cycle %0d len %0d cs %0d", l.hold_adv, l.release_adv, l.base, l.cycle, l.len, l.cycle_start(now.sched));
            for (int i = 0; i < l.len; i++) $display("DBG %0d start %0d op %0d", i, l.start[i], l.entry_op[i]);
            fail($sformatf("hold %0d, model %0d", gate[2].hold, level));
          end
        end
      end
    end
    $display("FIGURE gcl hold round %0d checked %0d cycles", round, checked);
    wait_refill(2);
  end
endtask

// ============================================================================
// Time steps
// ============================================================================

function automatic bit realigning(input int port);
  unique case (port)
    0: return u_dut.g_port[0].u_port.realign_o;
    1: return u_dut.g_port[1].u_port.realign_o;
    2: return u_dut.g_port[2].u_port.realign_o;
    default: return u_dut.g_port[3].u_port.realign_o;
  endcase
endfunction

task automatic test_step();
  gcl_list list, second;
  longint unsigned tc, step_at;
  int closed;
  for (int p = 0; p < NMAC; p++) begin
    list = random_list(30, 9000, 1'b0);
    list.base = now.sched - 64'd3_000_000_000;
    write_list(p, list);
    check_on[p] = 1'b1;
    ttc_on[p] = 1'b1;
  end
  commit_now('1, 2);
  run_us(30);

  for (int round = 0; round < 6; round++) begin
    // a pending change on port 3 in half of the rounds
    if (round % 2 == 1) begin
      second = random_list(12, 9000, 1'b0);
      second.base = now.sched - 64'd1_000_000;
      write_list(3, second);
      commit_now(8, 2);
      repeat ($urandom_range(10, 400)) @(negedge clk);
    end

    @(negedge clk);
    step_ns = (round % 3 == 0) ? -longint'($urandom_range(1000, 300_000)) :
        longint'($urandom_range(1000, 2_000_000));
    step_req = 1'b1;
    // the schedule time moves one cycle after the request
    @(negedge clk);
    for (int p = 0; p < NMAC; p++) check_on[p] = 1'b0;
    @(negedge clk);
    step_at = cycle;
    @(negedge clk);
    if (round % 2 == 1) begin
      // the change time follows the time after the step
      tc = change_time(second, now.sched + LEAD);
      void'(model[3].lists.pop_back());
      if (model[3].active >= model[3].lists.size()) model[3].active = model[3].lists.size() - 1;
      model[3].lists[$].ends = NEVER;
      model[3].lists[$].stretched = 0;
      model[3].take(second.copy(), tc);
      cap_from[3] = now.sched;
      cap_to[3] = tc;
    end

    // all gates closed while realigning, and realigned in time
    closed = 0;
    while (stat.realign) begin
      for (int p = 0; p < NMAC; p++) begin
        if (realigning(p) && gate[p].open !== 8'h00)
          fail($sformatf("port %0d open while realigning", p));
      end
      if (cycle - step_at > REALIGN_CYCLES) fail("realignment over 1,024 cycles");
      @(negedge clk);
      closed++;
    end
    $display("FIGURE gcl realign %0d cycles", closed);
    for (int p = 0; p < NMAC; p++) check_on[p] = 1'b1;
    run_us(25);
    if (round % 2 == 1) wait_refill(3);
  end
endtask

// ============================================================================
// Dense list: close search across many short entries
// ============================================================================

task automatic test_dense();
  gcl_list list;
  longint unsigned tc, opened_at, reached;
  rcfg.port[0].ps_per_byte = 16'd8000;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 64;
  list.cycle = 64 * 488;
  list.ext = 0;
  list.base = now.sched - 64'd1_000_000;
  list.hold_adv = 0;
  list.release_adv = 0;
  for (int i = 0; i < 64; i++) begin
    list.interval[i] = 488;
    list.entry_gates[i] = {7'($urandom()), (i < 56) ? 1'b1 : 1'b0};
    list.entry_op[i] = 0;
  end
  list.finish();
  write_list(0, list);
  check_on[0] = 1'b1;
  ttc_on[0] = 1'b1;
  commit_now(1, 2);
  tc = model[0].lists[$].takeover;
  while (now.sched < tc + 2 * list.cycle) @(negedge clk);

  // class 0 opens at the next cycle start; a 1,000-byte frame at 1 GbE
  // needs 8,192 ns plus the dispatch latency
  for (int round = 0; round < 3; round++) begin
    opened_at = list.cycle_start(now.sched) + list.cycle;
    while (now.sched < opened_at) @(negedge clk);
    reached = 0;
    while (now.sched < opened_at + 2000) begin
      @(negedge clk);
      if (reached == 0 && gate[0].open[0] && gate[0].ttc[0] >= 8320) reached = now.sched;
    end
    if (reached == 0) fail("time to close never covered a 1,000-byte frame");
    $display("FIGURE gcl dense list: 1,000-byte frame fits %0d ns after the class opens",
             reached - opened_at);
    if (gate[0].ttc[0] < 16_000) fail($sformatf("time to close %0d after 2 us", gate[0].ttc[0]));
  end
endtask

// ============================================================================
// Final time to close after an opening
// ============================================================================

// Cycles from the opening of a class on port 0 until its time to close is
// final, or -1 when that takes past the given limit.
task automatic final_delay(input int cls, input int limit, output int delay);
  delay = -1;
  for (int waited = 0; waited <= limit; waited++) begin
    if (gate[0].open[cls] && gate[0].ttc_final[cls]) begin
      delay = waited;
      return;
    end
    @(negedge clk);
  end
endtask

task automatic program_port0(input gcl_list list);
  longint unsigned tc;
  write_list(0, list);
  check_on[0] = 1'b1;
  ttc_on[0] = 1'b1;
  commit_now(1, 2);
  tc = model[0].lists[$].takeover;
  while (now.sched < tc + 2 * list.cycle) @(negedge clk);
endtask

// Classes 1 and 2 open together at 10 GbE and close 6,000 ns later. Then a
// 1 GbE list of 64 slots of 488 ns keeps class 0 open over 56 of them, so
// the search covers its span before it finds the close. Both must turn
// final well inside the 128 cycles that a dispatcher waits for them.
task automatic test_close_final();
  gcl_list list;
  int worst_sparse, worst_dense;
  rcfg.port[0].ps_per_byte = 16'd800;
  rcfg.port[0].tx_latency_ns = 16'd0;
  list = new();
  list.enable = 1;
  list.gates = 8'h00;
  list.len = 3;
  list.cycle = 20_000;
  list.ext = 0;
  list.base = now.sched - 64'd1_000_000;
  list.hold_adv = 0;
  list.release_adv = 0;
  list.interval[0] = 3000;
  list.interval[1] = 6000;
  list.interval[2] = 11_000;
  list.entry_gates = '{default: 8'h00};
  list.entry_gates[1] = 8'h06;
  list.entry_op = '{default: 2'd0};
  list.finish();
  program_port0(list);

  worst_sparse = 0;
  for (int round = 0; round < 8; round++) begin
    int delay[2];
    while (gate[0].open[1]) @(negedge clk);
    while (!gate[0].open[1]) @(negedge clk);
    if (!gate[0].open[2]) fail("classes 1 and 2 opened apart");
    fork
      final_delay(1, 32, delay[0]);
      final_delay(2, 32, delay[1]);
    join
    foreach (delay[i]) begin
      if (delay[i] < 0) fail($sformatf("class %0d time to close not final in 32 cycles", i + 1));
      if (delay[i] > worst_sparse) worst_sparse = delay[i];
    end
    if (gate[0].ttc[1] < 5900 || gate[0].ttc[2] < 5900)
      fail($sformatf("final times to close %0d and %0d", gate[0].ttc[1], gate[0].ttc[2]));
  end

  rcfg.port[0].ps_per_byte = 16'd8000;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 64;
  list.cycle = 64 * 488;
  list.ext = 0;
  list.base = now.sched - 64'd1_000_000;
  list.hold_adv = 0;
  list.release_adv = 0;
  for (int i = 0; i < 64; i++) begin
    list.interval[i] = 488;
    list.entry_gates[i] = {7'($urandom()), (i < 56) ? 1'b1 : 1'b0};
    list.entry_op[i] = 0;
  end
  list.finish();
  program_port0(list);

  worst_dense = 0;
  for (int round = 0; round < 4; round++) begin
    int delay;
    while (gate[0].open[0]) @(negedge clk);
    while (!gate[0].open[0]) @(negedge clk);
    final_delay(0, 96, delay);
    if (delay < 0) fail("class 0 time to close not final in 96 cycles");
    if (delay > worst_dense) worst_dense = delay;
  end

  $display("FIGURE gcl close_final: final %0d cycles after a common opening, %0d on a dense list",
           worst_sparse, worst_dense);
endtask

// ============================================================================
// Realignment with full lists
// ============================================================================

task automatic test_realign();
  gcl_list list;
  longint unsigned step_at;
  int closed, worst;
  worst = 0;
  for (int p = 0; p < NMAC; p++) begin
    list = new();
    list.enable = 1;
    list.gates = 8'hFF;
    list.len = 256;
    for (int i = 0; i < 256; i++) begin
      list.interval[i] = longint'($urandom_range(32, 120));
      list.entry_gates[i] = 8'($urandom());
      list.entry_op[i] = 2'($urandom_range(0, 2));
    end
    list.finish();
    list.cycle = list.start[256];
    list.ext = 0;
    list.base = now.sched - 64'd2_000_000_000;
    list.hold_adv = longint'($urandom_range(0, 5000));
    list.release_adv = longint'($urandom_range(0, 5000));
    write_list(p, list);
    check_on[p] = 1'b1;
    ttc_on[p] = 1'b1;
  end
  commit_now('1, 2);
  run_us(60);

  // steps that land late in the cycle make the walkers pass most entries
  for (int round = 0; round < 8; round++) begin
    @(negedge clk);
    step_ns = (round % 2 == 0) ? -longint'($urandom_range(1000, 300_000)) :
        longint'($urandom_range(1000, 2_000_000));
    step_req = 1'b1;
    // the schedule time moves one cycle after the request
    @(negedge clk);
    for (int p = 0; p < NMAC; p++) check_on[p] = 1'b0;
    @(negedge clk);
    step_at = cycle;
    @(negedge clk);
    if (!stat.realign) fail("no realignment after a step");
    closed = 0;
    while (stat.realign) begin
      @(negedge clk);
      closed++;
    end
    if (closed > worst) worst = closed;
    $display("FIGURE gcl realign 256 entries, %0d cycles", closed);
    if (cycle - step_at > REALIGN_CYCLES)
      fail($sformatf("realignment took %0d cycles with 256-entry lists", cycle - step_at));
    for (int p = 0; p < NMAC; p++) check_on[p] = 1'b1;
    run_us(30);
  end
  $display("FIGURE gcl realign 256 entries worst %0d cycles", worst);
endtask

// ============================================================================
// Commit done while a port realigns after a step
// ============================================================================

task automatic test_step_commit();
  gcl_list list, second;
  longint unsigned step_at, tc;
  int port, gap;
  for (int p = 0; p < NMAC; p++) begin
    list = random_list(20, 9000, 1'b0);
    list.base = now.sched - 64'd2_000_000_000;
    write_list(p, list);
    check_on[p] = 1'b1;
    ttc_on[p] = 1'b1;
  end
  commit_now('1, 2);
  run_us(30);

  for (int round = 0; round < 8; round++) begin
    port = round % NMAC;
    gap = $urandom_range(0, 120);
    second = random_list(12, 9000, 1'b0);
    second.base = now.sched - 64'd1_000_000_000 + longint'($urandom_range(0, 5000));
    write_list(port, second);

    // in odd rounds the commit latches before the step and is done after it
    @(negedge clk);
    if (round % 2 == 1) begin
      commit.latch = 1'b1;
      @(negedge clk);
      commit.latch = 1'b0;
    end
    step_ns = (round % 4 < 2) ? -longint'($urandom_range(1000, 300_000)) :
        longint'($urandom_range(1000, 2_000_000));
    step_req = 1'b1;
    // the schedule time moves one cycle after the request
    @(negedge clk);
    for (int p = 0; p < NMAC; p++) check_on[p] = 1'b0;
    @(negedge clk);
    step_at = cycle;
    repeat (gap) @(negedge clk);
    if (round % 2 == 1) begin
      commit.done = 1'b1;
      commit.done_time = now.sched;
      tc = change_time(admin[port], now.sched + LEAD);
      model[port].take(admin[port].copy(), tc);
      cap_from[port] = now.sched;
      cap_to[port] = tc;
      @(negedge clk);
      commit.done = 1'b0;
    end else begin
      commit_now(1 << port, 2);
    end

    while (stat.realign) begin
      for (int p = 0; p < NMAC; p++) begin
        if (realigning(p) && gate[p].open !== 8'h00)
          fail($sformatf("port %0d open while realigning", p));
      end
      if (cycle - step_at > REALIGN_CYCLES) fail("realignment over 1,024 cycles");
      @(negedge clk);
    end
    for (int p = 0; p < NMAC; p++) check_on[p] = 1'b1;
    run_us(25);
    wait_refill(port);
  end
endtask

// ============================================================================
// Backward step to more than one cycle before the base
// ============================================================================

task automatic test_step_base();
  gcl_list list;
  longint unsigned start, rise_at, fall_at, open_at;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 2;
  list.interval[0] = 594;
  list.entry_gates[0] = 8'hEA;
  list.entry_op[0] = 2'd1;
  list.interval[1] = 15324;
  list.entry_gates[1] = 8'hFF;
  list.entry_op[1] = 2'd2;
  list.finish();
  list.cycle = 15918;
  list.ext = 3979;
  list.hold_adv = 703;
  list.release_adv = 0;

  for (int round = 0; round < 6; round++) begin
    list.base = now.sched + 20_000;
    write_list(0, list);
    commit_now(1, 2);
    while (now.sched < list.base + 2500 + 1000 * (round % 3)) @(negedge clk);

    // from round 3 a further change is pending across the step, and its
    // change time, recomputed after the step, lies beyond the checks below
    if (round >= 3) begin
      gcl_list second;
      second = random_list(4, 9000, 1'b0);
      second.base = now.sched - 64'd1_000_000_000;
      write_list(0, second);
      commit_now(1, 2);
      repeat (100 * round) @(negedge clk);
    end

    // the gates stay closed until one cycle before the base, where entry 0
    // holds and entry 1 releases
    @(negedge clk);
    step_ns = -longint'(22_899);
    step_req = 1'b1;
    // the schedule time moves one cycle after the request
    @(negedge clk);
    @(negedge clk);
    start = list.base - list.cycle;
    rise_at = 0;
    fall_at = 0;
    open_at = 0;
    while (now.sched < start + 2000) begin
      @(negedge clk);
      if (!stat.realign) begin
        if (now.sched < start && gate[0].open !== 8'h00)
          fail($sformatf("gates %02h before the cycle ahead of the base", gate[0].open));
        if (open_at == 0 && gate[0].open == 8'hEA) open_at = now.sched;
        if (rise_at == 0 && gate[0].hold) rise_at = now.sched;
        if (rise_at != 0 && fall_at == 0 && !gate[0].hold) fall_at = now.sched;
      end
    end
    $display("FIGURE gcl step_base round %0d: gates at +%0d, hold at +%0d, release at +%0d", round,
             open_at - start, rise_at - (start - 703), fall_at - (start + 594));
    if (open_at < start || open_at > start + 2) fail("entry 0 not on time after the step");
    if (rise_at < start - 703 || rise_at > start - 703 + 2) fail("hold not on time after the step");
    if (fall_at < start + 594 || fall_at > start + 594 + 2)
      fail("release not on time after the step");
    run_us(40);
    wait_refill(0);
  end
endtask

// ============================================================================
// Hold across a config change
// ============================================================================

// a two-entry list: a set-and-hold window, then everything open and released
function automatic gcl_list hold_window_list(input longint unsigned window,
                                             input longint unsigned adv);
  gcl_list list;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 2;
  list.interval[0] = window;
  list.entry_gates[0] = 8'hF7;
  list.entry_op[0] = 2'd1;
  list.interval[1] = 1300;
  list.entry_gates[1] = 8'hFF;
  list.entry_op[1] = 2'd2;
  list.cycle = window + 1300;
  list.ext = 0;
  list.hold_adv = adv;
  list.release_adv = adv;
  list.finish();
  return list;
endfunction

// Hold level with equal advances, so list order and time order agree: the
// latest event at or before t of the old list before tc and of the new list
// from tc. The cycle that the extension stretches over gives no event, and a
// hold of the old list is released at tc.
function automatic bit hold_across(input gcl_list old_list, input gcl_list new_list,
                                   input longint unsigned tc, input longint unsigned t);
  longint unsigned best, at, cs, start, last;
  bit level, from_new, found;
  found = 0;
  level = 0;
  from_new = 0;
  best = 0;
  last = old_list.cycle_start(tc);
  cs = old_list.cycle_start((t < tc) ? t : tc);
  for (int k = -2; k <= 2; k++) begin
    start = cs + longint'(k) * old_list.cycle;
    if (start == last && tc != last && tc - last < old_list.ext) continue;
    for (int i = 0; i < old_list.len; i++) begin
      if (start + old_list.start[i] >= tc || old_list.entry_op[i] == 0) continue;
      at = start + old_list.start[i] - old_list.hold_adv;
      if (at <= t && (!found || at >= best)) begin
        found = 1;
        best = at;
        level = (old_list.entry_op[i] == 1);
        from_new = 0;
      end
    end
  end
  for (int k = 0; k <= 16; k++) begin
    start = tc + longint'(k) * new_list.cycle;
    for (int i = 0; i < new_list.len; i++) begin
      if (new_list.entry_op[i] == 0) continue;
      at = start + new_list.start[i] - new_list.hold_adv;
      if (at <= t && (!found || at >= best)) begin
        found = 1;
        best = at;
        level = (new_list.entry_op[i] == 1);
        from_new = 1;
      end
    end
  end
  if (t >= tc && !from_new) level = 0;
  return level;
endfunction

// Commits land so that the truncation at the known change time meets a hold
// event that waits for its time. The hold must rise on time and follow the
// old list, then the new one, in every cycle.
task automatic test_hold_cut();
  gcl_list old_list, new_list;
  longint unsigned tc, due, done_at, cut_at, latency;
  int near, mismatch_at;
  old_list = hold_window_list(1200, 2000);
  old_list.base = now.sched - 64'd1_000_000;
  write_list(1, old_list);
  check_on[1] = 1'b1;
  ttc_on[1] = 1'b1;
  commit_now(2, 2);
  run_us(20);
  wait_refill(1);
  old_list = model[1].lists[$];
  latency = 300;
  near = 0;
  for (int round = 0; round < 40; round++) begin
    new_list = hold_window_list(1000 + longint'($urandom_range(0, 500)), 2000);
    new_list.base = now.sched - 64'd1_000_000 + longint'($urandom_range(0, 3000));
    // every other list stretches its last cycle over the next change
    if (round % 2 == 0) new_list.ext = 2 * new_list.cycle;
    write_list(1, new_list);

    // the cut lands 0 to 40 cycles ahead of the next hold of the old list
    due = old_list.cycle_start(now.sched + 4000) + old_list.cycle - old_list.hold_adv;
    done_at = due - latency - longint'($urandom_range(0, 70));
    while (now.sched < done_at) @(negedge clk);
    commit_now(2, 0);
    tc = model[1].lists[$].takeover;
    new_list = model[1].lists[$];
    cut_at = 0;
    mismatch_at = 0;
    while (now.sched < tc + 20_000) begin
      @(negedge clk);
      if (cut_at == 0 && u_dut.g_port[1].u_port.cut) cut_at = now.sched;
      if (gate[1].hold !== hold_across(old_list, new_list, tc, now.sched))
        fail($sformatf("hold %0d, expected %0d (Tc %0d, cut at %0d, hold due %0d)", gate[1].hold,
                       !gate[1].hold, tc, cut_at, due));
    end
    if (cut_at == 0) fail("no truncation after the commit");
    if (cut_at <= due && due - cut_at < 70) near++;
    latency = cut_at - done_at;
    wait_refill(1);
    old_list = new_list;
  end
  $display("FIGURE gcl hold_cut %0d truncations within 70 ns ahead of a hold", near);
  if (near < 5) fail("too few truncations near a hold");
endtask

// A new list without hold entries takes over inside a set-and-hold entry of
// the old list: the hold falls at the change time and stays low.
task automatic test_hold_takeover();
  gcl_list old_list, new_list;
  longint unsigned tc, boundary;
  old_list = hold_window_list(1200, 300);
  old_list.release_adv = 0;
  old_list.base = now.sched - 64'd1_000_000;
  write_list(0, old_list);
  check_on[0] = 1'b1;
  ttc_on[0] = 1'b1;
  commit_now(1, 2);
  run_us(20);
  wait_refill(0);
  old_list = model[0].lists[$];
  for (int round = 0; round < 4; round++) begin
    new_list = random_list(4, 4000, 1'b0);
    // the new base lies inside entry 0 of the old list, past the lead
    boundary = old_list.cycle_start(now.sched + LEAD + 8000);
    new_list.base = boundary + 100 + longint'($urandom_range(0, 1000));
    write_list(0, new_list);
    commit_now(1, 2);
    tc = model[0].lists[$].takeover;
    if (tc != new_list.base) fail("change time off the new base");
    while (now.sched < tc - 4) @(negedge clk);
    if (!gate[0].hold) fail("no hold from the old list ahead of the change");
    while (now.sched < tc + 20_000) begin
      @(negedge clk);
      if (now.sched >= tc + 2 && gate[0].hold) fail("hold of the old list kept after the change");
    end
    wait_refill(0);

    // back to the hold list
    old_list = hold_window_list(1200, 300);
    old_list.release_adv = 0;
    old_list.base = now.sched - 64'd1_000_000;
    write_list(0, old_list);
    commit_now(1, 2);
    tc = model[0].lists[$].takeover;
    while (now.sched < tc + 10_000) @(negedge clk);
    wait_refill(0);
    old_list = model[0].lists[$];
  end
endtask

// A truncation meets a hold event of a cycle that has yet to start and that
// the extension stretches over to the change time. That hold never rises.
task automatic test_hold_stretch();
  gcl_list old_list, new_list;
  longint unsigned tc, boundary, done_at;
  for (int round = 0; round < 4; round++) begin
    old_list = new();
    old_list.enable = 1;
    old_list.gates = 8'hFF;
    old_list.len = 3;
    old_list.interval[0] = 5000;
    old_list.entry_gates[0] = 8'hFF;
    old_list.entry_op[0] = 2'd0;
    old_list.interval[1] = 1500;
    old_list.entry_gates[1] = 8'hF7;
    old_list.entry_op[1] = 2'd1;
    old_list.interval[2] = 5500;
    old_list.entry_gates[2] = 8'hFF;
    old_list.entry_op[2] = 2'd2;
    old_list.cycle = 12_000;
    old_list.ext = 12_000;
    old_list.hold_adv = 1000;
    old_list.release_adv = 1000;
    old_list.base = now.sched - 64'd1_000_000;
    old_list.finish();
    write_list(3, old_list);
    check_on[3] = 1'b1;
    ttc_on[3] = 1'b1;
    commit_now(8, 2);
    tc = model[3].lists[$].takeover;
    while (now.sched < tc + 2000) @(negedge clk);
    wait_refill(3);
    old_list = model[3].lists[$];

    // the next boundary lies about 2 us past the truncation, and Tc 9 us
    // past that boundary, inside the extension
    new_list = hold_window_list(1200, 1000);
    boundary = old_list.cycle_start(now.sched + 40_000);
    done_at = boundary - 2300 - longint'($urandom_range(0, 400));
    new_list.base = boundary + 9000;
    write_list(3, new_list);
    while (now.sched < done_at) @(negedge clk);
    commit_now(8, 0);
    tc = model[3].lists[$].takeover;
    if (tc != new_list.base) fail("change time off the new base");
    new_list = model[3].lists[$];
    while (now.sched < tc + 10_000) begin
      @(negedge clk);
      if (gate[3].hold !== hold_across(old_list, new_list, tc, now.sched))
        fail($sformatf("hold %0d, expected %0d (Tc %0d, boundary %0d)", gate[3].hold,
                       !gate[3].hold, tc, boundary));
    end
    wait_refill(3);
  end
endtask

// ============================================================================
// Hold events in list order
// ============================================================================

// Hold and release events of one list in list order from the cycle that
// holds t_from, as far as t_to: the time of each with its advance, and
// whether it sets the hold.
longint unsigned order_due[$];
bit order_set[$];

function automatic void order_events(input gcl_list list, input longint unsigned t_from,
                                     input longint unsigned t_to, input longint unsigned tc);
  longint unsigned cs, at;
  order_due.delete();
  order_set.delete();
  cs = list.cycle_start(t_from);
  while (cs < t_to + 6000) begin
    for (int i = 0; i < list.len; i++) begin
      if (list.start[i] >= list.cycle || list.entry_op[i] == 0) continue;
      at = cs + list.start[i];
      if (at >= tc) return;
      order_due.push_back(at - ((list.entry_op[i] == 1) ? list.hold_adv : list.release_adv));
      order_set.push_back(list.entry_op[i] == 1);
    end
    cs += list.cycle;
  end
endfunction

// Each event takes effect in the first cycle at or after its time, and never
// before the cycle after the event ahead of it in the list. The model runs
// from t_from and the hold is compared from t_check until t_to.
task automatic check_hold_order(input int port, input longint unsigned t_from,
                                input longint unsigned t_check, input longint unsigned t_to,
                                output int checked, output int missed);
  int next;
  bit level;
  next = 0;
  level = 0;
  checked = 0;
  missed = 0;
  while (now.sched < t_from) @(negedge clk);
  while (now.sched < t_to) begin
    if (next < order_due.size() && order_due[next] <= now.sched) begin
      level = order_set[next];
      next++;
    end
    if (now.sched >= t_check) begin
      checked++;
      if (gate[port].hold !== level) begin
        if (missed == 0)
          $display("port %0d hold %0d, model %0d at %0d (event %0d due %0d)", port,
                   gate[port].hold, level, now.sched, next - 1, order_due[next-1]);
        missed++;
      end
    end
    @(negedge clk);
  end
endtask

// Pairs of a set-and-hold entry and a set-and-release entry whose release,
// under a larger release advance, is due from 60 ns ahead of its hold to
// 10 ns after it.
task automatic test_hold_close();
  gcl_list list;
  longint unsigned tc, t_from;
  int checked, missed, total;
  total = 0;
  for (int round = 0; round < 4; round++) begin
    list = new();
    list.enable = 1;
    list.gates = 8'hFF;
    list.len = 6;
    for (int pair = 0; pair < 3; pair++) begin
      longint delta;
      delta = (round == 0) ? longint'(pair * 3) - 2 : longint'($urandom_range(0, 70)) - 60;
      list.interval[2*pair] = 64'(2000 + delta);
      list.entry_gates[2*pair] = 8'hFF;
      list.entry_op[2*pair] = 2'd1;
      list.interval[2*pair+1] = 8000;
      list.entry_gates[2*pair+1] = 8'hFF;
      list.entry_op[2*pair+1] = 2'd2;
    end
    list.finish();
    list.cycle = list.start[6];
    list.ext = 0;
    list.hold_adv = 1000;
    list.release_adv = 3000;
    list.base = now.sched - 64'd1_000_000;
    write_list(1, list);
    check_on[1] = 1'b1;
    commit_now(2, 2);
    tc = model[1].lists[$].takeover;
    list = model[1].lists[$];
    t_from = tc + 2 * list.cycle;
    order_events(list, t_from, t_from + 3 * list.cycle, NEVER);
    check_hold_order(1, t_from, t_from + 6000, t_from + 3 * list.cycle, checked, missed);
    total += checked;
    if (missed != 0) fail($sformatf("hold off the model in %0d of %0d cycles", missed, checked));
    wait_refill(1);
  end
  $display("FIGURE gcl hold_close checked %0d cycles", total);
endtask

// A long list of short set-and-hold and set-and-release entries runs, and a
// commit of a new list with a change time 200 us ahead follows. Every hold
// and release of the running list lands on its cycle until the change time.
task automatic test_hold_commit();
  gcl_list list, next_list;
  longint unsigned tc, t_done;
  int checked, missed, total;
  total = 0;
  for (int round = 0; round < 3; round++) begin
    list = new();
    list.enable = 1;
    list.gates = 8'hFF;
    list.len = $urandom_range(120, 256);
    for (int i = 0; i < list.len; i++) begin
      list.interval[i] = longint'($urandom_range(32, 64));
      list.entry_gates[i] = 8'($urandom());
      list.entry_op[i] = (i % 2 == 0) ? 2'd1 : 2'd2;
    end
    list.finish();
    list.cycle = list.start[list.len];
    list.ext = 0;
    list.hold_adv = longint'($urandom_range(3500, 5000));
    list.release_adv = longint'($urandom_range(3500, 5000));
    list.base = now.sched - 64'd1_000_000;
    write_list(2, list);
    check_on[2] = 1'b1;
    commit_now(4, 2);
    tc = model[2].lists[$].takeover;
    list = model[2].lists[$];
    while (now.sched < tc + 20_000) @(negedge clk);
    wait_refill(2);

    next_list = random_list(8, 9000, 1'b1);
    next_list.hold_adv = 1000;
    next_list.release_adv = 1000;
    next_list.base = now.sched + 64'd200_000;
    write_list(2, next_list);
    t_done = now.sched + 16_000;
    order_events(list, t_done - 12_000, t_done + 20_000, next_list.base);
    fork
      begin
        while (now.sched < t_done) @(negedge clk);
        commit_now(4, 2);
      end
      begin
        check_hold_order(2, t_done - 12_000, t_done - 6000, t_done + 20_000, checked, missed);
      end
    join
    tc = model[2].lists[$].takeover;
    total += checked;
    if (missed != 0)
      fail($sformatf("hold off the model in %0d of %0d cycles around the commit", missed, checked));
    while (now.sched < tc + 10_000) @(negedge clk);
    wait_refill(2);
  end
  $display("FIGURE gcl hold_commit checked %0d cycles", total);
endtask

// Lists of 160 short entries are replaced by shorter ones on four ports at
// once, so the close search meets the takeover past the new length.
task automatic test_short_takeover();
  gcl_list list;
  longint unsigned tc;
  for (int round = 0; round < 4; round++) begin
    for (int p = 0; p < 4; p++) begin
      list = new();
      list.enable = 1;
      list.gates = 8'hFF;
      list.len = (round % 2 == 0) ? 160 : $urandom_range(12, 40);
      for (int i = 0; i < list.len; i++) begin
        list.interval[i] = longint'($urandom_range(32, 140));
        list.entry_gates[i] = 8'($urandom()) | 8'h01;
        list.entry_op[i] = 2'($urandom_range(0, 2));
      end
      list.finish();
      list.cycle = list.start[list.len];
      list.ext = 0;
      list.hold_adv = longint'($urandom_range(0, 2900));
      list.release_adv = longint'($urandom_range(0, 2900));
      list.base = now.sched - 64'd1_000_000 + longint'($urandom_range(0, 5000));
      write_list(p, list);
      check_on[p] = 1'b1;
      ttc_on[p] = 1'b1;
    end
    commit_now(4'hF, 2);
    tc = 0;
    for (int p = 0; p < 4; p++) if (model[p].lists[$].takeover > tc) tc = model[p].lists[$].takeover;
    while (now.sched < tc + 10_000) @(negedge clk);
    for (int p = 0; p < 4; p++) wait_refill(p);
  end
endtask

// A list with hold entries whose last entry ends 2,650 ns into the cycle,
// followed by two lists of two entries without any, so the third list runs
// in the bank of the first with a longer cycle. The next hold list commits
// while the third runs, and its truncation must restart the hold walker
// inside the running list, not past the last event fired two lists before.
function automatic gcl_list hold_stale_first();
  gcl_list list;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 4;
  list.interval[0] = 200;
  list.interval[1] = 300;
  list.interval[2] = 150;
  list.interval[3] = 2000;
  list.entry_op[0] = 2'd0;
  list.entry_op[1] = 2'd0;
  list.entry_op[2] = 2'd1;
  list.entry_op[3] = 2'd2;
  for (int i = 0; i < 4; i++) list.entry_gates[i] = 8'($urandom()) | 8'h01;
  list.finish();
  list.cycle = list.start[4];
  list.ext = 0;
  list.hold_adv = longint'($urandom_range(0, 400));
  list.release_adv = longint'($urandom_range(0, 400));
  list.base = now.sched - 64'd1_000_000 + longint'($urandom_range(0, 2000));
  return list;
endfunction

task automatic test_hold_stale_place();
  gcl_list list;
  longint unsigned tc, t_from;
  int checked, missed, total;
  total = 0;
  check_on[0] = 1'b1;
  ttc_on[0] = 1'b1;
  for (int round = 0; round < 3; round++) begin
    list = hold_stale_first();
    write_list(0, list);
    commit_now(1, 2);
    tc = model[0].lists[$].takeover;
    list = model[0].lists[$];
    if (round > 0) begin
      t_from = tc + 2 * list.cycle;
      order_events(list, t_from, t_from + 4 * list.cycle, NEVER);
      check_hold_order(0, t_from, t_from + 1000, t_from + 4 * list.cycle, checked, missed);
      total += checked;
      if (missed != 0)
        fail($sformatf("hold off the model in %0d of %0d cycles", missed, checked));
    end
    while (now.sched < tc + 10_000) @(negedge clk);
    wait_refill(0);

    for (int plain = 0; plain < 2; plain++) begin
      list = new();
      list.enable = 1;
      list.gates = 8'hFF;
      list.len = 2;
      list.interval[0] = longint'($urandom_range(400, 700));
      list.interval[1] = longint'($urandom_range(2500, 3500));
      for (int i = 0; i < 2; i++) begin
        list.entry_gates[i] = 8'($urandom()) | 8'h01;
        list.entry_op[i] = 2'd0;
      end
      list.finish();
      list.cycle = list.start[2];
      list.ext = 0;
      list.hold_adv = 0;
      list.release_adv = 0;
      list.base = now.sched - 64'd1_000_000 + longint'($urandom_range(0, 2000));
      write_list(0, list);
      commit_now(1, 2);
      tc = model[0].lists[$].takeover;
      while (now.sched < tc + 10_000) begin
        @(negedge clk);
        if (now.sched >= tc + 2 && gate[0].hold) fail("hold kept under a list without holds");
      end
      wait_refill(0);
    end
  end
  $display("FIGURE gcl hold_stale_place checked %0d cycles", total);
endtask

// ============================================================================
// Runs of hold events due in consecutive cycles
// ============================================================================

// Whether the hold unit of a port takes an event in this cycle. Sampled at
// the falling edge, it belongs to the schedule time seen at the next one.
function automatic bit hold_event_now(input int port);
  unique case (port)
    0: return u_dut.g_port[0].u_port.u_hold.hold_fire;
    1: return u_dut.g_port[1].u_port.u_hold.hold_fire;
    2: return u_dut.g_port[2].u_port.u_hold.hold_fire;
    default: return u_dut.g_port[3].u_port.u_hold.hold_fire;
  endcase
endfunction

// Events of old_list from the cycle that holds t_from until tc, then those of
// new_list from tc on, each marked with the list it belongs to.
bit order_new[$];

function automatic void order_change(input gcl_list old_list, input gcl_list new_list,
                                     input longint unsigned t_from, input longint unsigned t_to,
                                     input longint unsigned tc);
  longint unsigned cs, at;
  order_events(old_list, t_from, t_to, tc);
  order_new.delete();
  foreach (order_due[i]) order_new.push_back(1'b0);
  if (tc == NEVER) return;
  cs = tc;
  while (cs < t_to + 6000) begin
    for (int i = 0; i < new_list.len; i++) begin
      if (new_list.start[i] >= new_list.cycle || new_list.entry_op[i] == 0) continue;
      at = cs + new_list.start[i];
      order_due.push_back(at - ((new_list.entry_op[i] == 1) ? new_list.hold_adv :
                                new_list.release_adv));
      order_set.push_back(new_list.entry_op[i] == 1);
      order_new.push_back(1'b1);
    end
    cs += new_list.cycle;
  end
endfunction

// Each event takes effect in the first cycle at or after its time, and never
// before the cycle after the event ahead of it. A hold of the old list falls
// at tc. The cycle of every event is worked out ahead on the grid of the
// schedule time, which the increment, a whole number of ns, keeps. From
// t_check on, the hold and the cycle of every event taken by the hold unit
// are compared with it, starting from the level given.
task automatic check_hold_run(input int port, input bit level_start,
                              input longint unsigned t_check, input longint unsigned t_to,
                              input longint unsigned tc, output int checked, output int missed,
                              output int late);
  longint unsigned fire[$];
  longint unsigned step, ref_time, at;
  int next;
  bit level;
  bit from_new;
  bit fired;
  bit taken;
  if (incr[31:0] != 0) fail("hold run model needs a whole increment");
  step = longint'(incr[39:32]);
  ref_time = now.sched;
  foreach (order_due[k]) begin
    if (order_due[k] <= ref_time) at = ref_time - ((ref_time - order_due[k]) / step) * step;
    else at = ref_time + ((order_due[k] - ref_time + step - 1) / step) * step;
    if (k > 0 && at <= fire[k-1]) at = fire[k-1] + step;
    fire.push_back(at);
  end
  next = 0;
  level = level_start;
  from_new = 1'b0;
  taken = 1'b0;
  checked = 0;
  missed = 0;
  late = 0;
  while (now.sched < t_check) @(negedge clk);
  while (now.sched < t_to) begin
    fired = 1'b0;
    while (next < fire.size() && fire[next] <= now.sched) begin
      fired = (fire[next] == now.sched);
      level = order_set[next];
      from_new = order_new[next];
      next++;
    end
    if (now.sched >= tc && !from_new) level = 1'b0;
    if (now.sched > t_check) begin
      checked++;
      if (gate[port].hold !== level) begin
        if (missed == 0)
          $display("port %0d hold %0d, model %0d at %0d (event %0d due %0d)", port,
                   gate[port].hold, level, now.sched, next - 1, order_due[next-1]);
        missed++;
      end
      if (taken != fired) begin
        if (late == 0)
          $display("port %0d event taken %0d, model %0d at %0d (event %0d due %0d)", port, taken,
                   fired, now.sched, next - 1, order_due[next-1]);
        late++;
      end
    end
    taken = hold_event_now(port);
    @(negedge clk);
  end
endtask

// one list of the change case: entries of the given interval, all open,
// alternately set-and-hold and set-and-release, after or before a set entry
// that fills the cycle of 10,000 ns
function automatic gcl_list hold_run_change_list(input bit set_first, input longint unsigned adv,
                                                 input longint unsigned base,
                                                 input longint unsigned interval, input int count);
  gcl_list list;
  int first;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = count + 1;
  first = set_first ? 1 : 0;
  for (int i = 0; i <= count; i++) begin
    list.entry_gates[i] = 8'hFF;
    list.interval[i] = interval;
    list.entry_op[i] = ((i - first) % 2 == 0) ? 2'd1 : 2'd2;
  end
  list.interval[set_first ? 0 : count] = 10_000 - interval * longint'(count);
  list.entry_op[set_first ? 0 : count] = 2'd0;
  list.finish();
  list.cycle = 10_000;
  list.ext = 0;
  list.hold_adv = adv;
  list.release_adv = adv;
  list.base = base;
  return list;
endfunction

// List A (advances 0) is replaced by list B with the same base and advances
// of 3,000, 2,000 and 5,000 ns, at 4 ns a cycle. The events of B whose time
// falls before the last event of A follow it one per cycle. The last round
// has 160 entries of 32 ns and advances of 5,000 ns, a run of 178 events.
task automatic test_hold_run();
  gcl_list list_a, list_b;
  longint unsigned base, tc, t_from, adv, interval;
  int checked, missed, late, total, count;
  incr = {8'd4, 32'd0};
  total = 0;
  check_on[1] = 1'b1;
  base = now.sched - 64'd1_000_000 + longint'($urandom_range(0, 2000));
  for (int round = 0; round < 4; round++) begin
    adv = (round == 0) ? 3000 : (round == 1) ? 2000 : 5000;
    interval = (round == 3) ? 32 : 64;
    count = (round == 3) ? 160 : 60;
    list_a = hold_run_change_list(1'b1, 0, base, interval, count);
    write_list(1, list_a);
    commit_now(2, 2);
    tc = model[1].lists[$].takeover;
    while (now.sched < tc + 12_000) @(negedge clk);
    wait_refill(1);

    // A is checked from one of its cycle starts, where its hold is low, and
    // B is committed 100 ns later, so that Tc lies two cycles ahead
    list_b = hold_run_change_list(1'b0, adv, base, interval, count);
    write_list(1, list_b);
    list_a = model[1].lists[$];
    t_from = list_a.cycle_start(now.sched) + list_a.cycle;
    tc = t_from + 2 * list_a.cycle;
    order_change(list_a, list_b, t_from, tc + 2 * list_b.cycle, tc);
    fork
      begin
        while (now.sched < t_from + 100) @(negedge clk);
        commit_now(2, 2);
        if (model[1].lists[$].takeover != tc) fail("change time off the expected boundary");
      end
      begin
        check_hold_run(1, 1'b0, t_from, tc + 2 * list_b.cycle + 200, tc, checked, missed, late);
      end
    join
    total += checked;
    $display("FIGURE gcl hold_run advance %0d: %0d cycles, hold off in %0d, events off in %0d",
             adv, checked, missed, late);
    if (missed != 0 || late != 0)
      fail($sformatf("advance %0d: hold off in %0d and events off in %0d of %0d cycles", adv,
                     missed, late, checked));
    wait_refill(1);
  end
  $display("FIGURE gcl hold_run checked %0d cycles", total);
endtask

// A set entry, then one event of the smaller advance followed by 150 of the
// larger one, all due by then, and a last event of the smaller advance. Both
// kinds lead in turn, at 4 ns a cycle.
function automatic gcl_list hold_run_one_list(input bit hold_leads, input longint unsigned base);
  gcl_list list;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 153;
  list.interval[0] = 2000;
  list.entry_gates[0] = 8'hFF;
  list.entry_op[0] = 2'd0;
  for (int i = 1; i < 153; i++) begin
    list.interval[i] = 32;
    list.entry_gates[i] = 8'hFF;
    list.entry_op[i] = ((i == 1) || (i == 152)) == hold_leads ? 2'd1 : 2'd2;
  end
  list.interval[152] = 5168;
  list.finish();
  list.cycle = 12_000;
  list.ext = 0;
  list.hold_adv = hold_leads ? 0 : 5000;
  list.release_adv = hold_leads ? 5000 : 0;
  list.base = base;
  return list;
endfunction

task automatic test_hold_run_list();
  gcl_list list;
  longint unsigned tc, t_from;
  int checked, missed, late, total;
  incr = {8'd4, 32'd0};
  total = 0;
  check_on[2] = 1'b1;
  for (int round = 0; round < 2; round++) begin
    list = hold_run_one_list(round == 0, now.sched - 64'd1_000_000 +
                             longint'($urandom_range(0, 2000)));
    write_list(2, list);
    commit_now(4, 2);
    tc = model[2].lists[$].takeover;
    list = model[2].lists[$];
    t_from = tc + 2 * list.cycle;
    order_change(list, list, t_from, t_from + 3 * list.cycle, NEVER);
    check_hold_run(2, list.entry_op[152] == 2'd1, t_from, t_from + 3 * list.cycle, NEVER, checked,
                   missed, late);
    total += checked;
    $display("FIGURE gcl hold_run_list round %0d: %0d cycles, hold off in %0d, events off in %0d",
             round, checked, missed, late);
    if (missed != 0 || late != 0)
      fail($sformatf("hold off in %0d and events off in %0d of %0d cycles", missed, late,
                     checked));
    wait_refill(2);
  end
  $display("FIGURE gcl hold_run_list checked %0d cycles", total);
endtask

// A forward step lands in the last entry of a cycle of the list above or in
// the first entry of the next, so that the realignment ends about 500 or
// 200 ns before the run of that cycle starts, or 200 or 600 ns after it. A
// run that starts during the realignment must have drained when it ends,
// and hold_req_o is compared from then on.
task automatic test_hold_run_realign();
  gcl_list list;
  longint unsigned tc, target, t_end, run_cycle, lead;
  longint gap;
  int checked, missed, late, total, closed;
  incr = {8'd4, 32'd0};
  total = 0;
  lead = 2500;
  list = hold_run_one_list(1'b1, now.sched - 64'd1_000_000);
  write_list(0, list);
  check_on[0] = 1'b1;
  commit_now(1, 2);
  tc = model[0].lists[$].takeover;
  list = model[0].lists[$];
  while (now.sched < tc + 2 * list.cycle) @(negedge clk);
  wait_refill(0);
  for (int round = 0; round < 8; round++) begin
    target = list.cycle_start(now.sched) + longint'(3 + round) * list.cycle - lead +
        longint'($urandom_range(0, 100));
    run_cycle = list.cycle_start(target);
    if (target - run_cycle >= list.start[152]) run_cycle += list.cycle;
    else if (target - run_cycle >= list.start[1]) fail("step lands past the run start");
    check_on[0] = 1'b0;
    @(negedge clk);
    step_ns = target - now.sched_next - 4;
    step_req = 1'b1;
    closed = 0;
    do begin
      @(negedge clk);
      closed++;
      if (closed > 8) fail("no realignment after a step");
    end while (!stat.realign);
    closed = 0;
    while (stat.realign) begin
      @(negedge clk);
      closed++;
      if (closed > REALIGN_CYCLES) fail("realignment over 1,024 cycles");
    end
    t_end = now.sched;
    check_on[0] = 1'b1;
    order_change(list, list, run_cycle, run_cycle + 2 * list.cycle, NEVER);
    check_hold_run(0, 1'b1, t_end, run_cycle + 2 * list.cycle, NEVER, checked, missed, late);
    total += checked;
    gap = longint'(run_cycle + list.start[1]) - longint'(t_end);
    $display("FIGURE gcl hold_run_realign round %0d: realigned in %0d cycles, ending %0d ns before the run, %0d cycles checked, hold off in %0d, events off in %0d",
             round, closed, gap, checked, missed, late);
    if (missed != 0 || late != 0)
      fail($sformatf("hold off in %0d and events off in %0d of %0d cycles", missed, late,
                     checked));
    unique case (round % 4)
      0: gap = 500;
      1: gap = 200;
      2: gap = -200;
      default: gap = -600;
    endcase
    lead = 64'(4 * longint'(closed) + gap - longint'(list.start[1]));
  end
  $display("FIGURE gcl hold_run_realign checked %0d cycles", total);
endtask

// ============================================================================
// Longest windows
// ============================================================================

// Longest open run of class c over two cycles of the list, in ns, joined
// across the cycle end. With hold_only set, only runs that a set-and-hold
// entry closes count. A gate that never closes gives the saturated value.
function automatic longint unsigned window_model(input gcl_list list, input int c,
                                                 input bit hold_only);
  longint unsigned run, best, span_end, limit;
  bit closes;
  limit = (64'd1 << SDR_WIN_W) - 1;
  if (!list.enable) return list.gates[c] ? limit : 0;
  closes = 1'b0;
  for (int i = 0; i < list.len && list.start[i] < list.cycle; i++)
  if (!list.entry_gates[i][c]) closes = 1'b1;
  if (!closes) return limit;
  run  = 0;
  best = 0;
  for (int pass = 0; pass < 2; pass++) begin
    for (int i = 0; i < list.len && list.start[i] < list.cycle; i++) begin
      span_end = (i == list.len - 1 || list.start[i+1] > list.cycle) ? list.cycle :
          list.start[i+1];
      if (list.entry_gates[i][c]) begin
        run += span_end - list.start[i];
      end else begin
        if (run > best && (!hold_only || list.entry_op[i] == 2'd1)) best = run;
        run = 0;
      end
    end
  end
  return (best > limit) ? limit : best;
endfunction

task automatic check_windows(input int port, input gcl_list list);
  for (int c = 0; c < 8; c++) begin
    longint unsigned full, hold;
    full = window_model(list, c, 1'b0);
    hold = window_model(list, c, 1'b1);
    if (64'(gate[port].window[c]) != full || 64'(gate[port].hold_window[c]) != hold)
      fail($sformatf(
           "port %0d class %0d window %0d hold window %0d, model %0d and %0d",
           port,
           c,
           gate[port].window[c],
           gate[port].hold_window[c],
           full,
           hold
           ));
  end
endtask

// Random lists with cut and skipped entries, set-and-hold entries, classes
// open throughout or never, and disabled lists. Windows read as unlimited
// from the takeover until the refill has measured the new list.
task automatic test_window();
  for (int p = 0; p < NMAC; p++) check_windows(p, model[p].lists[$]);
  for (int round = 0; round < 12; round++) begin
    gcl_list lists[NMAC];
    longint unsigned tc;
    for (int p = 0; p < NMAC; p++) begin
      lists[p] = random_list((round % 3 == 0) ? 200 : 16, 9000, 1'b1);
      for (int i = 0; i < lists[p].len; i++) begin
        if (round % 4 == 1) lists[p].entry_gates[i][0] = 1'b1;
        if (round % 4 == 2) lists[p].entry_gates[i][1] = 1'b0;
      end
      if (round % 4 == 3 && p == 0) begin
        lists[p].len = 2;
        lists[p].interval[0] = 300_000;
        lists[p].interval[1] = 1_000;
        lists[p].entry_gates[0] = 8'h0F;
        lists[p].entry_gates[1] = 8'hF0;
        lists[p].cycle = 301_000;
        lists[p].finish();
      end
      if (round == 5 && p == 1) begin
        lists[p].enable = 1'b0;
        lists[p].gates = 8'($urandom());
      end
      lists[p].base = now.sched - longint'($urandom_range(0, 100_000));
      write_list(p, lists[p]);
    end
    commit_now('1, $urandom_range(1, 20));
    tc = model[0].lists[$].takeover;
    for (int p = 0; p < NMAC; p++)
    if (model[p].lists[$].takeover > tc) tc = model[p].lists[$].takeover;
    while (now.sched < tc + 20) @(negedge clk);
    for (int p = 0; p < NMAC; p++) begin
      if (model[p].lists[$].enable && model[p].lists[$].takeover + 20 > now.sched &&
          gate[p].window != '1)
        fail($sformatf("port %0d window not unlimited at the takeover", p));
    end
    for (int p = 0; p < NMAC; p++) wait_refill(p);
    repeat (REFILL_CYCLES + 8) @(negedge clk);
    for (int p = 0; p < NMAC; p++) check_windows(p, model[p].lists[$]);
  end
endtask

// ============================================================================
// Hold level across a time step
// ============================================================================

// [set-and-hold 1,000 ns][set-and-release 1,000 ns], all gates open
function automatic gcl_list hold_step_list(input longint unsigned base);
  gcl_list list;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 2;
  for (int i = 0; i < 2; i++) begin
    list.interval[i] = 1000;
    list.entry_gates[i] = 8'hFF;
    list.entry_op[i] = 2'(i + 1);
  end
  list.finish();
  list.cycle = 2000;
  list.ext = 0;
  list.hold_adv = 0;
  list.release_adv = 0;
  list.base = base;
  return list;
endfunction

// Hold level of a port against the list in force, where the model knows it
task automatic check_hold_level(input int port);
  bit known, level;
  level = hold_model(model[port].at(now.sched), now.sched, known);
  if (known && gate[port].hold !== level)
    fail($sformatf("port %0d hold %0d, model %0d", port, gate[port].hold, level));
endtask

// Ports 0 and 1 run the list above with their events 500 ns apart, at 4 ns
// a cycle. Steps of -20,000 to +60,000 ns land at least 48 ns from every
// event of both lists. hold_req_o keeps the level it had before the step
// until the realignment ends, and follows the list again from then on.
task automatic test_hold_step();
  longint unsigned base, phase, target, run_to;
  bit level_before[2];
  bit seen[2];
  bit done[2];
  int closed, worst, changed;
  incr = {8'd4, 32'd0};
  worst = 0;
  changed = 0;
  base = now.sched - 64'd1_000_000 + longint'($urandom_range(0, 1999));
  for (int p = 0; p < 2; p++) begin
    write_list(p, hold_step_list(base + 500 * longint'(p)));
    check_on[p] = 1'b1;
  end
  commit_now(3, 2);
  while (now.sched < model[0].lists[$].takeover + 4000) @(negedge clk);

  for (int round = 0; round < 30; round++) begin
    // the step lands at phase 48 to 452 ns after a hold or release of port 0
    target = 48 + longint'($urandom_range(0, 400));
    do begin
      @(negedge clk);
      check_hold_level(0);
      check_hold_level(1);
      phase = (now.sched + 8 - base) % 1000;
    end while (phase < target || phase > 452);
    for (int p = 0; p < 2; p++) begin
      level_before[p] = gate[p].hold;
      seen[p] = 1'b0;
      done[p] = 1'b0;
    end
    step_ns = longint'($urandom_range(0, 80_000)) - 64'd20_000;
    step_req = 1'b1;
    @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      check_on[p] = 1'b0;
      if (gate[p].hold !== level_before[p])
        fail($sformatf("port %0d hold moved before the step", p));
    end

    // from the cycle of the step until the realignment ends
    closed = 0;
    while (!(done[0] && done[1])) begin
      @(negedge clk);
      closed++;
      for (int p = 0; p < 2; p++) begin
        if (realigning(p)) seen[p] = 1'b1;
        else if (seen[p]) done[p] = 1'b1;
        if (!done[p] && gate[p].hold !== level_before[p])
          fail($sformatf(
               "port %0d hold %0d, %0d before the step, %0d cycles into the realignment",
               p,
               gate[p].hold,
               level_before[p],
               closed
               ));
        if (realigning(p) && gate[p].open !== 8'h00)
          fail($sformatf("port %0d open while realigning", p));
      end
      if (closed > 8 && !(seen[0] && seen[1])) fail("no realignment after a step");
      if (closed > REALIGN_CYCLES) fail("realignment over 1,024 cycles");
    end
    if (closed > worst) worst = closed;
    if (level_before[0] != gate[0].hold) changed++;

    for (int p = 0; p < 2; p++) check_on[p] = 1'b1;
    run_to = now.sched + 2000 + longint'($urandom_range(0, 4000));
    while (now.sched < run_to) begin
      check_hold_level(0);
      check_hold_level(1);
      @(negedge clk);
    end
  end
  $display("FIGURE gcl hold_step 30 steps, realigned within %0d cycles, port 0 level changed at %0d realignment ends",
           worst, changed);
endtask

// ============================================================================
// Bases 2^63 ns or more past the reference time
// ============================================================================

localparam longint unsigned NS_PER_SEC = 1_000_000_000;

function automatic bit port_pending(input int port);
  unique case (port)
    0: return u_dut.g_port[0].u_port.pending_o;
    1: return u_dut.g_port[1].u_port.pending_o;
    2: return u_dut.g_port[2].u_port.pending_o;
    default: return u_dut.g_port[3].u_port.pending_o;
  endcase
endfunction

function automatic bit port_takeover(input int port);
  unique case (port)
    0: return u_dut.g_port[0].u_port.gate_change_o;
    1: return u_dut.g_port[1].u_port.gate_change_o;
    2: return u_dut.g_port[2].u_port.gate_change_o;
    default: return u_dut.g_port[3].u_port.gate_change_o;
  endcase
endfunction

// two entries of 5,000 ns
function automatic gcl_list far_list(input longint unsigned base);
  gcl_list list;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 2;
  list.interval[0] = 5000;
  list.entry_gates[0] = 8'h3C;
  list.entry_op[0] = 2'd0;
  list.interval[1] = 5000;
  list.entry_gates[1] = 8'hC3;
  list.entry_op[1] = 2'd0;
  list.finish();
  list.cycle = 10_000;
  list.ext = 0;
  list.hold_adv = 0;
  list.release_adv = 0;
  list.base = base;
  return list;
endfunction

// the list that runs on ahead of such a change, with hold and release
function automatic gcl_list far_old_list(input longint unsigned base);
  gcl_list list;
  list = new();
  list.enable = 1;
  list.gates = 8'hFF;
  list.len = 3;
  list.interval[0] = 3000;
  list.entry_gates[0] = 8'h0F;
  list.entry_op[0] = 2'd1;
  list.interval[1] = 2500;
  list.entry_gates[1] = 8'hFF;
  list.entry_op[1] = 2'd2;
  list.interval[2] = 2500;
  list.entry_gates[2] = 8'hF0;
  list.entry_op[2] = 2'd0;
  list.finish();
  list.cycle = 8000;
  list.ext = 0;
  list.hold_adv = 400;
  list.release_adv = 200;
  list.base = base;
  return list;
endfunction

// a base of 9.3 x 10^9 to 10^10 s, 2^63 ns or more past any reference time
// of this bench
function automatic longint unsigned far_base_sec();
  return (64'd9_300_000_000 + longint'($urandom_range(0, 700_000_000))) * NS_PER_SEC +
      longint'($urandom_range(0, 999_999_999));
endfunction

// 2^64 ns less 0.1 to 10 ms
function automatic longint unsigned far_base_wrap();
  return 64'd0 - longint'($urandom_range(100_000, 10_000_000));
endfunction

task automatic expect_change_time(input int port, input longint unsigned tc);
  logic [31:0] low, high;
  read_reg(port, 'h084, low);
  high = last_rsp.rlatch;
  if ({high, low} != tc)
    fail($sformatf("port %0d change time %0d, expected %0d", port, {high, low}, tc));
endtask

// Runs until t_to. Every port in far stays pending with no takeover, the
// hold of every port in hold follows its list, and from t_ttc on an open
// class of such a port whose gate has been open for 300 ns and stays open
// for 300 ns more shows a time to close of at least 100 ns.
task automatic far_run(input bit [NMAC-1:0] far, input bit [NMAC-1:0] hold,
                       input longint unsigned t_ttc, input longint unsigned t_to);
  while (now.sched < t_to) begin
    @(negedge clk);
    for (int p = 0; p < NMAC; p++) begin
      if (far[p] && !port_pending(p)) fail($sformatf("port %0d no longer pending", p));
      if (far[p] && port_takeover(p)) fail($sformatf("port %0d took over", p));
      if (hold[p]) check_hold_level(p);
      if (far[p] && cycle % 8 == 0 && now.sched >= t_ttc) begin
        for (int c = 0; c < 8; c++) begin
          longint unsigned close;
          if (!(model[p].gates_at(now.sched)[c] && model[p].gates_at(now.sched - 150)[c] &&
                model[p].gates_at(now.sched - 300)[c]))
            continue;
          close = model[p].close_after(c, now.sched, now.sched + 200_000);
          if (close != NEVER && close < now.sched + 300) continue;
          if (gate[p].ttc[c] < 100)
            fail($sformatf("port %0d class %0d time to close %0d, close %0d ns ahead", p, c,
                           gate[p].ttc[c], (close == NEVER) ? 0 : close - now.sched));
        end
      end
    end
  end
endtask

// Ports 0 and 2 are disabled when they take a change to a base of 9.3 x
// 10^9 to 10^10 s and of 2^64 ns less 0.1 to 10 ms. Ports 1 and 3 take the
// same after a list with hold and release has run. Each base is the change
// time, and the list before it runs on with PENDING high. A step then puts
// the schedule time 30 us plus the lead ahead of the base of ports 0 and 1,
// which take over there, and ports 2 and 3 are cancelled.
task automatic test_far_base();
  longint unsigned far_base, wrap_base, tc, seen, step_to;
  logic [31:0] status;
  far_base  = far_base_sec();
  wrap_base = far_base_wrap();
  for (int p = 0; p < NMAC; p++) begin
    check_on[p] = 1'b1;
    ttc_on[p]   = 1'b1;
  end

  // disabled ports 0 and 2, and the hold lists of ports 1 and 3
  write_list(0, far_list(far_base));
  write_list(2, far_list(wrap_base));
  for (int p = 1; p < NMAC; p += 2) begin
    write_list(p, far_old_list(now.sched - 64'd1_000_000 + longint'($urandom_range(0, 8000))));
  end
  commit_now('1, 2);
  if (model[0].lists[$].takeover != far_base || model[2].lists[$].takeover != wrap_base)
    fail("model change time off the base");
  repeat (300) @(negedge clk);
  expect_change_time(0, far_base);
  expect_change_time(2, wrap_base);
  far_run(4'b0101, 4'b0000, 0, model[1].lists[$].takeover + 30_000);
  wait_refill(1);
  wait_refill(3);

  // ports 1 and 3 while their hold lists run
  write_list(1, far_list(far_base));
  write_list(3, far_list(wrap_base));
  commit_now(4'b1010, 2);
  repeat (300) @(negedge clk);
  for (int p = 0; p < NMAC; p++) begin
    read_reg(p, 'h080, status);
    if (!status[0]) fail($sformatf("port %0d PENDING low", p));
    expect_change_time(p, (p < 2) ? far_base : wrap_base);
  end
  far_run(4'b1111, 4'b1010, 0, now.sched + 40_000);

  // the change time recomputed after the step stays at the base
  @(negedge clk);
  step_to = far_base - LEAD - 30_000;
  step_ns = step_to - now.sched_next;
  step_req = 1'b1;
  @(negedge clk);
  for (int p = 0; p < NMAC; p++) check_on[p] = 1'b0;
  @(negedge clk);
  for (int p = 0; p < NMAC; p++) begin
    tc = change_time(admin[p], now.sched + LEAD);
    void'(model[p].lists.pop_back());
    if (model[p].active >= model[p].lists.size()) model[p].active = model[p].lists.size() - 1;
    model[p].lists[$].ends = NEVER;
    model[p].lists[$].stretched = 0;
    model[p].take(admin[p].copy(), tc);
    cap_from[p] = now.sched;
    cap_to[p] = tc;
  end
  if (model[0].lists[$].takeover != far_base || model[2].lists[$].takeover != wrap_base)
    fail("model change time after the step off the base");
  while (!stat.realign) @(negedge clk);
  while (stat.realign) begin
    for (int p = 0; p < NMAC; p++) begin
      if (realigning(p) && gate[p].open !== 8'h00)
        fail($sformatf("port %0d open while realigning", p));
    end
    @(negedge clk);
  end
  // the close search starts again from the gates the realignment leaves
  for (int p = 0; p < NMAC; p++) check_on[p] = 1'b1;
  far_run(4'b1111, 4'b1000, now.sched + 1000, far_base - 10_000);

  // takeover of ports 0 and 1 at the base
  seen = 0;
  while (now.sched < far_base + 30_000) begin
    @(negedge clk);
    if (port_takeover(2) || port_takeover(3)) fail("port 2 or 3 took over");
    if (port_takeover(0) && seen == 0) seen = now.sched;
    if (now.sched >= far_base + 2 && gate[1].hold) fail("port 1 hold kept past the takeover");
  end
  if (seen < far_base || seen > far_base + 4)
    fail($sformatf("port 0 takeover at %0d, base %0d", seen, far_base));
  wait_refill(0);
  wait_refill(1);

  // ports 2 and 3 cancelled, with the lists before them running on
  for (int p = 2; p < NMAC; p++) begin
    write_ok(p, 'h08C, 32'h1);
    void'(model[p].lists.pop_back());
    model[p].lists[$].ends = NEVER;
    model[p].lists[$].stretched = 0;
    cap_from[p] = NEVER;
    cap_to[p] = 0;
    read_reg(p, 'h080, status);
    if (status[0]) fail($sformatf("port %0d PENDING high after a cancel", p));
  end
  far_run(4'b0000, 4'b1000, 0, now.sched + 20_000);
  $display("FIGURE gcl far_base bases %0d and %0d, takeover at +%0d ns", far_base, wrap_base,
           seen - far_base);
endtask
