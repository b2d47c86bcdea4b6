// =============================================================================
// sdr_tb_stream_model.svh : stream identification reference model
// =============================================================================

class sdr_tb_stream_entry;
  bit                    valid;
  bit [   SDR_MAC_W-1:0] mac;
  bit [   SDR_VID_W-1:0] vid;
  bit                    source;
  bit [SDR_HANDLE_W-1:0] handle;

  function bit [127:0] data();
    bit [127:0] word = '0;
    word[47:0]  = mac;
    word[59:48] = vid;
    word[60]    = source;
    word[63]    = valid;
    word[72:64] = handle;
    return word;
  endfunction

  function bit hits(bit [SDR_MAC_W-1:0] key_mac, bit [SDR_VID_W-1:0] key_vid, bit key_source);
    return valid && mac == key_mac && vid == key_vid && source == key_source;
  endfunction
endclass

class sdr_tb_stream_model;

  localparam int NUM_SET_ENTRIES = TB_CFG.sid_sets * TB_CFG.sid_ways;
  localparam int NUM_ENTRIES = NUM_SET_ENTRIES + TB_CFG.sid_cam;

  sdr_tb_stream_entry table_now   [NUM_ENTRIES];
  sdr_tb_stream_entry table_next  [NUM_ENTRIES];
  int                 staged      [          $];
  sdr_tb_stream_entry staged_entry[          $];
  int                 owned       [          $];
  sdr_tb_stream_entry owned_entry [          $];

  function new();
    reset_core();
  endfunction

  function void reset_core();
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      table_now[i]  = new();
      table_next[i] = table_now[i];
    end
    staged.delete();
    staged_entry.delete();
    owned.delete();
    owned_entry.delete();
  endfunction

  function void reset_host();
    staged.delete();
    staged_entry.delete();
  endfunction

  // ===========================================================================
  // Staging and commits
  // ===========================================================================

  function void stage(int index, sdr_tb_stream_entry entry);
    staged.push_back(index);
    staged_entry.push_back(entry);
  endfunction

  // the table after the owned entries, in write order
  function void commit_request();
    owned       = staged;
    owned_entry = staged_entry;
    staged.delete();
    staged_entry.delete();
    table_next = table_now;
    foreach (owned[i]) table_next[owned[i]] = owned_entry[i];
  endfunction

  function void commit_done();
    table_now = table_next;
    owned.delete();
    owned_entry.delete();
  endfunction

  function void commit_aborted();
    table_next = table_now;
    owned.delete();
    owned_entry.delete();
  endfunction

  // ===========================================================================
  // Lookup
  // ===========================================================================

  // sets before the CAM, lower ways and CAM entries first
  function int find(bit with_owned, bit [SDR_MAC_W-1:0] mac, bit [SDR_VID_W-1:0] vid, bit source);
    int set = int'(sdr_sid_hash(mac, vid, source));
    for (int w = 0; w < TB_CFG.sid_ways; w++) begin
      int index = set * TB_CFG.sid_ways + w;
      if (entry(with_owned, index).hits(mac, vid, source)) return index;
    end
    for (int k = 0; k < TB_CFG.sid_cam; k++) begin
      if (entry(with_owned, NUM_SET_ENTRIES + k).hits(mac, vid, source)) begin
        return NUM_SET_ENTRIES + k;
      end
    end
    return -1;
  endfunction

  function sdr_tb_stream_entry entry(bit with_owned, int index);
    return with_owned ? table_next[index] : table_now[index];
  endfunction

  // a DA match wins over an SA match
  function bit lookup(bit with_owned, bit [SDR_MAC_W-1:0] da, bit [SDR_MAC_W-1:0] sa,
                      bit [SDR_VID_W-1:0] vid, output bit [SDR_HANDLE_W-1:0] handle);
    int index = find(with_owned, da, vid, 1'b0);
    if (index < 0) index = find(with_owned, sa, vid, 1'b1);
    handle = index < 0 ? '0 : entry(with_owned, index).handle;
    return index >= 0;
  endfunction

endclass
