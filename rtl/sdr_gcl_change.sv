// =============================================================================
// sdr_gcl_change.sv : config change and cycle start after a step
// =============================================================================

module sdr_gcl_change
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic        [SDR_TIME_W-1:0] sched_i,
    input  logic                         step_i,
    // schedule time plus the config-change lead, a few cycles old
    input  logic        [SDR_TIME_W-1:0] sched_lead_i,
    // commit: latch, and done with its reference time
    input  logic                         latch_i,
    input  logic                         done_i,
    input  logic        [SDR_TIME_W-1:0] done_ref_i,
    input  gcl_params_t                  admin_i,
    input  logic                         written_i,
    input  logic                         cancel_i,
    // takeover event fired, refill finished, walkers restarted after a step
    input  logic                         takeover_i,
    input  logic                         refill_done_i,
    input  logic                         realign_walk_i,
    output gcl_params_t                  oper_o,
    output logic                         oper_bank_o,
    output logic                         pending_o,
    output logic        [SDR_TIME_W-1:0] change_time_o,
    output logic                         known_o,
    output logic                         refill_o,
    output logic                         change_known_o,
    output logic                         gate_change_o,
    // close cap from commit done until the takeover
    output logic                         cap_valid_o,
    output logic        [SDR_TIME_W-1:0] cap_o,
    output logic                         cap_exact_o,
    // start of the cycle in force after a step, and a late copy of the step
    output logic                         realign_ready_o,
    output logic        [SDR_TIME_W-1:0] cycle_start_o,
    output logic                         step_late_o
);

  typedef enum logic [2:0] {
    CHG_NONE,
    CHG_LATCHED,
    CHG_COMPUTE,
    CHG_KNOWN,
    CHG_REFILL
  } chg_state_e;

  typedef enum logic [2:0] {
    CC_IDLE,
    CC_CHANGE,
    CC_POSITION,
    CC_START_LOW,
    CC_START_HIGH
  } cc_use_e;

  chg_state_e chg_q;
  logic pending_q;
  logic [SDR_TIME_W-1:0] tc_q;
  logic cap_valid_q;
  logic [SDR_TIME_W-1:0] cap_q;
  gcl_params_t oper_q;
  logic oper_bank_q;

  cc_use_e cc_use_q;
  logic cc_start;
  logic [SDR_SEC_W-1:0] cc_sec;
  logic [SDR_NS_W-1:0] cc_ns;
  logic [31:0] cc_cycle;
  logic [SDR_TIME_W-1:0] cc_ref;
  logic cc_done;
  logic [SDR_TIME_W-1:0] cc_change;
  logic [SDR_TIME_W-1:0] pos_ref_q;
  logic [1:0] step_delay_q;
  logic [SDR_TIME_W-1:0] step_ref_q;

  logic takeover;
  logic want_change;
  logic recompute;
  logic change_known;
  logic change_want_q;
  logic stale_q;
  logic cc_free;
  logic change_start;

  assign takeover = takeover_i && (chg_q == CHG_KNOWN);
  assign want_change = (chg_q == CHG_LATCHED) && done_i;
  assign recompute = realign_walk_i && stale_q && (chg_q == CHG_KNOWN || chg_q == CHG_COMPUTE);
  assign change_known = cc_done && (cc_use_q == CC_CHANGE) && (chg_q == CHG_COMPUTE);

  // A change time waits while the unit finds the cycle in force after a
  // step, because a start would discard that search and leave the
  // realignment without its result. The cap holds its reference time.
  assign cc_free = !step_i && (cc_use_q == CC_IDLE || cc_use_q == CC_CHANGE);
  assign change_start = change_want_q && cc_free;

  // ===========================================================================
  // Change time unit
  // ===========================================================================

  // One unit serves the change time and, after a time step, the cycle start
  // in force. The position comes first, then a change time that waits.

  sdr_gate_cc u_cc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (cc_start),
      .base_sec_i(cc_sec),
      .base_ns_i (cc_ns),
      .cycle_i   (cc_cycle),
      .ref_i     (cc_ref),
      .busy_o    (),
      .done_o    (cc_done),
      .change_o  (cc_change)
  );

  always_comb begin
    cc_start = 1'b0;
    cc_sec = admin_i.base_sec;
    cc_ns = admin_i.base_ns;
    cc_cycle = admin_i.cycle;
    cc_ref = done_ref_i;
    if (step_i && oper_q.enable) begin
      cc_start = 1'b1;
      cc_sec = oper_q.base_sec;
      cc_ns = oper_q.base_ns;
      cc_cycle = oper_q.cycle;
      cc_ref = sched_i;
    end else if (change_start) begin
      cc_start = 1'b1;
      cc_ref   = cap_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_use_q <= CC_IDLE;
      pos_ref_q <= '0;
      step_delay_q <= '0;
      step_ref_q <= '0;
    end else begin
      // the schedule time after the step plus the lead, for a pending change
      step_delay_q <= {step_delay_q[0], step_i};
      if (step_delay_q[1]) begin
        step_ref_q <= sched_lead_i;
      end

      if (step_i && oper_q.enable) begin
        cc_use_q  <= CC_POSITION;
        pos_ref_q <= sched_i;
      end else if (change_start) begin
        cc_use_q <= CC_CHANGE;
      end else if (cc_done && cc_use_q == CC_POSITION) begin
        cc_use_q <= CC_START_LOW;
      end else if (cc_use_q == CC_START_LOW) begin
        cc_use_q <= CC_START_HIGH;
      end else if (cc_use_q == CC_START_HIGH) begin
        cc_use_q <= CC_IDLE;
      end else if (cc_done) begin
        cc_use_q <= CC_IDLE;
      end
    end
  end

  // ===========================================================================
  // Cycle in force after a step
  // ===========================================================================

  // The cycle in force starts at the boundary found, or one cycle earlier
  // when that boundary is still ahead of the reference.
  logic [SDR_TIME_W-1:0] boundary_q;
  logic [31:0] back_low_q;
  logic back_borrow_q;
  logic [31:0] start_low_q;
  logic start_same_q;

  always_ff @(posedge clk) begin
    if (cc_done && cc_use_q == CC_POSITION) begin
      boundary_q <= cc_change;
      start_low_q <= cc_change[31:0] ^ pos_ref_q[31:0];
      {back_borrow_q, back_low_q} <= {1'b0, cc_change[31:0]} - {1'b0, oper_q.cycle};
    end
    if (cc_use_q == CC_START_LOW) begin
      start_same_q <= (start_low_q == '0) && (boundary_q[63:32] == pos_ref_q[63:32]);
    end
  end

  assign cycle_start_o = start_same_q ? boundary_q :
      {boundary_q[63:32] - 32'(back_borrow_q), back_low_q};
  assign realign_ready_o = (cc_use_q == CC_START_HIGH);
  assign step_late_o = step_delay_q[1];

  // ===========================================================================
  // Close cap
  // ===========================================================================

  // The close cap holds R until the change time is known, then Tc. A Tc
  // 2^62 ns or more past R is given as R + 2^62, which lies beyond every
  // time to close and keeps the cap less than 2^63 ns ahead of the schedule
  // time, as the close search takes the sign of the modular difference.
  logic cap_check_q;
  logic cap_exact_q;
  logic [31:0] cap_high_q;
  logic cap_borrow_q;
  logic cap_far;
  logic [SDR_TIME_W-1:0] cap_known;

  always_ff @(posedge clk) begin
    if (change_known) begin
      cap_high_q   <= cc_change[63:32] - cap_q[63:32];
      cap_borrow_q <= (cc_change[31:0] < cap_q[31:0]);
    end
  end

  // the high word of Tc - R, cap_high_q less the borrow, is 2^30 or more
  assign cap_far   = (cap_high_q[31:30] != '0) && !(cap_borrow_q && (cap_high_q == 32'h4000_0000));
  assign cap_known = cap_far ? {cap_q[63:62] + 2'd1, cap_q[61:0]} : tc_q;

  // ===========================================================================
  // Change sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chg_q <= CHG_NONE;
      pending_q <= 1'b0;
      tc_q <= '0;
      cap_valid_q <= 1'b0;
      cap_q <= '0;
      oper_q <= GCL_PARAMS_RESET;
      oper_bank_q <= 1'b0;
      change_want_q <= 1'b0;
      stale_q <= 1'b0;
      cap_check_q <= 1'b0;
      cap_exact_q <= 1'b0;
    end else begin
      cap_check_q <= change_known;
      if (change_start) begin
        change_want_q <= 1'b0;
      end

      // A step makes a change under way stale, including one whose commit
      // was done up to two cycles before the step reached this engine.
      if (step_i && (chg_q == CHG_COMPUTE || chg_q == CHG_KNOWN)) begin
        stale_q <= 1'b1;
      end
      if (want_change && (step_i || step_delay_q[0] || step_delay_q[1])) begin
        stale_q <= 1'b1;
      end

      if (takeover) begin
        oper_q <= admin_i;
        oper_bank_q <= !oper_bank_q;
        chg_q <= CHG_REFILL;
        cap_valid_q <= 1'b0;
        cap_exact_q <= 1'b0;
        change_want_q <= 1'b0;
        stale_q <= 1'b0;
      end else if (cancel_i && (chg_q != CHG_REFILL) && (chg_q != CHG_NONE)) begin
        chg_q <= CHG_NONE;
        pending_q <= 1'b0;
        cap_valid_q <= 1'b0;
        cap_exact_q <= 1'b0;
        change_want_q <= 1'b0;
        stale_q <= 1'b0;
      end else begin
        unique case (chg_q)
          CHG_NONE: begin
            if (latch_i && written_i) begin
              chg_q <= CHG_LATCHED;
              pending_q <= 1'b1;
            end
          end
          CHG_LATCHED: begin
            if (done_i) begin
              chg_q <= CHG_COMPUTE;
              cap_valid_q <= 1'b1;
              cap_q <= done_ref_i;
              change_want_q <= 1'b1;
            end
          end
          CHG_COMPUTE: begin
            if (change_known) begin
              chg_q <= CHG_KNOWN;
              tc_q  <= cc_change;
            end
          end
          CHG_KNOWN: begin
            if (cap_check_q) begin
              cap_q <= cap_known;
              cap_exact_q <= 1'b1;
            end
          end
          CHG_REFILL: begin
            if (refill_done_i) begin
              chg_q <= CHG_NONE;
              pending_q <= 1'b0;
            end
          end
          default: begin
          end
        endcase

        // a time step recomputes a pending change time from the new time
        if (recompute) begin
          chg_q <= CHG_COMPUTE;
          cap_q <= step_ref_q;
          cap_exact_q <= 1'b0;
          change_want_q <= 1'b1;
          stale_q <= 1'b0;
        end
      end
    end
  end

  assign oper_o = oper_q;
  assign oper_bank_o = oper_bank_q;
  assign pending_o = pending_q;
  assign change_time_o = tc_q;
  assign known_o = (chg_q == CHG_KNOWN);
  assign refill_o = (chg_q == CHG_REFILL);
  assign change_known_o = change_known;
  assign gate_change_o = takeover;
  assign cap_valid_o = cap_valid_q;
  assign cap_o = cap_q;
  assign cap_exact_o = known_o && cap_exact_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pending_state :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q == (chg_q != CHG_NONE))
  else $error("sdr_gcl_change: PENDING out of step with the change state");

  a_position_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cc_use_q == CC_POSITION) && !step_i |-> !cc_start)
  else $error("sdr_gcl_change: cycle start search discarded");

  a_cap_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_valid_q |-> (chg_q == CHG_COMPUTE || chg_q == CHG_KNOWN))
  else $error("sdr_gcl_change: close cap without a change under way");

  int refill_cycles;

  always_ff @(posedge clk) begin
    refill_cycles <= (chg_q == CHG_REFILL) ? refill_cycles + 1 : 0;
  end

  a_refill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) refill_cycles < 1024)
  else $error("sdr_gcl_change: refill over 1,024 cycles");
`endif

endmodule
