// =============================================================================
// sdr_tb_if.sv : testbench signals of the switch top and handshakes
// =============================================================================

interface sdr_tb_if
  import sdr_pkg::*;
(
    input logic clk
);

  localparam int unsigned NMAC = SDR_MAX_MAC_PORTS;

  // ===========================================================================
  // Pins
  // ===========================================================================

  logic                        rst_core_n;
  logic                        rst_host_n;

  sdr_mac_beat_t    [NMAC-1:0] rx_exp;
  logic             [NMAC-1:0] rx_exp_tready;
  sdr_mac_beat_t    [NMAC-1:0] rx_pre;
  logic             [NMAC-1:0] rx_pre_tready;
  sdr_mac_beat_t    [NMAC-1:0] tx_exp;
  logic             [NMAC-1:0] tx_exp_tready;
  sdr_mac_beat_t    [NMAC-1:0] tx_pre;
  logic             [NMAC-1:0] tx_pre_tready;
  logic             [NMAC-1:0] hold_req;
  logic             [NMAC-1:0] pmac_active;

  sdr_cpu_rx_beat_t            cpu_rx;
  logic                        cpu_rx_tready;
  sdr_cpu_tx_beat_t            cpu_tx;
  logic                        cpu_tx_tready;

  sdr_axil_req_t               axil_req;
  sdr_axil_rsp_t               axil_rsp;
  logic                        irq;

  // ===========================================================================
  // Handshakes seen at the clock edge
  // ===========================================================================

  // Every transfer is captured here at the rising edge, so the class code that
  // runs on the falling edge never races the design's own sampling.
  logic             [NMAC-1:0] rx_exp_fire;
  logic             [NMAC-1:0] rx_pre_fire;
  logic                        cpu_rx_fire;
  logic             [NMAC-1:0] tx_exp_fire;
  logic             [NMAC-1:0] tx_pre_fire;
  sdr_mac_beat_t    [NMAC-1:0] tx_exp_seen;
  sdr_mac_beat_t    [NMAC-1:0] tx_pre_seen;
  logic                        cpu_tx_fire;
  sdr_cpu_tx_beat_t            cpu_tx_seen;
  logic             [NMAC-1:0] rx_exp_ready_seen;
  logic             [NMAC-1:0] rx_pre_ready_seen;
  logic                        cpu_rx_ready_seen;
  logic             [NMAC-1:0] tx_exp_valid_seen;
  logic             [NMAC-1:0] tx_pre_valid_seen;
  logic                        cpu_tx_valid_seen;
  logic                        aw_fire;
  logic                        w_fire;
  logic                        b_fire;
  logic                        ar_fire;
  logic                        r_fire;
  logic                        host_ready_seen;
  sdr_axil_rsp_t               axil_rsp_seen;
  logic                        rst_core_seen_n;
  logic                        rst_host_seen_n;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NMAC; p++) begin
      rx_exp_fire[p] <= rx_exp[p].tvalid & rx_exp_tready[p];
      rx_pre_fire[p] <= rx_pre[p].tvalid & rx_pre_tready[p];
      tx_exp_fire[p] <= tx_exp[p].tvalid & tx_exp_tready[p];
      tx_pre_fire[p] <= tx_pre[p].tvalid & tx_pre_tready[p];
      tx_exp_valid_seen[p] <= tx_exp[p].tvalid;
      tx_pre_valid_seen[p] <= tx_pre[p].tvalid;
    end
    tx_exp_seen <= tx_exp;
    tx_pre_seen <= tx_pre;
    rx_exp_ready_seen <= rx_exp_tready;
    rx_pre_ready_seen <= rx_pre_tready;
    cpu_rx_fire <= cpu_rx.tvalid & cpu_rx_tready;
    cpu_rx_ready_seen <= cpu_rx_tready;
    cpu_tx_fire <= cpu_tx.tvalid & cpu_tx_tready;
    cpu_tx_valid_seen <= cpu_tx.tvalid;
    cpu_tx_seen <= cpu_tx;
    aw_fire <= axil_req.aw_valid & axil_rsp.aw_ready;
    w_fire <= axil_req.w_valid & axil_rsp.w_ready;
    b_fire <= axil_rsp.b_valid & axil_req.b_ready;
    ar_fire <= axil_req.ar_valid & axil_rsp.ar_ready;
    r_fire <= axil_rsp.r_valid & axil_req.r_ready;
    host_ready_seen   <= axil_rsp.aw_ready | axil_rsp.w_ready | axil_rsp.ar_ready |
                         axil_rsp.b_valid | axil_rsp.r_valid;
    axil_rsp_seen <= axil_rsp;
    rst_core_seen_n <= rst_core_n;
    rst_host_seen_n <= rst_host_n;
  end

endinterface
