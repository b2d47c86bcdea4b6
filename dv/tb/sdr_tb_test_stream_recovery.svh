// =============================================================================
// sdr_tb_test_stream_recovery.svh : generation, splitting and recovery
// =============================================================================

class sdr_tb_test_stream_recovery extends sdr_tb_stream_test;

  localparam int SLOT_CYCLES = 300;

  int            path             [3];
  int            sink;
  int            talker_src;
  longint        next_ps;
  bit     [47:0] listener_da[int];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // One numbered frame whose last byte lands in the next slot. Slots keep
  // last beats of different ports far apart, so recovery meets the frames
  // in the order the model does.
  function void slot(int src, int handle, int seq, bit has_rtag = 1'b1);
    sdr_tb_frame frame;
    int          length = $urandom_range(120, 60);
    longint      last_ps;
    if (next_ps < env.now_ps + 2_000_000) next_ps = env.now_ps + 2_000_000;
    last_ps = next_ps;
    next_ps += longint'(SLOT_CYCLES) * TB_PERIOD_PS;
    frame    = new();
    frame.src_port = src;
    frame.fill(listener_da[handle], env.station[src], length, 1'b1, 12'd1, 3'($urandom_range(7, 0)),
               16'h88B5, has_rtag, SDR_RTAG_ETYPE_DEFAULT, 16'(seq));
    frame.ready_ps = last_ps - longint'(length + 20) * byte_ps(src);
    env.send(frame);
  endfunction

  // Copies of numbers first to count - 1 on the given paths, with losses,
  // swaps of nearby copies and duplicates.
  task redundant(int handle, int paths, int first, int count, int spread = 2);
    int order_path[$];
    int order_seq [$];
    for (int n = 0; n < count; n++) begin
      for (int k = 0; k < paths; k++) begin
        if ($urandom_range(9, 0) == 0) continue;
        order_path.push_back(k);
        order_seq.push_back((first + n) & 16'hFFFF);
        if ($urandom_range(11, 0) == 0) begin
          order_path.push_back(k);
          order_seq.push_back((first + n - $urandom_range(spread, 0)) & 16'hFFFF);
        end
      end
    end
    for (int i = 0; i + spread < order_seq.size(); i++) begin
      if ($urandom_range(4, 0) == 0) begin
        int j = i + $urandom_range(spread, 1);
        int swap_path = order_path[i];
        int swap_seq = order_seq[i];
        order_path[i] = order_path[j];
        order_seq[i]  = order_seq[j];
        order_path[j] = swap_path;
        order_seq[j]  = swap_seq;
      end
    end
    foreach (order_seq[i]) slot(path[order_path[i]], handle + order_path[i], order_seq[i]);
    env.wait_drain();
  endtask

  task stream_to_sink(int handle);
    bit [47:0] da;
    static_da(SDR_MAX_PORTS'(1) << sink, da, 8'h5E);
    listener_da[handle] = da;
    null_stream(da, handle);
  endtask

  // ===========================================================================
  // Parts
  // ===========================================================================

  // Talker numbered from 65530, split to three ports, with and without an
  // incoming R-TAG, and a relay that renumbers tagged frames.
  task talker();
    sdr_frer_tb_pkg::frer_map_t map;
    bit [SDR_MAX_PORTS-1:0] split = '0;
    for (int k = 0; k < 3; k++) split[path[k]] = 1'b1;
    stream_to_sink(60);
    map            = '{default: 0};
    map.gen_en     = 1'b1;
    map.gen        = 9;
    map.split_en   = 1'b1;
    map.split_mask = split | (SDR_MAX_PORTS'(1) << talker_src);
    frer_map(60, map);
    frer_entry(int'(SDR_TBL_SEQGEN), 9, sdr_frer_tb_pkg::encode_gen(16'd65530));
    env.commit();
    for (int i = 0; i < 14; i++) slot(talker_src, 60, $urandom_range(65535, 0), i % 3 == 0);
    env.wait_drain();
  endtask

  // two paths under vector recovery across the 16-bit wrap, with the tag
  // popped, then three paths, then match recovery on one path
  task listeners();
    sdr_frer_tb_pkg::frer_rcvy_cfg_t cfg;
    int                              match_seqs[12] = '{5, 5, 6, 8, 7, 7, 9, 9, 3, 65535, 0, 0};
    for (int k = 0; k < 3; k++) begin
      stream_to_sink(70 + k);
      stream_to_sink(73 + k);
    end
    stream_to_sink(76);
    for (int k = 0; k < 2; k++) frer_map(70 + k, map_rcvy(10, 1'b1));
    for (int k = 0; k < 3; k++) frer_map(73 + k, map_rcvy(11));
    frer_map(76, map_rcvy(12));
    recovery(10, vector(8));
    recovery(11, vector(16));
    cfg       = vector(1);
    cfg.match = 1'b1;
    recovery(12, cfg);
    env.commit();

    redundant(70, 2, 65510, 60);
    redundant(73, 3, 65500, 60, 4);

    // tagless frames pass and count at the function
    slot(path[0], 70, 0, 1'b0);
    slot(path[1], 74, 0, 1'b0);

    // match recovery drops only a repeat of the last number
    foreach (match_seqs[i]) slot(path[2], 76, match_seqs[i]);
    env.wait_drain();
  endtask

  // reset by the frame's own timeout check and by the background scan
  task timeout();
    stream_to_sink(80);
    frer_map(80, map_rcvy(13));
    recovery(13, vector(8, 10));
    env.commit();
    for (int n = 0; n < 10; n++) slot(path[0], 80, 100 + n);
    env.wait_drain();
    env.wait_cycles(int'(12_000_000 / TB_PERIOD_PS));
    slot(path[1], 80, 5000);
    slot(path[0], 80, 5000);
    slot(path[1], 80, 5001);
    env.wait_drain();
    check_recovery_state("timeout", 13);

    // idle past the timeout and the scan bound: the scan resets the function
    env.wait_cycles(int'(15_000_000 / TB_PERIOD_PS));
    env.model.stream.frer.scan(
        longint'(real'(env.cycle - env.model.stream.zero_cycle) * TB_INCR_NS));
    check_recovery_state("scan", 13);
  endtask

  // A function keeps its history when a commit adds handles. A new stream
  // numbered far from it is rogue, and moving that stream to a function that
  // was never mapped makes it take any number.
  task commit_history();
    stream_to_sink(90);
    stream_to_sink(91);
    stream_to_sink(92);
    frer_map(90, map_rcvy(14));
    frer_map(92, map_rcvy(14));
    recovery(14, vector(8));
    env.commit();
    for (int n = 0; n < 10; n++) slot(path[0], 90, 40_000 + n);
    env.wait_drain();

    frer_map(91, map_rcvy(14));
    env.commit();
    for (int n = 5; n < 12; n++) slot(path[1], 92, 40_000 + n);
    for (int n = 0; n < 4; n++) slot(path[2], 91, n);
    env.wait_drain();
    check_recovery_state("history kept", 14);

    frer_map(91, map_rcvy(-1));
    env.commit();
    frer_map(91, map_rcvy(15));
    recovery(15, vector(8));
    env.commit();
    for (int n = 4; n < 10; n++) slot(path[2], 91, n);
    env.wait_drain();
    check_recovery_state("moved", 15);
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    env.watchdog = 3_000_000;
    env.model.stream.zero_cycle = env.sb.time_zero_cycle;
    env.learn_stations();

    // three paths and a sink, all MAC ports
    sink = TB_NMAC - 1;
    for (int k = 0; k < 3; k++) path[k] = k;
    talker_src = TB_NMAC > 4 ? 3 : TB_CPU;
    $display("NOTE stream_recovery: paths %0d %0d %0d, sink %0d, talker %0d", path[0], path[1],
             path[2], sink, talker_src);

    $display("NOTE stream_recovery: talker");
    talker();
    $display("NOTE stream_recovery: listeners");
    listeners();
    $display("NOTE stream_recovery: timeout");
    timeout();
    $display("NOTE stream_recovery: history across commits");
    commit_history();

    for (int r = 10; r <= 15; r++) check_function("recovery", r);
  endtask

endclass
