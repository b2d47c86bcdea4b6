// =============================================================================
// sdr_gcl_close.sv : close search and time to close per class
// =============================================================================

module sdr_gcl_close
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [     SDR_TIME_W-1:0]                sched_i,
    // registered gate state and the classes it opened this cycle
    input  logic [SDR_NUM_CLASSES-1:0]                gates_i,
    input  logic [SDR_NUM_CLASSES-1:0]                opened_i,
    // search walker restarted from the entry in force
    input  logic                                      restart_i,
    input  logic                                      reset_all_i,
    input  logic                                      ev_valid_i,
    input  logic [     SDR_TIME_W-1:0]                ev_at_i,
    input  logic [SDR_NUM_CLASSES-1:0]                ev_gates_i,
    input  logic [                1:0]                ev_op_i,
    output logic                                      ev_ready_o,
    // no close ahead (disabled list), and the cap of a config change
    input  logic                                      endless_i,
    input  logic                                      cap_valid_i,
    input  logic [     SDR_TIME_W-1:0]                cap_i,
    input  logic [               31:0]                limit_i,
    output logic [SDR_NUM_CLASSES-1:0][SDR_TTC_W-1:0] ttc_o,
    output logic [SDR_NUM_CLASSES-1:0]                hold_close_o
);

  localparam int unsigned NCLS = SDR_NUM_CLASSES;
  // one round of the time-to-close pipeline and its three stages
  localparam int unsigned SETTLE = NCLS + 4;

  // ===========================================================================
  // Search state
  // ===========================================================================

  // A tracked class is open in every entry the search has met, so its close
  // is no earlier than the coverage. A waiting class keeps the bound it had
  // before a restart until the new search passes the snapshot.

  logic [NCLS-1:0][SDR_TIME_W-1:0] close_q;
  logic [NCLS-1:0] found_q;
  logic [NCLS-1:0] hold_q;
  logic [NCLS-1:0] track_q;
  logic [NCLS-1:0] wait_q;
  logic [SDR_TIME_W-1:0] cover_q;
  logic [SDR_TIME_W-1:0] snap_q;

  // event in two steps: accept, then compare with the snapshot
  logic take_q;
  logic [SDR_TIME_W-1:0] ev_at_q;
  logic [NCLS-1:0] ev_gates_q;
  logic ev_hold_q;
  logic snap_borrow_q;
  // only the sign of the high word is needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] snap_high;
  /* verilator lint_on UNUSEDSIGNAL */
  logic caught;

  // coverage ahead of now
  logic [31:0] ahead_low_q;
  logic ahead_borrow_q;
  logic [31:0] cover_high_q;
  logic [31:0] now_high_q;
  logic [GCL_OFF_W-1:0] ahead_q;
  logic ahead_known_q;
  logic searching;

  assign searching = |(track_q | wait_q);
  assign ev_ready_o = searching && !take_q && !restart_i && !reset_all_i && ahead_known_q &&
      $signed(
      ahead_q
  ) < $signed(
      GCL_OFF_W'(limit_i)
  );

  always_ff @(posedge clk) begin
    {ahead_borrow_q, ahead_low_q} <= {1'b0, cover_q[31:0]} - {1'b0, sched_i[31:0]};
    cover_high_q <= cover_q[63:32];
    now_high_q <= sched_i[63:32];
    ahead_q <= gcl_clip(cover_high_q - now_high_q - 32'(ahead_borrow_q), ahead_low_q);

    if (ev_valid_i && ev_ready_o) begin
      ev_at_q <= ev_at_i;
      ev_gates_q <= ev_gates_i;
      ev_hold_q <= (ev_op_i == GCL_OP_HOLD);
      snap_borrow_q <= (ev_at_i[31:0] < snap_q[31:0]);
    end
  end

  // the entry met lies at or after the snapshot
  assign snap_high = ev_at_q[63:32] - snap_q[63:32] - 32'(snap_borrow_q);
  assign caught = !snap_high[31];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q <= '0;
      found_q <= '0;
      hold_q <= '0;
      track_q <= '0;
      wait_q <= '0;
      cover_q <= '0;
      snap_q <= '0;
      take_q <= 1'b0;
      ahead_known_q <= 1'b0;
    end else begin
      ahead_known_q <= 1'b1;
      take_q <= ev_valid_i && ev_ready_o;

      if (reset_all_i) begin
        found_q <= '0;
        hold_q <= '0;
        wait_q <= '0;
        track_q <= gates_i | opened_i;
        cover_q <= sched_i;
        ahead_known_q <= 1'b0;
        take_q <= 1'b0;
      end else if (restart_i) begin
        for (int c = 0; c < NCLS; c++) begin
          if (track_q[c] && !opened_i[c]) begin
            close_q[c] <= cover_q;
          end
        end
        wait_q  <= (wait_q | track_q) & gates_i & ~opened_i;
        track_q <= opened_i;
        found_q <= found_q & ~opened_i;
        hold_q  <= hold_q & ~opened_i;
        if (|track_q) begin
          snap_q <= cover_q;
        end
        cover_q <= sched_i;
        ahead_known_q <= 1'b0;
        take_q <= 1'b0;
      end else if (take_q) begin
        // closes found, then the coverage moves to this entry
        for (int c = 0; c < NCLS; c++) begin
          if (track_q[c] && !ev_gates_q[c]) begin
            close_q[c] <= ev_at_q;
            found_q[c] <= 1'b1;
            hold_q[c]  <= ev_hold_q;
          end
        end
        if (caught) begin
          track_q <= (track_q & ev_gates_q) | (wait_q & ev_gates_q);
          wait_q  <= '0;
          for (int c = 0; c < NCLS; c++) begin
            if (wait_q[c] && !ev_gates_q[c]) begin
              close_q[c] <= ev_at_q;
              found_q[c] <= 1'b1;
              hold_q[c]  <= ev_hold_q;
            end
          end
        end else begin
          track_q <= track_q & ev_gates_q;
        end
        cover_q <= ev_at_q;
        ahead_known_q <= 1'b0;
      end

      // a class that closes leaves the search
      for (int c = 0; c < NCLS; c++) begin
        if (!gates_i[c] && !opened_i[c] && !reset_all_i) begin
          track_q[c] <= 1'b0;
          wait_q[c]  <= 1'b0;
          found_q[c] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Time to close, one class per cycle
  // ===========================================================================

  // Each class is refreshed every NCLS cycles through three stages, so a
  // value is at most NCLS + 3 cycles old.

  logic [$clog2(NCLS)-1:0] rr_q;
  logic [$clog2(NCLS)-1:0] cls_a_q;
  logic [$clog2(NCLS)-1:0] cls_b_q;
  logic [SDR_TIME_W-1:0] bound;
  logic bound_endless;
  logic bound_hold;

  logic [31:0] bound_low_q;
  logic bound_borrow_q;
  logic [31:0] bound_high_q;
  logic [31:0] cap_low_q;
  logic cap_borrow_q;
  logic [31:0] cap_high_q;
  logic [31:0] now_high_a_q;
  logic endless_a_q;
  logic hold_a_q;
  logic cap_a_q;

  logic [SDR_TTC_W-1:0] ttc_b_q;
  logic [SDR_TTC_W-1:0] cap_b_q;
  logic endless_b_q;
  logic hold_b_q;
  logic cap_b_valid_q;

  logic [NCLS-1:0][SDR_TTC_W-1:0] ttc_q;
  logic [NCLS-1:0] hold_close_q;
  logic [NCLS-1:0][$clog2(SETTLE+1)-1:0] settle_q;

  function automatic logic [SDR_TTC_W-1:0] saturate(input logic [31:0] high,
                                                    input logic [31:0] low);
    logic [GCL_OFF_W-1:0] clipped;
    clipped = gcl_clip(high, low);
    if (clipped[GCL_OFF_W-1]) begin
      return '0;
    end else if (|clipped[GCL_OFF_W-2:SDR_TTC_W]) begin
      return '1;
    end
    return clipped[SDR_TTC_W-1:0];
  endfunction

  assign bound = track_q[rr_q] ? cover_q : close_q[rr_q];
  assign bound_endless = endless_i && !found_q[rr_q];
  assign bound_hold = found_q[rr_q] && hold_q[rr_q];

  always_ff @(posedge clk) begin
    cls_a_q <= rr_q;
    {bound_borrow_q, bound_low_q} <= {1'b0, bound[31:0]} - {1'b0, sched_i[31:0]};
    {cap_borrow_q, cap_low_q} <= {1'b0, cap_i[31:0]} - {1'b0, sched_i[31:0]};
    bound_high_q <= bound[63:32];
    cap_high_q <= cap_i[63:32];
    now_high_a_q <= sched_i[63:32];
    endless_a_q <= bound_endless;
    hold_a_q <= bound_hold;
    cap_a_q <= cap_valid_i;

    cls_b_q <= cls_a_q;
    ttc_b_q <= saturate(bound_high_q - now_high_a_q - 32'(bound_borrow_q), bound_low_q);
    cap_b_q <= saturate(cap_high_q - now_high_a_q - 32'(cap_borrow_q), cap_low_q);
    endless_b_q <= endless_a_q;
    hold_b_q <= hold_a_q;
    cap_b_valid_q <= cap_a_q;
  end

  logic [SDR_TTC_W-1:0] ttc_own;
  logic capped;

  assign ttc_own = endless_b_q ? '1 : ttc_b_q;
  assign capped  = cap_b_valid_q && (cap_b_q < ttc_own);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      ttc_q <= '0;
      hold_close_q <= '0;
      settle_q <= '0;
    end else begin
      rr_q <= rr_q + 1'b1;
      ttc_q[cls_b_q] <= capped ? cap_b_q : ttc_own;
      hold_close_q[cls_b_q] <= hold_b_q && !capped;
      for (int c = 0; c < NCLS; c++) begin
        if (opened_i[c] || reset_all_i) begin
          settle_q[c] <= ($clog2(SETTLE + 1))'(SETTLE);
        end else if (settle_q[c] != '0) begin
          settle_q[c] <= settle_q[c] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // A class that opens, or a full reset, may lower a bound, so values still
  // in the pipeline at that time are dropped for SETTLE cycles.
  for (genvar c = 0; c < NCLS; c++) begin : g_out
    logic live;
    assign live = gates_i[c] && !opened_i[c] && (settle_q[c] == '0);
    assign ttc_o[c] = live ? ttc_q[c] : '0;
    assign hold_close_o[c] = live && hold_close_q[c];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_event_order :
  assert property (@(posedge clk) disable iff (!rst_n) take_q |-> ((track_q & wait_q) == '0))
  else $error("sdr_gcl_close: class both tracked and waiting");
`endif

endmodule
