// =============================================================================
// sdr_tb_test_sid.svh : stream identification entries seen at the CPU port
// =============================================================================

class sdr_tb_test_sid extends sdr_tb_test;

  localparam int SID_ENTRIES = 1056;
  localparam int SID_SET_ENTRIES = 1024;
  localparam bit [19:0] SID_BASE = 20'h4_0000;

  bit [127:0] table_now [SID_ENTRIES];
  bit [127:0] table_next[SID_ENTRIES];

  function new(sdr_tb_env env);
    super.new(env);
  endfunction

  // ===========================================================================
  // Reference lookup
  // ===========================================================================

  // CRC-16/CCITT-FALSE, written out here apart from the RTL package
  function bit [7:0] set_of(bit [47:0] mac, bit [11:0] vid, bit source);
    bit [63:0] key = {3'h0, source, vid, mac};
    bit [15:0] crc = 16'hFFFF;
    for (int i = 63; i >= 0; i--) begin
      bit top = crc[15];
      crc = {crc[14:0], 1'b0};
      if (top != key[i]) crc ^= 16'h1021;
    end
    return crc[7:0];
  endfunction

  function bit [127:0] entry(bit [47:0] mac, bit [11:0] vid, bit source, bit [8:0] handle,
                             bit valid = 1'b1);
    bit [127:0] data = '0;
    data[47:0]  = mac;
    data[59:48] = vid;
    data[60]    = source;
    data[63]    = valid;
    data[72:64] = handle;
    return data;
  endfunction

  function bit key_match(bit [127:0] data, bit [47:0] mac, bit [11:0] vid, bit source);
    return data[63] && data[47:0] == mac && data[59:48] == vid && data[60] == source;
  endfunction

  // set ways in order, then the CAM in order
  function bit lookup(bit [47:0] mac, bit [11:0] vid, bit source, output bit [8:0] handle);
    int set_index = int'(set_of(mac, vid, source));
    for (int w = 0; w < 4; w++) begin
      if (key_match(table_now[set_index*4+w], mac, vid, source)) begin
        handle = table_now[set_index*4+w][72:64];
        return 1'b1;
      end
    end
    for (int k = SID_SET_ENTRIES; k < SID_ENTRIES; k++) begin
      if (key_match(table_now[k], mac, vid, source)) begin
        handle = table_now[k][72:64];
        return 1'b1;
      end
    end
    handle = '0;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Host access
  // ===========================================================================

  task stage(int index, bit [127:0] data);
    bit [19:0] addr = SID_BASE + 20'(index) * 20'h10;
    env.write_reg(addr + 20'h4, data[63:32]);
    env.write_reg(addr + 20'h8, data[95:64]);
    env.write_reg(addr + 20'hC, data[127:96]);
    env.write_reg(addr, data[31:0]);
    table_next[index] = data;
  endtask

  task commit();
    env.commit();
    table_now = table_next;
  endtask

  task check_entry(int index);
    bit [127:0] want = table_now[index];
    bit [ 31:0] word;
    bit [ 31:0] expect_word;
    want[62:61]  = '0;
    want[127:73] = '0;
    for (int w = 0; w < 4; w++) begin
      env.read_reg(SID_BASE + 20'(index) * 20'h10 + 20'(4 * w), word);
      expect_word = want[32*w+:32];
      if (word != expect_word)
        env.report.error($sformatf(
                         "stream identification entry %0d word %0d reads %h, expected %h",
                         index,
                         w,
                         word,
                         expect_word
                         ));
    end
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  // Unknown unicast DAs flood, so every frame also reaches the CPU port,
  // where tuser carries the stream handle.
  task send_round(bit [47:0] das[$], int repeats);
    longint at = env.now_ps;
    for (int r = 0; r < repeats; r++) begin
      foreach (das[i]) begin
        int                src;
        sdr_tb_frame       frame;
        bit                da_hit;
        bit                sa_hit;
        bit          [8:0] da_handle;
        bit          [8:0] sa_handle;
        src    = pick_port(TB_CPU);
        frame  = env.make(src, das[i], pick_length(60, 300));
        da_hit = lookup(das[i], 12'd1, 1'b0, da_handle);
        sa_hit = lookup(env.station[src], 12'd1, 1'b1, sa_handle);
        frame.handle_valid = da_hit || sa_hit;
        frame.handle = da_hit ? da_handle : sa_hit ? sa_handle : '0;
        frame.ready_ps = at;
        at += 3000 * TB_PERIOD_PS;
        env.send(frame);
      end
    end
    env.wait_drain();
  endtask

  virtual task body();
    bit [47:0] das       [$];
    int        src;
    int        other_set;
    int        index;

    env.learn_stations();
    for (int i = 0; i < 10; i++) das.push_back({8'h02, 8'(i), 32'($urandom)});
    foreach (table_next[i]) table_next[i] = '0;
    table_now = table_next;

    // set over CAM for one key, and the lower of two ways holding it
    stage(int'(set_of(das[0], 12'd1, 1'b0)) * 4 + 2, entry(das[0], 12'd1, 1'b0, 9'd11));
    stage(SID_SET_ENTRIES + 3, entry(das[0], 12'd1, 1'b0, 9'd12));
    stage(int'(set_of(das[1], 12'd1, 1'b0)) * 4 + 3, entry(das[1], 12'd1, 1'b0, 9'd22));
    stage(int'(set_of(das[1], 12'd1, 1'b0)) * 4 + 1, entry(das[1], 12'd1, 1'b0, 9'd21));

    // the lower of two CAM entries
    stage(SID_SET_ENTRIES + 20, entry(das[2], 12'd1, 1'b0, 9'd32));
    stage(SID_SET_ENTRIES + 7, entry(das[2], 12'd1, 1'b0, 9'd31));

    // a source stream on one station, and a DA stream that wins over it
    src = pick_port(TB_CPU);
    stage(int'(set_of(env.station[src], 12'd1, 1'b1)) * 4, entry(
          env.station[src], 12'd1, 1'b1, 9'd41));
    stage(int'(set_of(das[3], 12'd1, 1'b0)) * 4, entry(das[3], 12'd1, 1'b0, 9'd42));

    // no match: wrong set, invalid, other VID, SOURCE set on a DA key
    other_set = (int'(set_of(das[4], 12'd1, 1'b0)) + 1) % 256;
    stage(other_set * 4, entry(das[4], 12'd1, 1'b0, 9'd51));
    stage(int'(set_of(das[5], 12'd1, 1'b0)) * 4, entry(das[5], 12'd1, 1'b0, 9'd52, 1'b0));
    stage(int'(set_of(das[6], 12'd2, 1'b0)) * 4, entry(das[6], 12'd2, 1'b0, 9'd53));
    stage(int'(set_of(das[7], 12'd1, 1'b1)) * 4, entry(das[7], 12'd1, 1'b1, 9'd54));

    // two writes to one index in one commit, the last one wins
    index = int'(set_of(das[8], 12'd1, 1'b0)) * 4 + 1;
    stage(index, entry(das[8], 12'd1, 1'b0, 9'd61));
    stage(index, entry(das[8], 12'd1, 1'b0, 9'd62));
    commit();

    for (int i = 0; i < SID_ENTRIES; i++) begin
      if (table_now[i] != '0) check_entry(i);
    end
    check_entry(0);
    check_entry(SID_ENTRIES - 1);
    send_round(das, 3);

    // second commit: the set entry of the first key goes, so its CAM entry
    // takes over, and the source stream gets another handle
    stage(int'(set_of(das[0], 12'd1, 1'b0)) * 4 + 2, entry(das[0], 12'd1, 1'b0, 9'd11, 1'b0));
    stage(int'(set_of(env.station[src], 12'd1, 1'b1)) * 4, entry(
          env.station[src], 12'd1, 1'b1, 9'd300));
    stage(SID_SET_ENTRIES + 31, entry(das[9], 12'd1, 1'b0, 9'd511));
    commit();
    check_entry(int'(set_of(das[0], 12'd1, 1'b0)) * 4 + 2);
    check_entry(SID_SET_ENTRIES + 31);
    send_round(das, 3);
  endtask

endclass
