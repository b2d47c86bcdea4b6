// =============================================================================
// sdr_tb_frame.svh : client frame with its stimulus and reception record
// =============================================================================

class sdr_tb_frame;

  static int unsigned                     next_id           = 1;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned                            id;
  byte unsigned                           data         [$];
  int                                     src_port;
  bit                                     src_pre;
  bit                                     mac_err;
  int                                     abort_beats;
  longint                                 ready_ps;

  // CPU port metadata
  bit                                     directed;
  bit                 [SDR_MAX_PORTS-1:0] cpu_mask;
  int                                     cpu_class;
  bit                                     ts_req;
  bit                 [             15:0] cookie;

  // ===========================================================================
  // Reception record and expectation
  // ===========================================================================

  longint                                 first_cycle;
  longint                                 last_cycle;
  int                                     order;
  int                                     epoch;
  bit                                     reset_cut;
  bit                                     lost;
  sdr_drop_e                              ingress_drop;
  bit                                     vlan_tagged;
  int                                     cls;
  bit                                     cls_open;
  sdr_tb_outcome                          outcomes     [$];
  bit                 [SDR_MAX_PORTS-1:0] delivered;
  bit                 [SDR_MAX_PORTS-1:0] stored;
  bit                 [             31:0] fits         = '1;

  function new();
    id = next_id++;
  endfunction

  function int len();
    return data.size();
  endfunction

  function int beats();
    if (abort_beats > 0) return abort_beats;
    return (data.size() + 7) / 8;
  endfunction

  function int cells();
    return (data.size() + SDR_CELL_BYTES - 1) / SDR_CELL_BYTES;
  endfunction

  function bit [47:0] mac_at(int offset);
    bit [47:0] mac;
    for (int i = 0; i < 6; i++) mac = {mac[39:0], data[offset+i]};
    return mac;
  endfunction

  function bit [47:0] da();
    return mac_at(0);
  endfunction

  function bit [47:0] sa();
    return mac_at(6);
  endfunction

  function bit [15:0] word_at(int offset);
    if (offset + 1 >= data.size()) return 16'h0000;
    return {data[offset], data[offset+1]};
  endfunction

  // ===========================================================================
  // Contents
  // ===========================================================================

  // header, then a marker and the frame id, then random bytes
  function void fill(bit [47:0] da, bit [47:0] sa, int length, bit has_tag, bit [11:0] vid,
                     bit [2:0] pcp, bit [15:0] etype, bit rtag = 1'b0,
                     bit [15:0] rtag_etype = 16'hF1C1, bit [15:0] seq = 16'h0000);
    byte unsigned header[$];
    for (int i = 5; i >= 0; i--) header.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) header.push_back(sa[8*i+:8]);
    if (has_tag) begin
      header.push_back(8'h81);
      header.push_back(8'h00);
      header.push_back({pcp, 1'b0, vid[11:8]});
      header.push_back(vid[7:0]);
    end
    if (rtag) begin
      header.push_back(rtag_etype[15:8]);
      header.push_back(rtag_etype[7:0]);
      header.push_back(8'h00);
      header.push_back(8'h00);
      header.push_back(seq[15:8]);
      header.push_back(seq[7:0]);
    end
    header.push_back(etype[15:8]);
    header.push_back(etype[7:0]);
    header.push_back(8'h5D);
    header.push_back(id[23:16]);
    header.push_back(id[15:8]);
    header.push_back(id[7:0]);
    data.delete();
    for (int i = 0; i < length; i++) begin
      if (i < header.size()) data.push_back(header[i]);
      else data.push_back(8'($urandom));
    end
  endfunction

  function string describe();
    string side = src_pre ? " preemptable" : "";
    return $sformatf(
        "frame %0d (port %0d%s, %0d bytes, DA %012h, SA %012h)",
        id,
        src_port,
        side,
        data.size(),
        da(),
        sa()
    );
  endfunction

endclass
