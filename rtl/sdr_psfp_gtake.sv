// =============================================================================
// sdr_psfp_gtake.sv : stream gate takeover at the change time
// =============================================================================

module sdr_psfp_gtake
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              run_i,
    input  logic [SDR_TIME_W-1:0]             sched_i,
    input  logic                              step_i,
    // gates whose change the walker has placed in the record
    input  logic [     GATES-1:0]             ready_i,
    input  logic [  SG_LANES-1:0][GATE_W-1:0] lane_gate_i,
    // change times, in cycles the walker and the host leave free
    output logic                              tc_req_o,
    output logic [    GATE_W-1:0]             tc_addr_o,
    input  logic                              tc_gnt_i,
    input  logic [SDR_TIME_W-1:0]             tc_rdata_i,
    output logic [     GATES-1:0]             take_o
);

  localparam int unsigned HALF_W = SDR_TIME_W / 2;

  // ===========================================================================
  // Candidate choice
  // ===========================================================================

  // Each ready gate is checked once per round. A gate found not yet due
  // stays seen until the round ends, and one that was passed over for a
  // busy RAM or walker is released to be checked again.
  logic [GATES-1:0] seen_q;
  logic [GATES-1:0] seen_clr;
  logic [GATES-1:0] avail;
  logic avail_any;
  logic [GATE_W-1:0] avail_pick;
  logic pick_valid_q;
  logic [GATE_W-1:0] pick_gate_q;

  assign avail = ready_i & ~seen_q;

  always_comb begin
    avail_any  = 1'b0;
    avail_pick = '0;
    for (int g = GATES - 1; g >= 0; g--) begin
      if (avail[g]) begin
        avail_any  = 1'b1;
        avail_pick = GATE_W'(g);
      end
    end
  end

  // ===========================================================================
  // Change time read and compare
  // ===========================================================================

  logic read_valid_q;
  logic [GATE_W-1:0] read_gate_q;
  logic cmp_valid_q;
  logic [GATE_W-1:0] cmp_gate_q;
  logic high_gt_q;
  logic high_eq_q;
  logic low_ge_q;
  logic due;
  logic take_ok;

  assign tc_req_o  = pick_valid_q && run_i;
  assign tc_addr_o = pick_gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q       <= '0;
      pick_valid_q <= 1'b0;
      read_valid_q <= 1'b0;
      cmp_valid_q  <= 1'b0;
    end else begin
      pick_valid_q <= avail_any && run_i;
      read_valid_q <= tc_req_o && tc_gnt_i;
      cmp_valid_q  <= read_valid_q;
      if (!avail_any && !pick_valid_q && !read_valid_q && !cmp_valid_q) begin
        seen_q <= '0;
      end else begin
        seen_q <= (seen_q | ((avail_any && run_i) ? (GATES'(1) << avail_pick) : '0)) & ~seen_clr;
      end
    end
  end

  always_ff @(posedge clk) begin
    pick_gate_q <= avail_pick;
    read_gate_q <= pick_gate_q;
    cmp_gate_q  <= read_gate_q;
    if (read_valid_q) begin
      high_gt_q <= sched_i[SDR_TIME_W-1:HALF_W] > tc_rdata_i[SDR_TIME_W-1:HALF_W];
      high_eq_q <= sched_i[SDR_TIME_W-1:HALF_W] == tc_rdata_i[SDR_TIME_W-1:HALF_W];
      low_ge_q  <= sched_i[HALF_W-1:0] >= tc_rdata_i[HALF_W-1:0];
    end
  end

  // ===========================================================================
  // Takeover
  // ===========================================================================

  // The gates of the walk lanes are left to them, and a step in the same
  // cycle would recompute the change time of a gate taken over.
  assign due = high_gt_q || (high_eq_q && low_ge_q);
  assign take_ok = cmp_valid_q && due && ready_i[cmp_gate_q] &&
      (lane_gate_i[cmp_gate_q[SG_LANE_W-1:0]] != cmp_gate_q) && !step_i;

  always_comb begin
    take_o = '0;
    if (take_ok) begin
      take_o[cmp_gate_q] = 1'b1;
    end
  end

  // The seen flags follow the grant in a block of their own, so the
  // takeover and the change time write request form no loop through it.
  always_comb begin
    seen_clr = '0;
    if (pick_valid_q && !(tc_req_o && tc_gnt_i)) begin
      seen_clr[pick_gate_q] = 1'b1;
    end
    if (cmp_valid_q && due && !take_ok) begin
      seen_clr[cmp_gate_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(take_o))
  else $error("sdr_psfp_gtake: two takeovers in one cycle");

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (take_o & ~ready_i) == '0)
  else $error("sdr_psfp_gtake: takeover of a gate that is not ready");
`endif

endmodule
