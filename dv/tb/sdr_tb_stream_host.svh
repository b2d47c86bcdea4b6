// =============================================================================
// sdr_tb_stream_host.svh : host writes of stream tables
// =============================================================================

class sdr_tb_stream_host;

  localparam bit [19:0] REG_SID = 20'h4_0000;
  localparam int CAM_BASE = TB_CFG.sid_sets * TB_CFG.sid_ways;

  static function int set_index(bit [47:0] mac, bit [11:0] vid, bit source, int way);
    return int'(sdr_sid_hash(mac, vid, source)) * TB_CFG.sid_ways + way;
  endfunction

  // one stream identification entry, staged in the switch and the model
  static task sid_stage(sdr_tb_env env, int index, bit valid, bit [47:0] mac, bit [11:0] vid,
                        bit source, int handle);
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

endclass
