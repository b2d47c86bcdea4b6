// =============================================================================
// sdr_frer_lane.sv : one recovery step, three pipeline stages
// =============================================================================

module sdr_frer_lane
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // operation entering the first stage, word already forwarded
    input  logic                         use_i,
    input  frer_func_t                   word_i,
    input  logic                         tagged_i,
    input  logic       [  SDR_SEQ_W-1:0] seq_i,
    input  logic       [ SDR_TIME_W-1:0] mono_i,
    input  logic                         take_flag_i,
    input  logic                         merged_i,
    // result, held until the next operation completes
    output logic                         done_o,
    output frer_func_t                   result_o,
    output logic                         pass_o,
    output logic                         dup_o,
    output logic                         rogue_o,
    output logic                         consumed_o,
    output logic       [            7:0] incr_o,
    output logic       [FRER_LOST_W-1:0] lost_o
);

  localparam int unsigned POS_W = $clog2(FRER_HIST_MAX);

  // ===========================================================================
  // Stage 1: differences
  // ===========================================================================

  logic s1_valid_q;
  frer_func_t s1_word_q;
  logic s1_tagged_q;
  logic [SDR_SEQ_W-1:0] s1_seq_q;
  logic s1_take_q;
  logic s1_merged_q;
  logic [SDR_TIME_W-1:0] s1_mono_q;
  logic [SDR_SEQ_W-1:0] s1_ahead_q;
  logic [SDR_SEQ_W-1:0] s1_behind_q;
  logic [32:0] s1_diff_lo_q;
  logic [FRER_TIMEOUT_NS_W-1:0] s1_timeout_ns_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= use_i;
    end
  end

  always_ff @(posedge clk) begin
    if (use_i) begin
      s1_word_q       <= word_i;
      s1_tagged_q     <= tagged_i;
      s1_seq_q        <= seq_i;
      s1_take_q       <= word_i.take_any || take_flag_i;
      s1_merged_q     <= merged_i;
      s1_mono_q       <= mono_i;
      s1_ahead_q      <= seq_i - word_i.recov_seq;
      s1_behind_q     <= word_i.recov_seq - seq_i;
      s1_diff_lo_q    <= {1'b0, mono_i[31:0]} - {1'b0, word_i.last_pass[31:0]};
      s1_timeout_ns_q <= frer_timeout_ns(word_i.reset_timeout);
    end
  end

  // ===========================================================================
  // Stage 2: classification and the new history
  // ===========================================================================

  logic ahead;
  logic zero;
  logic ahead_far;
  logic behind_far;
  logic [FRER_HIST_MAX-1:0] above;
  logic [FRER_HIST_MAX-1:0] below_gone;

  assign ahead = !s1_ahead_q[SDR_SEQ_W-1] && (s1_ahead_q != '0);
  assign zero = (s1_ahead_q == '0);
  assign ahead_far = (s1_ahead_q[SDR_SEQ_W-1:FRER_HIST_W] != '0) ||
      (s1_ahead_q[FRER_HIST_W-1:0] >= s1_word_q.history);
  assign behind_far = (s1_behind_q[SDR_SEQ_W-1:FRER_HIST_W] != '0) ||
      (s1_behind_q[FRER_HIST_W-1:0] >= s1_word_q.history);
  assign above = frer_above(s1_word_q.history);

  // positions that the shift moves to HISTORY or beyond
  assign below_gone = '1 << (s1_word_q.history - FRER_HIST_W'(s1_ahead_q[POS_W-1:0]));

  logic s2_valid_q;
  frer_func_t s2_word_q;
  logic s2_tagged_q;
  logic [SDR_SEQ_W-1:0] s2_seq_q;
  logic s2_take_q;
  logic s2_merged_q;
  logic [SDR_TIME_W-1:0] s2_mono_q;
  logic s2_ahead_q;
  logic s2_zero_q;
  logic s2_one_q;
  logic s2_rogue_q;
  logic s2_seen_q;
  logic [FRER_HIST_MAX-1:0] s2_shifted_q;
  logic [FRER_HIST_MAX-1:0] s2_marked_q;
  logic [FRER_HIST_MAX-1:0] s2_gone_q;
  logic [FRER_HIST_MAX-1:0] s2_fresh_q;
  logic [31:0] s2_diff_hi_q;
  logic s2_lo_ge_q;
  logic [1:0] s2_timeout_hi_q;
  logic s2_timeout_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_word_q       <= s1_word_q;
      s2_tagged_q     <= s1_tagged_q;
      s2_seq_q        <= s1_seq_q;
      s2_take_q       <= s1_take_q;
      s2_merged_q     <= s1_merged_q;
      s2_mono_q       <= s1_mono_q;
      s2_ahead_q      <= ahead;
      s2_zero_q       <= zero;
      s2_one_q        <= (s1_ahead_q == SDR_SEQ_W'(1));
      s2_rogue_q      <= ahead ? ahead_far : behind_far;
      s2_seen_q       <= s1_word_q.seen[s1_behind_q[POS_W-1:0]];
      s2_shifted_q    <= (s1_word_q.seen << s1_ahead_q[POS_W-1:0]) | above | FRER_HIST_MAX'(1);
      s2_marked_q     <= s1_word_q.seen | (FRER_HIST_MAX'(1) << s1_behind_q[POS_W-1:0]);
      s2_gone_q       <= ~s1_word_q.seen & ~above & below_gone;
      s2_fresh_q      <= above | FRER_HIST_MAX'(1);
      s2_diff_hi_q    <= s1_mono_q[63:32] - s1_word_q.last_pass[63:32] - 32'(s1_diff_lo_q[32]);
      s2_lo_ge_q      <= s1_diff_lo_q[31:0] >= s1_timeout_ns_q[31:0];
      s2_timeout_hi_q <= s1_timeout_ns_q[33:32];
      s2_timeout_on_q <= (s1_word_q.reset_timeout != '0);
    end
  end

  // ===========================================================================
  // Stage 3: reset timeout and the decision
  // ===========================================================================

  // A frame that comes RESET_TIMEOUT or more after the last pass finds the
  // function reset. A negative difference (a frame older than the last
  // pass) never does.
  logic expired;
  logic take;
  logic active;
  logic pass;
  logic dup;
  logic rogue;
  logic out_of_order;
  frer_func_t next;

  assign expired = s2_timeout_on_q && !s2_take_q && !s2_diff_hi_q[31] &&
      ((s2_diff_hi_q > 32'(s2_timeout_hi_q)) ||
       ((s2_diff_hi_q == 32'(s2_timeout_hi_q)) && s2_lo_ge_q));
  assign take = s2_take_q || expired;
  assign active = s2_word_q.valid && s2_tagged_q;

  always_comb begin
    next = s2_word_q;
    pass = 1'b1;
    dup = 1'b0;
    rogue = 1'b0;
    out_of_order = 1'b0;

    if (active) begin
      if (take) begin
        next.recov_seq = s2_seq_q;
        next.seen = s2_fresh_q;
        next.take_any = 1'b0;
      end else if (s2_word_q.match) begin
        // match
        if (s2_zero_q) begin
          pass = 1'b0;
          dup  = 1'b1;
        end else begin
          next.recov_seq = s2_seq_q;
          out_of_order   = !s2_one_q;
        end
      end else if (s2_rogue_q) begin
        pass  = 1'b0;
        rogue = 1'b1;
      end else if (!s2_ahead_q) begin
        // at or behind the last number
        if (s2_seen_q) begin
          pass = 1'b0;
          dup  = 1'b1;
        end else begin
          next.seen = s2_marked_q;
          out_of_order = !s2_zero_q;
        end
      end else begin
        // ahead, the history shifts
        next.recov_seq = s2_seq_q;
        next.seen = s2_shifted_q;
        out_of_order = !s2_one_q;
      end

      if (pass) begin
        next.last_pass = s2_mono_q;
        next.passed = s2_word_q.passed + FRER_COUNT_W'(1);
      end
      // a merged sequence step finds the number that individual recovery
      // just passed, so the frame is discarded there as a duplicate
      if (dup || (pass && s2_merged_q)) begin
        next.discarded = s2_word_q.discarded + FRER_COUNT_W'(1);
      end
    end
  end

  // ===========================================================================
  // Result
  // ===========================================================================

  logic shifted_out;
  logic [FRER_LOST_W-1:0] lost_count;

  assign shifted_out = active && !take && !s2_word_q.match && !s2_rogue_q && s2_ahead_q;

  always_comb begin
    lost_count = '0;
    for (int i = 0; i < FRER_HIST_MAX; i++) begin
      lost_count = lost_count + FRER_LOST_W'(s2_gone_q[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o <= 1'b0;
    end else begin
      done_o <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      result_o   <= next;
      pass_o     <= pass && !(active && s2_merged_q);
      dup_o      <= dup || (active && pass && s2_merged_q);
      rogue_o    <= rogue;
      consumed_o <= active && take;
      incr_o     <= '0;
      if (active) begin
        incr_o[SDR_RF_PASSED]       <= pass;
        incr_o[SDR_RF_DISCARDED]    <= dup || (pass && s2_merged_q);
        incr_o[SDR_RF_ROGUE]        <= rogue;
        incr_o[SDR_RF_LOST]         <= shifted_out && (lost_count != '0);
        incr_o[SDR_RF_OUT_OF_ORDER] <= pass && out_of_order;
        incr_o[SDR_RF_RESETS]       <= expired;
      end else if (s2_word_q.valid) begin
        incr_o[SDR_RF_TAGLESS] <= 1'b1;
      end
      lost_o <= shifted_out ? lost_count : '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_history_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_word_q.valid |-> (s2_word_q.history >= FRER_HIST_W'(1)) &&
      (s2_word_q.history <= FRER_HIST_W'(FRER_HIST_MAX)))
  else $error("sdr_frer_lane: history length out of range");

  logic [FRER_HIST_MAX-1:0] s2_above;
  assign s2_above = frer_above(s2_word_q.history);

  a_above_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_word_q.valid && !s2_take_q |-> (s2_word_q.seen & s2_above) == s2_above)
  else $error("sdr_frer_lane: history bit above the length found clear");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> $onehot({pass, dup, rogue}))
  else $error("sdr_frer_lane: frame both passed and discarded");

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) use_i |-> !s1_valid_q && !s2_valid_q)
  else $error("sdr_frer_lane: operations closer than three cycles");

  // Acceptance rules

  logic [POS_W-1:0] chk_pos_q;
  logic chk_vector;
  logic chk_match;
  logic [SDR_SEQ_W-1:0] chk_ahead;
  logic [SDR_SEQ_W-1:0] chk_behind;

  // distances modulo 2^16
  assign chk_ahead  = s2_seq_q - s2_word_q.recov_seq;
  assign chk_behind = s2_word_q.recov_seq - s2_seq_q;

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      chk_pos_q <= s1_behind_q[POS_W-1:0];
    end
  end

  assign chk_vector = s2_valid_q && active && pass && !take && !s2_word_q.match;
  assign chk_match  = s2_valid_q && active && pass && !take && s2_word_q.match;

  a_vector_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_vector && !s2_ahead_q |-> !s2_word_q.seen[chk_pos_q] && next.seen[chk_pos_q] &&
      (next.recov_seq == s2_word_q.recov_seq))
  else $error("sdr_frer_lane: number %0d passed with its history bit set", s2_seq_q);
  a_vector_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_vector && s2_ahead_q |-> next.seen[0] && (next.recov_seq == s2_seq_q))
  else $error("sdr_frer_lane: number %0d passed ahead without taking bit 0", s2_seq_q);
  a_vector_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_vector |-> (s2_ahead_q ? chk_ahead : chk_behind) < SDR_SEQ_W'(s2_word_q.history))
  else $error("sdr_frer_lane: number %0d passed outside the history", s2_seq_q);
  a_match_differs :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_match |-> (s2_seq_q != s2_word_q.recov_seq) && (next.recov_seq == s2_seq_q))
  else $error("sdr_frer_lane: match recovery passed its last number %0d again", s2_seq_q);
  a_take_any :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && active && take |-> pass && !next.take_any && (next.recov_seq == s2_seq_q) &&
      (next.seen == (s2_above | FRER_HIST_MAX'(1))))
  else $error("sdr_frer_lane: take-any frame %0d not passed as the new start", s2_seq_q);
  a_inactive_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && !active |-> pass && (next == s2_word_q))
  else $error("sdr_frer_lane: frame without a tag or function changed the state");
`endif

endmodule
