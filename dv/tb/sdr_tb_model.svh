// =============================================================================
// sdr_tb_model.svh : transaction-level reference model of the switch
// =============================================================================

class sdr_tb_model;

  localparam int NP = TB_NPORTS;
  localparam int NUM_FDB = TB_CFG.fdb_sets * TB_CFG.fdb_ways;

  sdr_tb_report          report;
  sdr_tb_stream_model    stream;

  // ===========================================================================
  // Configuration shadow
  // ===========================================================================

  int                    max_frame_len;
  bit             [15:0] rtag_etype;
  longint                aging_period;
  int                    pool_limit;
  bit             [ 2:0] pcp_class       [      8];
  bit             [11:0] pvid            [     NP];
  bit             [ 2:0] def_pcp         [     NP];
  bit                    learn_en        [     NP];
  bit                    vlan_strip      [     NP];
  int                    ingress_limit   [     NP];
  int                    egress_limit    [     NP];
  int                    class_limit     [     NP] [ 8];
  bit             [ 7:0] preempt_staged  [     NP];
  bit             [ 7:0] preempt_oper    [     NP];
  bit                    preempt_changing[     NP];
  bit             [ 7:0] preempt_asked   [     NP];
  bit             [ 1:0] side_allowed    [     NP] [ 8];
  int                    ps_per_byte     [     NP];
  int                    rx_latency      [     NP];

  // ===========================================================================
  // Forwarding table and commits
  // ===========================================================================

  sdr_fdb_entry_t        fdb             [NUM_FDB];
  int                    staged_index    [      $];
  sdr_fdb_entry_t        staged_entry    [      $];
  int                    owned_index     [      $];
  sdr_fdb_entry_t        owned_entry     [      $];
  bit                    commit_open;
  int                    version;

  // ===========================================================================
  // Admission and counters
  // ===========================================================================

  // Exact admission is used only while a test keeps the checked egress ports
  // stopped, because queued cells are returned when the last beat is read,
  // which the testbench cannot see.
  bit                    adm_exact;
  int                    used_base;
  int                    used_cells;
  int                    queued_port     [     NP];
  int                    queued_class    [     NP] [ 8];

  longint                cnt             [     NP] [32];
  // drops of frames whose reason the ports cannot tell, one per candidate
  longint                cnt_either      [     NP] [32];

  function new(sdr_tb_report report);
    this.report = report;
    stream      = new();
    reset_core();
  endfunction

  // ===========================================================================
  // Resets
  // ===========================================================================

  function void reset_core();
    max_frame_len = 1522;
    rtag_etype    = SDR_RTAG_ETYPE_DEFAULT;
    aging_period  = 28_076_172;
    pool_limit    = SDR_NUM_CELLS;
    for (int c = 0; c < 8; c++) pcp_class[c] = 3'(c);
    for (int p = 0; p < NP; p++) begin
      pvid[p]             = 12'd1;
      def_pcp[p]          = 3'd0;
      learn_en[p]         = 1'b1;
      vlan_strip[p]       = 1'b0;
      ingress_limit[p]    = SDR_NUM_CELLS;
      egress_limit[p]     = SDR_NUM_CELLS;
      preempt_staged[p]   = 8'h00;
      preempt_oper[p]     = 8'h00;
      preempt_changing[p] = 1'b0;
      preempt_asked[p]    = 8'h00;
      for (int c = 0; c < 8; c++) side_allowed[p][c] = 2'b01;
      ps_per_byte[p]      = TB_CFG.port_10g[p] ? 800 : 8000;
      rx_latency[p]       = 0;
      queued_port[p]      = 0;
      for (int c = 0; c < 8; c++) begin
        class_limit[p][c]  = SDR_NUM_CELLS;
        queued_class[p][c] = 0;
      end
      for (int i = 0; i < 32; i++) cnt[p][i] = 0;
      for (int i = 0; i < 32; i++) cnt_either[p][i] = 0;
    end
    foreach (fdb[i]) fdb[i] = '0;
    staged_index.delete();
    staged_entry.delete();
    owned_index.delete();
    owned_entry.delete();
    commit_open = 1'b0;
    version     = 0;
    used_cells  = 0;
    stream.reset_core();
  endfunction

  // entries not yet owned by a commit are lost with the host domain
  function void reset_host();
    staged_index.delete();
    staged_entry.delete();
    stream.reset_host();
  endfunction

  // ===========================================================================
  // Forwarding table
  // ===========================================================================

  function bit same_key(sdr_fdb_entry_t entry, bit [47:0] mac, bit [11:0] vid);
    return entry.valid && entry.mac == mac && entry.vid == vid;
  endfunction

  function void write_way(ref sdr_fdb_entry_t ways[4], input int way, input sdr_fdb_entry_t entry);
    ways[way] = entry;
    if (entry.valid && entry.is_static) begin
      for (int w = 0; w < 4; w++) begin
        if (w != way && !ways[w].is_static && same_key(ways[w], entry.mac, entry.vid)) begin
          ways[w].valid = 1'b0;
        end
      end
    end
  endfunction

  function void read_set(int set, bit with_owned, ref sdr_fdb_entry_t ways[4]);
    for (int w = 0; w < 4; w++) ways[w] = fdb[set*4+w];
    if (!with_owned) return;
    foreach (owned_index[i]) begin
      if (owned_index[i] / 4 == set) write_way(ways, owned_index[i] % 4, owned_entry[i]);
    end
  endfunction

  function bit lookup(bit [47:0] mac, bit [11:0] vid, bit with_owned, output sdr_fdb_entry_t hit);
    sdr_fdb_entry_t ways[4];
    read_set(int'(sdr_fdb_hash(mac, vid)), with_owned, ways);
    hit = '0;
    for (int w = 0; w < 4; w++) begin
      if (same_key(ways[w], mac, vid)) begin
        hit = ways[w];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // index of the valid entry holding a key, or -1
  function int find(bit [47:0] mac, bit [11:0] vid);
    int set = int'(sdr_fdb_hash(mac, vid));
    for (int w = 0; w < 4; w++) begin
      if (same_key(fdb[set*4+w], mac, vid)) return set * 4 + w;
    end
    return -1;
  endfunction

  // the lowest way of the set of a key that is free in the model
  function int free_way(bit [47:0] mac, bit [11:0] vid);
    int set = int'(sdr_fdb_hash(mac, vid));
    for (int w = 0; w < 4; w++) begin
      if (!fdb[set*4+w].valid) return set * 4 + w;
    end
    return -1;
  endfunction

  function void learn(int src, bit [47:0] sa, bit [11:0] vid);
    int set;
    int free_way;
    if (!learn_en[src] || sa[40]) return;
    set      = int'(sdr_fdb_hash(sa, vid));
    free_way = -1;
    for (int w = 0; w < 4; w++) begin
      if (same_key(fdb[set*4+w], sa, vid)) begin
        if (!fdb[set*4+w].is_static) begin
          fdb[set*4+w].mask = SDR_MAX_PORTS'(1) << src;
          fdb[set*4+w].age  = 2'd0;
        end
        return;
      end
      if (!fdb[set*4+w].valid && free_way < 0) free_way = w;
    end
    if (free_way < 0) begin
      cnt[src][TB_CNT_LEARN_FAIL]++;
      return;
    end
    fdb[set*4+free_way] = '{
        valid: 1'b1,
        is_static: 1'b0,
        age: 2'd0,
        vid: vid,
        mac: sa,
        mask: SDR_MAX_PORTS'(1) << src
    };
  endfunction

  function void age_all_but(bit [47:0] mac);
    foreach (fdb[i]) begin
      if (fdb[i].valid && !fdb[i].is_static && fdb[i].mac != mac) fdb[i].valid = 1'b0;
    end
  endfunction

  function void age_out(bit [47:0] mac, bit [11:0] vid);
    int set = int'(sdr_fdb_hash(mac, vid));
    for (int w = 0; w < 4; w++) begin
      if (same_key(fdb[set*4+w], mac, vid) && !fdb[set*4+w].is_static) fdb[set*4+w].valid = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Host staging and commits
  // ===========================================================================

  function void stage(int index, sdr_fdb_entry_t entry);
    staged_index.push_back(index);
    staged_entry.push_back(entry);
  endfunction

  function void commit_request();
    owned_index = staged_index;
    owned_entry = staged_entry;
    staged_index.delete();
    staged_entry.delete();
    commit_open = 1'b1;
    stream.commit_request();
    for (int p = 0; p < NP; p++) begin
      preempt_changing[p] = preempt_staged[p] != preempt_oper[p];
      preempt_asked[p]    = preempt_staged[p];
      for (int c = 0; c < 8; c++) side_allowed[p][c][preempt_staged[p][c]] = 1'b1;
    end
  endfunction

  function void commit_done();
    sdr_fdb_entry_t ways[4];
    foreach (owned_index[i]) begin
      int set = owned_index[i] / 4;
      read_set(set, 1'b0, ways);
      write_way(ways, owned_index[i] % 4, owned_entry[i]);
      for (int w = 0; w < 4; w++) fdb[set*4+w] = ways[w];
    end
    owned_index.delete();
    owned_entry.delete();
    commit_open = 1'b0;
    version++;
    stream.commit_done();
    for (int p = 0; p < NP; p++) preempt_oper[p] = preempt_staged[p];
  endfunction

  function void commit_aborted();
    owned_index.delete();
    owned_entry.delete();
    commit_open = 1'b0;
    stream.commit_aborted();
  endfunction

  // A class moves to the side of a requested map once no frame of it is in
  // flight, so the old side stays allowed until a frame leaves on the new one.
  function bit side_ok(int port, int cls, bit preemptable);
    if (!side_allowed[port][cls][preemptable]) return 1'b0;
    if (preemptable == preempt_asked[port][cls]) side_allowed[port][cls] = 2'b01 << preemptable;
    return 1'b1;
  endfunction

  // the same question for a class a copy may have, which moves no class
  function bit side_possible(int port, int cls, bit preemptable);
    return side_allowed[port][cls][preemptable];
  endfunction

  // ===========================================================================
  // Ingress
  // ===========================================================================

  function sdr_drop_e ingress_check(sdr_tb_frame frame);
    int stored_bytes;
    if (frame.reset_cut || frame.abort_beats > 0) return SDR_DROP_CUT;
    if (frame.mac_err) return SDR_DROP_MAC_ERR;
    stored_bytes = frame.len() < max_frame_len ? frame.len() : max_frame_len;
    if ((stored_bytes + SDR_CELL_BYTES - 1) / SDR_CELL_BYTES > ingress_limit[frame.src_port]) begin
      return SDR_DROP_NO_CELL;
    end
    if (frame.len() < SDR_MIN_FRAME) return SDR_DROP_RUNT;
    if (frame.len() > max_frame_len) return SDR_DROP_OVERSIZE;
    return SDR_DROP_NONE;
  endfunction

  // ===========================================================================
  // Classification
  // ===========================================================================

  function sdr_tb_outcome forward(sdr_tb_frame frame, bit fdb_hit, sdr_fdb_entry_t entry, bit ptp,
                                  int pcp);
    sdr_tb_outcome outcome = new();
    if (frame.src_port == TB_CPU && frame.directed) begin
      outcome.dest   = frame.cpu_mask;
      outcome.cls    = frame.cpu_class;
      outcome.reason = SDR_REASON_FORWARD;
    end else begin
      if (ptp) outcome.dest = SDR_MAX_PORTS'(1) << TB_CPU;
      else if (fdb_hit) outcome.dest = entry.mask;
      else outcome.dest = TB_ALL_PORTS;
      outcome.cls = pcp_class[pcp];
      if (ptp) outcome.reason = SDR_REASON_PTP;
      else if (!fdb_hit) outcome.reason = SDR_REASON_FLOOD;
      else if (entry.is_static) outcome.reason = SDR_REASON_STATIC;
      else outcome.reason = SDR_REASON_FORWARD;
    end
    outcome.dest &= TB_ALL_PORTS & ~(SDR_MAX_PORTS'(1) << frame.src_port);
    outcome.drop = outcome.dest == '0 ? SDR_DROP_NO_DEST : SDR_DROP_NONE;
    for (int p = 0; p < SDR_MAX_PORTS; p++) outcome.refused[p] = SDR_DROP_NONE;
    outcome.deliver = outcome.dest;
    return outcome;
  endfunction

  function void admit(sdr_tb_frame frame, sdr_tb_outcome outcome);
    int cells = frame.cells();
    if (!adm_exact || outcome.drop != SDR_DROP_NONE) return;
    outcome.deliver = '0;
    for (int p = 0; p < NP; p++) begin
      if (!outcome.dest[p]) continue;
      if (used_base + used_cells + cells > pool_limit) begin
        outcome.refused[p] = SDR_DROP_POOL;
      end else if (queued_port[p] + cells > egress_limit[p]) begin
        outcome.refused[p] = SDR_DROP_PORT_LIMIT;
      end else if (queued_class[p][outcome.cls] + cells > class_limit[p][outcome.cls]) begin
        outcome.refused[p] = SDR_DROP_CLASS_LIMIT;
      end else begin
        outcome.deliver[p] = 1'b1;
        queued_port[p] += cells;
        queued_class[p][outcome.cls] += cells;
      end
    end
    if (outcome.deliver != '0) used_cells += cells;
    frame.stored = outcome.deliver;
  endfunction

  function void parse(sdr_tb_frame frame, output bit has_tag, output bit [11:0] vid, output int pcp,
                      output bit ptp);
    int offset = 12;
    has_tag = frame.word_at(12) == SDR_TPID_CTAG;
    if (has_tag) begin
      pcp    = int'(frame.data[14][7:5]);
      vid    = {frame.data[14][3:0], frame.data[15]};
      offset = 16;
    end else begin
      pcp = int'(def_pcp[frame.src_port]);
      vid = pvid[frame.src_port];
    end
    if (frame.word_at(offset) == rtag_etype) offset += SDR_RTAG_BYTES;
    ptp = frame.word_at(offset) == SDR_ETYPE_PTP;
  endfunction

  // Returns the ingress drop reason. A frame that passes ingress gets one
  // outcome, or two while a commit is open and the old and new tables differ.
  function sdr_drop_e receive(sdr_tb_frame frame);
    bit                    has_tag;
    bit                    ptp;
    bit             [11:0] vid;
    int                    pcp;
    bit                    hit_old;
    bit                    hit_new;
    sdr_fdb_entry_t        entry_old;
    sdr_fdb_entry_t        entry_new;
    sdr_tb_outcome         outcome;

    frame.ingress_drop = ingress_check(frame);
    if (frame.ingress_drop != SDR_DROP_NONE) begin
      cnt[frame.src_port][TB_CNT_DROP+int'(frame.ingress_drop)]++;
      return frame.ingress_drop;
    end
    count_rx(frame);

    parse(frame, has_tag, vid, pcp, ptp);
    frame.vlan_tagged = has_tag;
    if (frame.src_port == TB_CPU && frame.directed) begin
      outcome = forward(frame, 1'b0, '0, 1'b0, pcp);
      frame.outcomes.push_back(outcome);
    end else begin
      hit_old = lookup(frame.da(), vid, 1'b0, entry_old);
      hit_new = lookup(frame.da(), vid, 1'b1, entry_new);
      learn(frame.src_port, frame.sa(), vid);
      outcome = forward(frame, hit_old, entry_old, ptp, pcp);
      outcome.handle_valid = stream.lookup(1'b0, frame.da(), frame.sa(), vid, outcome.handle);
      stream_result(frame, outcome);
      frame.outcomes.push_back(outcome);
      stream.take_alternatives(frame);
      if (commit_open) begin
        outcome = forward(frame, hit_new, entry_new, ptp, pcp);
        outcome.handle_valid = stream.lookup(1'b1, frame.da(), frame.sa(), vid, outcome.handle);
        copy_stream_result(frame.outcomes[0], outcome);
        if (!outcome.same(frame.outcomes[0])) frame.outcomes.push_back(outcome);
      end
    end
    frame.cls = frame.outcomes[0].cls;
    if (frame.outcomes.size() == 1) admit(frame, frame.outcomes[0]);
    return SDR_DROP_NONE;
  endfunction

  // offset of the R-TAG behind SA or the C-tag, or -1
  function int rtag_offset(byte unsigned bytes[$]);
    int offset = 12;
    if ({bytes[12], bytes[13]} == SDR_TPID_CTAG) offset = 16;
    if (offset + 1 < bytes.size() && {bytes[offset], bytes[offset+1]} == rtag_etype) return offset;
    return -1;
  endfunction

  // FRER state moves once per frame, by the old tables. A frame that may
  // meet the new tables of a commit takes the same FRER result, so tests
  // that commit FRER entries keep their streams idle across the commit.
  function void stream_result(sdr_tb_frame frame, sdr_tb_outcome outcome);
    int        offset = rtag_offset(frame.data);
    bit [15:0] seq = offset < 0 ? 16'h0 : {frame.data[offset+4], frame.data[offset+5]};
    stream.apply(frame, outcome, offset >= 0, seq);
  endfunction

  function void copy_stream_result(sdr_tb_outcome from, sdr_tb_outcome to);
    if (!from.handle_valid || !to.handle_valid || from.handle != to.handle) return;
    to.cls = from.cls;
    if (from.drop inside {[SDR_DROP_MAX_SDU : SDR_DROP_METER]}) begin
      to.drop    = from.drop;
      to.dest    = from.dest;
      to.deliver = from.deliver;
    end
    if (from.drop == SDR_DROP_FRER_DUP || from.drop == SDR_DROP_FRER_ROGUE || from.split) begin
      to.drop    = from.drop;
      to.dest    = from.dest;
      to.deliver = from.deliver;
      to.split   = from.split;
    end
    to.rtag_push    = from.rtag_push;
    to.rtag_pop     = from.rtag_pop;
    to.rtag_rewrite = from.rtag_rewrite;
    to.seq          = from.seq;
  endfunction

  // a frame received just before a commit request may still meet the new table
  function void widen(sdr_tb_frame frame);
    bit                    has_tag;
    bit                    ptp;
    bit             [11:0] vid;
    int                    pcp;
    sdr_fdb_entry_t        entry;
    bit                    hit;
    sdr_tb_outcome         outcome;
    if (frame.ingress_drop != SDR_DROP_NONE || frame.outcomes.size() != 1) return;
    if (frame.src_port == TB_CPU && frame.directed) return;
    parse(frame, has_tag, vid, pcp, ptp);
    hit     = lookup(frame.da(), vid, 1'b1, entry);
    outcome = forward(frame, hit, entry, ptp, pcp);
    outcome.handle_valid = stream.lookup(1'b1, frame.da(), frame.sa(), vid, outcome.handle);
    copy_stream_result(frame.outcomes[0], outcome);
    if (!outcome.same(frame.outcomes[0])) frame.outcomes.push_back(outcome);
  endfunction

  // ===========================================================================
  // Egress
  // ===========================================================================

  function void edit(sdr_tb_frame frame, int port, ref byte unsigned out[$],
                     input sdr_tb_outcome outcome = null);
    int offset;
    out = frame.data;
    if (vlan_strip[port] && frame.vlan_tagged) begin
      for (int i = 0; i < SDR_VLAN_TAG_BYTES; i++) out.delete(12);
    end

    // R-TAG pop, push and rewrite
    if (outcome != null) begin
      offset = rtag_offset(out);
      if (outcome.rtag_pop && offset >= 0) begin
        for (int i = 0; i < SDR_RTAG_BYTES; i++) out.delete(offset);
      end
      if (outcome.rtag_push) begin
        offset = {out[12], out[13]} == SDR_TPID_CTAG ? 16 : 12;
        out.insert(offset, outcome.seq[7:0]);
        out.insert(offset, outcome.seq[15:8]);
        out.insert(offset, 8'h00);
        out.insert(offset, 8'h00);
        out.insert(offset, rtag_etype[7:0]);
        out.insert(offset, rtag_etype[15:8]);
      end
      if (outcome.rtag_rewrite && offset >= 0) begin
        out[offset+4] = outcome.seq[15:8];
        out[offset+5] = outcome.seq[7:0];
      end
    end
    while (out.size() < SDR_MIN_FRAME) out.push_back(8'h00);
  endfunction

  function void delivered(sdr_tb_frame frame, int port, int bytes);
    cnt[port][TB_CNT_TX_FRAMES]++;
    cnt[port][TB_CNT_TX_BYTES] += bytes;
    if (!adm_exact || !frame.stored[port]) return;
    queued_port[port] -= frame.cells();
    queued_class[port][frame.cls] -= frame.cells();
    frame.stored[port] = 1'b0;
    if (frame.stored == '0) used_cells -= frame.cells();
  endfunction

  // drops that depend on the outcome the frame took
  function void settle(sdr_tb_frame frame, sdr_tb_outcome outcome);
    if (outcome.drop != SDR_DROP_NONE) begin
      cnt[frame.src_port][TB_CNT_DROP+int'(outcome.drop)]++;
    end
    for (int p = 0; p < NP; p++) begin
      if (outcome.refused[p] != SDR_DROP_NONE) cnt[p][TB_CNT_DROP+int'(outcome.refused[p])]++;
    end
  endfunction

  function void count_rx(sdr_tb_frame frame);
    cnt[frame.src_port][TB_CNT_RX_FRAMES]++;
    cnt[frame.src_port][TB_CNT_RX_BYTES] += frame.len();
  endfunction

endclass
