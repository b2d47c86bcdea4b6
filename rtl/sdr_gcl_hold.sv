// =============================================================================
// sdr_gcl_hold.sv : hold and release events of one port
// =============================================================================

module sdr_gcl_hold
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic     [SDR_TIME_W-1:0]       sched_i,
    // advances of each RAM bank's list
    input  logic     [           1:0][31:0] hold_adv_i,
    input  logic     [           1:0][31:0] release_adv_i,
    // hold walker events
    input  logic                            ev_valid_i,
    input  logic     [SDR_TIME_W-1:0]       ev_at_i,
    input  logic     [           1:0]       ev_op_i,
    input  gcl_pos_t                        ev_pos_i,
    output logic                            ev_ready_o,
    input  logic                            walk_restart_i,
    input  logic                            walk_stop_i,
    input  logic                            walk_busy_i,
    // oper list and the change under way
    input  logic                            oper_bank_i,
    input  logic     [          31:0]       oper_cycle_i,
    input  logic     [          31:0]       oper_ext_i,
    input  logic     [SDR_TIME_W-1:0]       change_time_i,
    // entry in force
    input  gcl_pos_t                        current_i,
    // truncation, realignment and takeover
    input  logic                            cut_i,
    input  logic                            cut_cancel_i,
    input  logic                            realign_i,
    input  logic                            realign_start_i,
    input  logic                            realign_walk_i,
    input  logic                            seek_done_i,
    input  logic                            seek_hold_seen_i,
    input  logic                            seek_hold_set_i,
    input  logic                            takeover_i,
    input  logic                            drop_i,
    // place the walker resumes from after a truncation
    output gcl_pos_t                        resume_pos_o,
    output logic                            resume_emit_o,
    output logic                            hold_o,
    output logic                            settled_o
);

  localparam int unsigned NSLOT = 2;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Events wait in two slots in list order, each with its own compare, so
  // an event due in the cycle after the one before it is loaded and known
  // in time. The place and cycle of an event are written to its slot when
  // it is taken, its time less the advance two cycles later.

  logic [NSLOT-1:0] slot_valid_q;
  logic [NSLOT-1:0][SDR_TIME_W-1:0] slot_at_q;
  logic [NSLOT-1:0] slot_set_q;
  logic [NSLOT-1:0][SDR_TIME_W-1:0] slot_entry_q;
  gcl_pos_t [NSLOT-1:0] slot_pos_q;
  logic [NSLOT-1:0] slot_load;
  logic [NSLOT-1:0] slot_due;
  logic [NSLOT-1:0] slot_known;
  logic head_q;
  logic fill_q;

  logic take_valid_q;
  logic take_slot_q;
  logic [31:0] take_adv_q;
  logic take_set_q;
  logic calc_valid_q;
  logic calc_slot_q;
  logic [31:0] calc_low_q;
  logic calc_borrow_q;
  logic [31:0] calc_high_q;
  logic calc_set_q;

  logic hold_level_q;
  logic hold_source_q;
  logic hold_out_q;
  logic hold_fire;
  logic hold_level;
  logic hold_source;
  logic fired_bank;
  logic hold_drop;
  logic hold_now;
  logic [31:0] adv;
  logic [1:0] in_flight;
  logic room;
  logic take;
  logic take_hold;
  logic empty;

  // ===========================================================================
  // Event times
  // ===========================================================================

  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    sdr_gcl_due u_due (
        .clk    (clk),
        .rst_n  (rst_n),
        .sched_i(sched_i),
        .valid_i(slot_valid_q[s]),
        .load_i (slot_load[s]),
        .at_i   (slot_at_q[s]),
        .known_o(slot_known[s]),
        .due_o  (slot_due[s])
    );
  end

  assign adv = (ev_op_i == GCL_OP_HOLD) ? hold_adv_i[ev_pos_i.bank] : release_adv_i[ev_pos_i.bank];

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

  // A truncation with no event kept restarts the walker at the entry in
  // force, so it gives again events that already took effect. Entry starts
  // rise in list order, so every event that starts at or before the last
  // one fired is passed over, until the first later one. The compare is
  // registered while the walker holds its event.
  localparam int unsigned ORDER_W = 34;

  logic replay_q;
  logic fired_valid_q;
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
  // Events kept across a truncation
  // ===========================================================================

  // A waiting event survives a truncation when it lies before the change
  // time and not in a cycle that has yet to start and that the extension
  // stretches over, or, on a cancel, when it belongs to the old list. Its
  // place and its cycle start from the change time are formed in two
  // registered halves from the slot, which holds them from the take on.
  // The last event fired is checked the same way, as a place to resume from
  // when no event waits.
  localparam int unsigned NPLACE = NSLOT + 1;
  localparam int unsigned FIRED = NSLOT;

  gcl_pos_t fired_pos_q;
  logic [SDR_TIME_W-1:0] fired_entry_q;
  logic [1:0] fired_recent_q;
  logic fired_slot_q;
  logic [NPLACE-1:0][SDR_TIME_W-1:0] place_entry;
  gcl_pos_t [NPLACE-1:0] place_pos;
  logic [NPLACE-1:0] place_ok;

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      place_entry[s] = slot_entry_q[s];
      place_pos[s]   = slot_pos_q[s];
    end
    place_entry[FIRED] = fired_entry_q;
    place_pos[FIRED]   = fired_pos_q;
  end

  for (genvar s = 0; s < NPLACE; s++) begin : g_keep
    logic [31:0] gap_low_q;
    logic gap_borrow_q;
    logic [31:0] gap_high_q;
    logic [GCL_OFF_W-1:0] gap_q;
    logic [31:0] cycle_gap_low_q;
    logic cycle_gap_borrow_q;
    logic [31:0] cycle_gap_high_q;
    logic [GCL_OFF_W-1:0] cycle_gap_q;
    logic started_q;
    logic [SDR_TIME_W-1:0] cycle_start;

    assign cycle_start = place_pos[s].start;

    always_ff @(posedge clk) begin
      {gap_borrow_q, gap_low_q} <= {1'b0, change_time_i[31:0]} - {1'b0, place_entry[s][31:0]};
      gap_high_q <= change_time_i[63:32] - place_entry[s][63:32];
      gap_q <= gcl_clip(gap_high_q - 32'(gap_borrow_q), gap_low_q);
      {cycle_gap_borrow_q, cycle_gap_low_q} <=
          {1'b0, change_time_i[31:0]} - {1'b0, cycle_start[31:0]};
      cycle_gap_high_q <= change_time_i[63:32] - cycle_start[63:32];
      cycle_gap_q <= gcl_clip(cycle_gap_high_q - 32'(cycle_gap_borrow_q), cycle_gap_low_q);
      started_q <= (cycle_start == current_i.start);
    end

    always_comb begin
      if (cut_cancel_i) begin
        place_ok[s] = (place_pos[s].bank == oper_bank_i);
      end else begin
        place_ok[s] = !gcl_le(gap_q, '0) && !((place_pos[s].bank == oper_bank_i) && !started_q &&
                                              !gcl_le(GCL_OFF_W'(oper_cycle_i), cycle_gap_q) &&
                                              !gcl_le(GCL_OFF_W'(oper_ext_i), cycle_gap_q));
      end
    end
  end

  // Kept events are the oldest ones, and the walker resumes past the newest
  // of them, else past the last event fired, else it replays from the entry
  // in force. An event fired in the last two cycles takes the check of its
  // slot, which still follows it while the check of the copy catches up.
  // The choice leaves out an event firing in this cycle, which keeps the
  // event compares off the restart place. Such an event that is not kept
  // lies past the change, and the walker gives nothing in its place.
  logic keep_head;
  logic keep_tail;
  logic [NSLOT-1:0] kept;
  logic new_head;
  logic fired_ok;
  logic [NSLOT-1:0] slot_ok;
  gcl_pos_t resume_place;

  assign slot_ok = place_ok[NSLOT-1:0];

  always_comb begin
    keep_head = slot_valid_q[head_q] && slot_ok[head_q];
    keep_tail = keep_head && slot_valid_q[!head_q] && slot_ok[!head_q];
    fired_ok = fired_valid_q && (fired_pos_q.bank == oper_bank_i) &&
        ((fired_recent_q == '0) ? place_ok[FIRED] : slot_ok[fired_slot_q]);
    kept = '0;
    kept[head_q] = keep_head && !hold_fire;
    kept[!head_q] = keep_tail;
    resume_place = keep_tail ? slot_pos_q[!head_q] : keep_head ? slot_pos_q[head_q] : fired_pos_q;
    resume_emit_o = !keep_head && !fired_ok;
  end

  // the entry in force comes from the gate event compares, so it takes the
  // last multiplexer
  assign resume_pos_o = resume_emit_o ? current_i : resume_place;

  assign new_head = hold_fire ? !head_q : head_q;

  // ===========================================================================
  // Level
  // ===========================================================================

  // An event is taken only when a slot is free for it behind the events in
  // flight, and never in a truncation, which restarts the walker.
  assign in_flight = 2'(slot_valid_q[0]) + 2'(slot_valid_q[1]) + 2'(take_valid_q) +
      2'(calc_valid_q);
  assign room = (in_flight < 2'(NSLOT));
  assign empty = (in_flight == '0);

  assign ev_ready_o = (room && pace_due && !(replay_q && passed_q)) || pass_over;
  assign take = ev_valid_i && ev_ready_o && !pass_over && !cut_i;
  assign take_hold = take && (ev_op_i != GCL_OP_SET);

  // Like the gates, the hold level changes in the cycle of its event. A
  // takeover releases a hold that the old list raised, because the new list
  // may have no release of its own, and keeps one the new list has raised.
  assign hold_fire = slot_valid_q[head_q] && slot_known[head_q] && slot_due[head_q];
  assign hold_level = hold_fire ? slot_set_q[head_q] : hold_level_q;
  assign hold_source = hold_fire ? slot_pos_q[head_q].bank : hold_source_q;
  assign fired_bank = hold_fire ? slot_pos_q[head_q].bank : fired_pos_q.bank;
  assign hold_drop = drop_i || (takeover_i && (hold_source == oper_bank_i));
  assign hold_now = hold_drop ? 1'b0 : hold_level;

  // the next event is known to lie ahead, or the walker has nothing to give
  assign settled_o = (slot_valid_q[head_q] && slot_known[head_q] && !slot_due[head_q]) ||
      (empty && pace_known && !pace_due) || (empty && !ev_valid_i && !walk_busy_i);

  for (genvar s = 0; s < NSLOT; s++) begin : g_load
    assign slot_load[s] = calc_valid_q && (calc_slot_q == 1'(s));
  end

  // ===========================================================================
  // Event pipeline and level
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q   <= 1'b0;
      hold_out_q     <= 1'b0;
      hold_source_q  <= 1'b0;
      slot_valid_q   <= '0;
      head_q         <= 1'b0;
      fill_q         <= 1'b0;
      take_valid_q   <= 1'b0;
      calc_valid_q   <= 1'b0;
      pace_valid_q   <= 1'b0;
      replay_q       <= 1'b0;
      fired_valid_q  <= 1'b0;
      fired_recent_q <= '0;
    end else begin
      fired_recent_q <= {fired_recent_q[0], hold_fire};
      pace_valid_q   <= ev_valid_i && !ev_ready_o && !walk_restart_i && !walk_stop_i;
      take_valid_q   <= take_hold;
      calc_valid_q   <= take_valid_q;
      if (take_hold) begin
        fill_q <= !fill_q;
      end
      for (int s = 0; s < NSLOT; s++) begin
        if (slot_load[s]) begin
          slot_valid_q[s] <= 1'b1;
        end
      end
      if (hold_fire) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= !head_q;
        fired_valid_q <= 1'b1;
      end

      // The last event fired ends with its list at the takeover. The bank
      // returns to the list after the next one, and a place kept from the
      // old list would index into that list as if it were its own.
      if (takeover_i && (fired_bank == oper_bank_i)) begin
        fired_valid_q <= 1'b0;
      end

      hold_level_q  <= hold_now;
      hold_source_q <= hold_source;

      // the first event after the last one fired ends the replay
      if (take) begin
        replay_q <= 1'b0;
      end

      // A truncation keeps the oldest events that stay valid and drops the
      // rest with the events in the pipeline, which the walker gives again.
      if (cut_i) begin
        slot_valid_q <= kept;
        take_valid_q <= 1'b0;
        calc_valid_q <= 1'b0;
        fill_q       <= (kept[0] ^ kept[1]) ? !new_head : new_head;
        replay_q     <= !keep_head && !fired_ok && (fired_valid_q || hold_fire);
      end

      // the output holds its value through a realignment
      if (!realign_i) begin
        hold_out_q <= hold_now;
      end

      if (realign_start_i) begin
        slot_valid_q  <= '0;
        head_q        <= 1'b0;
        fill_q        <= 1'b0;
        take_valid_q  <= 1'b0;
        calc_valid_q  <= 1'b0;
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

  // The place of an event goes to its slot at the take, and its advance is
  // registered ahead of the subtraction, because it comes through the bank
  // multiplexers.
  always_ff @(posedge clk) begin
    if (take_hold) begin
      slot_entry_q[fill_q] <= ev_at_i;
      slot_pos_q[fill_q] <= ev_pos_i;
      take_slot_q <= fill_q;
      take_adv_q <= adv;
      take_set_q <= (ev_op_i == GCL_OP_HOLD);
    end
    if (take_valid_q) begin
      calc_high_q <= slot_entry_q[take_slot_q][63:32];
      {calc_borrow_q, calc_low_q} <= {1'b0, slot_entry_q[take_slot_q][31:0]} - {1'b0, take_adv_q};
      calc_slot_q <= take_slot_q;
      calc_set_q <= take_set_q;
    end
    if (calc_valid_q) begin
      slot_at_q[calc_slot_q]  <= {calc_high_q - 32'(calc_borrow_q), calc_low_q};
      slot_set_q[calc_slot_q] <= calc_set_q;
    end
    if (hold_fire) begin
      fired_entry_q <= slot_entry_q[head_q];
      fired_pos_q   <= slot_pos_q[head_q];
      fired_slot_q  <= head_q;
    end
    if (cut_i) begin
      replay_ref_q <= hold_fire ? slot_entry_q[head_q][ORDER_W-1:0] : fired_entry_q[ORDER_W-1:0];
    end
  end

  assign hold_o = realign_i ? hold_out_q : hold_now;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_slot_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 2'(NSLOT))
  else $error("sdr_gcl_hold: more hold events in flight than slots");

  a_slot_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_load & slot_valid_q) == '0)
  else $error("sdr_gcl_hold: event loaded into a full slot");

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q[!head_q] |-> slot_valid_q[head_q])
  else $error("sdr_gcl_hold: tail slot without head");

  a_advance_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid_q |-> (take_adv_q <= 32'(GCL_MAX_ADVANCE)))
  else $error("sdr_gcl_hold: advance above the limit");
`endif

endmodule
