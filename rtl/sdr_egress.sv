// =============================================================================
// sdr_egress.sv : egress contexts, MAC transmit sides and TX counts
// =============================================================================

module sdr_egress
  import sdr_pkg::*;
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
    // only the R-TAG EtherType and the per-port VLAN strip bits are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_rcfg_t                rcfg_i,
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
    output sdr_cnt_evt_t [NPORT-1:0] cnt_o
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
  logic [NCTX-1:0][SDR_LEN_W-1:0] done_bytes;

  for (genvar x = 0; x < NCTX; x++) begin : g_ctx
    localparam int unsigned PORT = x / 2;

    sdr_egress_ctx #(
        .FIFO_BEATS(CFG.eg_fifo_beats)
    ) u_ctx (
        .clk         (clk),
        .rst_n       (rst_n),
        .rtag_etype_i(rcfg_i.rtag_etype),
        .vlan_strip_i(rcfg_i.port[PORT].vlan_strip),
        .rd_valid_i  (rd_valid_i && rd_i.ctx == SDR_CTX_W'(x)),
        .rd_i        (rd_i),
        .credit_o    (eg_credit_o[x]),
        .tx_valid_o  (tx_valid[x]),
        .tx_data_o   (tx_data[x]),
        .tx_keep_o   (tx_keep[x]),
        .tx_last_o   (tx_last[x]),
        .tx_user_o   (tx_user[x]),
        .tx_ready_i  (tx_ready[x]),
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
  // TX count events
  // ===========================================================================

  // Both contexts of a MAC port can finish a frame in the same cycle, so a
  // finished frame waits in a pending register until its lane is free.
  logic [NCTX-1:0] count_pend_q;
  logic [NCTX-1:0][SDR_LEN_W-1:0] count_bytes_q;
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
        cnt_o[p].bytes <= count_take[EXP_CTX] ? count_bytes_q[EXP_CTX] : count_bytes_q[PRE_CTX];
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

  always_ff @(posedge clk) begin
    for (int x = 0; x < NCTX; x++) begin
      if (tx_done_o[x]) begin
        count_bytes_q[x] <= done_bytes[x];
      end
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
