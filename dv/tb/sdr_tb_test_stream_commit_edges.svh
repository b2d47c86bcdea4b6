// =============================================================================
// sdr_tb_test_stream_commit_edges.svh : full commits near gate edges
// =============================================================================

class sdr_tb_test_stream_commit_edges extends sdr_tb_stream_test;

  localparam int GATE = 5;
  localparam int GATED = 40;
  localparam int METERED = 41;
  localparam longint INTERVAL_NS = 10_000;
  localparam longint CYCLE_NS = 2 * INTERVAL_NS;
  localparam longint EDGE_NS = 300;
  localparam int CYCLES = 12;
  localparam int STAGED = 64;
  localparam int FRAME_BYTES = 500;
  localparam int CIR_KBPS = 1_000_000;

  int src_gate;
  int src_meter;
  int sink;
  int commits;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  function int fast_port(int except = -1);
    for (int p = 0; p < TB_NMAC; p++) if (TB_CFG.port_10g[p] && p != except) return p;
    return -1;
  endfunction

  // A commit that carries a full staging FIFO in stream identification and
  // PSFP, none of it for the streams under test.
  task full_commit();
    for (int i = 0; i < STAGED; i++) begin
      bit [47:0] mac = {8'h02, 8'h7E, 32'($urandom)};
      int        index = sdr_tb_stream_host::set_index(mac, 12'd1, 1'b0, $urandom_range(3, 1));
      sdr_tb_stream_host::sid_stage(env, index, 1'b1, mac, 12'd1, 1'b0, 300 + i);
    end
    for (int i = 0; i < STAGED; i++) filter(300 + i, 100 + i, 1'b0);
    env.commit();
    commits++;
  endtask

  virtual task body();
    bit     [47:0] gated_da;
    bit     [47:0] metered_da;
    bit     [31:0] lead;
    longint        base;
    longint        start;
    longint        spacing_ns;
    longint        end_ns;
    env.watchdog = 4_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();
    src_gate  = fast_port();
    src_meter = fast_port(src_gate);
    if (src_meter < 0) src_meter = TB_CPU;
    sink = TB_CPU;
    $display("NOTE stream_commit_edges: gate stream from %0d, meter stream from %0d", src_gate,
             src_meter);

    static_da(SDR_MAX_PORTS'(1) << sink, gated_da);
    static_da(SDR_MAX_PORTS'(1) << sink, metered_da);
    null_stream(gated_da, GATED);
    null_stream(metered_da, METERED);
    filter(GATED, 0, 1'b0, GATE);
    meter(METERED, CIR_KBPS, 0, 2 * FRAME_BYTES, 0);
    filter(METERED, 0, 1'b0, -1, METERED);
    env.read_reg(TB_REG_CONFIG_LEAD, lead);
    base = sched_ns() + 2 * longint'(lead) + 40_000;
    base = base - base % CYCLE_NS + CYCLE_NS;
    gate_bank(GATE, base, CYCLE_NS, '{1'b1, 1'b0}, '{-1, -1}, '{INTERVAL_NS, INTERVAL_NS});
    gate_commit(GATE, base);

    // Frames land EDGE_NS inside and outside every edge, and the meter
    // stream runs at exactly its committed rate, one frame per bucket.
    start = base + (sched_ns() - base) / CYCLE_NS * CYCLE_NS + 2 * CYCLE_NS;
    for (int k = 0; k < CYCLES; k++) begin
      longint cycle_start = start + k * CYCLE_NS;
      void'(frame_at(src_gate, gated_da, cycle_start + EDGE_NS));
      void'(frame_at(src_gate, gated_da, cycle_start + INTERVAL_NS - EDGE_NS));
      void'(frame_at(src_gate, gated_da, cycle_start + INTERVAL_NS + EDGE_NS));
      void'(frame_at(src_gate, gated_da, cycle_start + CYCLE_NS - EDGE_NS));
    end
    spacing_ns = longint'(FRAME_BYTES) * 8 * 1_000_000 / CIR_KBPS;
    end_ns = start + CYCLES * CYCLE_NS;
    for (longint t = start; t < end_ns; t += spacing_ns) begin
      void'(frame_at(src_meter, metered_da, t, FRAME_BYTES));
    end

    // commits of full staging FIFOs while the frames arrive
    while (sched_ns() < end_ns) full_commit();
    env.wait_drain();

    $display("NOTE stream_commit_edges: %0d commits of %0d entries per unit", commits, STAGED);
    check_filter("edges", GATED, env.model.stream.ambiguous);
    check_filter("edges", METERED, env.model.stream.ambiguous);
    if (env.model.stream.filter_cnt[METERED][4] != 0) begin
      env.report.error("the model turned frames of the stream at CIR red");
    end
    if (env.model.stream.filter_cnt[GATED][3] != 2 * CYCLES) begin
      env.report.error($sformatf(
                       "the model dropped %0d gated frames, expected %0d",
                       env.model.stream.filter_cnt[GATED][3],
                       2 * CYCLES
                       ));
    end
  endtask

endclass
