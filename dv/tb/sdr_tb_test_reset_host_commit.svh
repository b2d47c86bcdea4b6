// =============================================================================
// sdr_tb_test_reset_host_commit.svh : long host reset across a full commit
// =============================================================================

// A host reset of 4,500 cycles meets a commit of a full FDB staging FIFO
// under traffic, once 20 cycles after the request's response and once a few
// cycles after it. The commit must complete within 4,096 cycles of the
// request and traffic must go on through the reset.
class sdr_tb_test_reset_host_commit extends sdr_tb_test;

  localparam int RESET_CYCLES = 4_500;
  localparam int COMMIT_CYCLES = 4_096;
  localparam int RESET_FRAMES = 30;
  localparam int FRAME_SPREAD = 1_200;
  localparam int BEHIND_CYCLES = 200;
  localparam int LATE_FRAMES = 4;
  localparam bit [19:0] REG_SID = 20'h4_0000;

  bit          pumping;
  longint      pump_next_ps [TB_NPORTS];
  int          pump_high    [TB_NPORTS];
  bit   [47:0] static_mac   [$];
  int          static_index [$];
  int          static_owner [$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Background traffic
  // ===========================================================================

  // Frames are handed to the receive models as they fall due, so frames
  // sent later by the test are not queued behind a long offered schedule.
  task pump(int load_percent);
    for (int p = 0; p < TB_NPORTS; p++) pump_next_ps[p] = env.now_ps;
    while (pumping) begin
      for (int p = 0; p < TB_NPORTS; p++) begin
        if (env.now_ps < pump_next_ps[p]) continue;
        begin
          int          length = $urandom_range(pump_high[p], 60);
          sdr_tb_frame frame = env.make(p, env.station[peer(p)], length, $urandom_range(7, 0), 1'b1);
          env.send(frame);
          pump_next_ps[p] += longint'(length + SDR_WIRE_OVERHEAD) * byte_ps(p) * 100 / load_percent;
        end
      end
      env.wait_cycles(8);
    end
  endtask

  // ===========================================================================
  // Staging
  // ===========================================================================

  // Static entries for new stations fill the FDB staging FIFO. Each lies in
  // a set of its own, in a way the learned stations leave free.
  task stage_full();
    static_mac.delete();
    static_index.delete();
    static_owner.delete();
    while (static_index.size() < TB_CFG.stage_fdb) begin
      bit [47:0] mac = {8'h02, 8'h5A, 32'($urandom)};
      int        slot = env.model.free_way(mac, 12'd1);
      int        owner = static_index.size() % TB_NPORTS;
      bit        used = 1'b0;
      foreach (static_index[i]) used |= static_index[i] / 4 == slot / 4;
      if (slot < 0 || used) continue;
      static_mac.push_back(mac);
      static_index.push_back(slot);
      static_owner.push_back(owner);
      env.fdb_stage(slot,
                    '{
                        valid: 1'b1,
                        is_static: 1'b1,
                        age: 2'd0,
                        vid: 12'd1,
                        mac: mac,
                        mask: SDR_MAX_PORTS'(1) << owner
                    });
    end
  endtask

  function bit [19:0] sid_word(int index, int word);
    return REG_SID + 20'(index) * 20'h10 + 20'(4 * word);
  endfunction

  // a frame to a committed static entry from a port other than its owner
  function sdr_tb_frame to_static(int k, int src = -1);
    if (src < 0) src = pick_port(static_owner[k]);
    return env.make(src, static_mac[k], 64, 0, 1'b1);
  endfunction

  // ===========================================================================
  // One reset across a commit
  // ===========================================================================

  task part(string name, int delay, bit behind_marker);
    bit            [31:0] version;
    bit            [31:0] data;
    bit            [47:0] sid_mac;
    int                   sid_index;
    longint               request_cycle;
    longint               rise_cycle;
    int                   arrived;
    int                   forwarded;
    int                   reset_left;
    sdr_tb_frame          during      [$];
    sdr_tb_frame          late        [$];
    sdr_tb_axil_op        probe;

    env.read_reg(TB_REG_CONFIG_VERSION, version);
    stage_full();

    // a stream identification entry staged after the request lies behind the
    // marker, so the host reset must clear it
    sid_index = $urandom_range(TB_CFG.sid_sets * TB_CFG.sid_ways - 1, 0);
    sid_mac   = {8'h02, 8'h77, 32'($urandom)};
    if (behind_marker) begin
      env.write_reg(sid_word(sid_index, 1), {1'b1, 2'b00, 1'b0, 12'd1, sid_mac[47:32]});
      env.write_reg(sid_word(sid_index, 2), 32'h0);
      env.write_reg(sid_word(sid_index, 3), 32'h0);
    end

    env.commit_request();
    request_cycle = env.cycle;
    if (behind_marker) env.write_reg(sid_word(sid_index, 0), sid_mac[31:0]);
    if (env.cycle > request_cycle + delay) begin
      env.report.fail($sformatf("%s: the reset could not fall %0d cycles after the response",
                                name, delay));
    end
    while (env.cycle < request_cycle + delay) env.wait_cycles(1);

    // host reset, with the AXI4-Lite master reset with it
    env.vif.rst_host_n = 1'b0;
    env.wait_cycles(TB_RESET_ENTRY_EDGES);
    env.host.host_reset();
    env.model.reset_host();
    env.host_down = 1'b1;

    // frames to learned stations on the MAC ports early in the reset
    for (int i = 0; i < RESET_FRAMES; i++) begin
      int          src = i % TB_NMAC;
      sdr_tb_frame frame = env.make(src, env.station[peer(src)], 64, $urandom_range(7, 0), 1'b1);
      env.send(frame);
      during.push_back(frame);
      if (src == TB_NMAC - 1) env.wait_cycles(FRAME_SPREAD * TB_NMAC / RESET_FRAMES);
    end

    // Every frame whose last beat arrives after the bound must see the
    // committed entries.
    while (env.cycle < request_cycle + COMMIT_CYCLES) env.wait_cycles(1);
    env.model.commit_done();
    env.wait_cycles(50);
    for (int k = 0; k < LATE_FRAMES; k++) begin
      sdr_tb_frame frame = to_static(k);
      env.send(frame);
      late.push_back(frame);
    end
    while (env.cycle < request_cycle + delay + RESET_CYCLES - 1) env.wait_cycles(1);

    // Frames that arrived behind the commit token can leave only after the
    // commit is done, so copies of them on the wire before the reset ends
    // show the commit done and traffic going on during the reset.
    rise_cycle = env.cycle + 1;
    arrived    = 0;
    forwarded  = 0;
    foreach (env.sb.frames[id]) begin
      sdr_tb_frame frame = env.sb.frames[id];
      if (frame.lost || frame.last_cycle < request_cycle + BEHIND_CYCLES) continue;
      arrived++;
      if (frame.delivered != '0) forwarded++;
    end
    reset_left = 0;
    foreach (during[i]) if (during[i].delivered != '0) reset_left++;
    if (forwarded == 0) begin
      env.report.error($sformatf(
                       "%s: none of the %0d frames that arrived from %0d cycles after the commit request left a port before the host reset ended %0d cycles after the request (%0d of the %0d frames offered early in the reset left)",
                       name,
                       arrived,
                       BEHIND_CYCLES,
                       rise_cycle - request_cycle,
                       reset_left,
                       RESET_FRAMES
                       ));
    end
    $display("NOTE %s: %0d of %0d frames behind the commit and %0d of %0d frames sent early in the reset left during it",
             name, forwarded, arrived, reset_left, RESET_FRAMES);

    // the first read after the reset sees the commit done
    @(negedge env.vif.clk);
    env.vif.rst_host_n = 1'b1;
    env.host_down      = 1'b0;
    probe              = new();
    probe.write        = 1'b0;
    probe.addr         = TB_REG_CONFIG_VERSION;
    env.host.queue.push_back(probe);
    while (!probe.done) @(negedge env.vif.clk);
    if (probe.resp != SDR_RESP_OKAY || probe.data != version + 1) begin
      env.report.error($sformatf(
                       "%s: CONFIG_VERSION in the first read after the host reset reads %0d with response %0d, expected %0d (request at cycle %0d, reset end at cycle %0d)",
                       name,
                       probe.data,
                       probe.resp,
                       version + 1,
                       request_cycle,
                       rise_cycle
                       ));
    end
    env.check_reg(TB_REG_COMMIT_STATUS, 32'h0, '1,
                  "COMMIT_STATUS after a commit that completed in the host reset");
    env.check_reg(TB_REG_STATUS, 32'h1, 32'h3, "STATUS after the host reset");

    // every committed entry is in force
    foreach (static_index[i]) env.check_fdb(static_index[i]);
    foreach (static_mac[k]) env.send(to_static(k));

    // the entry behind the marker is gone, also after the next commit
    if (behind_marker) begin
      env.commit();
      env.read_reg(sid_word(sid_index, 1), data);
      if (data[31]) begin
        env.report.error($sformatf(
                         "%s: stream identification entry %0d staged behind the marker is valid after the host reset and a commit",
                         name,
                         sid_index
                         ));
      end
    end
  endtask

  virtual task body();
    env.watchdog = 400_000;
    env.learn_stations();
    for (int p = 0; p < TB_NPORTS; p++) pump_high[p] = TB_CFG.port_10g[p] ? 400 : 160;
    pumping = 1'b1;
    fork
      pump(25);
    join_none
    env.wait_cycles(1_000);
    part("reset 20 cycles after the response", 20, 1'b1);
    env.wait_cycles(2_000);
    part("reset a few cycles after the response", $urandom_range(6, 1), 1'b0);
    env.wait_cycles(2_000);
    pumping = 1'b0;
    env.wait_drain();
  endtask

endclass
