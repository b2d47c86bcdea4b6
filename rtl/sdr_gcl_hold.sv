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

  localparam int unsigned NSLOT = 4;
  localparam int unsigned SLOT_W = $clog2(NSLOT);
  localparam int unsigned QUEUE_CNT_W = $clog2(GCL_HOLD_QUEUE + 1);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // The walker runs ahead into a queue of events in list order, with the
  // time less the advance formed on the way in. Four slots take the oldest
  // events from the queue in turn, each with its own compare. A slot freed
  // in one cycle is loaded in the next and its compare is known three cycles
  // later, so the head can fire in every cycle.

  logic [NSLOT-1:0] slot_valid_q;
  gcl_hold_t [NSLOT-1:0] slot_q;
  logic [NSLOT-1:0] slot_load;
  logic [NSLOT-1:0] slot_due;
  logic [NSLOT-1:0] slot_known;
  logic [SLOT_W-1:0] head_q;
  logic [SLOT_W-1:0] fill;
  logic [SLOT_W:0] slot_count;

  logic take_valid_q;
  logic [SDR_TIME_W-1:0] take_at_q;
  logic [31:0] take_adv_q;
  logic take_set_q;
  gcl_pos_t take_pos_q;
  logic calc_valid_q;
  logic [31:0] calc_low_q;
  logic calc_borrow_q;
  logic [31:0] calc_high_q;
  logic calc_set_q;
  gcl_pos_t calc_pos_q;

  gcl_hold_t queue_in;
  gcl_hold_t queue_head;
  logic queue_valid;
  logic queue_ready;
  logic queue_flush;
  logic [QUEUE_CNT_W-1:0] queue_count;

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
  logic room;
  logic take;
  logic take_hold;
  logic consume;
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
        .at_i   (slot_q[s].due),
        .known_o(slot_known[s]),
        .due_o  (slot_due[s])
    );
  end

  assign adv = (ev_op_i == GCL_OP_HOLD) ? hold_adv_i[ev_pos_i.bank] : release_adv_i[ev_pos_i.bank];

  // ===========================================================================
  // Walker pace
  // ===========================================================================

  // The walker gives an entry once the entry before it starts less than
  // AHEAD_NS ahead, which covers the largest advance, so it never laps a list
  // without hold entries. Comparing the entry given last keeps the compare
  // off the handshake, so the walker is never held for it. After a restart
  // the first entry goes without a check.
  localparam int unsigned AHEAD_NS = 8192;

  logic last_valid_q;
  logic [SDR_TIME_W-1:0] last_at_q;
  logic last_load;
  logic pace_due;
  logic pace_known;
  logic pace_ok;
  logic ahead_due;
  logic ahead_known;
  logic ev_held_q;

  assign last_load = consume || walk_restart_i || walk_stop_i;

  sdr_gcl_due #(
      .LEAD_NS(AHEAD_NS)
  ) u_pace (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched_i(sched_i),
      .valid_i(last_valid_q),
      .load_i (last_load),
      .at_i   (last_at_q),
      .known_o(pace_known),
      .due_o  (pace_due)
  );

  // A realignment ends only once every event whose entry starts within the
  // largest advance has been queued, so a run right after it finds them.
  sdr_gcl_due #(
      .LEAD_NS(GCL_MAX_ADVANCE)
  ) u_ahead (
      .clk    (clk),
      .rst_n  (rst_n),
      .sched_i(sched_i),
      .valid_i(last_valid_q),
      .load_i (last_load),
      .at_i   (last_at_q),
      .known_o(ahead_known),
      .due_o  (ahead_due)
  );

  assign pace_ok = !last_valid_q || (pace_known && pace_due);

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
  assign pass_over  = replay_q && ev_held_q && ev_valid_i && passed_q;

  always_ff @(posedge clk) begin
    passed_q <= order_diff[ORDER_W-1] || (order_diff == '0);
  end

  function automatic logic [ORDER_W-1:0] entry_order(input logic [ORDER_W-1:0] start,
                                                     input logic [ORDER_W-1:0] off);
    return start + off;
  endfunction

  // ===========================================================================
  // Events kept across a truncation
  // ===========================================================================

  // A waiting event survives a truncation when it lies before the change
  // time and not in a cycle that has yet to start and that the extension
  // stretches over, or, on a cancel, when it belongs to the old list. Its
  // cycle start and entry start from the change time are formed in two
  // registered halves from the slot. The last event fired is checked the
  // same way, as a place to resume from when no event waits.
  localparam int unsigned NPLACE = NSLOT + 1;
  localparam int unsigned FIRED = NSLOT;

  gcl_pos_t fired_pos_q;
  logic [1:0] fired_recent_q;
  logic [SLOT_W-1:0] fired_slot_q;
  gcl_pos_t [NPLACE-1:0] place_pos;
  logic [NPLACE-1:0] place_ok;

  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      place_pos[s] = slot_q[s].pos;
    end
    place_pos[FIRED] = fired_pos_q;
  end

  for (genvar s = 0; s < NPLACE; s++) begin : g_keep
    logic [32:0] cycle_low_q;
    logic [33:0] gap_low_q;
    logic [32:0] gap_high_q;
    logic [2:0] off_high_q;
    logic [GCL_OFF_W-1:0] gap_q;
    logic [GCL_OFF_W-1:0] cycle_gap_q;
    logic started_q;
    logic [SDR_TIME_W-1:0] start;
    logic [GCL_OFF_W-1:0] off;

    assign start = place_pos[s].start;
    assign off   = place_pos[s].off;

    // the entry start is the cycle start plus a signed offset of 35 bits
    always_ff @(posedge clk) begin
      cycle_low_q <= {1'b0, change_time_i[31:0]} - {1'b0, start[31:0]};
      gap_low_q <= {2'b0, change_time_i[31:0]} - {2'b0, start[31:0]} - {2'b0, off[31:0]};
      gap_high_q <= {1'b0, change_time_i[63:32]} - {1'b0, start[63:32]};
      off_high_q <= off[GCL_OFF_W-1:32];
      cycle_gap_q <= gcl_clip_diff(
          {gap_high_q[32], gap_high_q} - 34'(cycle_low_q[32]), cycle_low_q[31:0]
      );
      gap_q <= gcl_clip_diff(
          {gap_high_q[32], gap_high_q} - {{31{off_high_q[2]}}, off_high_q} +
              {{32{gap_low_q[33]}}, gap_low_q[33:32]},
          gap_low_q[31:0]
      );
      started_q <= (start == current_i.start);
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

  // Kept events are the oldest waiting ones, and the walker resumes past the
  // newest of them, else past the last event fired, else it replays from the
  // entry in force. Events in the queue and in the take stages are dropped
  // and walked again. A slot counts only once its compare is known, as its
  // check then follows its own event. An event fired in the last two cycles
  // takes the check of its slot, which still follows it while the check of
  // the copy catches up. The choice leaves out an event firing in this
  // cycle, which keeps the event compares off the restart place. Such an
  // event that is not kept lies past the change, and the walker gives
  // nothing in its place.
  logic [NSLOT-1:0][SLOT_W-1:0] ring;
  logic [NSLOT-1:0] keep_run;
  logic keep_all;
  logic [NSLOT-1:0] kept;
  logic [NSLOT-1:0] slot_ok;
  logic fired_ok;
  gcl_pos_t resume_place;

  assign slot_ok = place_ok[NSLOT-1:0];

  always_comb begin
    for (int k = 0; k < NSLOT; k++) begin
      ring[k] = head_q + SLOT_W'(k);
    end
    keep_all = 1'b1;
    for (int k = 0; k < NSLOT; k++) begin
      keep_all = keep_all && slot_valid_q[ring[k]] && slot_known[ring[k]] && slot_ok[ring[k]];
      keep_run[k] = keep_all;
    end
    kept = '0;
    resume_place = fired_pos_q;
    for (int k = 0; k < NSLOT; k++) begin
      if (keep_run[k]) begin
        resume_place = slot_q[ring[k]].pos;
        if (!((k == 0) && hold_fire)) begin
          kept[ring[k]] = 1'b1;
        end
      end
    end
    fired_ok = fired_valid_q && (fired_pos_q.bank == oper_bank_i) &&
        ((fired_recent_q == '0) ? place_ok[FIRED] : slot_ok[fired_slot_q]);
    resume_emit_o = !keep_run[0] && !fired_ok;
  end

  // the entry in force comes from the gate event compares, so it takes the
  // last multiplexer
  assign resume_pos_o = resume_emit_o ? current_i : resume_place;

  // ===========================================================================
  // Take and queue
  // ===========================================================================

  // An event is taken only while the queue has room for it behind the events
  // in the take stages, and never in a truncation, which restarts the walker.
  assign room = (32'(queue_count) + 32'(take_valid_q) + 32'(calc_valid_q)) < GCL_HOLD_QUEUE;

  assign ev_ready_o = (room && pace_ok && !(replay_q && !(ev_held_q && !passed_q))) || pass_over;
  assign consume = ev_valid_i && ev_ready_o && !cut_i;
  assign take = consume && !pass_over;
  assign take_hold = take && (ev_op_i != GCL_OP_SET);

  assign queue_flush = cut_i || realign_start_i;
  assign queue_in = '{
          due: {calc_high_q - 32'(calc_borrow_q), calc_low_q},
          set: calc_set_q,
          pos: calc_pos_q
      };

  sdr_fifo_ram #(
      .T    (gcl_hold_t),
      .DEPTH(GCL_HOLD_QUEUE)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (queue_flush),
      .in_valid_i (calc_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(|slot_load),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // the oldest free slot takes the queue head
  always_comb begin
    slot_count = '0;
    for (int s = 0; s < NSLOT; s++) begin
      slot_count = slot_count + (SLOT_W + 1)'(slot_valid_q[s]);
    end
  end

  assign fill = head_q + SLOT_W'(slot_count);

  for (genvar s = 0; s < NSLOT; s++) begin : g_load
    assign slot_load[s] = queue_valid && !slot_valid_q[s] && (fill == SLOT_W'(s)) && !queue_flush;
  end

  assign empty = (slot_valid_q == '0) && !queue_valid && !take_valid_q && !calc_valid_q;

  // ===========================================================================
  // Level
  // ===========================================================================

  // Like the gates, the hold level changes in the cycle of its event. A
  // takeover releases a hold that the old list raised, because the new list
  // may have no release of its own, and keeps one the new list has raised.
  // No event fires in the cycle of a time step, whose compare mixes the
  // stepped time with the one before it. The realignment then finds the
  // level at the new time.
  assign hold_fire = slot_valid_q[head_q] && slot_known[head_q] && slot_due[head_q] &&
      !realign_start_i;
  assign hold_level = hold_fire ? slot_q[head_q].set : hold_level_q;
  assign hold_source = hold_fire ? slot_q[head_q].pos.bank : hold_source_q;
  assign fired_bank = hold_fire ? slot_q[head_q].pos.bank : fired_pos_q.bank;
  assign hold_drop = drop_i || (takeover_i && (hold_source == oper_bank_i));
  assign hold_now = hold_drop ? 1'b0 : hold_level;

  // the next event is known to lie ahead, or nothing waits, and the walker
  // is the largest advance ahead, the queue is full or the walker is idle
  logic head_settled;
  logic walk_settled;

  assign head_settled = (slot_valid_q[head_q] && slot_known[head_q] && !slot_due[head_q]) || empty;
  assign walk_settled = (last_valid_q && ahead_known && !ahead_due) || !room ||
      (!ev_valid_i && !walk_busy_i && !take_valid_q && !calc_valid_q);
  assign settled_o = head_settled && walk_settled;

  // ===========================================================================
  // Event pipeline and level
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q   <= 1'b0;
      hold_out_q     <= 1'b0;
      hold_source_q  <= 1'b0;
      slot_valid_q   <= '0;
      head_q         <= '0;
      take_valid_q   <= 1'b0;
      calc_valid_q   <= 1'b0;
      ev_held_q      <= 1'b0;
      last_valid_q   <= 1'b0;
      replay_q       <= 1'b0;
      fired_valid_q  <= 1'b0;
      fired_recent_q <= '0;
    end else begin
      fired_recent_q <= {fired_recent_q[0], hold_fire};
      ev_held_q      <= ev_valid_i && !ev_ready_o && !walk_restart_i && !walk_stop_i;
      take_valid_q   <= take_hold;
      calc_valid_q   <= take_valid_q;
      if (consume) begin
        last_valid_q <= 1'b1;
      end
      if (walk_restart_i || walk_stop_i) begin
        last_valid_q <= 1'b0;
      end
      slot_valid_q <= slot_valid_q | slot_load;
      if (hold_fire) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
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
      // rest with the queue and the take stages, which the walker gives
      // again.
      if (cut_i) begin
        slot_valid_q <= kept;
        take_valid_q <= 1'b0;
        calc_valid_q <= 1'b0;
        replay_q     <= !keep_run[0] && !fired_ok && (fired_valid_q || hold_fire);
      end

      // the output holds its value through a realignment
      if (!realign_i) begin
        hold_out_q <= hold_now;
      end

      if (realign_start_i) begin
        slot_valid_q  <= '0;
        head_q        <= '0;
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

  // The advance is registered ahead of the subtraction, because it comes
  // through the bank multiplexers.
  always_ff @(posedge clk) begin
    if (consume) begin
      last_at_q <= ev_at_i;
    end
    if (take_hold) begin
      take_at_q  <= ev_at_i;
      take_pos_q <= ev_pos_i;
      take_adv_q <= adv;
      take_set_q <= (ev_op_i == GCL_OP_HOLD);
    end
    if (take_valid_q) begin
      calc_high_q <= take_at_q[63:32];
      {calc_borrow_q, calc_low_q} <= {1'b0, take_at_q[31:0]} - {1'b0, take_adv_q};
      calc_pos_q <= take_pos_q;
      calc_set_q <= take_set_q;
    end
    for (int s = 0; s < NSLOT; s++) begin
      if (slot_load[s]) begin
        slot_q[s] <= queue_head;
      end
    end
    if (hold_fire) begin
      fired_pos_q  <= slot_q[head_q].pos;
      fired_slot_q <= head_q;
    end
    if (cut_i) begin
      replay_ref_q <= hold_fire ?
          entry_order(slot_q[head_q].pos.start[ORDER_W-1:0], slot_q[head_q].pos.off[ORDER_W-1:0]) :
          entry_order(fired_pos_q.start[ORDER_W-1:0], fired_pos_q.off[ORDER_W-1:0]);
    end
  end

  assign hold_o = realign_i ? hold_out_q : hold_now;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) calc_valid_q |-> queue_ready)
  else $error("sdr_gcl_hold: hold event queue full");

  a_slot_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_load & slot_valid_q) == '0)
  else $error("sdr_gcl_hold: event loaded into a full slot");

  a_slot_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_load))
  else $error("sdr_gcl_hold: two slots loaded in one cycle");

  for (genvar k = 1; k < NSLOT; k++) begin : g_order
    a_slot_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid_q[SLOT_W'(head_q + SLOT_W'(k))] |->
            slot_valid_q[SLOT_W'(head_q + SLOT_W'(k - 1))])
    else $error("sdr_gcl_hold: slot valid behind a free one");
  end

  a_advance_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid_q |-> (take_adv_q <= 32'(GCL_MAX_ADVANCE)))
  else $error("sdr_gcl_hold: advance above the limit");
`endif

endmodule
