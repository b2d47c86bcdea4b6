// =============================================================================
// sdr_gate_reset_tb.sv : netlist reset from unknown state, Icarus
// =============================================================================

`timescale 1ps / 1ps

`ifndef SDR_GATE_TOP
`define SDR_GATE_TOP sdr_switch_backbone
`endif
`ifndef SDR_GATE_NMAC
`define SDR_GATE_NMAC 4
`endif
`ifndef SDR_GATE_BUILD
`define SDR_GATE_BUILD "backbone"
`endif

module sdr_gate_reset_tb;

  // ===========================================================================
  // Build and beat layout
  // ===========================================================================

  // Icarus does not read sdr_pkg, so the packed port structs are flat here,
  // most significant field first as in the specification.
  localparam integer NMAC = `SDR_GATE_NMAC;
  localparam integer MAC_W = 76;
  localparam integer CPU_RX_W = 108;
  localparam integer CPU_TX_W = 125;
  localparam integer AXIL_REQ_W = 87;
  localparam integer AXIL_RSP_W = 41;

  localparam integer BEAT_TVALID = 75;
  localparam integer BEAT_TKEEP = 3;
  localparam integer BEAT_TLAST = 2;
  localparam integer BEAT_SOF = 1;
  localparam integer BEAT_ERR = 0;
  localparam integer CPU_TX_TVALID = 124;
  localparam integer CPU_TX_TKEEP = 52;
  localparam integer CPU_TX_TLAST = 51;
  localparam integer CPU_TX_SOF = 50;
  localparam integer CPU_TX_ERR = 49;

  localparam integer AXIL_B_READY = 25;
  localparam integer AXIL_R_READY = 0;
  localparam integer AXIL_AW_READY = 40;
  localparam integer AXIL_W_READY = 39;
  localparam integer AXIL_B_VALID = 38;
  localparam integer AXIL_B_RESP = 36;
  localparam integer AXIL_AR_READY = 35;
  localparam integer AXIL_R_VALID = 34;
  localparam integer AXIL_R_RESP = 0;

  // ===========================================================================
  // Run length
  // ===========================================================================

  localparam integer PERIOD_PS = 1739;
  localparam integer RESET_CYCLES = 16;
  // a domain is in reset at most 4 edges after its pin falls
  localparam integer ENTRY_CYCLES = 5;
  // STATUS.READY rises within 4,096 cycles after the core leaves reset
  localparam integer RUN_CYCLES = 4400;

  // ===========================================================================
  // Clock, resets and idle inputs
  // ===========================================================================

  reg clk = 1'b0;
  reg rst_core_n = 1'b0;
  reg rst_host_n = 1'b0;

  always #(PERIOD_PS / 2) clk = ~clk;

  wire [NMAC*MAC_W-1:0] rx_exp = {NMAC * MAC_W{1'b0}};
  wire [NMAC*MAC_W-1:0] rx_pre = {NMAC * MAC_W{1'b0}};
  wire [NMAC-1:0] tx_exp_tready = {NMAC{1'b1}};
  wire [NMAC-1:0] tx_pre_tready = {NMAC{1'b1}};
  wire [NMAC-1:0] pmac_active = {NMAC{1'b0}};
  wire [CPU_RX_W-1:0] cpu_rx = {CPU_RX_W{1'b0}};
  wire cpu_tx_tready = 1'b1;
  wire [AXIL_REQ_W-1:0] axil_req = (AXIL_REQ_W'(1) << AXIL_B_READY) | (AXIL_REQ_W'(1) << AXIL_R_READY);

  wire [NMAC-1:0] rx_exp_tready;
  wire [NMAC-1:0] rx_pre_tready;
  wire [NMAC*MAC_W-1:0] tx_exp;
  wire [NMAC*MAC_W-1:0] tx_pre;
  wire [NMAC-1:0] hold_req;
  wire cpu_rx_tready;
  wire [CPU_TX_W-1:0] cpu_tx;
  wire [AXIL_RSP_W-1:0] axil_rsp;
  wire irq;

  // ===========================================================================
  // Netlist
  // ===========================================================================

  `SDR_GATE_TOP u_dut (
      .clk            (clk),
      .rst_core_n     (rst_core_n),
      .rst_host_n     (rst_host_n),
      .rx_exp_i       (rx_exp),
      .rx_exp_tready_o(rx_exp_tready),
      .rx_pre_i       (rx_pre),
      .rx_pre_tready_o(rx_pre_tready),
      .tx_exp_o       (tx_exp),
      .tx_exp_tready_i(tx_exp_tready),
      .tx_pre_o       (tx_pre),
      .tx_pre_tready_i(tx_pre_tready),
      .hold_req_o     (hold_req),
      .pmac_active_i  (pmac_active),
      .cpu_rx_i       (cpu_rx),
      .cpu_rx_tready_o(cpu_rx_tready),
      .cpu_tx_o       (cpu_tx),
      .cpu_tx_tready_i(cpu_tx_tready),
      .axil_req_i     (axil_req),
      .axil_rsp_o     (axil_rsp),
      .irq_o          (irq)
  );

  // ===========================================================================
  // Known-value check
  // ===========================================================================

  integer cycle = 0;
  integer errors = 0;
  integer checked = 0;
  integer ready_cycle = -1;
  reg [1023:0] reported;

  initial reported = 1024'b0;

  // Each output is listed once, at the first cycle that shows it unknown.
  task automatic expect_known(input integer id, input string name, input value_known);
    begin
      if (!value_known && !reported[id]) begin
        reported[id] = 1'b1;
        errors = errors + 1;
        $display("  unknown: %s at cycle %0d", name, cycle);
      end
    end
  endtask

  function automatic known(input [63:0] value);
    known = (^value !== 1'bx);
  endfunction

  // AXI4-Stream framing fields qualify data only while tvalid is 1.
  task automatic check_beat(input integer id, input string name, input [MAC_W-1:0] beat);
    begin
      expect_known(id, {name, ".tvalid"}, known(beat[BEAT_TVALID]));
      if (beat[BEAT_TVALID] === 1'b1) begin
        expect_known(id + 1, {name, ".tkeep"}, known(beat[BEAT_TKEEP+:8]));
        expect_known(id + 2, {name, ".tlast"}, known(beat[BEAT_TLAST]));
        expect_known(id + 3, {name, ".tuser"}, known(beat[BEAT_ERR+:2]));
      end
    end
  endtask

  task automatic check_outputs;
    integer port;
    begin
      checked = checked + 1;
      for (port = 0; port < NMAC; port = port + 1) begin
        expect_known(8 * port, $sformatf("rx_exp_tready_o[%0d]", port), known(rx_exp_tready[port]));
        expect_known(8 * port + 1, $sformatf("rx_pre_tready_o[%0d]", port), known(rx_pre_tready[port]));
        expect_known(8 * port + 2, $sformatf("hold_req_o[%0d]", port), known(hold_req[port]));
        check_beat(100 + 8 * port, $sformatf("tx_exp_o[%0d]", port), tx_exp[port*MAC_W+:MAC_W]);
        check_beat(200 + 8 * port, $sformatf("tx_pre_o[%0d]", port), tx_pre[port*MAC_W+:MAC_W]);
      end

      expect_known(300, "cpu_rx_tready_o", known(cpu_rx_tready));
      expect_known(301, "cpu_tx_o.tvalid", known(cpu_tx[CPU_TX_TVALID]));
      if (cpu_tx[CPU_TX_TVALID] === 1'b1) begin
        expect_known(302, "cpu_tx_o.tkeep", known(cpu_tx[CPU_TX_TKEEP+:8]));
        expect_known(303, "cpu_tx_o.tlast", known(cpu_tx[CPU_TX_TLAST]));
        expect_known(304, "cpu_tx_o.tuser.sof/err", known(cpu_tx[CPU_TX_ERR+:2]));
      end

      expect_known(310, "axil_rsp_o.aw_ready", known(axil_rsp[AXIL_AW_READY]));
      expect_known(311, "axil_rsp_o.w_ready", known(axil_rsp[AXIL_W_READY]));
      expect_known(312, "axil_rsp_o.b_valid", known(axil_rsp[AXIL_B_VALID]));
      expect_known(313, "axil_rsp_o.ar_ready", known(axil_rsp[AXIL_AR_READY]));
      expect_known(314, "axil_rsp_o.r_valid", known(axil_rsp[AXIL_R_VALID]));
      if (axil_rsp[AXIL_B_VALID] === 1'b1) begin
        expect_known(315, "axil_rsp_o.b_resp", known(axil_rsp[AXIL_B_RESP+:2]));
      end
      if (axil_rsp[AXIL_R_VALID] === 1'b1) begin
        expect_known(316, "axil_rsp_o.r_resp", known(axil_rsp[AXIL_R_RESP+:2]));
      end
      expect_known(320, "irq_o", known(irq));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Outputs are sampled on the falling edge. Both pins fall together at time
  // zero and rise together on a falling edge, as in the specification.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle == RESET_CYCLES) begin
      rst_core_n = 1'b1;
      rst_host_n = 1'b1;
    end
    if (cycle >= ENTRY_CYCLES) check_outputs;
    if (ready_cycle < 0 && rx_exp_tready === {NMAC{1'b1}} && rx_pre_tready === {NMAC{1'b1}} &&
        cpu_rx_tready === 1'b1) begin
      ready_cycle = cycle;
    end
    if (cycle == RESET_CYCLES + RUN_CYCLES) begin
      if (ready_cycle < 0) begin
        errors = errors + 1;
        $display("  receive tready still low %0d cycles after reset", RUN_CYCLES);
      end else begin
        $display("  receive tready high from cycle %0d, %0d after the release", ready_cycle,
                 ready_cycle - RESET_CYCLES);
      end
      $display("%s: %s, %0d cycles checked, %0d of them in reset, %0d unknown outputs",
               `SDR_GATE_BUILD, errors == 0 ? "PASS" : "FAIL", checked,
               RESET_CYCLES - ENTRY_CYCLES, errors);
      $finish;
    end
  end

endmodule
