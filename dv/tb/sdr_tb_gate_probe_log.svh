// =============================================================================
// sdr_tb_gate_probe_log.svh : gate_o changes and samples from the probe
// =============================================================================

class sdr_tb_gate_probe_log;

  localparam int NMAC = SDR_MAX_MAC_PORTS;
  localparam int SAMPLE_CYCLES = 256;

  static bit                  bound;
  static longint              change_cycle[NMAC] [$];
  static bit        [    7:0] change_gates[NMAC] [$];
  static longint              sample_cycle[NMAC] [$];
  static sdr_gate_t           sample_gate [NMAC] [$];
  static bit        [    7:0] last_gates  [NMAC];
  static longint              hold_cycle  [NMAC] [$];
  static bit                  hold_value  [NMAC] [$];
  static bit                  last_hold   [NMAC];
  static bit                  started     [NMAC];

  static function void attach();
    bound = 1'b1;
  endfunction

  static function void record(int port, longint cycle, sdr_gate_t gate);
    if (!started[port] || gate.open != last_gates[port]) begin
      change_cycle[port].push_back(cycle);
      change_gates[port].push_back(gate.open);
      last_gates[port] = gate.open;
      started[port]    = 1'b1;
    end
    if (gate.hold != last_hold[port]) begin
      hold_cycle[port].push_back(cycle);
      hold_value[port].push_back(gate.hold);
      last_hold[port] = gate.hold;
    end
    if (cycle % SAMPLE_CYCLES == 0) begin
      sample_cycle[port].push_back(cycle);
      sample_gate[port].push_back(gate);
    end
  endfunction

  // the gates in force during a cycle, from the last change at or before it
  static function bit [7:0] value_at(int port, longint cycle);
    int low = 0;
    int high = change_cycle[port].size() - 1;
    if (high < 0 || change_cycle[port][0] > cycle) return 8'hXX;
    while (low < high) begin
      int middle = (low + high + 1) / 2;
      if (change_cycle[port][middle] <= cycle) low = middle;
      else high = middle - 1;
    end
    return change_gates[port][low];
  endfunction

endclass
