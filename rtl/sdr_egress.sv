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
    localparam int unsigned PORT = x / 2;
    localparam bit SLOW = sdr_port_slow(CFG.port_10g, CFG.cpu_port, PORT);

    sdr_egress_ctx #(
        .FIFO_BEATS(SLOW ? CFG.eg_fifo_beats_1g : CFG.eg_fifo_beats),
        .IS_CPU    (x == NCTX - 1)
    ) u_ctx (
        .clk         (clk),
        .rst_n       (rst_n),
        .wr_valid_i  (rd_valid_i && rd_i.ctx == SDR_CTX_W'(x)),
        .wr_sof_i    (rd_i.sof),
        .wr_eof_i    (rd_i.eof),
        .wr_data_i   (edit_data),
        .wr_frame_i  (edit_frame),
        .wr_meta_i   (rd_i.meta),
        .credit_o    (eg_credit_o[x]),
        .tx_valid_o  (tx_valid[x]),
        .tx_data_o   (tx_data[x]),
        .tx_keep_o   (tx_keep[x]),
        .tx_last_o   (tx_last[x]),
        .tx_user_o   (tx_user[x]),
        .tx_ready_i  (tx_ready[x]),
        .tx_ts_req_o (tx_ts_req[x]),
        .tx_cookie_o (tx_cookie[x]),
        .done_o      (tx_done_o[x]),
        .done_bytes_o(done_bytes[x])
    );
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
  // context holds its length meanwhile.
  logic [NCTX-1:0] count_pend_q;
  logic [NCTX-1:0] count_take;

  for (genvar p = 0; p < NPORT; p++) begin : g_lane
    localparam int unsigned EXP_CTX = 2 * p;
    localparam int unsigned PRE_CTX = (p < NMAC) ? 2 * p + 1 : 2 * p;
    localparam bit HAS_PRE = (p < NMAC);

    assign count_take[EXP_CTX] = count_pend_q[EXP_CTX];
    if (HAS_PRE) begin : g_pre
      assign count_take[PRE_CTX] = count_pend_q[PRE_CTX] && !count_pend_q[EXP_CTX];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_o[p] <= '0;
      end else begin
        cnt_o[p].valid <= count_take[EXP_CTX] || count_take[PRE_CTX];
        cnt_o[p].kind  <= SDR_EVT_TX;
        cnt_o[p].drop  <= SDR_DROP_NONE;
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
