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
    output logic                        ev_ready_o,
    input  logic                        walk_restart_i,
    input  logic                        walk_stop_i,
    input  logic                        walk_busy_i,
    // truncation, realignment and takeover to a disabled list
    input  logic                        cut_i,
    input  logic                        realign_i,
    input  logic                        realign_start_i,
    input  logic                        realign_walk_i,
    input  logic                        seek_done_i,
    input  logic                        seek_hold_seen_i,
    input  logic                        seek_hold_set_i,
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
  logic hold_skip_q;
  logic hold_first_q;
  logic hold_level_q;
  logic hold_out_q;
  logic hold_fire;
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

  assign ev_ready_o = !hold_valid_q && !hold_take_q && !hold_calc_q && pace_due;
  assign take = ev_valid_i && ev_ready_o;
  assign hold_load = hold_calc_q;

  // like the gates, the hold level changes in the cycle of its event
  assign hold_fire = hold_valid_q && hold_known && hold_due && !(hold_skip_q && hold_first_q);
  assign hold_now = drop_i ? 1'b0 : hold_fire ? hold_set_q : hold_level_q;

  // the next event is known to lie ahead, or the walker has nothing to give
  assign settled_o = (hold_valid_q && hold_known && !hold_due) ||
      (!hold_valid_q && !hold_take_q && !hold_calc_q && pace_known && !pace_due) ||
      (!hold_valid_q && !hold_take_q && !hold_calc_q && !ev_valid_i && !walk_busy_i);

  // ===========================================================================
  // Event pipeline and level
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_level_q <= 1'b0;
      hold_out_q   <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_take_q  <= 1'b0;
      hold_calc_q  <= 1'b0;
      hold_skip_q  <= 1'b0;
      hold_first_q <= 1'b0;
      pace_valid_q <= 1'b0;
    end else begin
      pace_valid_q <= ev_valid_i && !ev_ready_o && !walk_restart_i && !walk_stop_i;
      hold_take_q  <= take && (ev_op_i != GCL_OP_SET);
      hold_calc_q  <= hold_take_q;
      if (hold_calc_q) begin
        hold_valid_q <= 1'b1;
        hold_first_q <= 1'b1;
      end
      if (hold_valid_q && hold_known) begin
        hold_first_q <= 1'b0;
        if (hold_due) begin
          hold_valid_q <= 1'b0;
          if (!(hold_skip_q && hold_first_q)) begin
            hold_level_q <= hold_set_q;
          end
        end else if (hold_first_q) begin
          hold_skip_q <= 1'b0;
        end
      end

      // After a truncation the walker gives the entry in force again, and
      // that first event is dropped when it is already due.
      if (cut_i) begin
        hold_valid_q <= 1'b0;
        hold_take_q  <= 1'b0;
        hold_calc_q  <= 1'b0;
        hold_skip_q  <= 1'b1;
      end

      // the output holds its value through a realignment
      if (!realign_i) begin
        hold_out_q <= hold_now;
      end

      if (drop_i) begin
        hold_level_q <= 1'b0;
      end

      if (realign_start_i) begin
        hold_valid_q <= 1'b0;
        hold_take_q  <= 1'b0;
        hold_calc_q  <= 1'b0;
      end else if (realign_walk_i) begin
        hold_skip_q <= 1'b0;
        // the last hold or release of the entries passed by the seek
        if (seek_done_i && seek_hold_seen_i) begin
          hold_level_q <= seek_hold_set_i;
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
