// =============================================================================
// sdr_tb_test_stream_frer.svh : FRER generation, elimination and split
// =============================================================================

class sdr_tb_test_stream_frer extends sdr_tb_test;

  localparam bit [19:0] REG_SID = 20'h4_0000;
  localparam bit [19:0] REG_FRER_MAP = 20'h5_0000;
  localparam bit [19:0] REG_SEQGEN = 20'h5_2000;
  localparam bit [19:0] REG_RECOVERY = 20'h5_4000;
  localparam bit [19:0] REG_FRER_COUNTERS = 20'h1_4000;
  localparam int SPACING = 400;

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Tables
  // ===========================================================================

  task write_entry(bit [19:0] base, int index, bit [127:0] data);
    env.write_reg(base + 20'(index) * 20'h10 + 20'h4, data[63:32]);
    env.write_reg(base + 20'(index) * 20'h10 + 20'h8, data[95:64]);
    env.write_reg(base + 20'(index) * 20'h10 + 20'hC, data[127:96]);
    env.write_reg(base + 20'(index) * 20'h10, data[31:0]);
  endtask

  task null_stream(bit [47:0] da, int handle);
    sdr_tb_stream_entry entry = new();
    int                 index = int'(sdr_sid_hash(da, 12'd1, 1'b0)) * TB_CFG.sid_ways;
    entry.valid  = 1'b1;
    entry.mac    = da;
    entry.vid    = 12'd1;
    entry.handle = SDR_HANDLE_W'(handle);
    write_entry(REG_SID, index, entry.data());
    env.model.stream.stage(index, entry);
  endtask

  task frer_entry(int tbl, int index, bit [127:0] data);
    bit [19:0] base;
    case (tbl)
      int'(SDR_TBL_FRER_MAP): base = REG_FRER_MAP;
      int'(SDR_TBL_SEQGEN):   base = REG_SEQGEN;
      default:                base = REG_RECOVERY;
    endcase
    write_entry(base, index, data);
    env.model.stream.frer.stage(tbl, index, data);
  endtask

  task static_to(bit [47:0] da, bit [SDR_MAX_PORTS-1:0] mask);
    int index = env.model.free_way(da, 12'd1);
    if (index < 0) env.report.fail("no free FDB way for a stream DA");
    env.fdb_stage(
        index, '{valid: 1'b1, is_static: 1'b1, age: 2'd0, vid: 12'd1, mac: da, mask: mask});
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  function sdr_tb_frame stream_frame(int src, bit [47:0] da, bit has_rtag, int seq);
    sdr_tb_frame frame = new();
    frame.src_port = src;
    frame.fill(da, env.station[src], pick_length(60, 600), 1'b1, 12'd1, 3'($urandom_range(7, 0)),
               16'h88B5, has_rtag, SDR_RTAG_ETYPE_DEFAULT, 16'(seq));
    return frame;
  endfunction

  // Copies of one number reach the switch far apart, so the order in which
  // recovery sees them is the order of reception.
  task numbered(int paths[$], bit [47:0] da, int first, int count, int at_cycle);
    longint at = env.now_ps + longint'(at_cycle) * TB_PERIOD_PS;
    for (int i = 0; i < count; i++) begin
      int seq = (first + i) & 16'hFFFF;
      foreach (paths[k]) begin
        sdr_tb_frame frame;
        if ($urandom_range(9, 0) == 0) continue;
        frame = stream_frame(paths[k], da, 1'b1, seq);
        frame.ready_ps = at;
        env.send(frame);
        at += longint'(SPACING) * TB_PERIOD_PS;
      end
    end
  endtask

  // the recovery counters of a function against the model
  task check_function(int r);
    bit [31:0] low;
    bit [31:0] high;
    longint    value;
    for (int id = 0; id < 8; id++) begin
      env.read_reg(REG_FRER_COUNTERS + 20'(r) * 20'h40 + 20'(id) * 20'h8, low);
      env.read_reg(REG_FRER_COUNTERS + 20'(r) * 20'h40 + 20'(id) * 20'h8 + 20'h4, high);
      value = {high, low};
      if (value != env.model.stream.frer.stat[r][id]) begin
        env.report.error($sformatf(
                         "recovery function %0d counter %0d reads %0d, expected %0d",
                         r,
                         id,
                         value,
                         env.model.stream.frer.stat[r][id]
                         ));
      end
    end
  endtask

  // ===========================================================================
  // Body
  // ===========================================================================

  virtual task body();
    sdr_frer_tb_pkg::frer_map_t             map;
    sdr_frer_tb_pkg::frer_rcvy_cfg_t        cfg;
    bit                              [47:0] talker;
    bit                              [47:0] listener;
    bit                              [47:0] rewrite;
    int                                     src;
    int                                     path_a;
    int                                     path_b;
    int                                     sink;
    int                                     paths    [$];

    env.learn_stations();
    src    = pick_port(TB_CPU);
    path_a = peer(src);
    path_b = peer(src, 2);
    sink   = pick_port(TB_CPU);
    while (sink == path_a || sink == path_b) sink = pick_port(TB_CPU);
    talker   = {8'h02, 8'hF0, 32'($urandom)};
    listener = {8'h02, 8'hF1, 32'($urandom)};
    rewrite  = {8'h02, 8'hF2, 32'($urandom)};
    static_to(talker, SDR_MAX_PORTS'(1) << sink);
    static_to(listener, SDR_MAX_PORTS'(1) << sink);
    static_to(rewrite, SDR_MAX_PORTS'(1) << sink);

    // talker stream: numbered from 65530, split over two paths
    null_stream(talker, 40);
    map            = '{default: 0};
    map.gen_en     = 1'b1;
    map.gen        = 3;
    map.split_en   = 1'b1;
    map.split_mask = (SDR_MAX_PORTS'(1) << path_a) | (SDR_MAX_PORTS'(1) << path_b);
    frer_entry(int'(SDR_TBL_FRER_MAP), 40, sdr_frer_tb_pkg::encode_map(map));
    frer_entry(int'(SDR_TBL_SEQGEN), 3, sdr_frer_tb_pkg::encode_gen(16'd65530));

    // listener stream: duplicates on two paths eliminated, the tag popped
    null_stream(listener, 41);
    map         = '{default: 0};
    map.rcvy_en = 1'b1;
    map.rcvy    = 7;
    map.pop     = 1'b1;
    frer_entry(int'(SDR_TBL_FRER_MAP), 41, sdr_frer_tb_pkg::encode_map(map));
    cfg         = '{default: 0};
    cfg.valid   = 1'b1;
    cfg.history = 8;
    cfg.paths   = 2;
    frer_entry(int'(SDR_TBL_RECOVERY), 7, sdr_frer_tb_pkg::encode_rcvy(cfg));

    // relay stream: tagged frames renumbered by a generator
    null_stream(rewrite, 42);
    map        = '{default: 0};
    map.gen_en = 1'b1;
    map.gen    = 4;
    frer_entry(int'(SDR_TBL_FRER_MAP), 42, sdr_frer_tb_pkg::encode_map(map));
    frer_entry(int'(SDR_TBL_SEQGEN), 4, sdr_frer_tb_pkg::encode_gen(16'd1000));
    env.commit();
    env.wait_drain();

    // talker frames with and without an R-TAG
    for (int i = 0; i < 20; i++) begin
      sdr_tb_frame frame = stream_frame(src, talker, i % 3 == 0, $urandom_range(65535, 0));
      frame.ready_ps = env.now_ps + longint'(i) * SPACING * TB_PERIOD_PS;
      env.send(frame);
    end
    env.wait_drain();

    // listener frames on two paths, with gaps, wrapping at 16 bits
    paths.push_back(path_a);
    paths.push_back(path_b);
    numbered(paths, listener, 65520, 40, 0);
    env.wait_drain();

    // stale and far numbers after the window
    numbered(paths, listener, 65500, 3, 0);
    numbered(paths, listener, 20, 3, 0);
    env.wait_drain();

    // relay frames, tagged and untagged
    for (int i = 0; i < 12; i++) begin
      sdr_tb_frame frame = stream_frame(path_a, rewrite, i % 2, i);
      frame.ready_ps = env.now_ps + longint'(i) * SPACING * TB_PERIOD_PS;
      env.send(frame);
    end
    env.wait_drain();

    // a third path mapped onto the listener function keeps its history
    null_stream(rewrite, 41);
    env.commit();
    env.wait_drain();
    paths.push_back(path_a);
    numbered(paths, listener, 22, 10, 0);
    env.wait_drain();
    numbered('{path_b}, rewrite, 26, 10, 0);
    env.wait_drain();
    check_function(7);
  endtask

endclass
