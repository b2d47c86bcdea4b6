// =============================================================================
// sdr_switch.sv : Schedar-TSN switch core, one build per configuration
// =============================================================================

module sdr_switch
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type mac_beat_t = sdr_mac_beat_t,
    parameter type cpu_rx_beat_t = sdr_cpu_rx_beat_t,
    parameter type cpu_tx_beat_t = sdr_cpu_tx_beat_t,
    parameter type axil_req_t = sdr_axil_req_t,
    parameter type axil_rsp_t = sdr_axil_rsp_t,
    localparam int unsigned NMAC = CFG.num_mac_ports
) (
    input  logic                    clk,
    input  logic                    rst_core_n,
    input  logic                    rst_host_n,
    // MAC receive, express and preemptable
    input  mac_beat_t    [NMAC-1:0] rx_exp_i,
    output logic         [NMAC-1:0] rx_exp_tready_o,
    input  mac_beat_t    [NMAC-1:0] rx_pre_i,
    output logic         [NMAC-1:0] rx_pre_tready_o,
    // MAC transmit, express and preemptable
    output mac_beat_t    [NMAC-1:0] tx_exp_o,
    input  logic         [NMAC-1:0] tx_exp_tready_i,
    output mac_beat_t    [NMAC-1:0] tx_pre_o,
    input  logic         [NMAC-1:0] tx_pre_tready_i,
    // MAC merge
    output logic         [NMAC-1:0] hold_req_o,
    input  logic         [NMAC-1:0] pmac_active_i,
    // CPU port
    input  cpu_rx_beat_t            cpu_rx_i,
    output logic                    cpu_rx_tready_o,
    output cpu_tx_beat_t            cpu_tx_o,
    input  logic                    cpu_tx_tready_i,
    // host
    input  axil_req_t               axil_req_i,
    output axil_rsp_t               axil_rsp_o,
    output logic                    irq_o
);

  localparam int unsigned NCTX = CFG.num_ctx;
  localparam int unsigned NQ = CFG.num_queues;
  localparam int unsigned NLANES = 6 + CFG.num_ports;

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic core_rst_n;
  logic host_rst_n;
  logic core_fence;
  logic host_fence;

  sdr_rst_ctrl u_rst_ctrl (
      .clk         (clk),
      .rst_core_ni (rst_core_n),
      .rst_host_ni (rst_host_n),
      .core_rst_no (core_rst_n),
      .host_rst_no (host_rst_n),
      .core_fence_o(core_fence),
      .host_fence_o(host_fence)
  );

  // ===========================================================================
  // Unit interconnect
  // ===========================================================================

  sdr_rcfg_t rcfg;
  sdr_now_t now;
  sdr_tctl_t tctl;
  sdr_cnt_evt_t [NLANES-1:0] cnt_evt;
  logic cnt_ing_ready;

  logic fdb_init_done;
  logic sid_init_done;
  logic buf_init_done;
  logic regs_init_done;
  logic psfp_init_done;
  logic frer_init_done;
  logic init_done;

  // cells and buffer writes
  logic free_valid;
  logic [SDR_CELL_W-1:0] free_cell;
  logic free_take;
  logic wr_valid;
  logic wr_ready;
  sdr_wr_beat_t wr_beat;
  logic link_valid;
  logic link_ready;
  sdr_link_t link;
  logic rel_valid;
  logic rel_ready;
  sdr_release_t rel;

  // descriptors and the commit token
  logic desc_valid;
  logic desc_ready;
  sdr_desc_t desc;
  logic commit_req;
  logic commit_ack;
  logic commit_done;

  logic sb_in_valid;
  logic sb_in_ready;
  sdr_cdesc_t sb_in;
  logic sid_valid;
  logic sid_ready;
  sdr_cdesc_t sid_out;
  logic psfp_valid;
  logic psfp_ready;
  sdr_cdesc_t psfp_out;
  logic sb_valid;
  logic sb_ready;
  sdr_cdesc_t sb_out;

  logic fdb_in_valid;
  logic fdb_in_ready;
  logic fdb_res_valid;
  logic fdb_res_ready;
  sdr_fdb_res_t fdb_res;

  logic vd_valid;
  logic vd_ready;
  sdr_verdict_t verdict;

  // host tables
  logic fdb_stage_valid;
  logic fdb_stage_ready;
  sdr_stage_t fdb_stage;
  logic fdb_hrd_valid;
  logic fdb_hrd_ready;
  sdr_tbl_rd_req_t fdb_hrd;
  logic fdb_hrd_rsp_valid;
  sdr_tbl_rd_rsp_t fdb_hrd_rsp;
  logic sid_stage_valid;
  logic sid_stage_ready;
  sdr_stage_t sid_stage;
  logic sid_hrd_valid;
  logic sid_hrd_ready;
  sdr_tbl_rd_req_t sid_hrd;
  logic sid_hrd_rsp_valid;
  sdr_tbl_rd_rsp_t sid_hrd_rsp;
  logic psfp_stage_valid;
  logic psfp_stage_ready;
  sdr_stage_t psfp_stage;
  logic psfp_hrd_valid;
  logic psfp_hrd_ready;
  sdr_tbl_rd_req_t psfp_hrd;
  logic psfp_hrd_rsp_valid;
  sdr_tbl_rd_rsp_t psfp_hrd_rsp;
  logic frer_stage_valid;
  logic frer_stage_ready;
  sdr_stage_t frer_stage;
  logic frer_hrd_valid;
  logic frer_hrd_ready;
  sdr_tbl_rd_req_t frer_hrd;
  logic frer_hrd_rsp_valid;
  sdr_tbl_rd_rsp_t frer_hrd_rsp;

  // unit registers, commit steps and stream status
  logic gcl_ureg_valid;
  logic gcl_ureg_ready;
  sdr_ureg_req_t gcl_ureg;
  logic gcl_ureg_rsp_valid;
  sdr_ureg_rsp_t gcl_ureg_rsp;
  sdr_bank_stat_t gcl_stat;
  logic sg_ureg_valid;
  logic sg_ureg_ready;
  sdr_ureg_req_t sg_ureg;
  logic sg_ureg_rsp_valid;
  sdr_ureg_rsp_t sg_ureg_rsp;
  sdr_bank_stat_t sg_stat;
  logic stream_blocked;
  sdr_commit_evt_t commit_evt;
  sdr_stat_evt_t sf_stat;
  sdr_stat_evt_t rf_stat;
  sdr_ts_evt_t [NMAC-1:0] ts_evt;

  // queues, dispatch and egress
  logic [NQ-1:0] hoq_valid;
  sdr_hoq_t [NQ-1:0] hoq;
  logic deq_valid;
  logic deq_ready;
  sdr_deq_t deq;
  logic [NCTX-1:0] ctx_idle;
  logic rd_valid;
  sdr_rd_beat_t rd_beat;
  logic [NCTX-1:0] eg_credit;
  logic [NCTX-1:0] tx_done;
  logic [CFG.num_ports-1:0] discarded;
  sdr_gate_t [NMAC-1:0] gate;
  logic [SDR_CELL_CNT_W-1:0] free_cells;
  logic pool_free;

  assign pool_free = (free_cells != '0);

  assign init_done = fdb_init_done && sid_init_done && psfp_init_done && frer_init_done &&
      buf_init_done && regs_init_done;

  // ===========================================================================
  // Receive
  // ===========================================================================

  sdr_ingress #(
      .CFG       (CFG),
      .mac_beat_t(mac_beat_t),
      .cpu_beat_t(cpu_rx_beat_t)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .init_done_i    (init_done),
      .rcfg_i         (rcfg),
      .now_i          (now),
      .rx_exp_i       (rx_exp_i),
      .rx_exp_tready_o(rx_exp_tready_o),
      .rx_pre_i       (rx_pre_i),
      .rx_pre_tready_o(rx_pre_tready_o),
      .cpu_rx_i       (cpu_rx_i),
      .cpu_rx_tready_o(cpu_rx_tready_o),
      .free_valid_i   (free_valid),
      .free_cell_i    (free_cell),
      .pool_free_i    (pool_free),
      .free_take_o    (free_take),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_o           (wr_beat),
      .link_valid_o   (link_valid),
      .link_ready_i   (link_ready),
      .link_o         (link),
      .rel_valid_o    (rel_valid),
      .rel_ready_i    (rel_ready),
      .rel_o          (rel),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .commit_req_i   (commit_req),
      .commit_ack_o   (commit_ack),
      .cnt_o          (cnt_evt[0]),
      .cnt_ready_i    (cnt_ing_ready)
  );

  // ===========================================================================
  // Classification: stream branch and FDB, joined in order
  // ===========================================================================

  // every descriptor enters both branches in the same cycle
  assign desc_ready = sb_in_ready && fdb_in_ready;
  assign sb_in_valid = desc_valid && fdb_in_ready;
  assign fdb_in_valid = desc_valid && sb_in_ready;
  assign sb_in = '{desc: desc, stream: '0};

  // Descriptors wait in the stream identification store for the FDB, which
  // has the longer latency, so the fork never stalls at the descriptor rate.
  sdr_streamid #(
      .CFG(CFG)
  ) u_streamid (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .init_done_o    (sid_init_done),
      .in_valid_i     (sb_in_valid),
      .in_ready_o     (sb_in_ready),
      .in_i           (sb_in),
      .out_valid_o    (sid_valid),
      .out_ready_i    (sid_ready),
      .out_o          (sid_out),
      .stage_valid_i  (sid_stage_valid),
      .stage_ready_o  (sid_stage_ready),
      .stage_i        (sid_stage),
      .stage_drop_i   (host_fence),
      .hrd_valid_i    (sid_hrd_valid),
      .hrd_ready_o    (sid_hrd_ready),
      .hrd_i          (sid_hrd),
      .hrd_rsp_valid_o(sid_hrd_rsp_valid),
      .hrd_rsp_o      (sid_hrd_rsp)
  );

  sdr_psfp #(
      .CFG(CFG)
  ) u_psfp (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .init_done_o     (psfp_init_done),
      .rcfg_i          (rcfg),
      .now_i           (now),
      .in_valid_i      (sid_valid),
      .in_ready_o      (sid_ready),
      .in_i            (sid_out),
      .out_valid_o     (psfp_valid),
      .out_ready_i     (psfp_ready),
      .out_o           (psfp_out),
      .stage_valid_i   (psfp_stage_valid),
      .stage_ready_o   (psfp_stage_ready),
      .stage_i         (psfp_stage),
      .stage_drop_i    (host_fence),
      .hrd_valid_i     (psfp_hrd_valid),
      .hrd_ready_o     (psfp_hrd_ready),
      .hrd_i           (psfp_hrd),
      .hrd_rsp_valid_o (psfp_hrd_rsp_valid),
      .hrd_rsp_o       (psfp_hrd_rsp),
      .commit_i        (commit_evt),
      .host_fence_i    (host_fence),
      .ureg_valid_i    (sg_ureg_valid),
      .ureg_ready_o    (sg_ureg_ready),
      .ureg_i          (sg_ureg),
      .ureg_rsp_valid_o(sg_ureg_rsp_valid),
      .ureg_rsp_o      (sg_ureg_rsp),
      .stat_o          (sg_stat),
      .blocked_o       (stream_blocked),
      .sf_stat_o       (sf_stat),
      .cnt_o           (cnt_evt[4])
  );

  sdr_frer #(
      .CFG(CFG)
  ) u_frer (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .init_done_o    (frer_init_done),
      .rcfg_i         (rcfg),
      .now_i          (now),
      .in_valid_i     (psfp_valid),
      .in_ready_o     (psfp_ready),
      .in_i           (psfp_out),
      .out_valid_o    (sb_valid),
      .out_ready_i    (sb_ready),
      .out_o          (sb_out),
      .stage_valid_i  (frer_stage_valid),
      .stage_ready_o  (frer_stage_ready),
      .stage_i        (frer_stage),
      .stage_drop_i   (host_fence),
      .hrd_valid_i    (frer_hrd_valid),
      .hrd_ready_o    (frer_hrd_ready),
      .hrd_i          (frer_hrd),
      .hrd_rsp_valid_o(frer_hrd_rsp_valid),
      .hrd_rsp_o      (frer_hrd_rsp),
      .rf_stat_o      (rf_stat),
      .cnt_o          (cnt_evt[5])
  );

  sdr_fdb #(
      .CFG(CFG)
  ) u_fdb (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .init_done_o    (fdb_init_done),
      .rcfg_i         (rcfg),
      .desc_valid_i   (fdb_in_valid),
      .desc_ready_o   (fdb_in_ready),
      .desc_i         (desc),
      .res_valid_o    (fdb_res_valid),
      .res_ready_i    (fdb_res_ready),
      .res_o          (fdb_res),
      .stage_valid_i  (fdb_stage_valid),
      .stage_ready_o  (fdb_stage_ready),
      .stage_i        (fdb_stage),
      .stage_drop_i   (host_fence),
      .hrd_valid_i    (fdb_hrd_valid),
      .hrd_ready_o    (fdb_hrd_ready),
      .hrd_i          (fdb_hrd),
      .hrd_rsp_valid_o(fdb_hrd_rsp_valid),
      .hrd_rsp_o      (fdb_hrd_rsp),
      .cnt_o          (cnt_evt[1])
  );

  sdr_join #(
      .CFG(CFG)
  ) u_join (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .rcfg_i       (rcfg),
      .sb_valid_i   (sb_valid),
      .sb_ready_o   (sb_ready),
      .sb_i         (sb_out),
      .fdb_valid_i  (fdb_res_valid),
      .fdb_ready_o  (fdb_res_ready),
      .fdb_i        (fdb_res),
      .vd_valid_o   (vd_valid),
      .vd_ready_i   (vd_ready),
      .vd_o         (verdict),
      .commit_done_o(commit_done),
      .cnt_o        (cnt_evt[2])
  );

  // ===========================================================================
  // Shared buffer
  // ===========================================================================

  sdr_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .init_done_o (buf_init_done),
      .rcfg_i      (rcfg),
      .free_valid_o(free_valid),
      .free_cell_o (free_cell),
      .free_take_i (free_take),
      .wr_valid_i  (wr_valid),
      .wr_ready_o  (wr_ready),
      .wr_i        (wr_beat),
      .link_valid_i(link_valid),
      .link_ready_o(link_ready),
      .link_i      (link),
      .rel_valid_i (rel_valid),
      .rel_ready_o (rel_ready),
      .rel_i       (rel),
      .vd_valid_i  (vd_valid),
      .vd_ready_o  (vd_ready),
      .vd_i        (verdict),
      .hoq_valid_o (hoq_valid),
      .hoq_o       (hoq),
      .deq_valid_i (deq_valid),
      .deq_ready_o (deq_ready),
      .deq_i       (deq),
      .ctx_idle_o  (ctx_idle),
      .rd_valid_o  (rd_valid),
      .rd_o        (rd_beat),
      .eg_credit_i (eg_credit),
      .free_cells_o(free_cells),
      .cnt_o       (cnt_evt[3])
  );

  // ===========================================================================
  // Scheduling and transmit
  // ===========================================================================

  sdr_gcl #(
      .CFG(CFG)
  ) u_gcl (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .rcfg_i          (rcfg),
      .now_i           (now),
      .commit_i        (commit_evt),
      .host_fence_i    (host_fence),
      .ureg_valid_i    (gcl_ureg_valid),
      .ureg_ready_o    (gcl_ureg_ready),
      .ureg_i          (gcl_ureg),
      .ureg_rsp_valid_o(gcl_ureg_rsp_valid),
      .ureg_rsp_o      (gcl_ureg_rsp),
      .stat_o          (gcl_stat),
      .gate_o          (gate)
  );

  sdr_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .rcfg_i       (rcfg),
      .now_i        (now),
      .hoq_valid_i  (hoq_valid),
      .hoq_i        (hoq),
      .gate_i       (gate),
      .pmac_active_i(pmac_active_i),
      .deq_valid_o  (deq_valid),
      .deq_ready_i  (deq_ready),
      .deq_o        (deq),
      .ctx_idle_i   (ctx_idle),
      .tx_done_i    (tx_done),
      .hold_req_o   (hold_req_o),
      .discarded_o  (discarded)
  );

  sdr_egress #(
      .CFG       (CFG),
      .mac_beat_t(mac_beat_t),
      .cpu_beat_t(cpu_tx_beat_t)
  ) u_egress (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .rcfg_i         (rcfg),
      .now_i          (now),
      .rd_valid_i     (rd_valid),
      .rd_i           (rd_beat),
      .eg_credit_o    (eg_credit),
      .tx_exp_o       (tx_exp_o),
      .tx_exp_tready_i(tx_exp_tready_i),
      .tx_pre_o       (tx_pre_o),
      .tx_pre_tready_i(tx_pre_tready_i),
      .cpu_tx_o       (cpu_tx_o),
      .cpu_tx_tready_i(cpu_tx_tready_i),
      .tx_done_o      (tx_done),
      .discarded_i    (discarded),
      .cnt_o          (cnt_evt[NLANES-1:6]),
      .ts_o           (ts_evt)
  );

  // ===========================================================================
  // Time base and host
  // ===========================================================================

  sdr_time #(
      .CFG(CFG)
  ) u_time (
      .clk   (clk),
      .rst_n (core_rst_n),
      .tctl_i(tctl),
      .now_o (now)
  );


  sdr_regs #(
      .CFG       (CFG),
      .NLANES    (NLANES),
      .axil_req_t(axil_req_t),
      .axil_rsp_t(axil_rsp_t)
  ) u_regs (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .host_rst_n          (host_rst_n),
      .core_fence_i        (core_fence),
      .host_fence_i        (host_fence),
      .axil_req_i          (axil_req_i),
      .axil_rsp_o          (axil_rsp_o),
      .irq_o               (irq_o),
      .init_done_o         (regs_init_done),
      .core_ready_i        (init_done),
      .rcfg_o              (rcfg),
      .tctl_o              (tctl),
      .now_i               (now),
      .commit_req_o        (commit_req),
      .commit_ack_i        (commit_ack),
      .commit_done_i       (commit_done),
      .commit_evt_o        (commit_evt),
      .fdb_stage_valid_o   (fdb_stage_valid),
      .fdb_stage_ready_i   (fdb_stage_ready),
      .fdb_stage_o         (fdb_stage),
      .fdb_hrd_valid_o     (fdb_hrd_valid),
      .fdb_hrd_ready_i     (fdb_hrd_ready),
      .fdb_hrd_o           (fdb_hrd),
      .fdb_hrd_rsp_valid_i (fdb_hrd_rsp_valid),
      .fdb_hrd_rsp_i       (fdb_hrd_rsp),
      .sid_stage_valid_o   (sid_stage_valid),
      .sid_stage_ready_i   (sid_stage_ready),
      .sid_stage_o         (sid_stage),
      .sid_hrd_valid_o     (sid_hrd_valid),
      .sid_hrd_ready_i     (sid_hrd_ready),
      .sid_hrd_o           (sid_hrd),
      .sid_hrd_rsp_valid_i (sid_hrd_rsp_valid),
      .sid_hrd_rsp_i       (sid_hrd_rsp),
      .psfp_stage_valid_o  (psfp_stage_valid),
      .psfp_stage_ready_i  (psfp_stage_ready),
      .psfp_stage_o        (psfp_stage),
      .psfp_hrd_valid_o    (psfp_hrd_valid),
      .psfp_hrd_ready_i    (psfp_hrd_ready),
      .psfp_hrd_o          (psfp_hrd),
      .psfp_hrd_rsp_valid_i(psfp_hrd_rsp_valid),
      .psfp_hrd_rsp_i      (psfp_hrd_rsp),
      .frer_stage_valid_o  (frer_stage_valid),
      .frer_stage_ready_i  (frer_stage_ready),
      .frer_stage_o        (frer_stage),
      .frer_hrd_valid_o    (frer_hrd_valid),
      .frer_hrd_ready_i    (frer_hrd_ready),
      .frer_hrd_o          (frer_hrd),
      .frer_hrd_rsp_valid_i(frer_hrd_rsp_valid),
      .frer_hrd_rsp_i      (frer_hrd_rsp),
      .gcl_ureg_valid_o    (gcl_ureg_valid),
      .gcl_ureg_ready_i    (gcl_ureg_ready),
      .gcl_ureg_o          (gcl_ureg),
      .gcl_ureg_rsp_valid_i(gcl_ureg_rsp_valid),
      .gcl_ureg_rsp_i      (gcl_ureg_rsp),
      .gcl_stat_i          (gcl_stat),
      .sg_ureg_valid_o     (sg_ureg_valid),
      .sg_ureg_ready_i     (sg_ureg_ready),
      .sg_ureg_o           (sg_ureg),
      .sg_ureg_rsp_valid_i (sg_ureg_rsp_valid),
      .sg_ureg_rsp_i       (sg_ureg_rsp),
      .sg_stat_i           (sg_stat),
      .stream_blocked_i    (stream_blocked),
      .free_cells_i        (free_cells),
      .cnt_i               (cnt_evt),
      .cnt_ing_ready_o     (cnt_ing_ready),
      .sf_stat_i           (sf_stat),
      .rf_stat_i           (rf_stat),
      .ts_i                (ts_evt)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fork_together :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      desc_valid && desc_ready |-> sb_in_valid && sb_in_ready && fdb_in_valid && fdb_in_ready)
  else $error("sdr_switch: descriptor entered one branch only");
`endif

endmodule
