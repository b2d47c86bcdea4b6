// =============================================================================
// sdr_gcl_hold.sv : hold and release events of one port
// =============================================================================

module sdr_gcl_hold
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [SDR_TIME_W-1:0]       sched_i,
    // advances of each RAM bank's list
    input  logic [           1:0][31:0] hold_adv_i,
    input  logic [           1:0][31:0] release_adv_i,
    // hold walker events
    input  logic                        ev_valid_i,
    input  logic [SDR_TIME_W-1:0]       ev_at_i,
    input  logic [           1:0]       ev_op_i,
    input  logic                        ev_bank_i,
    input  logic [SDR_TIME_W-1:0]       ev_cycle_start_i,
    output logic                        ev_ready_o,
    input  logic                        walk_restart_i,
    input  logic                        walk_stop_i,
    input  logic                        walk_busy_i,
    // oper list and the change under way
    input  logic                        oper_bank_i,
    input  logic [          31:0]       oper_cycle_i,
    input  logic [          31:0]       oper_ext_i,
    input  logic [SDR_TIME_W-1:0]       change_time_i,
    // start of the cycle of the gate entry in force
    input  logic [SDR_TIME_W-1:0]       current_start_i,
    // truncation, realignment and takeover
    input  logic                        cut_i,
    input  logic                        cut_cancel_i,
    input  logic                        realign_i,
    input  logic                        realign_start_i,
    input  logic                        realign_walk_i,
    input  logic                        seek_done_i,
    input  logic                        seek_hold_seen_i,
    input  logic                        seek_hold_set_i,
    input  logic                        takeover_i,
    input  logic                        drop_i,
    output logic                        hold_o,
    output logic                        settled_o
);

  logic hold_valid_q;
  logic hold_load;
  logic hold_due;
  logic hold_known;
  logic hold_set_q;
  logic [SDR_TIME_W-1:0] hold_at_q;
  logic hold_take_q;
  logic hold_calc_q;
  logic [SDR_TIME_W-1:0] hold_ev_at_q;
  logic [31:0] hold_adv_q;
  logic [31:0] hold_low_q;
  logic hold_borrow_q;
  logic [31:0] hold_high_q;
  logic hold_op_q;
  logic hold_bank_q;
  logic [SDR_TIME_W-1:0] hold_cycle_q;
  logic hold_level_q;
  logic hold_source_q;
  logic hold_out_q;
  logic hold_fire;
  logic hold_level;
  logic hold_source;
  logic hold_drop;
  logic hold_now;
  logic [31:0] adv;
  logic take;

  // ===========================================================================
  // Event time
  // ===========================================================================

  sdr_gcl_due u_due (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched_i(sched_i),
      .valid_i(hold_valid_q),
      .load_i (hold_load),
      .at_i   (hold_at_q),
      .known_o(hold_known),
      .due_o  (hold_due)
  );

  assign adv = (ev_op_i == GCL_OP_HOLD) ? hold_adv_i[ev_bank_i] : release_adv_i[ev_bank_i];

  // The walker runs at most AHEAD_NS ahead, which covers the largest
  // advance, so it never laps a list without hold entries.
  localparam int unsigned AHEAD_NS = 8192;

  logic pace_valid_q;
  logic pace_stable;
  logic pace_due;
  logic pace_known;

  assign pace_stable = ev_valid_i && pace_valid_q;

  sdr_gcl_due #(
      .LEAD_NS(AHEAD_NS)
  ) u_pace (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched_i(sched_i),
      .valid_i(pace_stable),
      .load_i (1'b0),
      .at_i   (ev_at_i),
      .known_o(pace_known),
      .due_o  (pace_due)
  );

  // ===========================================================================
  // Replay after a truncation
  // ===========================================================================

  // A truncation restarts the walker at the entry in force, so it gives
  // again events that already took effect. Entry starts rise in list order,
  // so every event that starts at or before the last one taken is passed
  // over, until the first later one. The compare is registered while the
  // walker holds its event.
  localparam int unsigned ORDER_W = 34;

  logic replay_q;
  logic fired_valid_q;
  logic [ORDER_W-1:0] fired_start_q;
  logic [ORDER_W-1:0] replay_ref_q;
  logic [ORDER_W-1:0] order_diff;
  logic passed_q;
  logic pass_over;

  assign order_diff = ev_at_i[ORDER_W-1:0] - replay_ref_q;
  assign pass_over  = replay_q && pace_valid_q && ev_valid_i && passed_q;

  always_ff @(posedge clk) begin
    passed_q <= order_diff[ORDER_W-1] || (order_diff == '0);
  end

  // ===========================================================================
  // Pending event across a truncation
  // ===========================================================================

  // The event waiting for its time survives a truncation when it lies before
  // the change time and not in a cycle that has yet to start and that the
  // extension stretches over, or, on a cancel, when it belongs to the old
  // list. Its place and its cycle start from the change time are formed in
  // two registered halves.
  logic [31:0] gap_low_q;
  logic gap_borrow_q;
  logic [31:0] gap_high_q;
  logic [GCL_OFF_W-1:0] gap_q;
  logic [31:0] cycle_gap_low_q;
  logic cycle_gap_borrow_q;
  logic [31:0] cycle_gap_high_q;
  logic [GCL_OFF_W-1:0] cycle_gap_q;
  logic started_q;
  logic keep;

  always_ff @(posedge clk) begin
    {gap_borrow_q, gap_low_q} <= {1'b0, change_time_i[31:0]} - {1'b0, hold_ev_at_q[31:0]};
    gap_high_q <= change_time_i[63:32] - hold_ev_at_q[63:32];
    gap_q <= gcl_clip(gap_high_q - 32'(gap_borrow_q), gap_low_q);
    {cycle_gap_borrow_q, cycle_gap_low_q} <=
        {1'b0, change_time_i[31:0]} - {1'b0, hold_cycle_q[31:0]};
    cycle_gap_high_q <= change_time_i[63:32] - hold_cycle_q[63:32];
    cycle_gap_q <= gcl_clip(cycle_gap_high_q - 32'(cycle_gap_borrow_q), cycle_gap_low_q);
    started_q <= (hold_cycle_q == current_start_i);
  end

  always_comb begin
    if (cut_cancel_i) begin
      keep = (hold_bank_q == oper_bank_i);
    end else begin
      keep = !gcl_le(gap_q, '0) && !((hold_bank_q == oper_bank_i) && !started_q &&
                                     !gcl_le(GCL_OFF_W'(oper_cycle_i), cycle_gap_q) &&
                                     !gcl_le(GCL_OFF_W'(oper_ext_i), cycle_gap_q));
    end
    keep = keep && hold_valid_q && hold_known && !hold_fire;
  end

  // the last event taken, the pending one when it fires now or is kept
  logic taken_pending;

  assign taken_pending = keep || hold_fire;

  // ===========================================================================
  // Level
  // ===========================================================================

  assign ev_ready_o = (!hold_valid_q && !hold_take_q && !hold_calc_q && pace_due &&
                       !(replay_q && passed_q)) || pass_over;
  assign take = ev_valid_i && ev_ready_o && !pass_over;
  assign hold_load = hold_calc_q;

  // Like the gates, the hold level changes in the cycle of its event. A
  // takeover releases a hold that the old list raised, because the new list
  // may have no release of its own, and keeps one the new list has raised.
  assign hold_fire = hold_valid_q && hold_known && hold_due;
  assign hold_level = hold_fire ? hold_set_q : hold_level_q;
  assign hold_source = hold_fire ? hold_bank_q : hold_source_q;
  assign hold_drop = drop_i || (takeover_i && (hold_source == oper_bank_i));
  assign hold_now = hold_drop ? 1'b0 : hold_level;

  // the next event is known to lie ahead, or the walker has nothing to give
  assign settled_o = (hold_valid_q && hold_known && !hold_due) ||
      (!hold_valid_q && !hold_take_q && !hold_calc_q && pace_known && !pace_due) ||
      (!hold_valid_q && !hold_take_q && !hold_calc_q && !ev_valid_i && !walk_busy_i);

  // ===========================================================================
  // Event pipeline and level
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q  <= 1'b0;
      hold_out_q    <= 1'b0;
      hold_source_q <= 1'b0;
      hold_valid_q  <= 1'b0;
      hold_take_q   <= 1'b0;
      hold_calc_q   <= 1'b0;
      pace_valid_q  <= 1'b0;
      replay_q      <= 1'b0;
      fired_valid_q <= 1'b0;
    end else begin
      pace_valid_q <= ev_valid_i && !ev_ready_o && !walk_restart_i && !walk_stop_i;
      hold_take_q  <= take && (ev_op_i != GCL_OP_SET);
      hold_calc_q  <= hold_take_q;
      if (hold_calc_q) begin
        hold_valid_q <= 1'b1;
      end
      if (hold_fire) begin
        hold_valid_q  <= 1'b0;
        fired_valid_q <= 1'b1;
      end
      hold_level_q  <= hold_now;
      hold_source_q <= hold_source;

      // the first event after the last one taken ends the replay
      if (take) begin
        replay_q <= 1'b0;
      end

      // A truncation replays from the entry in force. A kept event counts as
      // taken, and events still in the pipeline are given again.
      if (cut_i) begin
        hold_valid_q <= keep;
        hold_take_q  <= 1'b0;
        hold_calc_q  <= 1'b0;
        replay_q     <= taken_pending || fired_valid_q;
      end

      // the output holds its value through a realignment
      if (!realign_i) begin
        hold_out_q <= hold_now;
      end

      if (realign_start_i) begin
        hold_valid_q  <= 1'b0;
        hold_take_q   <= 1'b0;
        hold_calc_q   <= 1'b0;
        replay_q      <= 1'b0;
        fired_valid_q <= 1'b0;
      end else if (realign_walk_i) begin
        replay_q <= 1'b0;
        // the last hold or release of the entries passed by the seek
        if (seek_done_i && seek_hold_seen_i) begin
          hold_level_q  <= seek_hold_set_i;
          hold_source_q <= oper_bank_i;
        end
      end
    end
  end

  // the event and its advance are registered ahead of the subtraction,
  // because the advance comes through the bank multiplexers
  always_ff @(posedge clk) begin
    if (take) begin
      hold_ev_at_q <= ev_at_i;
      hold_adv_q <= adv;
      hold_op_q <= (ev_op_i == GCL_OP_HOLD);
      hold_bank_q <= ev_bank_i;
      hold_cycle_q <= ev_cycle_start_i;
    end
    if (hold_fire) begin
      fired_start_q <= hold_ev_at_q[ORDER_W-1:0];
    end
    if (cut_i) begin
      replay_ref_q <= taken_pending ? hold_ev_at_q[ORDER_W-1:0] : fired_start_q;
    end
    if (hold_take_q) begin
      hold_high_q <= hold_ev_at_q[63:32];
      {hold_borrow_q, hold_low_q} <= {1'b0, hold_ev_at_q[31:0]} - {1'b0, hold_adv_q};
    end
    if (hold_calc_q) begin
      hold_at_q  <= {hold_high_q - 32'(hold_borrow_q), hold_low_q};
      hold_set_q <= hold_op_q;
    end
  end

  assign hold_o = realign_i ? hold_out_q : hold_now;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hold_valid_q, hold_take_q, hold_calc_q}
  ))
  else $error("sdr_gcl_hold: two hold events in flight");

  a_advance_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_take_q |-> (hold_adv_q <= 32'(GCL_MAX_ADVANCE)))
  else $error("sdr_gcl_hold: advance above the limit");
`endif

endmodule
