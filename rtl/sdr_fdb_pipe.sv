// =============================================================================
// sdr_fdb_pipe.sv : FDB set pipeline, compare, pick and write-back
// =============================================================================

module sdr_fdb_pipe
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned WAYS = CFG.fdb_ways,
    localparam int unsigned SET_W = $clog2(CFG.fdb_sets),
    localparam int unsigned WAY_W = $clog2(CFG.fdb_ways)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // operation issued with this cycle's set read
    input  logic                               iss_sa_i,
    input  logic                               iss_da_i,
    input  logic                               iss_age_i,
    input  logic                               iss_hrd_i,
    input  logic                               iss_static_i,
    input  logic           [        SET_W-1:0] iss_set_i,
    input  logic           [    SDR_VID_W-1:0] iss_vid_i,
    input  logic           [    SDR_MAC_W-1:0] iss_mac_i,
    input  logic           [   SDR_PORT_W-1:0] iss_src_i,
    input  logic           [        WAY_W-1:0] iss_way_i,
    input  sdr_fdb_entry_t                     iss_entry_i,
    input  sdr_fdb_entry_t [         WAYS-1:0] rdata_i,
    // learn write, one way
    output logic                               lw_valid_o,
    output logic           [        SET_W-1:0] lw_set_o,
    output logic           [        WAY_W-1:0] lw_way_o,
    output sdr_fdb_entry_t                     lw_entry_o,
    input  logic                               lw_done_i,
    // set write from aging and commits
    output logic                               sw_valid_o,
    output logic           [        SET_W-1:0] sw_set_o,
    output logic           [         WAYS-1:0] sw_we_o,
    output sdr_fdb_entry_t [         WAYS-1:0] sw_ways_o,
    input  logic                               sw_done_i,
    // results
    output logic                               res_valid_o,
    output logic                               res_hit_o,
    output logic                               res_static_o,
    output logic           [SDR_MAX_PORTS-1:0] res_mask_o,
    output logic                               hrd_valid_o,
    output sdr_fdb_entry_t                     hrd_entry_o,
    output logic                               fail_valid_o,
    output logic           [   SDR_PORT_W-1:0] fail_port_o,
    output logic                               busy_o
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  typedef struct packed {
    logic sa;
    logic da;
    logic age;
    logic hrd;
    logic static_wr;
  } op_kind_t;

  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] mac;
    logic [SDR_PORT_W-1:0] src;
    logic [WAY_W-1:0] way;
    sdr_fdb_entry_t entry;
  } op_t;

  op_kind_t c_kind_q;
  op_t c_q;
  op_kind_t m_kind_q;
  op_t m_q;
  sdr_fdb_entry_t [WAYS-1:0] m_ways_q;

  // compare results for the pick stage
  logic p_sa_q;
  logic p_da_q;
  logic [SET_W-1:0] p_set_q;
  logic [SDR_VID_W-1:0] p_vid_q;
  logic [SDR_MAC_W-1:0] p_mac_q;
  logic [SDR_PORT_W-1:0] p_src_q;
  logic [WAYS-1:0] p_hit_q;
  logic [WAYS-1:0] p_free_q;
  logic [WAYS-1:0] p_static_q;
  logic [WAYS-1:0] p_same_q;
  logic [WAYS-1:0] p_fresh_q;
  logic [WAYS-1:0][SDR_MAX_PORTS-1:0] p_mask_q;

  // pending writes
  logic lw_valid_q;
  logic [SET_W-1:0] lw_set_q;
  logic [WAY_W-1:0] lw_way_q;
  sdr_fdb_entry_t lw_entry_q;
  logic sw_valid_q;
  logic [SET_W-1:0] sw_set_q;
  logic [WAYS-1:0] sw_we_q;
  sdr_fdb_entry_t [WAYS-1:0] sw_ways_q;

  // outputs
  logic res_valid_q;
  logic res_hit_q;
  logic res_static_q;
  logic [SDR_MAX_PORTS-1:0] res_mask_q;
  logic hrd_valid_q;
  sdr_fdb_entry_t hrd_entry_q;
  logic fail_valid_q;
  logic [SDR_PORT_W-1:0] fail_port_q;

  // ===========================================================================
  // Capture with write bypass
  // ===========================================================================

  // Same-set hazards are bypassed, not ordered away. A learn write waits up to
  // four cycles for its slot and a set write two, and any read of that set in
  // between sees the pending word here. A set write is decided only after it
  // has merged the pending learn write of its set, and it then cancels that
  // write, so the set write is always the newer one and takes priority.
  sdr_fdb_entry_t [WAYS-1:0] c_ways;
  sdr_fdb_entry_t [WAYS-1:0] m_merged;

  always_comb begin
    c_ways = rdata_i;
    for (int w = 0; w < WAYS; w++) begin
      if (lw_valid_q && lw_set_q == c_q.set && lw_way_q == WAY_W'(w)) begin
        c_ways[w] = lw_entry_q;
      end
      if (sw_valid_q && sw_set_q == c_q.set && sw_we_q[w]) begin
        c_ways[w] = sw_ways_q[w];
      end
    end
  end

  // The aging visit reads its set two cycles after the last descriptor's SA
  // read, so that learn decision lands while the visit is in this stage and
  // is merged once more here.
  always_comb begin
    m_merged = m_ways_q;
    for (int w = 0; w < WAYS; w++) begin
      if (lw_valid_q && lw_set_q == m_q.set && lw_way_q == WAY_W'(w)) begin
        m_merged[w] = lw_entry_q;
      end
      if (sw_valid_q && sw_set_q == m_q.set && sw_we_q[w]) begin
        m_merged[w] = sw_ways_q[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_kind_q <= '0;
      m_kind_q <= '0;
    end else begin
      c_kind_q <= '{
          sa: iss_sa_i,
          da: iss_da_i,
          age: iss_age_i,
          hrd: iss_hrd_i,
          static_wr: iss_static_i
      };
      m_kind_q <= c_kind_q;
    end
  end

  always_ff @(posedge clk) begin
    c_q <= '{
        set: iss_set_i,
        vid: iss_vid_i,
        mac: iss_mac_i,
        src: iss_src_i,
        way: iss_way_i,
        entry: iss_entry_i
    };
    m_q <= c_q;
    m_ways_q <= c_ways;
  end

  // ===========================================================================
  // Compare
  // ===========================================================================

  logic [WAYS-1:0] key_hit;
  logic [SDR_MAX_PORTS-1:0] src_onehot;

  assign src_onehot = SDR_MAX_PORTS'(1) << m_q.src;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      key_hit[w] = m_ways_q[w].valid && (m_ways_q[w].vid == m_q.vid) &&
          (m_ways_q[w].mac == m_q.mac);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_sa_q <= 1'b0;
      p_da_q <= 1'b0;
    end else begin
      p_sa_q <= m_kind_q.sa;
      p_da_q <= m_kind_q.da;
    end
  end

  always_ff @(posedge clk) begin
    p_set_q <= m_q.set;
    p_vid_q <= m_q.vid;
    p_mac_q <= m_q.mac;
    p_src_q <= m_q.src;
    p_hit_q <= key_hit;
    for (int w = 0; w < WAYS; w++) begin
      p_free_q[w]   <= !m_ways_q[w].valid;
      p_static_q[w] <= m_ways_q[w].is_static;
      p_same_q[w]   <= (m_ways_q[w].mask == src_onehot);
      p_fresh_q[w]  <= (m_ways_q[w].age == 2'd0);
      p_mask_q[w]   <= m_ways_q[w].mask;
    end
  end

  // ===========================================================================
  // Set write decision: aging visit and static write
  // ===========================================================================

  logic sw_new;
  logic [WAYS-1:0] sw_we_new;
  sdr_fdb_entry_t [WAYS-1:0] sw_ways_new;
  logic lw_cancel;

  assign sw_new = m_kind_q.age || m_kind_q.static_wr;
  assign lw_cancel = sw_new && lw_valid_q && (lw_set_q == m_q.set);

  always_comb begin
    sw_ways_new = m_merged;
    sw_we_new   = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (m_kind_q.age) begin
        // entries found at the oldest age are removed
        if (m_merged[w].valid && !m_merged[w].is_static) begin
          sw_we_new[w] = 1'b1;
          if (m_merged[w].age == 2'd3) begin
            sw_ways_new[w].valid = 1'b0;
          end else begin
            sw_ways_new[w].age = m_merged[w].age + 2'd1;
          end
        end
      end else if (32'(m_q.way) == w) begin
        sw_we_new[w]   = 1'b1;
        sw_ways_new[w] = m_q.entry;
      end else if (m_q.entry.valid && key_hit[w] && !m_ways_q[w].is_static) begin
        // a dynamic copy of the written key leaves the set
        sw_we_new[w] = 1'b1;
        sw_ways_new[w].valid = 1'b0;
      end
    end
    // the cancelled learn write is folded into the set write
    if (lw_cancel) begin
      sw_we_new[lw_way_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_valid_q <= 1'b0;
    end else if (sw_new) begin
      sw_valid_q <= 1'b1;
    end else if (sw_done_i) begin
      sw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sw_new) begin
      sw_set_q  <= m_q.set;
      sw_we_q   <= sw_we_new;
      sw_ways_q <= sw_ways_new;
    end
  end

  // ===========================================================================
  // Host read
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hrd_valid_q <= 1'b0;
    end else begin
      hrd_valid_q <= m_kind_q.hrd;
    end
  end

  always_ff @(posedge clk) begin
    if (m_kind_q.hrd) begin
      hrd_entry_q <= m_merged[m_q.way];
    end
  end

  // ===========================================================================
  // Pick: learning way and destination mask
  // ===========================================================================

  logic [WAYS-1:0] hit_first;
  logic [WAYS-1:0] free_first;
  logic any_hit;
  logic any_free;
  logic hit_static;
  logic hit_same;
  logic hit_fresh;
  logic [WAY_W-1:0] hit_way;
  logic [WAY_W-1:0] free_way;
  logic [SDR_MAX_PORTS-1:0] hit_mask;
  logic learn_write;
  logic learn_fail;

  assign hit_first  = p_hit_q & (~p_hit_q + WAYS'(1));
  assign free_first = p_free_q & (~p_free_q + WAYS'(1));
  assign any_hit    = |p_hit_q;
  assign any_free   = |p_free_q;
  assign hit_static = |(hit_first & p_static_q);
  assign hit_same   = |(hit_first & p_same_q);
  assign hit_fresh  = |(hit_first & p_fresh_q);

  always_comb begin
    hit_way  = '0;
    free_way = '0;
    hit_mask = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (hit_first[w]) begin
        hit_way  = WAY_W'(w);
        hit_mask = p_mask_q[w];
      end
      if (free_first[w]) begin
        free_way = WAY_W'(w);
      end
    end
  end

  // refresh only an aged entry, move a station, or take the lowest free way
  assign learn_write = p_sa_q && (any_hit ? (!hit_static && !(hit_same && hit_fresh)) : any_free);
  assign learn_fail  = p_sa_q && !any_hit && !any_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lw_valid_q   <= 1'b0;
      res_valid_q  <= 1'b0;
      fail_valid_q <= 1'b0;
    end else begin
      if (learn_write) begin
        lw_valid_q <= 1'b1;
      end else if (lw_done_i || lw_cancel) begin
        lw_valid_q <= 1'b0;
      end
      res_valid_q  <= p_da_q;
      fail_valid_q <= learn_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (learn_write) begin
      lw_set_q <= p_set_q;
      lw_way_q <= any_hit ? hit_way : free_way;
      lw_entry_q <= '{
          valid: 1'b1,
          is_static: 1'b0,
          age: 2'd0,
          vid: p_vid_q,
          mac: p_mac_q,
          mask: SDR_MAX_PORTS'(1) << p_src_q
      };
    end
    if (p_da_q) begin
      res_hit_q    <= any_hit;
      res_static_q <= hit_static;
      res_mask_q   <= hit_mask;
    end
    if (learn_fail) begin
      fail_port_q <= p_src_q;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign lw_valid_o = lw_valid_q;
  assign lw_set_o = lw_set_q;
  assign lw_way_o = lw_way_q;
  assign lw_entry_o = lw_entry_q;
  assign sw_valid_o = sw_valid_q;
  assign sw_set_o = sw_set_q;
  assign sw_we_o = sw_we_q;
  assign sw_ways_o = sw_ways_q;
  assign res_valid_o = res_valid_q;
  assign res_hit_o = res_hit_q;
  assign res_static_o = res_static_q;
  assign res_mask_o = res_mask_q;
  assign hrd_valid_o = hrd_valid_q;
  assign hrd_entry_o = hrd_entry_q;
  assign fail_valid_o = fail_valid_q;
  assign fail_port_o = fail_port_q;
  assign busy_o = (|c_kind_q) || (|m_kind_q) || p_sa_q || p_da_q || lw_valid_q || sw_valid_q ||
      res_valid_q || hrd_valid_q || fail_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {iss_sa_i, iss_da_i, iss_age_i, iss_hrd_i, iss_static_i}
  ))
  else $error("sdr_fdb_pipe: two operations issued in one cycle");

  // lookups and static writes must find nothing new to merge after capture
  a_bypass_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_kind_q.sa || m_kind_q.da || m_kind_q.static_wr) |-> (m_merged == m_ways_q))
  else $error("sdr_fdb_pipe: write to set %0d landed after its capture", m_q.set);

  a_writes_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lw_valid_q && sw_valid_q && lw_set_q == sw_set_q))
  else $error("sdr_fdb_pipe: learn and set write pending on one set");

  a_sw_single :
  assert property (@(posedge clk) disable iff (!rst_n) sw_new |-> !sw_valid_q || sw_done_i)
  else $error("sdr_fdb_pipe: set write decided while one is pending");

  a_lw_single :
  assert property (@(posedge clk) disable iff (!rst_n) learn_write |-> !lw_valid_q || lw_done_i)
  else $error("sdr_fdb_pipe: learn write decided while one is pending");

  a_no_decide_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(learn_write && sw_new))
  else $error("sdr_fdb_pipe: learn and set write decided in one cycle");

  a_lw_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) lw_done_i |-> lw_valid_q)
  else $error("sdr_fdb_pipe: learn write slot used with nothing pending");

  a_sw_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sw_done_i |-> sw_valid_q)
  else $error("sdr_fdb_pipe: set write slot used with nothing pending");
`endif

endmodule
