// =============================================================================
// sdr_gcl_gate.sv : gate event queue and truncation of one port
// =============================================================================

module sdr_gcl_gate
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic       [     SDR_TIME_W-1:0] sched_i,
    input  logic                             step_i,
    // gate walker events
    input  logic                             ev_valid_i,
    input  gcl_event_t                       ev_i,
    output logic                             ev_ready_o,
    input  logic                             walk_busy_i,
    // oper list and the change under way
    input  logic                             oper_bank_i,
    input  logic                             oper_enable_i,
    input  logic       [SDR_NUM_CLASSES-1:0] oper_gates_i,
    input  logic       [               31:0] oper_cycle_i,
    input  logic       [               31:0] oper_ext_i,
    input  logic       [     SDR_TIME_W-1:0] change_time_i,
    input  logic                             change_known_i,
    input  logic                             cancel_known_i,
    input  logic                             cancel_i,
    input  logic                             realign_i,
    input  logic                             realign_start_i,
    // walkers restarted after a step, at the start of the cycle in force
    input  logic                             realign_walk_i,
    input  gcl_pos_t                         realign_pos_i,
    // gate state, the entry in force, and the takeover and cycle start events
    output logic       [SDR_NUM_CLASSES-1:0] open_o,
    output logic       [SDR_NUM_CLASSES-1:0] gates_o,
    output logic       [SDR_NUM_CLASSES-1:0] opened_o,
    output gcl_pos_t                         current_o,
    output logic       [      GCL_IDX_W-1:0] current_idx_o,
    output logic       [               31:0] current_off_o,
    output logic       [     SDR_TIME_W-1:0] current_at_o,
    output logic                             takeover_o,
    output logic                             cycle_start_o,
    output logic                             settled_o,
    // truncation: apply, a cancel, and the place the walker resumes from
    output logic                             cut_o,
    output logic                             cut_cancel_o,
    output gcl_pos_t                         resume_pos_o,
    output logic                             walk_change_o
);

  localparam int unsigned NCLS = SDR_NUM_CLASSES;

  typedef enum logic [1:0] {
    CUT_IDLE,
    CUT_LOW,
    CUT_HIGH,
    CUT_APPLY
  } cut_state_e;

  logic [NCLS-1:0] gates_q;
  logic [NCLS-1:0] gates_prev_q;
  gcl_pos_t current_q;
  logic [SDR_TIME_W-1:0] current_at_q;
  logic [1:0] rebase_q;
  logic [31:0] rebase_low_q;
  logic rebase_carry_q;

  // ===========================================================================
  // Event slots
  // ===========================================================================

  // Two slots in a ring, each with its own compare, so two events a few ns
  // apart (an entry cut short at a cycle end or change time) both land on
  // their exact cycle.

  gcl_event_t [1:0] slot_q;
  logic [1:0] slot_valid_q;
  logic head_q;
  logic [1:0] slot_load;
  logic [1:0] slot_due;
  logic [1:0] slot_known;
  logic fire_first;
  logic fire_second;
  logic [NCLS-1:0] fired_gates;
  gcl_pos_t fired_pos;
  logic [SDR_TIME_W-1:0] fired_at;
  logic cut_busy;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    sdr_gcl_due u_due (
        .clk    (clk),
        .rst_n  (rst_n),
        .sched_i(sched_i),
        .valid_i(slot_valid_q[s]),
        .load_i (slot_load[s]),
        .at_i   (slot_q[s].at),
        .known_o(slot_known[s]),
        .due_o  (slot_due[s])
    );
  end

  assign fire_first = slot_valid_q[head_q] && slot_due[head_q] && !step_i;
  assign fire_second = fire_first && slot_valid_q[!head_q] && slot_due[!head_q];
  assign fired_gates = fire_second ? slot_q[!head_q].gates : slot_q[head_q].gates;
  assign fired_pos = fire_second ? slot_q[!head_q].pos : slot_q[head_q].pos;
  assign fired_at = fire_second ? slot_q[!head_q].at : slot_q[head_q].at;
  assign current_o = fire_first ? fired_pos : current_q;
  assign takeover_o = fire_first && (slot_q[head_q].pos.takeover ||
                                     (fire_second && slot_q[!head_q].pos.takeover));
  assign cycle_start_o = fire_first && (slot_q[head_q].pos.off == '0 ||
                                        (fire_second && slot_q[!head_q].pos.off == '0));

  // the tail slot takes a new event when it was free at the start of the cycle
  logic tail;

  assign tail = slot_valid_q[head_q] ? !head_q : head_q;
  assign ev_ready_o = !slot_valid_q[tail] && !cut_busy;
  assign slot_load[0] = ev_valid_i && ev_ready_o && !tail;
  assign slot_load[1] = ev_valid_i && ev_ready_o && tail;

  // the next event is known to lie ahead, or the walker has nothing to give
  assign settled_o = (slot_valid_q[head_q] && slot_known[head_q] && !slot_due[head_q]) ||
      (!slot_valid_q[head_q] && !ev_valid_i && !walk_busy_i);

  // ===========================================================================
  // Truncation at a known change time or a cancel
  // ===========================================================================

  // When the change time becomes known, queued events at or after it, and a
  // cycle start that the extension stretches over, are dropped, and the gate
  // walker resumes behind the last event kept. A cancel drops the events of
  // the new list.

  cut_state_e cut_q;
  logic cut_want_q;
  logic cut_cancel_q;
  logic [1:0][31:0] cut_low_q;
  logic [1:0] cut_borrow_q;
  logic [1:0] cut_drop_q;
  logic [1:0][GCL_OFF_W-1:0] cut_gap;
  logic walk_change_q;

  assign cut_busy = (cut_q != CUT_IDLE);

  for (genvar s = 0; s < 2; s++) begin : g_cut
    assign cut_gap[s] = gcl_clip_diff(
        gcl_high_diff(change_time_i[63:32], slot_q[s].at[63:32], cut_borrow_q[s]), cut_low_q[s]
    );
  end

  logic [1:0] kept;
  logic keep_head;
  logic keep_tail;

  always_comb begin
    keep_head     = slot_valid_q[head_q] && !cut_drop_q[head_q];
    keep_tail     = keep_head && slot_valid_q[!head_q] && !cut_drop_q[!head_q];
    kept          = '0;
    kept[head_q]  = keep_head;
    kept[!head_q] = keep_tail;
    resume_pos_o  = keep_tail ? slot_q[!head_q].pos : keep_head ? slot_q[head_q].pos : current_o;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_q <= CUT_IDLE;
      cut_want_q <= 1'b0;
      cut_cancel_q <= 1'b0;
      cut_drop_q <= '0;
      walk_change_q <= 1'b0;
    end else begin
      unique case (cut_q)
        CUT_IDLE: begin
          if (cut_want_q && !realign_i) begin
            cut_q <= CUT_LOW;
            cut_want_q <= 1'b0;
          end
        end
        CUT_LOW:  cut_q <= CUT_HIGH;
        CUT_HIGH: cut_q <= CUT_APPLY;
        default:  cut_q <= CUT_IDLE;
      endcase

      // a step abandons a truncation, and the change time is recomputed
      if (step_i) begin
        cut_q <= CUT_IDLE;
      end

      // drop at or after Tc, or a cycle start B_j with Tc - B_j below both
      // the cycle time and the extension
      if (cut_q == CUT_HIGH) begin
        for (int s = 0; s < 2; s++) begin
          if (cut_cancel_q) begin
            cut_drop_q[s] <= (slot_q[s].pos.bank != oper_bank_i);
          end else begin
            cut_drop_q[s] <= gcl_le(cut_gap[s], '0) ||
                ((slot_q[s].pos.bank == oper_bank_i) && slot_q[s].pos.wrap &&
                 !gcl_le(GCL_OFF_W'(oper_cycle_i), cut_gap[s]) &&
                 !gcl_le(GCL_OFF_W'(oper_ext_i), cut_gap[s]));
          end
        end
      end

      // a known change or a cancel waits for a realignment to end
      if (change_known_i || cancel_known_i) begin
        cut_want_q   <= 1'b1;
        cut_cancel_q <= !change_known_i;
      end else if (cancel_i) begin
        cut_want_q <= 1'b0;
      end
      if (realign_start_i) begin
        cut_want_q <= 1'b0;
      end

      if (cut_q == CUT_APPLY) begin
        walk_change_q <= !cut_cancel_q;
      end
      if (takeover_o || realign_start_i || cancel_i) begin
        walk_change_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      {cut_borrow_q[s], cut_low_q[s]} <= {1'b0, change_time_i[31:0]} - {1'b0, slot_q[s].at[31:0]};
    end
  end

  assign cut_o = (cut_q == CUT_APPLY);
  assign cut_cancel_o = cut_cancel_q;
  assign walk_change_o = walk_change_q;

  // ===========================================================================
  // Gate state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      head_q <= 1'b0;
      gates_q <= '1;
      gates_prev_q <= '1;
      current_q <= '0;
      current_at_q <= '0;
      rebase_q <= '0;
    end else begin
      gates_prev_q <= gates_q;

      if (fire_first) begin
        gates_q <= fired_gates;
        current_q <= fired_pos;
        current_at_q <= fired_at;
        slot_valid_q[head_q] <= 1'b0;
        if (fire_second) begin
          slot_valid_q[!head_q] <= 1'b0;
        end else begin
          head_q <= !head_q;
        end
      end
      for (int s = 0; s < 2; s++) begin
        if (slot_load[s]) begin
          slot_valid_q[s] <= 1'b1;
        end
      end
      if (cut_q == CUT_APPLY) begin
        for (int s = 0; s < 2; s++) begin
          if (!kept[s] && !(fire_first && (s == int'(head_q)))) begin
            slot_valid_q[s] <= 1'b0;
          end
        end
      end

      // realignment with all gates closed, or those of a disabled list
      if (realign_start_i) begin
        slot_valid_q <= '0;
        gates_q <= oper_enable_i ? '0 : oper_gates_i;
      end

      // The entry in force moves to the place the walkers restart from, so
      // that a truncation before the first event after a step resumes there
      // and not at the entry in force before the step. Its start time
      // follows two cycles later, long before the close search reads it.
      rebase_q <= {rebase_q[0], realign_walk_i && !realign_start_i};
      if (realign_walk_i && !realign_start_i) begin
        current_q <= realign_pos_i;
      end
      if (rebase_q[1]) begin
        current_at_q <= {
          current_q.start[63:32] + 32'(current_q.off[GCL_OFF_W-1:32]) + 32'(rebase_carry_q),
          rebase_low_q
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rebase_q[0]) begin
      {rebase_carry_q, rebase_low_q} <= {1'b0, current_q.start[31:0]} + {1'b0, current_q.off[31:0]};
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (slot_load[s]) begin
        slot_q[s] <= ev_i;
      end
    end
  end

  // the gate state changes in the cycle of the event, ahead of its register
  assign open_o = (realign_i || step_i) ? '0 : fire_first ? fired_gates : gates_q;
  assign gates_o = gates_q;
  assign opened_o = gates_q & ~gates_prev_q;
  assign current_idx_o = current_q.idx;
  assign current_off_o = current_q.off[31:0];
  assign current_at_o = current_at_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_valid_q[!head_q] |-> slot_valid_q[head_q])
  else $error("sdr_gcl_gate: tail slot without head");

  a_slot_time_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      &slot_valid_q |-> (slot_q[head_q].at <= slot_q[!head_q].at))
  else $error("sdr_gcl_gate: queued events out of time order");

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_load & slot_valid_q) == '0)
  else $error("sdr_gcl_gate: event loaded into a full slot");
`endif

endmodule
