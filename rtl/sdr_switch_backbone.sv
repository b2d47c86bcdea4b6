// =============================================================================
// sdr_switch_backbone.sv : backbone build of the switch core
// =============================================================================

module sdr_switch_backbone
  import sdr_pkg::*;
#(
    localparam sdr_cfg_t CFG = SDR_CFG_BACKBONE,
    localparam int unsigned NMAC = CFG.num_mac_ports
) (
    input  logic                        clk,
    input  logic                        rst_core_n,
    input  logic                        rst_host_n,
    input  sdr_mac_beat_t    [NMAC-1:0] rx_exp_i,
    output logic             [NMAC-1:0] rx_exp_tready_o,
    input  sdr_mac_beat_t    [NMAC-1:0] rx_pre_i,
    output logic             [NMAC-1:0] rx_pre_tready_o,
    output sdr_mac_beat_t    [NMAC-1:0] tx_exp_o,
    input  logic             [NMAC-1:0] tx_exp_tready_i,
    output sdr_mac_beat_t    [NMAC-1:0] tx_pre_o,
    input  logic             [NMAC-1:0] tx_pre_tready_i,
    output logic             [NMAC-1:0] hold_req_o,
    input  logic             [NMAC-1:0] pmac_active_i,
    input  sdr_cpu_rx_beat_t            cpu_rx_i,
    output logic                        cpu_rx_tready_o,
    output sdr_cpu_tx_beat_t            cpu_tx_o,
    input  logic                        cpu_tx_tready_i,
    input  sdr_axil_req_t               axil_req_i,
    output sdr_axil_rsp_t               axil_rsp_o,
    output logic                        irq_o
);

  sdr_switch #(
      .CFG(CFG)
  ) u_switch (
      .clk            (clk),
      .rst_core_n     (rst_core_n),
      .rst_host_n     (rst_host_n),
      .rx_exp_i       (rx_exp_i),
      .rx_exp_tready_o(rx_exp_tready_o),
      .rx_pre_i       (rx_pre_i),
      .rx_pre_tready_o(rx_pre_tready_o),
      .tx_exp_o       (tx_exp_o),
      .tx_exp_tready_i(tx_exp_tready_i),
      .tx_pre_o       (tx_pre_o),
      .tx_pre_tready_i(tx_pre_tready_i),
      .hold_req_o     (hold_req_o),
      .pmac_active_i  (pmac_active_i),
      .cpu_rx_i       (cpu_rx_i),
      .cpu_rx_tready_o(cpu_rx_tready_o),
      .cpu_tx_o       (cpu_tx_o),
      .cpu_tx_tready_i(cpu_tx_tready_i),
      .axil_req_i     (axil_req_i),
      .axil_rsp_o     (axil_rsp_o),
      .irq_o          (irq_o)
  );

endmodule
