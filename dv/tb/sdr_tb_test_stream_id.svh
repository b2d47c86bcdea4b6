// =============================================================================
// sdr_tb_test_stream_id.svh : stream identification seen at the CPU port
// =============================================================================

class sdr_tb_test_stream_id extends sdr_tb_test;

  localparam bit [19:0] REG_SID = 20'h4_0000;
  localparam int CAM_BASE = TB_CFG.sid_sets * TB_CFG.sid_ways;

  bit [47:0] stream_da[$];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  task sid_stage(int index, bit valid, bit [47:0] mac, bit [11:0] vid, bit source, int handle);
    sdr_tb_stream_entry         entry = new();
    bit                 [127:0] data;
    entry.valid  = valid;
    entry.mac    = mac;
    entry.vid    = vid;
    entry.source = source;
    entry.handle = SDR_HANDLE_W'(handle);
    data         = entry.data();
    env.write_reg(REG_SID + 20'(index) * 20'h10 + 20'h4, data[63:32]);
    env.write_reg(REG_SID + 20'(index) * 20'h10 + 20'h8, data[95:64]);
    env.write_reg(REG_SID + 20'(index) * 20'h10 + 20'hC, data[127:96]);
    env.write_reg(REG_SID + 20'(index) * 20'h10, data[31:0]);
    env.model.stream.stage(index, entry);
  endtask

  function int set_index(bit [47:0] mac, bit [11:0] vid, bit source, int way);
    return int'(sdr_sid_hash(mac, vid, source)) * TB_CFG.sid_ways + way;
  endfunction

  // frames from every port but the CPU to the given DAs, spaced out
  function void to_cpu(bit [47:0] da[$], int count, int spacing, bit [11:0] vid = 12'd1);
    longint at = env.now_ps;
    for (int i = 0; i < count; i++) begin
      int src = pick_port(TB_CPU);
      sdr_tb_frame frame = env.make(
          src, da[i%da.size()], pick_length(60, 300), $urandom_range(7, 0), 1'b1, vid
      );
      frame.ready_ps = at;
      at += longint'(spacing) * TB_PERIOD_PS;
      env.send(frame);
    end
  endfunction

  virtual task body();
    bit [47:0] da_only;
    bit [47:0] targets [$];
    int        index;

    env.learn_stations();

    // stream DAs, forwarded to the CPU by static entries
    for (int i = 0; i < 6; i++) begin
      bit [47:0] mac;
      do begin
        mac   = {8'h02, 8'h5E, 32'($urandom)};
        index = env.model.free_way(mac, 12'd1);
      end while (index < 0);
      stream_da.push_back(mac);
      env.fdb_stage(index,
                    '{
                        valid: 1'b1,
                        is_static: 1'b1,
                        age: 2'd0,
                        vid: 12'd1,
                        mac: mac,
                        mask: SDR_MAX_PORTS'(1) << TB_CPU
                    });
    end
    env.commit();

    // set entries, a lower way over a higher one, the CAM behind the set,
    // a lower CAM entry over a higher one, an entry in the wrong set
    sid_stage(set_index(stream_da[0], 12'd1, 1'b0, 2), 1'b1, stream_da[0], 12'd1, 1'b0, 17);
    sid_stage(set_index(stream_da[0], 12'd1, 1'b0, 1), 1'b1, stream_da[0], 12'd1, 1'b0, 18);
    sid_stage(set_index(stream_da[1], 12'd1, 1'b0, 3), 1'b1, stream_da[1], 12'd1, 1'b0, 300);
    sid_stage(CAM_BASE + 4, 1'b1, stream_da[1], 12'd1, 1'b0, 301);
    sid_stage(CAM_BASE + 9, 1'b1, stream_da[2], 12'd1, 1'b0, 302);
    sid_stage(CAM_BASE + 7, 1'b1, stream_da[2], 12'd1, 1'b0, 303);
    sid_stage((set_index(stream_da[3], 12'd1, 1'b0, 0) + 4) % CAM_BASE, 1'b1, stream_da[3], 12'd1,
              1'b0, 304);
    sid_stage(set_index(stream_da[4], 12'd5, 1'b0, 0), 1'b1, stream_da[4], 12'd5, 1'b0, 305);

    // source entries, which DA matches win over, and a source entry placed
    // in the set of the null-stream key
    for (int p = 0; p < TB_NPORTS; p++) begin
      if (p == TB_CPU) continue;
      sid_stage(CAM_BASE + 16 + p, 1'b1, env.station[p], 12'd1, 1'b1, 400 + p);
    end
    sid_stage(set_index(env.station[TB_CPU], 12'd1, 1'b0, 0), 1'b1, env.station[TB_CPU], 12'd1,
              1'b1, 399);
    env.commit();

    targets = stream_da;
    targets.push_back(env.station[TB_CPU]);
    to_cpu(targets, 60, 700);
    env.wait_drain();

    // rewrites and deletions committed while frames flow
    for (int round = 0; round < 4; round++) begin
      to_cpu(targets, 30, 500);
      env.wait_cycles($urandom_range(4_000, 500));
      sid_stage(set_index(stream_da[0], 12'd1, 1'b0, 1), round % 2 == 0, stream_da[0], 12'd1, 1'b0,
                20 + round);
      sid_stage(CAM_BASE + 7, 1'b1, stream_da[2], 12'd1, 1'b0, 310 + round);
      sid_stage(set_index(stream_da[5], 12'd1, 1'b0, round % 4), 1'b1, stream_da[5], 12'd1, 1'b0,
                320 + round);
      sid_stage(CAM_BASE + 16 + pick_port(TB_CPU), $urandom_range(1, 0), env.station[round], 12'd1,
                1'b1, 330 + round);
      env.commit();
      env.wait_drain();
    end

    // a tagged frame with another VID matches only its own entry
    to_cpu('{stream_da[4]}, 10, 800, 12'd5);
    env.wait_drain();
    da_only = stream_da[4];
    to_cpu('{da_only}, 10, 800, 12'd1);
    env.wait_drain();
  endtask

endclass
