// =============================================================================
// sdr_gcl_tb.sv : unit testbench of the port gate engines
// =============================================================================

`timescale 1ps / 1ps

module sdr_gcl_tb;

  import sdr_pkg::*;
  import sdr_gcl_tb_pkg::*;

  localparam sdr_cfg_t CFG = SDR_CFG_BACKBONE;
  localparam int NMAC = CFG.num_mac_ports;
  localparam longint unsigned LEAD = CFG.config_change_lead_ns;
  localparam int REALIGN_CYCLES = 1024;
  localparam int REFILL_CYCLES = 1024;
  // time to close may be 16 cycles old
  localparam longint unsigned TTC_AGE_NS = 28;
  localparam longint unsigned GATE_BASE = 64'h0000_0002_0000_0000;

  // ===========================================================================
  // Clock, time base and reset
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever begin
      #870 clk = 1'b1;
      #869 clk = 1'b0;
    end
  end

  string                  test_name;
  int unsigned            seed;
  longint                 cycle;

  sdr_now_t               now;
  logic            [31:0] frac;
  longint unsigned        step_ns;
  bit                     step_req;
  logic            [39:0] incr;

  // the schedule time advances by incr per cycle (1.739130 ns unless a test
  // sets it), as sdr_time does, and is given one cycle ahead as well
  always @(posedge clk) begin
    logic [32:0] sum;
    cycle <= cycle + 1;
    sum = {1'b0, frac} + {1'b0, incr[31:0]};
    frac <= sum[31:0];
    now.sched <= now.sched_next;
    now.step <= now.step_next;
    now.sched_next <= now.sched_next + 64'(incr[39:32]) + 64'(sum[32]) + (step_req ? step_ns : 0);
    now.step_next <= step_req;
    step_req <= 1'b0;
  end

  task automatic fail(input string reason);
    $display("TEST FAILED %s gcl seed=%0d: %s (cycle %0d, sched %0d)", test_name, seed, reason,
             cycle, now.sched);
    $finish;
  endtask

  task automatic pass();
    $display("TEST PASSED %s gcl seed=%0d", test_name, seed);
    $finish;
  endtask

  // ===========================================================================
  // Design under test
  // ===========================================================================

  sdr_rcfg_t rcfg;
  sdr_commit_evt_t commit;
  logic host_fence;
  logic ureg_valid;
  logic ureg_ready;
  sdr_ureg_req_t ureg;
  logic ureg_rsp_valid;
  sdr_ureg_rsp_t ureg_rsp;
  sdr_bank_stat_t stat;
  sdr_gate_t [NMAC-1:0] gate;

  sdr_gcl #(
      .CFG(CFG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rcfg_i          (rcfg),
      .now_i           (now),
      .commit_i        (commit),
      .host_fence_i    (host_fence),
      .ureg_valid_i    (ureg_valid),
      .ureg_ready_o    (ureg_ready),
      .ureg_i          (ureg),
      .ureg_rsp_valid_o(ureg_rsp_valid),
      .ureg_rsp_o      (ureg_rsp),
      .stat_o          (stat),
      .gate_o          (gate)
  );

  // ===========================================================================
  // Host access
  // ===========================================================================

  sdr_ureg_rsp_t last_rsp;

  task automatic access (input bit write, input logic [19:0] addr, input logic [31:0] data);
    int waited;
    @(negedge clk);
    ureg_valid = 1'b1;
    ureg.write = write;
    ureg.addr  = addr;
    ureg.wdata = data;
    do @(posedge clk); while (!ureg_ready);
    @(negedge clk);
    ureg_valid = 1'b0;
    waited = 0;
    while (!ureg_rsp_valid) begin
      @(negedge clk);
      waited++;
      if (waited > 60) fail($sformatf("no response to %05h", addr));
    end
    last_rsp = ureg_rsp;
  endtask

  function automatic logic [19:0] port_reg(input int port, input int offset);
    return 20'h80000 + 20'(port) * 20'h4000 + 20'(offset);
  endfunction

  task automatic write_ok(input int port, input int offset, input logic [31:0] data);
    access (1'b1, port_reg(port, offset), data);
    if (last_rsp.err != SDR_UREG_OK || last_rsp.bad_write)
      fail($sformatf("write %05h failed with %0d", port_reg(port, offset), last_rsp.err));
  endtask

  task automatic expect_write(input int port, input int offset, input logic [31:0] data,
                              input sdr_ureg_err_e err);
    access (1'b1, port_reg(port, offset), data);
    if (last_rsp.err != err)
      fail($sformatf(
           "write %05h: error %0d, expected %0d", port_reg(port, offset), last_rsp.err, err));
  endtask

  task automatic read_reg(input int port, input int offset, output logic [31:0] data);
    access (1'b0, port_reg(port, offset), 32'h0);
    if (last_rsp.err != SDR_UREG_OK) fail($sformatf("read %05h failed", port_reg(port, offset)));
    data = last_rsp.rdata;
  endtask

  task automatic expect_reg(input int port, input int offset, input logic [31:0] value);
    logic [31:0] data;
    read_reg(port, offset, data);
    if (data !== value)
      fail($sformatf("port %0d reg %03h reads %08h, expected %08h", port, offset, data, value));
  endtask

  // ===========================================================================
  // Model state
  // ===========================================================================

  gcl_port_model model[NMAC];
  gcl_list admin[NMAC];
  bit check_on[NMAC];
  bit ttc_on[NMAC];
  longint unsigned cap_from[NMAC];
  longint unsigned cap_to[NMAC];
  longint unsigned quiet_until[NMAC];
  longint unsigned ttc_checks;
  longint unsigned gate_checks;
  longint unsigned final_checks;

  task automatic write_list(input int port, input gcl_list list);
    write_ok(port, 'h000, {16'h0, list.gates, 7'h0, list.enable});
    write_ok(port, 'h004, 32'(list.len));
    write_ok(port, 'h008, list.cycle[31:0]);
    write_ok(port, 'h00C, list.ext[31:0]);
    write_ok(port, 'h010, 32'(list.base % 1_000_000_000));
    write_ok(port, 'h014, 32'(list.base / 1_000_000_000));
    write_ok(port, 'h018, 32'((list.base / 1_000_000_000) >> 32));
    write_ok(port, 'h01C, list.hold_adv[31:0]);
    write_ok(port, 'h020, list.release_adv[31:0]);
    for (int i = 0; i < list.len; i++) begin
      write_ok(port, 'h1004 + 8 * i, list.interval[i][31:0]);
      write_ok(port, 'h1000 + 8 * i, {22'h0, list.entry_op[i], list.entry_gates[i]});
    end
    admin[port] = list.copy();
  endtask

  // change time of the specification: first B + N x C at or after R
  function automatic longint unsigned change_time(input gcl_list list, input longint unsigned r);
    longint unsigned n;
    if (list.base >= r) return list.base;
    if (list.cycle == 0) return r;
    n = (r - list.base + list.cycle - 1) / list.cycle;
    return list.base + n * list.cycle;
  endfunction

  // commit: latch, then done a few cycles later, with the model updated
  longint unsigned last_done;

  task automatic commit_now(input bit [NMAC-1:0] ports, input int gap);
    longint unsigned tc;
    @(negedge clk);
    commit.latch = 1'b1;
    @(negedge clk);
    commit.latch = 1'b0;
    repeat (gap) @(negedge clk);
    commit.done = 1'b1;
    commit.done_time = now.sched;
    last_done = now.sched;
    for (int p = 0; p < NMAC; p++) begin
      if (ports[p]) begin
        tc = change_time(admin[p], now.sched + LEAD);
        model[p].take(admin[p].copy(), tc);
        cap_from[p] = now.sched;
        cap_to[p]   = tc;
      end
    end
    @(negedge clk);
    commit.done = 1'b0;
  endtask

  // ===========================================================================
  // Checks every cycle
  // ===========================================================================

  // the span that the close search covers ahead of now
  function automatic longint unsigned search_span(input int port);
    longint unsigned rate;
    rate = longint'(rcfg.port[port].ps_per_byte);
    return 2 * rate + rate / 8 + longint'(rcfg.port[port].tx_latency_ns) + 192;
  endfunction

  // Gates must match the model in every cycle. Time to close is a lower
  // bound: now + ttc may not pass the model's close, or the change time
  // while a change runs, by more than the age allowed. A final time to close
  // below the search span must also come within that age of the close.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NMAC; p++) begin
        model[p].advance(now.sched);
        if (check_on[p] && now.sched >= quiet_until[p]) begin
          bit [7:0] expected;
          expected = model[p].gates_at(now.sched);
          gate_checks++;
          if (gate[p].open !== expected)
            fail($sformatf("port %0d gates %02h, model %02h", p, gate[p].open, expected));
        end
        // a commit done less than the allowed age ago may not show yet
        if (ttc_on[p] && (cycle % 4 == 0) && now.sched >= quiet_until[p] &&
            !(now.sched >= cap_from[p] && now.sched < cap_from[p] + TTC_AGE_NS)) begin
          for (int c = 0; c < 8; c++) begin
            if (gate[p].ttc_final[c] && !gate[p].open[c])
              fail($sformatf("port %0d class %0d final time to close while closed", p, c));
            if (gate[p].open[c] && gate[p].ttc[c] != 0) begin
              longint unsigned close, limit;
              close = model[p].close_after(c, now.sched, now.sched + 200_000);
              if (now.sched >= cap_from[p] + TTC_AGE_NS && now.sched < cap_to[p] &&
                  cap_to[p] < close && cap_to[p] - now.sched <= 200_000)
                close = cap_to[p];
              limit = (close == NEVER) ? NEVER : close - now.sched + TTC_AGE_NS;
              ttc_checks++;
              if (gate[p].ttc[c] != '1 && 64'(gate[p].ttc[c]) > limit)
                fail($sformatf(
                     "port %0d class %0d ttc %0d past the close %0d ns ahead",
                     p,
                     c,
                     gate[p].ttc[c],
                     close - now.sched
                     ));
              // the cap of a change may show for the age allowed after it
              if (gate[p].ttc_final[c] && 64'(gate[p].ttc[c]) < search_span(p) &&
                  !(now.sched >= cap_to[p] && now.sched < cap_to[p] + TTC_AGE_NS)) begin
                final_checks++;
                if (close == NEVER || 64'(gate[p].ttc[c]) + TTC_AGE_NS < close - now.sched)
                  fail($sformatf(
                       "port %0d class %0d final ttc %0d short of the close %0d ns ahead",
                       p,
                       c,
                       gate[p].ttc[c],
                       (close == NEVER) ? -1 : longint'(close - now.sched)
                       ));
              end
              // with no close in the horizon the bound is not checked
              if (gate[p].ttc[c] == '1 && close != NEVER)
                fail($sformatf(
                     "port %0d class %0d unbounded ttc with a close %0d ns ahead",
                     p,
                     c,
                     close - now.sched
                     ));
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // List makers
  // ===========================================================================

  function automatic gcl_list random_list(input int max_len, input longint unsigned max_cycle,
                                          input bit ops);
    gcl_list list;
    longint unsigned sum;
    list = new();
    list.enable = 1;
    list.gates = 8'($urandom());
    list.len = $urandom_range(1, max_len);
    sum = 0;
    for (int i = 0; i < list.len; i++) begin
      list.interval[i] = longint'($urandom_range(32, 1200));
      list.entry_gates[i] = 8'($urandom());
      list.entry_op[i] = ops ? 2'($urandom_range(0, 2)) : 2'd0;
      sum += list.interval[i];
    end
    // some lists end early, some run past the cycle end
    unique case ($urandom_range(
        0, 2
    ))
      0: list.cycle = sum;
      1: list.cycle = sum + longint'($urandom_range(1, 800));
      default: list.cycle = (sum > 1100) ? sum - longint'($urandom_range(1, 100)) : sum;
    endcase
    if (list.cycle < 1000) list.cycle = 1000;
    if (list.cycle > max_cycle) list.cycle = max_cycle;
    list.ext = ($urandom_range(0, 1) == 1) ? longint'($urandom_range(0, 2 * list.cycle)) : 0;
    list.base = GATE_BASE + longint'($urandom_range(0, 5000));
    list.hold_adv = 0;
    list.release_adv = 0;
    list.finish();
    return list;
  endfunction

  task automatic run_us(input int us);
    repeat (us * 575) @(negedge clk);
  endtask

  // wait for the pending change of every listed port to finish its refill
  task automatic wait_refill(input int port);
    logic [31:0] status;
    int tries;
    tries = 0;
    do begin
      read_reg(port, 'h080, status);
      tries++;
      if (tries > 20000) fail($sformatf("port %0d stays pending", port));
    end while (status[0]);
  endtask

  // ===========================================================================
  // Change time unit (also inside every engine)
  // ===========================================================================

  logic                  cc_start;
  logic [ SDR_SEC_W-1:0] cc_sec;
  logic [  SDR_NS_W-1:0] cc_ns;
  logic [          31:0] cc_cycle;
  logic [SDR_TIME_W-1:0] cc_ref;
  logic                  cc_busy;
  logic                  cc_done;
  logic [SDR_TIME_W-1:0] cc_change;

  sdr_gate_cc u_cc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (cc_start),
      .base_sec_i(cc_sec),
      .base_ns_i (cc_ns),
      .cycle_i   (cc_cycle),
      .ref_i     (cc_ref),
      .busy_o    (cc_busy),
      .done_o    (cc_done),
      .change_o  (cc_change)
  );

  // Reference: N = floor((R - B) / C) by the divide of the simulator, then
  // one more cycle when that falls short of R.
  function automatic longint unsigned cc_expect(
      input longint unsigned sec, input longint unsigned ns, input longint unsigned cycle_ns,
      input longint unsigned ref_time);
    longint unsigned base, count, change;
    base = sec * 64'd1_000_000_000 + ns;
    if (base >= ref_time) return base;
    if (cycle_ns == 0) return ref_time;
    count  = (ref_time - base) / cycle_ns;
    change = base + count * cycle_ns;
    if (change < ref_time) change += cycle_ns;
    return change;
  endfunction

  function automatic longint unsigned rand64();
    return {$urandom(), $urandom()};
  endfunction

  task automatic cc_run(input longint unsigned sec, input longint unsigned ns,
                        input longint unsigned cycle_ns, input longint unsigned ref_time,
                        inout int worst);
    longint unsigned expected;
    int waited;
    expected = cc_expect(sec, ns, cycle_ns, ref_time);
    @(negedge clk);
    cc_start = 1'b1;
    cc_sec   = sec[SDR_SEC_W-1:0];
    cc_ns    = ns[SDR_NS_W-1:0];
    cc_cycle = cycle_ns[31:0];
    cc_ref   = ref_time;
    @(negedge clk);
    cc_start = 1'b0;
    cc_sec   = 'x;
    cc_ns    = 'x;
    cc_cycle = 'x;
    cc_ref   = 'x;
    waited   = 1;
    while (!cc_done) begin
      if (!cc_busy) fail("change time unit idle without done");
      if (waited > 200) fail("change time unit never done");
      @(negedge clk);
      waited++;
    end
    if (waited > worst) worst = waited;
    if (cc_change !== expected) begin
      fail($sformatf(
           "sec=%0d ns=%0d C=%0d R=%0d: change %0d, expected %0d",
           sec,
           ns,
           cycle_ns,
           ref_time,
           cc_change,
           expected
           ));
    end
    @(negedge clk);
    if (cc_change !== expected) fail("change time not held after done");
  endtask

  // Random bases, cycles and reference times, with R placed before, on and
  // just around a boundary, and a restart in mid-computation.
  task automatic test_cc_random();
    longint unsigned sec, ns, cycle_ns, ref_time, base;
    int worst, shape;
    worst = 0;
    for (int n = 0; n < 3000; n++) begin
      shape = $urandom_range(0, 9);
      sec = (shape < 5) ? longint'($urandom_range(0, 100_000)) : (rand64() & 64'hFFFF_FFFF_FFFF);
      ns = longint'($urandom_range(0, 999_999_999));
      unique case ($urandom_range(
          0, 4
      ))
        0: cycle_ns = longint'($urandom_range(1, 64));
        1: cycle_ns = longint'($urandom_range(1_000, 2_000_000));
        2: cycle_ns = longint'($urandom());
        3: cycle_ns = 64'hFFFF_FFFF - longint'($urandom_range(0, 3));
        default: cycle_ns = (n % 50 == 0) ? 0 : longint'($urandom_range(1, 1_000_000_000));
      endcase
      base = sec * 64'd1_000_000_000 + ns;
      unique case (shape)
        0: ref_time = base - longint'($urandom_range(0, 1000));
        1: ref_time = base + cycle_ns * longint'($urandom_range(0, 1000));
        2: ref_time = base + cycle_ns * longint'($urandom_range(1, 1000)) + 1;
        3: ref_time = base + cycle_ns * longint'($urandom_range(1, 1000)) - 1;
        4: ref_time = base + longint'($urandom_range(0, 100_000));
        default: ref_time = rand64();
      endcase
      cc_run(sec, ns, cycle_ns, ref_time, worst);
    end

    // a start in mid-computation replaces the first request
    @(negedge clk);
    cc_start = 1'b1;
    cc_sec   = 48'd5;
    cc_ns    = 30'd7;
    cc_cycle = 32'd1000;
    cc_ref   = 64'd99_000_000_000;
    @(negedge clk);
    cc_start = 1'b0;
    repeat ($urandom_range(1, 120)) @(negedge clk);
    cc_run(64'd3, 64'd11, 64'd333, 64'd4_000_000_000, worst);

    $display("FIGURE gate_cc worst latency %0d cycles", worst);
    if (worst > 132) fail($sformatf("change time took %0d cycles", worst));
  endtask

  `include "sdr_gcl_tb_tests.svh"

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cc_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cycle = 0;
    cc_start = 1'b0;
    now = '0;
    now.sched = GATE_BASE;
    now.sched_next = GATE_BASE + 1;
    frac = '0;
    incr = SDR_INCR_DEFAULT;
    step_req = 1'b0;
    step_ns = 0;
    rcfg = '0;
    for (int p = 0; p < SDR_MAX_PORTS; p++) rcfg.port[p].ps_per_byte = 16'd800;
    commit = '0;
    host_fence = 1'b0;
    ureg_valid = 1'b0;
    ureg = '0;
    ttc_checks = 0;
    gate_checks = 0;
    final_checks = 0;
    for (int p = 0; p < NMAC; p++) begin
      model[p] = new();
      admin[p] = new();
      check_on[p] = 1'b0;
      ttc_on[p] = 1'b0;
      cap_from[p] = NEVER;
      cap_to[p] = 0;
      quiet_until[p] = 0;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // the core reports ready only after the table sweeps
    repeat (600) @(negedge clk);

    unique case (test_name)
      "cc_random": test_cc_random();
      "regs": test_regs();
      "holding": test_holding();
      "lists": test_lists();
      "change": test_change();
      "cancel": test_cancel();
      "hold": test_hold();
      "step": test_step();
      "dense": test_dense();
      "close_final": test_close_final();
      "realign": test_realign();
      "step_commit": test_step_commit();
      "step_base": test_step_base();
      "hold_cut": test_hold_cut();
      "hold_takeover": test_hold_takeover();
      "hold_stretch": test_hold_stretch();
      "hold_close": test_hold_close();
      "hold_commit": test_hold_commit();
      "short_takeover": test_short_takeover();
      "hold_stale_place": test_hold_stale_place();
      "hold_run": test_hold_run();
      "hold_run_list": test_hold_run_list();
      "hold_run_realign": test_hold_run_realign();
      "window": test_window();
      "hold_step": test_hold_step();
      "far_base": test_far_base();
      default: fail("unknown test");
    endcase
    $display("FIGURE gcl %s gate checks %0d, ttc checks %0d, final checks %0d", test_name,
             gate_checks, ttc_checks, final_checks);
    pass();
  end

endmodule
