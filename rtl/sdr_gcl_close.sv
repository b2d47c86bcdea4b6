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
    input  logic                                      restart_i,
    input  logic                                      reset_all_i,
    // entry in force: index, offset in its cycle and start time
    input  logic [      GCL_IDX_W-1:0]                start_idx_i,
    input  logic [               31:0]                start_off_i,
    input  logic [     SDR_TIME_W-1:0]                start_at_i,
    // oper list
    input  logic [      GCL_LEN_W-1:0]                len_i,
    input  logic [               31:0]                cycle_i,
    // list RAM reads of the oper bank, data the cycle after a grant
    output logic                                      rd_req_o,
    output logic [      GCL_IDX_W-1:0]                rd_idx_o,
    input  logic                                      rd_gnt_i,
    input  gcl_entry_t                                rd_data_i,
    // no close ahead (disabled list), and the cap of a config change, exact
    // once it is the change time
    input  logic                                      endless_i,
    input  logic                                      cap_valid_i,
    input  logic                                      cap_exact_i,
    input  logic [     SDR_TIME_W-1:0]                cap_i,
    input  logic [               31:0]                limit_i,
    output logic [SDR_NUM_CLASSES-1:0][SDR_TTC_W-1:0] ttc_o,
    output logic [SDR_NUM_CLASSES-1:0]                ttc_final_o,
    output logic [SDR_NUM_CLASSES-1:0]                hold_close_o
);

  localparam int unsigned NCLS = SDR_NUM_CLASSES;
  // times relative to the search origin
  localparam int unsigned REL_W = GCL_OFF_W;
  // a value cleared by a restart can sit in the output pipeline this long
  localparam int unsigned SETTLE = NCLS + 6;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Every search time is relative to origin_q, the start of the entry in
  // force at the last full reset. A restart keeps the origin, so closes
  // already found and bounds already covered stay valid without a rebase.

  logic [SDR_TIME_W-1:0] origin_q;
  logic [REL_W-1:0] span_q;
  logic [REL_W-1:0] snap_q;
  logic [32:0] rem_q;
  logic [32:0] step_q;

  logic [NCLS-1:0][REL_W-1:0] close_q;
  logic [NCLS-1:0] found_q;
  logic [NCLS-1:0] hold_q;
  logic [NCLS-1:0] track_q;
  logic [NCLS-1:0] wait_q;

  // restart setup: start place latched, then its offset from the origin
  logic [1:0] setup_q;
  logic setup_full_q;
  logic [GCL_IDX_W-1:0] start_idx_q;
  logic [SDR_TIME_W-1:0] start_at_q;
  logic [32:0] start_rem_q;
  logic [31:0] rel_low_q;
  logic rel_borrow_q;
  logic [REL_W-1:0] start_rel;
  logic rebase;
  logic start;
  logic full;

  // walk: read, data, entry step, entry check
  logic walk_q;
  logic first_read_q;
  logic [GCL_IDX_W-1:0] rd_idx_q;
  logic pend_q;
  logic pend_last_q;
  logic pend_first_q;
  logic data_valid_q;
  logic data_last_q;
  logic data_first_q;
  gcl_entry_t data_q;
  logic ent_valid_q;
  logic ent_first_q;
  logic [NCLS-1:0] ent_gates_q;
  logic ent_hold_q;

  logic [33:0] left;
  logic wrap;
  logic kill;
  logic more_q;
  logic searching;
  logic rd_fire;
  logic caught;
  logic overflow;

  // ===========================================================================
  // Restart setup
  // ===========================================================================

  // The start offset from the origin takes two cycles, split in halves. A
  // start too far from the origin, or a search span near the top of its
  // range, rebases at the start with every held bound dropped.

  logic [31:0] rel_high;

  assign rel_high = start_at_q[63:32] - origin_q[63:32] - 32'(rel_borrow_q);
  assign start_rel = gcl_clip(rel_high, rel_low_q);
  assign rebase = setup_q[1] && !start && (setup_full_q || start_rel[REL_W-1] || start_rel[REL_W-2]);
  assign overflow = walk_q && span_q[REL_W-2];

  always_ff @(posedge clk) begin
    if (start) begin
      start_idx_q <= start_idx_i;
      start_at_q  <= start_at_i;
      start_rem_q <= {1'b0, cycle_i} - {1'b0, start_off_i};
    end
    if (setup_q[0]) begin
      {rel_borrow_q, rel_low_q} <= {1'b0, start_at_q[31:0]} - {1'b0, origin_q[31:0]};
    end
  end

  // ===========================================================================
  // Walk
  // ===========================================================================

  assign searching = |(track_q | wait_q);
  assign rd_req_o = walk_q && more_q && searching && (setup_q == '0) && (len_i != '0);
  assign rd_idx_o = rd_idx_q;
  assign rd_fire = rd_req_o && rd_gnt_i;

  // an entry ends at its interval or at the cycle end, whichever is first,
  // and an early cycle end drops the reads already issued past it
  assign left = {1'b0, rem_q} - {2'b00, data_q.interval};
  assign wrap = data_last_q || left[33] || (left == '0);
  assign kill = data_valid_q && wrap && !data_last_q;

  // the entry checked lies at or after the snapshot of a restart
  assign caught = (span_q >= snap_q);

  assign start = restart_i || reset_all_i || overflow;
  assign full  = reset_all_i || overflow || ((setup_q != '0) && setup_full_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= '0;
      setup_full_q <= 1'b0;
      walk_q <= 1'b0;
      first_read_q <= 1'b0;
      rd_idx_q <= '0;
      pend_q <= 1'b0;
      data_valid_q <= 1'b0;
      ent_valid_q <= 1'b0;
      origin_q <= '0;
      span_q <= '0;
      snap_q <= '0;
      rem_q <= '0;
      close_q <= '0;
      found_q <= '0;
      hold_q <= '0;
      track_q <= '0;
      wait_q <= '0;
    end else begin
      pend_q <= rd_fire && !kill;
      data_valid_q <= pend_q && !kill;
      ent_valid_q <= data_valid_q;

      // read index, back to entry 0 after the last entry or a cycle end
      if (rd_fire) begin
        first_read_q <= 1'b0;
        rd_idx_q <= (GCL_LEN_W'(rd_idx_q) == len_i - 1'b1) ? '0 : rd_idx_q + 1'b1;
      end
      if (kill) begin
        rd_idx_q <= '0;
      end

      // entry step
      if (data_valid_q) begin
        rem_q <= wrap ? {1'b0, cycle_i} : left[32:0];
      end

      // entry check, then the span moves past the entry
      if (ent_valid_q) begin
        if (!ent_first_q) begin
          for (int c = 0; c < NCLS; c++) begin
            if (track_q[c] && !ent_gates_q[c]) begin
              close_q[c] <= span_q;
              found_q[c] <= 1'b1;
              hold_q[c]  <= ent_hold_q;
            end
          end
          if (caught) begin
            track_q <= (track_q | wait_q) & ent_gates_q;
            wait_q  <= '0;
            for (int c = 0; c < NCLS; c++) begin
              if (wait_q[c] && !ent_gates_q[c]) begin
                close_q[c] <= span_q;
                found_q[c] <= 1'b1;
                hold_q[c]  <= ent_hold_q;
              end
            end
          end else begin
            track_q <= track_q & ent_gates_q;
          end
        end
        span_q <= span_q + REL_W'(step_q);
      end

      // the walk starts once the start offset is known
      setup_q <= {setup_q[0], 1'b0};
      if (setup_q[1] && !start) begin
        walk_q <= 1'b1;
        first_read_q <= 1'b1;
        rd_idx_q <= start_idx_q;
        rem_q <= start_rem_q;
        span_q <= start_rel;
        if (rebase) begin
          origin_q <= start_at_q;
          span_q <= '0;
          found_q <= '0;
          wait_q <= '0;
          track_q <= gates_i;
        end
      end

      if (start) begin
        setup_q <= 2'b01;
        setup_full_q <= full;
        walk_q <= 1'b0;
        pend_q <= 1'b0;
        data_valid_q <= 1'b0;
        ent_valid_q <= 1'b0;
      end

      // A restart for a newly opened class keeps the closes found. Classes
      // still being searched wait at the span covered until the new search
      // passes it. Before the walk has begun there is nothing to keep.
      if (start && full) begin
        found_q <= '0;
        wait_q  <= '0;
        track_q <= gates_i | opened_i;
      end else if (restart_i && !walk_q) begin
        track_q <= track_q | opened_i;
        found_q <= found_q & ~opened_i;
        hold_q  <= hold_q & ~opened_i;
      end else if (restart_i) begin
        for (int c = 0; c < NCLS; c++) begin
          if (track_q[c] && !opened_i[c]) begin
            close_q[c] <= span_q;
          end
        end
        wait_q  <= (wait_q | track_q) & gates_i & ~opened_i;
        track_q <= opened_i;
        found_q <= found_q & ~opened_i;
        hold_q  <= hold_q & ~opened_i;
        if (|track_q) begin
          snap_q <= span_q;
        end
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

  always_ff @(posedge clk) begin
    pend_last_q <= (GCL_LEN_W'(rd_idx_q) == len_i - 1'b1);
    pend_first_q <= first_read_q;
    data_q <= rd_data_i;
    data_last_q <= pend_last_q;
    data_first_q <= pend_first_q;

    step_q <= wrap ? rem_q : {1'b0, data_q.interval};
    ent_first_q <= data_first_q;
    ent_gates_q <= data_q.gates;
    ent_hold_q <= (data_q.op == GCL_OP_HOLD);
  end

  // ===========================================================================
  // Age of the origin and coverage ahead of now
  // ===========================================================================

  logic [31:0] age_low_q;
  logic age_borrow_q;
  logic [31:0] age_high_q;
  logic [REL_W-1:0] age_q;
  logic [REL_W:0] ahead;

  always_ff @(posedge clk) begin
    {age_borrow_q, age_low_q} <= {1'b0, sched_i[31:0]} - {1'b0, origin_q[31:0]};
    age_high_q <= sched_i[63:32] - origin_q[63:32];
    age_q <= gcl_clip(age_high_q - 32'(age_borrow_q), age_low_q);
  end

  // the walk stays ahead of now by the limit, a few entries late
  assign ahead = {1'b0, span_q} - {1'b0, age_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q <= 1'b0;
    end else begin
      more_q <= ahead[REL_W] || (ahead[REL_W-1:0] < REL_W'(limit_i));
    end
  end

  // ===========================================================================
  // Time to close, one class per cycle
  // ===========================================================================

  logic [$clog2(NCLS)-1:0] rr_q;
  logic [$clog2(NCLS)-1:0] cls_a_q;
  logic [$clog2(NCLS)-1:0] cls_b_q;
  logic [REL_W-1:0] bound;

  logic [REL_W-1:0] own_a_q;
  logic [31:0] cap_low_q;
  logic cap_borrow_q;
  logic [31:0] cap_high_q;
  logic endless_a_q;
  logic exact_a_q;
  logic hold_a_q;
  logic cap_a_q;
  logic cap_exact_a_q;

  logic [SDR_TTC_W-1:0] own_b_q;
  logic [SDR_TTC_W-1:0] cap_b_q;
  logic exact_b_q;
  logic hold_b_q;
  logic cap_b_valid_q;
  logic cap_b_exact_q;

  logic [NCLS-1:0][SDR_TTC_W-1:0] ttc_q;
  logic [NCLS-1:0] final_q;
  logic [NCLS-1:0] hold_close_q;
  logic [NCLS-1:0][$clog2(SETTLE+1)-1:0] settle_q;

  function automatic logic [SDR_TTC_W-1:0] saturate(input logic [GCL_OFF_W-1:0] value);
    if (value[GCL_OFF_W-1]) begin
      return '0;
    end else if (|value[GCL_OFF_W-2:SDR_TTC_W]) begin
      return '1;
    end
    return value[SDR_TTC_W-1:0];
  endfunction

  assign bound = track_q[rr_q] ? span_q : close_q[rr_q];

  always_ff @(posedge clk) begin
    cls_a_q <= rr_q;
    own_a_q <= bound - age_q;
    {cap_borrow_q, cap_low_q} <= {1'b0, cap_i[31:0]} - {1'b0, sched_i[31:0]};
    cap_high_q <= cap_i[63:32] - sched_i[63:32];
    endless_a_q <= endless_i && !found_q[rr_q];
    exact_a_q <= found_q[rr_q] && !track_q[rr_q] && !cap_valid_i;
    hold_a_q <= found_q[rr_q] && hold_q[rr_q];
    cap_a_q <= cap_valid_i;
    cap_exact_a_q <= cap_exact_i;

    cls_b_q <= cls_a_q;
    own_b_q <= endless_a_q ? '1 : saturate(own_a_q);
    cap_b_q <= saturate(gcl_clip(cap_high_q - 32'(cap_borrow_q), cap_low_q));
    exact_b_q <= exact_a_q;
    hold_b_q <= hold_a_q;
    cap_b_valid_q <= cap_a_q;
    cap_b_exact_q <= cap_exact_a_q;
  end

  logic capped;
  logic cap_final;
  logic own_final;

  // A bound that has reached the search span is taken as final, as the
  // walk stays about that far ahead. While a change is under way a close
  // found is not, because the extension can stretch the old cycle past it,
  // and the reference time that caps the change before its change time is
  // known is a bound as well.
  assign capped = cap_b_valid_q && (cap_b_q < own_b_q);
  assign cap_final = cap_b_exact_q || (cap_b_q >= limit_i);
  assign own_final = capped ? cap_final : (exact_b_q || (own_b_q >= limit_i));

  // Classes still being searched share the span covered, so their time to
  // close is formed every cycle and a new search shows without waiting for
  // its turn in the round. It is shown once the walk has run long enough for
  // the span and the age of the origin to be current.
  logic [REL_W-1:0] cover_a_q;
  logic [SDR_TTC_W-1:0] cover_b_q;
  logic cover_endless_q;
  logic [SDR_TTC_W-1:0] cover_ttc;
  logic cover_final;
  logic cover_shown;
  logic cover_capped;
  logic [3:0] cover_ok_q;

  always_ff @(posedge clk) begin
    cover_a_q <= span_q - age_q;
    cover_endless_q <= endless_i;
    cover_b_q <= cover_endless_q ? '1 : saturate(cover_a_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cover_ok_q <= '0;
    end else begin
      cover_ok_q <= {cover_ok_q[2:0], walk_q};
      if (!walk_q) begin
        cover_ok_q <= '0;
      end
    end
  end

  assign cover_shown = walk_q && (&cover_ok_q);
  assign cover_capped = cap_b_valid_q && (cap_b_q < cover_b_q);
  assign cover_ttc = !cover_shown ? '0 : cover_capped ? cap_b_q : cover_b_q;
  assign cover_final = cover_shown && (cover_capped ? cap_final : (cover_b_q >= limit_i));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
      ttc_q <= '0;
      final_q <= '0;
      hold_close_q <= '0;
      settle_q <= '0;
    end else begin
      rr_q <= rr_q + 1'b1;
      ttc_q[cls_b_q] <= capped ? cap_b_q : own_b_q;
      final_q[cls_b_q] <= own_final;
      hold_close_q[cls_b_q] <= hold_b_q && !cap_b_valid_q;
      for (int c = 0; c < NCLS; c++) begin
        if (opened_i[c] || reset_all_i || overflow || rebase) begin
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

  // No close counts as a set-and-hold close while a change is under way,
  // because the extension can stretch the old cycle over that entry, and
  // the hold walker then never raises the hold.
  //
  // A class that opens, or a reset of the search, may lower a bound, so
  // values still in the pipeline at that time are dropped for SETTLE cycles.
  for (genvar c = 0; c < NCLS; c++) begin : g_out
    logic live;
    assign live = gates_i[c] && !opened_i[c] && (settle_q[c] == '0);
    assign ttc_o[c] = !(gates_i[c] && !opened_i[c]) ? '0 : track_q[c] ? cover_ttc :
        (settle_q[c] == '0) ? ttc_q[c] : '0;
    assign ttc_final_o[c] = track_q[c] ? (gates_i[c] && !opened_i[c] && cover_final) :
        (live && final_q[c]);
    assign hold_close_o[c] = live && hold_close_q[c] && !cap_valid_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_track_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ent_valid_q |-> ((track_q & wait_q) == '0))
  else $error("sdr_gcl_close: class both tracked and waiting");

  // A read in the cycle of a restart may still carry an index of the old
  // list, and its data is dropped.
  a_read_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_o && !start |-> (GCL_LEN_W'(rd_idx_o) < len_i))
  else $error("sdr_gcl_close: read past the list length");

  a_known_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rd_req_o && rd_gnt_i))
  else $error("sdr_gcl_close: unknown read grant");
`endif

endmodule
