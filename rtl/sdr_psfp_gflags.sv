// =============================================================================
// sdr_psfp_gflags.sv : stream gate walker flags and gate choice
// =============================================================================

module sdr_psfp_gflags
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            step_i,
    // bank flags of the gate unit
    input  logic [   GATES-1:0]             change_i,
    input  logic [   GATES-1:0]             stale_i,
    input  logic [   GATES-1:0]             cancel_i,
    // updates from the walk
    input  logic [   GATES-1:0]             tc_valid_set_i,
    input  logic [   GATES-1:0]             tc_new_set_i,
    input  logic [   GATES-1:0]             tc_new_clr_i,
    input  logic [   GATES-1:0]             recalc_clr_i,
    input  logic [   GATES-1:0]             take_i,
    input  logic [   GATES-1:0]             bulk_take_i,
    // change times in flight
    input  logic                            cc_issue_i,
    input  logic                            cc_finish_i,
    input  logic [  GATE_W-1:0]             cc_finish_gate_i,
    input  logic                            cc_flush_i,
    // list positions the walk writes
    input  logic                            front_we_i,
    input  logic [  GATE_W-1:0]             front_gate_i,
    input  logic                            front_fresh_i,
    input  logic [   GATES-1:0]             watch_set_i,
    input  logic [   GATES-1:0]             watch_clr_i,
    input  logic [SG_LANES-1:0]             watch_take_i,
    // gates that a realignment job holds already
    input  logic                            phase_busy_i,
    input  logic [  GATE_W-1:0]             phase_gate_i,
    input  logic                            walk_busy_i,
    input  logic [  GATE_W-1:0]             walk_gate_i,
    // flags
    output logic [   GATES-1:0]             tc_valid_o,
    output logic [   GATES-1:0]             tc_new_o,
    output logic [   GATES-1:0]             recalc_o,
    output logic [   GATES-1:0]             taken_o,
    output logic [   GATES-1:0]             take_ready_o,
    // choices
    output logic                            cc_any_o,
    output logic [  GATE_W-1:0]             cc_pick_o,
    output logic                            realign_any_o,
    output logic [  GATE_W-1:0]             realign_pick_o,
    output logic [SG_LANES-1:0]             watch_any_o,
    output logic [SG_LANES-1:0][GATE_W-1:0] watch_pick_o,
    output logic [SG_LANES-1:0]             new_any_o,
    output logic [SG_LANES-1:0][GATE_W-1:0] new_pick_o
);

  localparam int unsigned GROUPS = GATES / SG_LANES;
  localparam int unsigned GROUP_W = GATE_W - SG_LANE_W;

  // ===========================================================================
  // Change time flags
  // ===========================================================================

  logic [GATES-1:0] tc_valid_q;
  logic [GATES-1:0] tc_new_q;
  logic [GATES-1:0] recalc_q;
  logic [GATES-1:0] recalc_keep;

  // A step can land while the walker takes a bank over, after the visit
  // passed its stale check. The takeover stands, so it also drops the
  // recomputation, which would give the gate a second change time and a
  // second takeover.
  assign recalc_keep = ~recalc_clr_i & ~cancel_i & ~take_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tc_valid_q <= '0;
      tc_new_q   <= '0;
      recalc_q   <= '0;
    end else begin
      tc_valid_q <= (tc_valid_q | tc_valid_set_i) & ~cancel_i & ~take_i;
      tc_new_q   <= (tc_new_q | tc_new_set_i) & ~tc_new_clr_i & ~cancel_i & ~take_i;
      recalc_q   <= ((step_i ? tc_valid_q : '0) | recalc_q) & recalc_keep;
    end
  end

  assign tc_valid_o = tc_valid_q;
  assign tc_new_o   = tc_new_q;
  assign recalc_o   = recalc_q;

  // ===========================================================================
  // Change placed in the record, and takeovers ahead of the walk
  // ===========================================================================

  // cut_q follows the list position last written for the gate, which lies
  // in the new list from the advance that places the change time until the
  // advance across it. taken_q marks a gate that the takeover unit took
  // over before that advance, so the walk reads its new list in the oper
  // role until it writes a position in the list that runs.
  logic [GATES-1:0] cut_q;
  logic [GATES-1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q   <= '0;
      taken_q <= '0;
    end else begin
      taken_q <= taken_q | bulk_take_i;
      if (front_we_i) begin
        cut_q[front_gate_i] <= front_fresh_i;
        if (!front_fresh_i) begin
          taken_q[front_gate_i] <= 1'b0;
        end
      end
    end
  end

  assign taken_o = taken_q;
  // a cancel in the same cycle gives way to the takeover
  assign take_ready_o = tc_valid_q & ~recalc_q & ~tc_new_q & cut_q & ~stale_i & ~taken_q;

  // ===========================================================================
  // Gate choices
  // ===========================================================================

  typedef struct packed {
    logic any;
    logic [GATE_W-1:0] gate;
  } pick_t;

  function automatic pick_t lowest(input logic [GATES-1:0] set);
    pick_t pick;
    pick = '0;
    for (int g = GATES - 1; g >= 0; g--) begin
      if (set[g]) begin
        pick.any  = 1'b1;
        pick.gate = GATE_W'(g);
      end
    end
    return pick;
  endfunction

  typedef struct packed {
    logic any;
    logic [GROUP_W-1:0] group;
  } group_pick_t;

  // lowest gate of one lane in a gate set, by its group number
  function automatic group_pick_t lowest_in_lane(input logic [GATES-1:0] set, input int lane,
                                                 input logic [GROUPS-1:0] mask);
    group_pick_t pick;
    pick = '0;
    for (int j = GROUPS - 1; j >= 0; j--) begin
      if (set[j*SG_LANES+lane] && mask[j]) begin
        pick.any   = 1'b1;
        pick.group = GROUP_W'(j);
      end
    end
    return pick;
  endfunction

  // ===========================================================================
  // Lowest gate wanting a change time
  // ===========================================================================

  // The choice is registered, for the clock. The unit starts a gate at
  // most every six cycles, so the choice has seen the last start's busy
  // flag by the next one.
  logic [GATES-1:0] cc_busy_q;
  logic [GATES-1:0] cc_want;
  pick_t cc_pick_q;

  assign cc_want   = (change_i | recalc_q) & ~cc_busy_q;
  assign cc_any_o  = cc_pick_q.any;
  assign cc_pick_o = cc_pick_q.gate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_busy_q <= '0;
      cc_pick_q <= '0;
    end else if (cc_flush_i) begin
      cc_busy_q <= '0;
      cc_pick_q <= '0;
    end else begin
      cc_pick_q <= lowest(cc_want);
      if (cc_issue_i) begin
        cc_busy_q[cc_pick_q.gate] <= 1'b1;
      end
      if (cc_finish_i) begin
        cc_busy_q[cc_finish_gate_i] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Lowest gate wanting a realignment
  // ===========================================================================

  // Gates with a change pending are realigned first, so a change time that
  // a step brought near is not passed while the gate still waits.
  logic [GATES-1:0] realign_want;
  pick_t realign_first;
  pick_t realign_rest;

  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      realign_want[g] = stale_i[g] && !(phase_busy_i && phase_gate_i == GATE_W'(g)) &&
          !(walk_busy_i && walk_gate_i == GATE_W'(g));
    end
  end

  assign realign_first  = lowest(realign_want & (tc_valid_q | recalc_q | change_i));
  assign realign_rest   = lowest(realign_want);
  assign realign_any_o  = realign_rest.any;
  assign realign_pick_o = realign_first.any ? realign_first.gate : realign_rest.gate;

  // ===========================================================================
  // Gates near their takeover, in turn within each lane
  // ===========================================================================

  logic [GATES-1:0] watch_q;
  logic [SG_LANES-1:0] watch_any_q;
  logic [SG_LANES-1:0][GATE_W-1:0] watch_pick_q;
  logic [SG_LANES-1:0][GROUP_W-1:0] watch_last_q;
  logic [SG_LANES-1:0][GROUPS-1:0] watch_after;
  group_pick_t [SG_LANES-1:0] watch_first;
  group_pick_t [SG_LANES-1:0] watch_later;

  always_comb begin
    for (int lane = 0; lane < SG_LANES; lane++) begin
      for (int j = 0; j < GROUPS; j++) begin
        watch_after[lane][j] = GROUP_W'(j) > watch_last_q[lane];
      end
      watch_first[lane] = lowest_in_lane(watch_q, lane, '1);
      watch_later[lane] = lowest_in_lane(watch_q, lane, watch_after[lane]);
    end
  end

  // The choice is registered, so it may name a gate that left the set a
  // cycle ago. A visit of that gate is harmless.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q      <= '0;
      watch_any_q  <= '0;
      watch_pick_q <= '0;
      watch_last_q <= '0;
    end else begin
      // a visit under way at a cancel may still set the watch afterwards
      watch_q <= step_i ? '0 :
          (watch_q | (watch_set_i & tc_valid_q)) & ~watch_clr_i & ~cancel_i & ~take_i;
      for (int lane = 0; lane < SG_LANES; lane++) begin
        watch_any_q[lane] <= watch_first[lane].any && !step_i;
        watch_pick_q[lane] <= {
          watch_later[lane].any ? watch_later[lane].group : watch_first[lane].group,
          SG_LANE_W'(lane)
        };
        if (watch_take_i[lane]) begin
          watch_last_q[lane] <= watch_pick_q[lane][GATE_W-1:SG_LANE_W];
        end
      end
    end
  end

  assign watch_any_o  = watch_any_q;
  assign watch_pick_o = watch_pick_q;

  // ===========================================================================
  // Lowest gate of each lane with a change time not yet placed
  // ===========================================================================

  // Registered like the watch choice, so a visit may go to a gate placed a
  // cycle ago, which then passes as an ordinary visit.
  logic [GATES-1:0] new_want;
  group_pick_t [SG_LANES-1:0] new_pick_q;

  assign new_want = tc_new_q & tc_valid_q & ~recalc_q & ~taken_q & ~stale_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_pick_q <= '0;
    end else begin
      for (int lane = 0; lane < SG_LANES; lane++) begin
        new_pick_q[lane] <= step_i ? '0 : lowest_in_lane(new_want, lane, '1);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < SG_LANES; lane++) begin
      new_any_o[lane]  = new_pick_q[lane].any;
      new_pick_o[lane] = {new_pick_q[lane].group, SG_LANE_W'(lane)};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) (take_i & ~tc_valid_q) == '0)
  else $error("sdr_psfp_gflags: takeover of a gate with no change time");

  a_bulk_cut :
  assert property (@(posedge clk) disable iff (!rst_n) (bulk_take_i & ~cut_q) == '0)
  else $error("sdr_psfp_gflags: takeover ahead of the walk before the change is placed");

  a_bulk_front :
  assert property (@(posedge clk) disable iff (!rst_n) front_we_i |-> !bulk_take_i[front_gate_i])
  else $error("sdr_psfp_gflags: takeover of the gate whose position the walk writes");

  a_watch_known :
  assert property (@(posedge clk) disable iff (!rst_n) (watch_q & ~tc_valid_q) == '0)
  else $error("sdr_psfp_gflags: gate watched with no change time");

  a_recalc_known :
  assert property (@(posedge clk) disable iff (!rst_n) (recalc_q & ~tc_valid_q) == '0)
  else $error("sdr_psfp_gflags: change time recomputed for a gate with none");

  a_cc_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_issue_i && !cc_flush_i |-> !cc_busy_q[cc_pick_q.gate])
  else $error("sdr_psfp_gflags: change time started for a gate in flight");

  a_cc_finish_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cc_finish_i && !cc_flush_i |-> cc_busy_q[cc_finish_gate_i])
  else $error("sdr_psfp_gflags: change time finished for a gate not in flight");

  a_take_watched :
  assert property (@(posedge clk) disable iff (!rst_n) (watch_take_i & ~watch_any_q) == '0)
  else $error("sdr_psfp_gflags: watched visit with no gate watched");
`endif

endmodule
