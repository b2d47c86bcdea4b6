// =============================================================================
// sdr_tb_stream_model.svh : stream identification and FRER reference model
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

  sdr_tb_stream_entry                 table_now       [NUM_ENTRIES];
  sdr_tb_stream_entry                 table_next      [NUM_ENTRIES];
  int                                 staged          [          $];
  sdr_tb_stream_entry                 staged_entry    [          $];
  int                                 owned           [          $];
  sdr_tb_stream_entry                 owned_entry     [          $];

  // FRER tables and state; entries owned by a running commit wait here
  sdr_frer_tb_pkg::frer_model         frer;
  int                                 frer_owned_tbl  [          $];
  int                                 frer_owned_index[          $];
  bit                         [127:0] frer_owned_data [          $];

  function new();
    frer = new();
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
    frer.reset();
    frer_owned_tbl.delete();
    frer_owned_index.delete();
    frer_owned_data.delete();
  endfunction

  function void reset_host();
    staged.delete();
    staged_entry.delete();
    frer.drop_staged();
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
    frer_owned_tbl   = frer.staged_tbl;
    frer_owned_index = frer.staged_index;
    frer_owned_data  = frer.staged_data;
    frer.drop_staged();
  endfunction

  function void commit_done();
    bit [127:0] later_data [$];
    int         later_tbl  [$];
    int         later_index[$];
    table_now = table_next;
    owned.delete();
    owned_entry.delete();

    // entries staged after the request belong to the next commit
    later_tbl   = frer.staged_tbl;
    later_index = frer.staged_index;
    later_data  = frer.staged_data;
    frer.drop_staged();
    foreach (frer_owned_tbl[i])
    frer.stage(frer_owned_tbl[i], frer_owned_index[i], frer_owned_data[i]);
    frer.commit();
    foreach (later_tbl[i]) frer.stage(later_tbl[i], later_index[i], later_data[i]);
    frer_owned_tbl.delete();
    frer_owned_index.delete();
    frer_owned_data.delete();
  endfunction

  function void commit_aborted();
    table_next = table_now;
    owned.delete();
    owned_entry.delete();
    frer_owned_tbl.delete();
    frer_owned_index.delete();
    frer_owned_data.delete();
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

  // ===========================================================================
  // FRER
  // ===========================================================================

  // Recovery, generation, tag action and split of a frame with a handle, in
  // the order the frames reach the unit. The outcome takes the result.
  function void frer_apply(sdr_tb_outcome outcome, int src, bit rtag, bit [15:0] seq, longint mono);
    sdr_cdesc_t                   item;
    sdr_frer_tb_pkg::frer_verdict verdict;
    if (!outcome.handle_valid) return;
    item                     = '0;
    item.desc.src_port       = SDR_PORT_W'(src);
    item.desc.rtag           = rtag;
    item.desc.rtag_seq       = seq;
    item.desc.rx_mono        = 64'(mono);
    item.stream.handle_valid = 1'b1;
    item.stream.handle       = outcome.handle;
    verdict                  = frer.process(item);
    if (verdict.drop) begin
      outcome.drop    = verdict.reason;
      outcome.dest    = '0;
      outcome.deliver = '0;
      return;
    end
    outcome.rtag_push    = verdict.push;
    outcome.rtag_pop     = verdict.pop;
    outcome.rtag_rewrite = verdict.rewrite;
    outcome.seq          = verdict.seq;
    if (verdict.split) begin
      outcome.dest    = verdict.split_mask & TB_ALL_PORTS & ~(SDR_MAX_PORTS'(1) << src);
      outcome.deliver = outcome.dest;
      outcome.drop    = outcome.dest == '0 ? SDR_DROP_NO_DEST : SDR_DROP_NONE;
    end
  endfunction

endclass
