// =============================================================================
// sdr_egress.sv : egress contexts, MAC transmit sides and TX counts
// =============================================================================

module sdr_egress
  import sdr_pkg::*;
  import sdr_egress_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type mac_beat_t = sdr_mac_beat_t,
    parameter type cpu_beat_t = sdr_cpu_tx_beat_t,
    localparam int unsigned NMAC = CFG.num_mac_ports,
    localparam int unsigned NPORT = CFG.num_ports,
    localparam int unsigned NCTX = CFG.num_ctx
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // only the R-TAG EtherType and the per-port VLAN strip and TX latency are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rcfg_t                rcfg_i,
    input  sdr_now_t                 now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     rd_valid_i,
    input  sdr_rd_beat_t             rd_i,
    output logic         [ NCTX-1:0] eg_credit_o,
    output mac_beat_t    [ NMAC-1:0] tx_exp_o,
    input  logic         [ NMAC-1:0] tx_exp_tready_i,
    output mac_beat_t    [ NMAC-1:0] tx_pre_o,
    input  logic         [ NMAC-1:0] tx_pre_tready_i,
    output cpu_beat_t                cpu_tx_o,
    input  logic                     cpu_tx_tready_i,
    output logic         [ NCTX-1:0] tx_done_o,
    // head copies discarded by the dispatchers, counted as drops
    input  logic         [NPORT-1:0] discarded_i,
    output sdr_cnt_evt_t [NPORT-1:0] cnt_o,
    output sdr_ts_evt_t  [ NMAC-1:0] ts_o
);

  // ===========================================================================
  // Header edit
  // ===========================================================================

  // At most one beat is read per cycle, so one editor serves every context.
  logic [SDR_BEAT_W-1:0] edit_data;
  eg_frame_t edit_frame;

  sdr_egress_edit u_edit (
      .rtag_etype_i(rcfg_i.rtag_etype),
      .vlan_strip_i(rcfg_i.port[rd_i.ctx[SDR_CTX_W-1:1]].vlan_strip),
      .rd_i        (rd_i),
      .data_o      (edit_data),
      .frame_o     (edit_frame)
  );

  // ===========================================================================
  // Slot bank of the 1 GbE preemptable contexts
  // ===========================================================================

  // The preemptable side of a 1 GbE port has no latency bound and sends a
  // word in about 37 cycles, so its beats wait in one shared RAM and each
  // word is read from there when the output register is empty.

  function automatic bit ctx_slow(input int unsigned x);
    return sdr_port_slow(CFG.port_10g, CFG.cpu_port, x / 2);
  endfunction

  function automatic bit ctx_banked(input int unsigned x);
    return ctx_slow(x) && (x % 2 == 1);
  endfunction

  function automatic int unsigned bank_index(input int unsigned x);
    int unsigned count;
    count = 0;
    for (int unsigned y = 0; y < x; y++) begin
      if (ctx_banked(y)) count++;
    end
    return count;
  endfunction

  localparam int unsigned NBANKED = bank_index(NCTX);
  localparam int unsigned NBANK = (NBANKED > 0) ? NBANKED : 1;
  localparam int unsigned BANK_IDX_W = (NBANK > 1) ? $clog2(NBANK) : 1;
  localparam int unsigned BANK_SLOTS = CFG.eg_fifo_beats_1g;
  localparam int unsigned BANK_SLOT_W = (BANK_SLOTS > 1) ? $clog2(BANK_SLOTS) : 1;

  // a build without 1 GbE ports reads none of these
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NBANK-1:0] bank_req;
  logic [NBANK-1:0][BANK_SLOT_W-1:0] bank_wr_slot;
  logic [NBANK-1:0][BANK_SLOT_W-1:0] bank_rd_slot;
  logic [NBANK-1:0][EG_WORD_W-1:0] bank_rd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NBANK-1:0] bank_gnt;
  logic [SDR_MAC_DATA_W-1:0] bank_rdata;

  if (NBANKED > 0) begin : g_bank
    logic wr_banked;
    logic [BANK_IDX_W-1:0] wr_index;

    always_comb begin
      wr_banked = 1'b0;
      wr_index  = '0;
      for (int unsigned x = 0; x < NCTX; x++) begin
        if (rd_i.ctx == SDR_CTX_W'(x) && ctx_banked(x)) begin
          wr_banked = 1'b1;
          wr_index  = BANK_IDX_W'(bank_index(x));
        end
      end
    end

    sdr_egress_bank #(
        .NUM  (NBANKED),
        .SLOTS(BANK_SLOTS)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_valid_i(rd_valid_i && wr_banked),
        .wr_index_i(wr_index),
        .wr_slot_i (bank_wr_slot),
        .wr_data_i (edit_data),
        .req_i     (bank_req),
        .rd_slot_i (bank_rd_slot),
        .rd_word_i (bank_rd_word),
        .gnt_o     (bank_gnt),
        .rdata_o   (bank_rdata)
    );
  end else begin : g_no_bank
    assign bank_req = '0;
    assign bank_wr_slot = '0;
    assign bank_rd_slot = '0;
    assign bank_rd_word = '0;
    assign bank_gnt = '0;
    assign bank_rdata = '0;
  end

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic [NCTX-1:0] tx_valid;
  logic [NCTX-1:0][SDR_MAC_DATA_W-1:0] tx_data;
  logic [NCTX-1:0][SDR_MAC_KEEP_W-1:0] tx_keep;
  logic [NCTX-1:0] tx_last;
  // MAC contexts carry only the first-beat flag of this record
  /* verilator lint_off UNUSEDSIGNAL */
  sdr_cpu_tx_user_t [NCTX-1:0] tx_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NCTX-1:0] tx_ready;
  // the CPU context takes no timestamps
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NCTX-1:0] tx_ts_req;
  logic [NCTX-1:0][SDR_COOKIE_W-1:0] tx_cookie;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NCTX-1:0][SDR_LEN_W-1:0] done_bytes;

  for (genvar x = 0; x < NCTX; x++) begin : g_ctx
    localparam bit SLOW = ctx_slow(x);
    localparam bit BANKED = ctx_banked(x);
    localparam int unsigned DEPTH = SLOW ? CFG.eg_fifo_beats_1g : CFG.eg_fifo_beats;
    localparam int unsigned SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam int unsigned BANK = BANKED ? bank_index(x) : 0;

    // a context with its own slots leaves these open
    /* verilator lint_off UNUSEDSIGNAL */
    logic bank_req_ctx;
    logic [SLOT_W-1:0] bank_wr_slot_ctx;
    logic [SLOT_W-1:0] bank_rd_slot_ctx;
    logic [EG_WORD_W-1:0] bank_rd_word_ctx;
    /* verilator lint_on UNUSEDSIGNAL */

    sdr_egress_ctx #(
        .FIFO_BEATS(DEPTH),
        .IS_CPU    (x == NCTX - 1),
        .BANKED    (BANKED)
    ) u_ctx (
        .clk           (clk),
        .rst_n         (rst_n),
        .wr_valid_i    (rd_valid_i && rd_i.ctx == SDR_CTX_W'(x)),
        .wr_sof_i      (rd_i.sof),
        .wr_eof_i      (rd_i.eof),
        .wr_data_i     (edit_data),
        .wr_frame_i    (edit_frame),
        .wr_meta_i     (rd_i.meta),
        .credit_o      (eg_credit_o[x]),
        .bank_req_o    (bank_req_ctx),
        .bank_wr_slot_o(bank_wr_slot_ctx),
        .bank_rd_slot_o(bank_rd_slot_ctx),
        .bank_rd_word_o(bank_rd_word_ctx),
        .bank_gnt_i    (BANKED && bank_gnt[BANK]),
        .bank_rdata_i  (bank_rdata),
        .tx_valid_o    (tx_valid[x]),
        .tx_data_o     (tx_data[x]),
        .tx_keep_o     (tx_keep[x]),
        .tx_last_o     (tx_last[x]),
        .tx_user_o     (tx_user[x]),
        .tx_ready_i    (tx_ready[x]),
        .tx_ts_req_o   (tx_ts_req[x]),
        .tx_cookie_o   (tx_cookie[x]),
        .done_o        (tx_done_o[x]),
        .done_bytes_o  (done_bytes[x])
    );

    if (BANKED) begin : g_banked
      assign bank_req[BANK] = bank_req_ctx;
      assign bank_wr_slot[BANK] = BANK_SLOT_W'(bank_wr_slot_ctx);
      assign bank_rd_slot[BANK] = BANK_SLOT_W'(bank_rd_slot_ctx);
      assign bank_rd_word[BANK] = bank_rd_word_ctx;
    end
  end

  // ===========================================================================
  // Transmit interfaces
  // ===========================================================================

  for (genvar p = 0; p < NMAC; p++) begin : g_mac
    assign tx_ready[2*p]   = tx_exp_tready_i[p];
    assign tx_ready[2*p+1] = tx_pre_tready_i[p];

    always_comb begin
      tx_exp_o[p] = '0;
      tx_exp_o[p].tvalid = tx_valid[2*p];
      tx_exp_o[p].tdata = tx_data[2*p];
      tx_exp_o[p].tkeep = tx_keep[2*p];
      tx_exp_o[p].tlast = tx_last[2*p];
      tx_exp_o[p].tuser.sof = tx_user[2*p].sof;

      tx_pre_o[p] = '0;
      tx_pre_o[p].tvalid = tx_valid[2*p+1];
      tx_pre_o[p].tdata = tx_data[2*p+1];
      tx_pre_o[p].tkeep = tx_keep[2*p+1];
      tx_pre_o[p].tlast = tx_last[2*p+1];
      tx_pre_o[p].tuser.sof = tx_user[2*p+1].sof;
    end
  end

  assign tx_ready[NCTX-1] = cpu_tx_tready_i;

  always_comb begin
    cpu_tx_o = '0;
    cpu_tx_o.tvalid = tx_valid[NCTX-1];
    cpu_tx_o.tdata = tx_data[NCTX-1];
    cpu_tx_o.tkeep = tx_keep[NCTX-1];
    cpu_tx_o.tlast = tx_last[NCTX-1];
    cpu_tx_o.tuser = tx_user[NCTX-1];
  end

  // ===========================================================================
  // Egress timestamps
  // ===========================================================================

  // The corrected time of the accepting cycle is formed in that cycle by a
  // carry select over the ns wrap, so that the event leaves one cycle after
  // the first beat. Both sides of a port can start in the same cycle, so the
  // preemptable event then waits one cycle in a pending register.

  localparam int unsigned NS_SUM_W = SDR_NS_W + 1;
  localparam logic [NS_SUM_W:0] NS_PER_SEC = (NS_SUM_W + 1)'(1_000_000_000);

  logic [31:0] sec_next;

  assign sec_next = now_i.sec[31:0] + 32'd1;

  for (genvar p = 0; p < NMAC; p++) begin : g_ts
    logic [NS_SUM_W:0] txl_wrap_q;
    logic [SDR_NS_W-1:0] ns_plain;
    logic [NS_SUM_W:0] ns_wrap;
    logic wrap;
    logic [31:0] ts_sec;
    logic [SDR_NS_W-1:0] ts_ns;
    logic [1:0] take;
    logic pend_q;
    logic ts_valid_q;
    logic [SDR_COOKIE_W-1:0] ts_cookie_q;
    logic [31:0] ts_sec_q;
    logic [SDR_NS_W-1:0] ts_ns_q;
    logic [SDR_COOKIE_W-1:0] pend_cookie_q;

    // TX_LATENCY minus one second, in two's complement
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        txl_wrap_q <= '0;
      end else begin
        txl_wrap_q <= (NS_SUM_W + 1)'(rcfg_i.port[p].tx_latency_ns) - NS_PER_SEC;
      end
    end

    assign ns_plain = now_i.ns + SDR_NS_W'(rcfg_i.port[p].tx_latency_ns);
    assign ns_wrap = (NS_SUM_W + 1)'(now_i.ns) + txl_wrap_q;
    assign wrap = !ns_wrap[NS_SUM_W];
    assign ts_sec = wrap ? sec_next : now_i.sec[31:0];
    assign ts_ns = wrap ? ns_wrap[SDR_NS_W-1:0] : ns_plain;

    for (genvar s = 0; s < 2; s++) begin : g_side
      assign take[s] = tx_valid[2*p+s] && tx_ready[2*p+s] && tx_user[2*p+s].sof && tx_ts_req[2*p+s];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ts_valid_q <= 1'b0;
        pend_q     <= 1'b0;
      end else begin
        ts_valid_q <= take[0] || take[1] || pend_q;
        pend_q <= take[0] && take[1];
      end
    end

    // A pending event was taken in the same cycle as the one just sent, so
    // the time registers already hold its time.
    always_ff @(posedge clk) begin
      if (pend_q) begin
        ts_cookie_q <= pend_cookie_q;
      end else begin
        ts_cookie_q <= take[0] ? tx_cookie[2*p] : tx_cookie[2*p+1];
        ts_sec_q    <= ts_sec;
        ts_ns_q     <= ts_ns;
      end
      if (take[1]) begin
        pend_cookie_q <= tx_cookie[2*p+1];
      end
    end

    assign ts_o[p] = '{valid: ts_valid_q, cookie: ts_cookie_q, sec: ts_sec_q, ns: ts_ns_q};

`ifndef SYNTHESIS
    // a frame is at least 8 words, so no first beat follows one a cycle later
    a_ts_no_clash :
    assert property (@(posedge clk) disable iff (!rst_n) pend_q |-> take == '0)
    else $error("sdr_egress: port %0d timestamp event lost behind a pending one", p);
`endif
  end

  // ===========================================================================
  // TX count events
  // ===========================================================================

  // Both contexts of a MAC port can finish a frame in the same cycle, so a
  // finished frame waits in a pending register until its lane is free. The
  // context holds its length meanwhile. Discards wait in a count and take
  // the lane when neither context has a frame to count.
  localparam int unsigned DROP_CNT_W = 3;

  logic [NCTX-1:0] count_pend_q;
  logic [NCTX-1:0] count_take;
  logic [NPORT-1:0][DROP_CNT_W-1:0] drop_pend_q;
  logic [NPORT-1:0] drop_take;

  for (genvar p = 0; p < NPORT; p++) begin : g_lane
    localparam int unsigned EXP_CTX = 2 * p;
    localparam int unsigned PRE_CTX = (p < NMAC) ? 2 * p + 1 : 2 * p;
    localparam bit HAS_PRE = (p < NMAC);

    assign count_take[EXP_CTX] = count_pend_q[EXP_CTX];
    if (HAS_PRE) begin : g_pre
      assign count_take[PRE_CTX] = count_pend_q[PRE_CTX] && !count_pend_q[EXP_CTX];
    end
    assign drop_take[p] = (drop_pend_q[p] != '0) && !count_pend_q[EXP_CTX] && !count_pend_q[PRE_CTX];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        drop_pend_q[p] <= '0;
      end else begin
        drop_pend_q[p] <= drop_pend_q[p] + DROP_CNT_W'(discarded_i[p]) - DROP_CNT_W'(drop_take[p]);
      end
    end

`ifndef SYNTHESIS
    a_drop_room :
    assert property (@(posedge clk) disable iff (!rst_n) discarded_i[p] |-> ~drop_pend_q[p] != '0)
    else $error("sdr_egress: port %0d discard count full", p);
`endif

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_o[p] <= '0;
      end else begin
        cnt_o[p].valid <= count_take[EXP_CTX] || count_take[PRE_CTX] || drop_take[p];
        cnt_o[p].kind  <= (count_take[EXP_CTX] || count_take[PRE_CTX]) ? SDR_EVT_TX : SDR_EVT_DROP;
        cnt_o[p].drop  <= (count_take[EXP_CTX] || count_take[PRE_CTX]) ? SDR_DROP_NONE :
            SDR_DROP_NO_WINDOW;
        cnt_o[p].port  <= SDR_PORT_W'(p);
        cnt_o[p].bytes <= count_take[EXP_CTX] ? done_bytes[EXP_CTX] : done_bytes[PRE_CTX];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_pend_q <= '0;
    end else begin
      count_pend_q <= (count_pend_q & ~count_take) | tx_done_o;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rd_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_i |-> 32'(rd_i.ctx) < NCTX)
  else $error("sdr_egress: read beat for a context that does not exist");
  a_count_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) (tx_done_o & count_pend_q & ~count_take) == '0)
  else $error("sdr_egress: frame finished before its count left");

`endif

endmodule
