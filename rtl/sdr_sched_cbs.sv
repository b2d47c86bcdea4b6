// =============================================================================
// sdr_sched_cbs.sv : credit-based shapers of one port
// =============================================================================

module sdr_sched_cbs
  import sdr_pkg::*;
#(
    localparam int unsigned NCLS = SDR_NUM_CLASSES,
    localparam int unsigned TX_W = SDR_LEN_W + 7
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [       NCLS-1:0]                  enable_i,
    input  logic [       NCLS-1:0][SDR_SLOPE_W-1:0] idle_slope_i,
    input  logic [            7:0]                  elapsed_ns_i,
    input  logic [       NCLS-1:0]                  waiting_i,
    input  logic [       NCLS-1:0]                  open_i,
    input  logic                                    dispatch_i,
    input  logic [SDR_CLASS_W-1:0]                  dispatch_class_i,
    input  logic                                    sent_valid_i,
    input  logic [SDR_CLASS_W-1:0]                  sent_class_i,
    input  logic [       TX_W-1:0]                  sent_ns_i,
    input  logic [  SDR_LEN_W-1:0]                  sent_bytes_i,
    output logic [       NCLS-1:0]                  ready_o
);

  // ===========================================================================
  // Widths and units
  // ===========================================================================

  // Credit and charge are kept in microbits, so IDLE_SLOPE (kbit/s) times ns
  // adds exactly. The credit saturates at +-2^41 microbits.
  localparam int unsigned CREDIT_W = 42;
  localparam int unsigned CLIP_W = CREDIT_W + 1;
  localparam int unsigned HALF_W = SDR_SLOPE_W / 2;
  localparam int unsigned PART_W = HALF_W + TX_W;
  localparam int unsigned SLOPE_T_W = SDR_SLOPE_W + TX_W;
  localparam int unsigned WIRE_W = SDR_LEN_W + 14;
  localparam int unsigned WIRE_SHIFT = 9;
  localparam int unsigned CHARGE_W = SLOPE_T_W + 1;
  localparam int unsigned QUIET_W = TX_W;
  localparam int unsigned SINCE_W = 8;
  localparam int unsigned PEND_W = 13;
  localparam int unsigned PEND_LO_W = 7;
  localparam int unsigned GROWTH_W = SDR_SLOPE_W + PEND_W;

  // 8 x 10^6 microbits per byte, in units of 512 microbits
  localparam int unsigned BYTE_UNITS = 15625;

  localparam logic signed [CREDIT_W-1:0] CREDIT_MAX = {1'b0, {(CREDIT_W - 1) {1'b1}}};
  localparam logic signed [CREDIT_W-1:0] CREDIT_MIN = {1'b1, {(CREDIT_W - 1) {1'b0}}};

  localparam int unsigned OLD = 0;
  localparam int unsigned NEW = 1;

  // ===========================================================================
  // Dispatch charge
  // ===========================================================================

  // The charge is IDLE_SLOPE x T(L_e) - 8 x (L_e + 24) bits, formed over five
  // registered stages so that no multiply is wider than 12 x 19 bits.

  localparam int unsigned CHARGE_STAGES = 5;

  logic [CHARGE_STAGES-1:0] charge_valid_q;
  logic [CHARGE_STAGES-1:0][SDR_CLASS_W-1:0] charge_class_q;
  logic [SDR_SLOPE_W-1:0] slope_q;
  logic [TX_W-1:0] tx_ns_q;
  logic [SDR_LEN_W-1:0] bytes_q;
  logic [PART_W-1:0] part_lo_q;
  logic [PART_W-1:0] part_hi_q;
  logic [WIRE_W-1:0] wire_q;
  logic [WIRE_W-1:0] wire_d_q;
  logic [SLOPE_T_W-1:0] slope_t_q;
  logic signed [CHARGE_W-1:0] diff_q;
  logic signed [CHARGE_W-1:0] charge;
  logic [CLIP_W-1:0] charge_q;
  logic [CHARGE_W-WIRE_SHIFT-1:0] diff_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_valid_q <= '0;
      charge_class_q <= '0;
    end else begin
      charge_valid_q <= {charge_valid_q[CHARGE_STAGES-2:0], sent_valid_i};
      charge_class_q <= {charge_class_q[CHARGE_STAGES-2:0], sent_class_i};
    end
  end

  // The wire term has no bits below 512 microbits, so only the upper bits of
  // the product take part in the subtract.
  assign diff_high = (CHARGE_W - WIRE_SHIFT)'(slope_t_q[SLOPE_T_W-1:WIRE_SHIFT])
      - (CHARGE_W - WIRE_SHIFT)'(wire_d_q);

  always_ff @(posedge clk) begin
    // operands
    slope_q <= idle_slope_i[sent_class_i];
    tx_ns_q <= sent_ns_i;
    bytes_q <= sent_bytes_i;

    // partial products
    part_lo_q <= PART_W'(slope_q[HALF_W-1:0]) * PART_W'(tx_ns_q);
    part_hi_q <= PART_W'(slope_q[SDR_SLOPE_W-1:HALF_W]) * PART_W'(tx_ns_q);
    wire_q <= WIRE_W'(bytes_q) * WIRE_W'(BYTE_UNITS);

    // slope times time in microbits
    slope_t_q <= {
      (SLOPE_T_W - HALF_W)'(part_hi_q) + (SLOPE_T_W - HALF_W)'(part_lo_q[PART_W-1:HALF_W]),
      part_lo_q[HALF_W-1:0]
    };
    wire_d_q <= wire_q;

    // send slope over the frame
    diff_q <= {diff_high, slope_t_q[WIRE_SHIFT-1:0]};
  end

  // clipped to one bit above the credit
  assign charge = diff_q;

  always_ff @(posedge clk) begin
    if (charge[CHARGE_W-1:CLIP_W-1] == '0 || charge[CHARGE_W-1:CLIP_W-1] == '1) begin
      charge_q <= charge[CLIP_W-1:0];
    end else begin
      charge_q <= {charge[CHARGE_W-1], {(CLIP_W - 1) {!charge[CHARGE_W-1]}}};
    end
  end

  // ===========================================================================
  // Growth per class
  // ===========================================================================

  // A dispatched class holds its credit from the dispatch until its charge is
  // applied (busy), then for the rest of its transmission time (quiet),
  // because the charge already contains the growth over the frame.
  //
  // Growth is counted in ns in the cycle it happens and folded into the
  // credit later by one multiplier per port. The ns grown with a frame
  // waiting and those grown without one fold differently (the latter stop
  // at zero), so each class keeps up to two segments, an old and a new one,
  // each of one kind.

  logic [NCLS-1:0] busy_q;
  logic [NCLS-1:0][QUIET_W-1:0] quiet_q;
  logic [SINCE_W-1:0] since_q;
  logic [QUIET_W-1:0] quiet_start;
  logic [NCLS-1:0][1:0] seg_valid_q;
  logic [NCLS-1:0][1:0] seg_wait_q;
  logic [NCLS-1:0][1:0][PEND_W-1:0] seg_ns_q;

  logic [NCLS-1:0] grow;
  logic [NCLS-1:0][7:0] grow_ns;
  logic [NCLS-1:0][1:0] take;
  logic charge_done;
  logic [SDR_CLASS_W-1:0] charge_done_class;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      grow[c] = enable_i[c] && open_i[c] && !busy_q[c]
          && (quiet_q[c][QUIET_W-1:8] == '0) && (quiet_q[c][7:0] < elapsed_ns_i || quiet_q[c] == '0);
      grow_ns[c] = elapsed_ns_i - quiet_q[c][7:0];
    end
  end

  // The result of a dispatch comes before the next dispatch, so one count
  // of the ns since the last dispatch serves every class.
  assign quiet_start = (sent_ns_i > QUIET_W'(since_q) + QUIET_W'(elapsed_ns_i)) ?
      sent_ns_i - QUIET_W'(since_q) - QUIET_W'(elapsed_ns_i) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q <= '0;
    end else if (dispatch_i) begin
      since_q <= '0;
    end else begin
      since_q <= (since_q > ~elapsed_ns_i) ? '1 : since_q + elapsed_ns_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= '0;
      quiet_q <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        // hold over the transmission
        if (quiet_q[c] != '0) begin
          quiet_q[c] <= (quiet_q[c] > QUIET_W'(elapsed_ns_i)) ? quiet_q[c] - QUIET_W'(elapsed_ns_i) : '0;
        end
        if (sent_valid_i && sent_class_i == SDR_CLASS_W'(c)) begin
          quiet_q[c] <= quiet_start;
        end
        if (dispatch_i && dispatch_class_i == SDR_CLASS_W'(c)) begin
          busy_q[c] <= 1'b1;
        end else if (charge_done && charge_done_class == SDR_CLASS_W'(c)) begin
          busy_q[c] <= 1'b0;
        end
      end
    end
  end

  // Segments. A fold takes the old segment before the new one, and growth
  // of another kind than the new segment opens a new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= '0;
      seg_wait_q  <= '0;
      seg_ns_q    <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        logic [1:0] valid;
        logic [1:0] wait_kind;
        logic [1:0][PEND_W-1:0] ns;

        valid = seg_valid_q[c] & ~take[c];
        wait_kind = seg_wait_q[c];
        ns = seg_ns_q[c];

        // a third segment is never needed, and would merge into the new one
        if (grow[c]) begin
          if (valid[NEW] && (wait_kind[NEW] == waiting_i[c] || valid[OLD])) begin
            ns[NEW] = ns[NEW] + PEND_W'(grow_ns[c]);
          end else begin
            if (valid[NEW]) begin
              valid[OLD] = 1'b1;
              wait_kind[OLD] = wait_kind[NEW];
              ns[OLD] = ns[NEW];
            end
            valid[NEW] = 1'b1;
            wait_kind[NEW] = waiting_i[c];
            ns[NEW] = PEND_W'(grow_ns[c]);
          end
        end

        if (!enable_i[c]) begin
          valid = '0;
        end
        seg_valid_q[c] <= valid;
        seg_wait_q[c]  <= wait_kind;
        seg_ns_q[c]    <= ns;
      end
    end
  end

  // ===========================================================================
  // Fold selection
  // ===========================================================================

  // A waiting charge goes first once no segment of its class grown without a
  // frame is left ahead of it, because those stop at zero and must fold
  // before it. Old segments come next, then a round over the new ones.

  logic hold_valid_q;
  logic [SDR_CLASS_W-1:0] hold_class_q;
  logic [CLIP_W-1:0] hold_charge_q;
  logic [SDR_CLASS_W-1:0] round_q;

  logic apply;
  logic [SDR_CLASS_W-1:0] apply_class;
  logic [NCLS-1:0] idle_ahead;
  logic [NCLS-1:0] old_valid;
  logic issue;
  logic issue_charge;
  logic [SDR_CLASS_W-1:0] issue_class;
  logic issue_seg;
  logic round_served;

  assign apply = charge_valid_q[CHARGE_STAGES-1];
  assign apply_class = charge_class_q[CHARGE_STAGES-1];

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      idle_ahead[c] = (seg_valid_q[c][OLD] && !seg_wait_q[c][OLD])
          || (seg_valid_q[c][NEW] && !seg_wait_q[c][NEW]);
      old_valid[c] = seg_valid_q[c][OLD];
    end
  end

  always_comb begin
    issue        = 1'b0;
    issue_charge = 1'b0;
    issue_class  = round_q;
    issue_seg    = seg_valid_q[round_q][OLD] ? 1'(OLD) : 1'(NEW);
    round_served = 1'b1;
    if (hold_valid_q && !idle_ahead[hold_class_q]) begin
      issue        = 1'b1;
      issue_charge = 1'b1;
      issue_class  = hold_class_q;
      round_served = 1'b0;
    end else if (hold_valid_q) begin
      issue        = 1'b1;
      issue_class  = hold_class_q;
      issue_seg    = seg_valid_q[hold_class_q][OLD] ? 1'(OLD) : 1'(NEW);
      round_served = 1'b0;
    end else if (old_valid != '0) begin
      issue        = 1'b1;
      round_served = 1'b0;
      issue_seg    = 1'(OLD);
      for (int c = NCLS - 1; c >= 0; c--) begin
        if (old_valid[c]) begin
          issue_class = SDR_CLASS_W'(c);
        end
      end
    end else if (seg_valid_q[round_q][NEW]) begin
      issue = 1'b1;
    end
  end

  always_comb begin
    take = '0;
    if (issue && !issue_charge) begin
      take[issue_class][issue_seg] = 1'b1;
    end
  end

  // A charge waits here for the folds ahead of it. Dispatches are spaced
  // wider than that wait, so one place is enough.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q  <= 1'b0;
      hold_class_q  <= '0;
      hold_charge_q <= '0;
      round_q       <= '0;
    end else begin
      if (issue_charge) begin
        hold_valid_q <= 1'b0;
      end
      if (apply) begin
        hold_valid_q  <= 1'b1;
        hold_class_q  <= apply_class;
        hold_charge_q <= charge_q;
      end
      if (round_served) begin
        round_q <= round_q + SDR_CLASS_W'(1);
      end
    end
  end

  // ===========================================================================
  // Fold pipeline
  // ===========================================================================

  // Stage 0 takes the operands, stage 1 the two partial products, stage 2
  // the growth and the credit read, and the credit is written at the end of
  // stage 2. A credit written in stage 2 is passed back to the read.

  logic [2:0] fold_valid_q;
  logic [2:0] fold_charge_q;
  logic [2:0] fold_wait_q;
  logic [2:0][SDR_CLASS_W-1:0] fold_class_q;
  logic [1:0][CLIP_W-1:0] fold_value_q;
  logic [SDR_SLOPE_W-1:0] fold_slope_q;
  logic [PEND_W-1:0] fold_ns_q;
  logic [SDR_SLOPE_W+PEND_LO_W-1:0] growth_lo_q;
  logic [GROWTH_W-PEND_LO_W-1:0] growth_hi_q;
  logic signed [CLIP_W-1:0] addend_q;
  logic signed [CREDIT_W-1:0] credit_in_q;
  logic signed [NCLS-1:0][CREDIT_W-1:0] credit_q;

  logic signed [CLIP_W:0] total;
  logic signed [CREDIT_W-1:0] credit_next;
  logic [GROWTH_W-1:0] growth;

  assign growth = GROWTH_W'(growth_lo_q) + {growth_hi_q, PEND_LO_W'(0)};

  assign charge_done = fold_valid_q[2] && fold_charge_q[2];
  assign charge_done_class = fold_class_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid_q  <= '0;
      fold_charge_q <= '0;
      fold_wait_q   <= '0;
      fold_class_q  <= '0;
    end else begin
      fold_valid_q  <= {fold_valid_q[1:0], issue};
      fold_charge_q <= {fold_charge_q[1:0], issue_charge};
      fold_wait_q   <= {fold_wait_q[1:0], seg_wait_q[issue_class][issue_seg]};
      fold_class_q  <= {fold_class_q[1:0], issue_class};
    end
  end

  always_ff @(posedge clk) begin
    // operands
    fold_slope_q    <= idle_slope_i[issue_class];
    fold_ns_q       <= seg_ns_q[issue_class][issue_seg];
    fold_value_q[0] <= hold_charge_q;

    // partial products
    growth_lo_q     <= (SDR_SLOPE_W + PEND_LO_W)'(fold_slope_q) * fold_ns_q[PEND_LO_W-1:0];
    growth_hi_q     <= (GROWTH_W - PEND_LO_W)'(fold_slope_q) * fold_ns_q[PEND_W-1:PEND_LO_W];
    fold_value_q[1] <= fold_value_q[0];

    // growth, or the charge, and the credit it lands on
    if (fold_charge_q[1]) begin
      addend_q <= fold_value_q[1];
    end else begin
      addend_q <= CLIP_W'(growth);
    end
    if (fold_valid_q[2] && fold_class_q[2] == fold_class_q[1]) begin
      credit_in_q <= credit_next;
    end else begin
      credit_in_q <= credit_q[fold_class_q[1]];
    end
  end

  // Growth without a frame waiting stops at zero and clears a positive
  // credit. Everything else saturates.
  assign total = {{2{credit_in_q[CREDIT_W-1]}}, credit_in_q} + {addend_q[CLIP_W-1], addend_q};

  always_comb begin
    if (!enable_i[fold_class_q[2]]) begin
      credit_next = '0;
    end else if (!fold_charge_q[2] && !fold_wait_q[2]) begin
      credit_next = (!credit_in_q[CREDIT_W-1] || !total[CLIP_W]) ? '0 : total[CREDIT_W-1:0];
    end else if (total[CLIP_W:CREDIT_W-1] == '0 || total[CLIP_W:CREDIT_W-1] == '1) begin
      credit_next = total[CREDIT_W-1:0];
    end else begin
      credit_next = total[CLIP_W] ? CREDIT_MIN : CREDIT_MAX;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        if (!enable_i[c]) begin
          credit_q[c] <= '0;
        end else if (fold_valid_q[2] && fold_class_q[2] == SDR_CLASS_W'(c)) begin
          credit_q[c] <= credit_next;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      ready_o[c] = !enable_i[c] || (!busy_q[c] && !credit_q[c][CREDIT_W-1]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [SDR_CLASS_W-1:0] last_dispatch_q;

  always_ff @(posedge clk) begin
    if (dispatch_i) begin
      last_dispatch_q <= dispatch_class_i;
    end
  end

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid_i |-> sent_class_i == last_dispatch_q && !dispatch_i)
  else $error("sdr_sched_cbs: result of a dispatch that is not the last one");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({dispatch_i, sent_valid_i}))
  else $error("sdr_sched_cbs: unknown dispatch or result valid");
  a_dispatch_ready :
  assert property (@(posedge clk) disable iff (!rst_n) dispatch_i |-> ready_o[dispatch_class_i])
  else $error("sdr_sched_cbs: dispatch of a class with negative credit");
  a_one_charge :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> !hold_valid_q || issue_charge)
  else $error("sdr_sched_cbs: charge arrived while another one waited");
  for (genvar c = 0; c < NCLS; c++) begin : g_assert
    a_sent_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        sent_valid_i && sent_class_i == SDR_CLASS_W'(c) && enable_i[c] |-> busy_q[c])
    else $error("sdr_sched_cbs: class %0d result without a dispatch", c);
    a_two_segments :
    assert property (@(posedge clk) disable iff (!rst_n)
        grow[c] && seg_valid_q[c][NEW] && seg_wait_q[c][NEW] != waiting_i[c]
        |-> !seg_valid_q[c][OLD] || take[c][OLD])
    else $error("sdr_sched_cbs: class %0d needs a third growth segment", c);
    a_segment_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        seg_valid_q[c][NEW] |-> seg_ns_q[c][NEW] < PEND_W'((1 << PEND_W) - 256))
    else $error("sdr_sched_cbs: class %0d growth segment near overflow", c);
    a_no_change_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[c] && enable_i[c] && !(fold_valid_q[2] && fold_class_q[2] == SDR_CLASS_W'(c))
        |=> $stable(
        credit_q[c]
    ))
    else $error("sdr_sched_cbs: class %0d credit changed with no fold", c);
  end
`endif

endmodule
