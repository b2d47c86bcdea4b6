// =============================================================================
// sdr_tb_gate_probe.sv : gate_o logger bound into every port gate engine
// =============================================================================

module sdr_tb_gate_probe
  import sdr_pkg::*;
  import sdr_tb_pkg::*;
#(
    parameter int unsigned NMAC = 1
) (
    input logic                 clk,
    input sdr_gate_t [NMAC-1:0] gate
);

  initial sdr_tb_gate_probe_log::attach();

  // sampled on the falling edge, as the testbench classes are
  always @(negedge clk) begin
    for (int p = 0; p < int'(NMAC); p++) begin
      sdr_tb_gate_probe_log::record(p, longint'($time / TB_PERIOD_PS), gate[p]);
    end
  end

endmodule

bind sdr_gcl sdr_tb_gate_probe #(
    .NMAC(CFG.num_mac_ports)
) u_gate_probe (
    .clk (clk),
    .gate(gate_o)
);
