// =============================================================================
// sdr_gcl_tb.sv : unit testbench of the port gate engines
// =============================================================================

`timescale 1ps / 1ps

module sdr_gcl_tb;

  import sdr_pkg::*;

  // ===========================================================================
  // Clock and reset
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

  string       test_name;
  int unsigned seed;
  longint      cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string reason);
    $display("TEST FAILED %s gcl seed=%0d: %s", test_name, seed, reason);
    $finish;
  endtask

  task automatic pass();
    $display("TEST PASSED %s gcl seed=%0d", test_name, seed);
    $finish;
  endtask

  // ===========================================================================
  // Change time unit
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

  // one start, then wait for done and check the result and the latency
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

  // ===========================================================================
  // Test selection
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "cc_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    cycle    = 0;
    cc_start = 1'b0;
    rst_n    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    unique case (test_name)
      "cc_random": test_cc_random();
      default: fail("unknown test");
    endcase
    pass();
  end

endmodule
