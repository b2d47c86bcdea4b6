// =============================================================================
// sdr_tb_test_stream_meter.svh : meter buckets, coupling and commits
// =============================================================================

class sdr_tb_test_stream_meter extends sdr_tb_stream_test;

  localparam int FRAME_BYTES = 500;
  localparam int COUPLED = 20;
  localparam int UNCOUPLED = 21;
  localparam int DROP_YELLOW = 22;
  localparam int NEAR_CIR = 23;
  localparam int REWRITTEN = 24;
  localparam int ALL_RED = 25;
  localparam int FIRST = COUPLED;
  localparam int LAST = ALL_RED;

  int        src;
  int        sink;
  bit [47:0] da[int];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // frames of one stream at line rate
  task burst(int handle, int count, int gap_bytes = 0, int length = FRAME_BYTES);
    longint at = env.now_ps;
    for (int i = 0; i < count; i++) begin
      sdr_tb_frame frame = env.make(src, da[handle], length, 0, 1'b1, 12'd1);
      frame.ready_ps = at;
      at += longint'(length + SDR_WIRE_OVERHEAD + gap_bytes) * byte_ps(src);
      env.send(frame);
    end
    env.wait_drain();
  endtask

  task check_mark_red(int index, bit expected);
    bit [31:0] word;
    env.read_reg(REG_METER + 20'(index) * 20'h10 + 20'hC, word);
    if (word[31] != expected) begin
      env.report.error($sformatf(
                       "meter %0d reads MARK_RED %0b, expected %0b", index, word[31], expected));
    end
  endtask

  virtual task body();
    longint line_kbps;
    int     unit;
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src       = pick_port(TB_CPU);
    sink      = peer(src);
    line_kbps = TB_CFG.port_10g[src] ? 10_000_000 : 1_000_000;
    unit      = FRAME_BYTES;
    $display("NOTE stream_meter: source port %0d, sink port %0d", src, sink);

    for (int h = FIRST; h <= LAST; h++) begin
      bit [47:0] mac;
      static_da(SDR_MAX_PORTS'(1) << sink, mac);
      da[h] = mac;
      null_stream(mac, h);
      filter(h, 0, 1'b0, -1, h);
    end

    // Coupled and uncoupled meters with no excess rate: only the overflow
    // of the committed bucket refills the excess bucket.
    meter(COUPLED, int'(line_kbps / 4), 0, 2 * unit, 6 * unit, 1'b1);
    meter(UNCOUPLED, int'(line_kbps / 4), 0, 2 * unit, 6 * unit, 1'b0);
    meter(DROP_YELLOW, int'(line_kbps / 4), int'(line_kbps / 8), 2 * unit, 3 * unit, 1'b1, 1'b1);

    // rates near the offered load, so colours alternate frame by frame
    meter(NEAR_CIR, int'(line_kbps * 3 / 8), int'(line_kbps / 4), 2 * unit, 2 * unit);
    meter(REWRITTEN, 8, 0, 10 * unit, 0);
    meter(ALL_RED, int'(line_kbps / 4), int'(line_kbps / 8), 2 * unit, 2 * unit, 1'b0, 1'b0, 1'b1);
    env.commit();

    // two bursts with an idle time between, in which only the coupled
    // excess bucket refills
    for (int round = 0; round < 2; round++) begin
      burst(COUPLED, 16);
      burst(UNCOUPLED, 16);
      burst(DROP_YELLOW, 16);
      burst(NEAR_CIR, 24, FRAME_BYTES / 2);
      env.wait_cycles(30_000);
    end

    // A rewrite keeps the bucket contents clipped to the new size: four
    // frames use four of ten, and the rewritten meter holds three.
    burst(REWRITTEN, 4, 200);
    meter(REWRITTEN, 8, 0, 3 * unit, 0);
    env.commit();
    burst(REWRITTEN, 5, 200);

    // all red stays red after an idle time and clears when written
    burst(ALL_RED, 12);
    check_mark_red(ALL_RED, env.model.stream.meter_red[ALL_RED]);
    if (!env.model.stream.meter_red[ALL_RED]) env.report.error("the stimulus left meter 25 green");
    env.wait_cycles(20_000);
    burst(ALL_RED, 2, 1000);
    meter(ALL_RED, int'(line_kbps / 4), int'(line_kbps / 8), 2 * unit, 2 * unit, 1'b0, 1'b0, 1'b1);
    env.commit();
    check_mark_red(ALL_RED, 1'b0);
    burst(ALL_RED, 2, 1000);

    if (env.model.stream.ambiguous != 0) begin
      $display("NOTE stream_meter: %0d frames within %0d ns of a colour change",
               env.model.stream.ambiguous, env.model.stream.tolerance_ns);
    end
    for (int h = FIRST; h <= LAST; h++) check_filter("meter", h, env.model.stream.ambiguous);
    if (env.model.stream.filter_cnt[COUPLED][5] <= env.model.stream.filter_cnt[UNCOUPLED][5]) begin
      env.report.error("the stimulus gave the coupled meter no more yellow frames than the other");
    end
  endtask

endclass
