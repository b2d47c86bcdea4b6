// =============================================================================
// sdr_frer_lane_fv.sv : recovery history proof harness for sdr_frer_lane
// =============================================================================

module sdr_frer_lane_fv
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter int unsigned HISTORY = 4,
    parameter bit MATCH = 1'b0,
    // RESET_TIMEOUT in us, 0 for none
    parameter int unsigned TIMEOUT_US = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  has_tag,
    input logic [ SDR_SEQ_W-1:0] seq,
    input logic                  take_flag,
    input logic                  merged,
    input logic [SDR_TIME_W-1:0] mono,
    input logic [ SDR_SEQ_W-1:0] tracked
);

  // ===========================================================================
  // One recovery function
  // ===========================================================================

  // The banks and forwarding of sdr_frer_state hand each operation the
  // result of the one before on the same function. Here that state is held
  // in the harness, and the parameters are constants.
  logic [SDR_SEQ_W-1:0] recov_seq_q;
  logic take_any_q;
  logic [FRER_HIST_MAX-1:0] seen_q;
  logic [SDR_TIME_W-1:0] last_pass_q;
  frer_func_t word;
  frer_func_t state;
  frer_func_t result;
  logic done;
  logic pass;
  logic consumed;
  logic [7:0] incr;

  always_comb begin
    state               = '0;
    state.valid         = 1'b1;
    state.match         = MATCH;
    state.history       = FRER_HIST_W'(HISTORY);
    state.paths         = FRER_PATHS_W'(2);
    state.reset_timeout = FRER_TIMEOUT_W'(TIMEOUT_US);
    state.last_pass     = last_pass_q;
    state.recov_seq     = recov_seq_q;
    state.take_any      = take_any_q;
    state.seen          = seen_q;
    word                = state;
    if (done) begin
      word.recov_seq = result.recov_seq;
      word.take_any  = result.take_any;
      word.seen      = result.seen;
      word.last_pass = result.last_pass;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recov_seq_q <= '0;
      take_any_q  <= 1'b1;
      seen_q      <= '1;
      last_pass_q <= '0;
    end else if (done) begin
      recov_seq_q <= result.recov_seq;
      take_any_q  <= result.take_any;
      seen_q      <= result.seen;
      last_pass_q <= result.last_pass;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sdr_frer_lane u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .use_i      (start),
      .word_i     (word),
      .tagged_i   (has_tag),
      .seq_i      (seq),
      .mono_i     (mono),
      .take_flag_i(take_flag),
      .merged_i   (merged),
      .done_o     (done),
      .result_o   (result),
      .pass_o     (pass),
      .dup_o      (),
      .rogue_o    (),
      .consumed_o (consumed),
      .incr_o     (incr),
      .lost_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Operations in flight
  // ===========================================================================

  logic [2:0] busy_q;
  logic [2:0] has_tag_q;
  logic [2:0] take_q;
  logic [2:0][SDR_SEQ_W-1:0] seq_q;
  logic [2:0][SDR_TIME_W-1:0] mono_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= {busy_q[1:0], start};
    end
  end

  always_ff @(posedge clk) begin
    has_tag_q <= {has_tag_q[1:0], has_tag};
    take_q   <= {take_q[1:0], take_flag || word.take_any};
    seq_q    <= {seq_q[1:0], seq};
    mono_q   <= {mono_q[1:0], mono};
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q;
  logic [SDR_SEQ_W-1:0] tracked_q;
  logic [SDR_TIME_W-1:0] mono_last_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    tracked_q <= tracked;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mono_last_q <= '0;
    end else if (start) begin
      mono_last_q <= mono;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (tracked == tracked_q);
    end
    // one operation of the function at a time, as the pipeline spaces them
    // and with a monotonic time that never moves back
    if (started_q && rst_n && start) begin
      assume ((busy_q[1:0] == '0) && (mono >= mono_last_q));
    end
  end

  // ===========================================================================
  // Tracked number
  // ===========================================================================

  // Set when the tracked number passes. Cleared by a take-any start or once
  // a number passed at least HISTORY ahead of it, as then it is behind the
  // window. Numbers are compared modulo 2^16.
  logic active_done;
  logic passed;
  logic taken;
  logic [SDR_SEQ_W-1:0] done_seq;
  logic [SDR_SEQ_W-1:0] lead;
  logic [SDR_SEQ_W-1:0] behind;
  logic live_q;

  assign active_done = done && has_tag_q[2];
  assign done_seq = seq_q[2];
  // The number enters the history also when a merged step discards the
  // frame, so the history follows the state's own pass.
  assign passed = active_done && incr[SDR_RF_PASSED];
  assign taken = active_done && pass;
  assign lead = done_seq - tracked;
  assign behind = recov_seq_q - tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else if (active_done && consumed) begin
      live_q <= (done_seq == tracked);
    end else if (passed && (done_seq == tracked)) begin
      live_q <= 1'b1;
    end else if (passed && !MATCH && (lead >= SDR_SEQ_W'(HISTORY)) && !lead[SDR_SEQ_W-1]) begin
      live_q <= 1'b0;
    end else if (passed && MATCH) begin
      live_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Reset timeout
  // ===========================================================================

  // The time of the last pass is kept here apart from the state, and the
  // operation is due to time out when RESET_TIMEOUT has passed since then.
  // A difference of 2^63 ns or more reads as negative and never times out.
  logic [SDR_TIME_W-1:0] pass_time_q;
  logic [SDR_TIME_W-1:0] pass_time;
  logic [SDR_TIME_W-1:0] idle;
  logic [2:0] due_q;

  assign pass_time = passed ? mono_q[2] : pass_time_q;
  assign idle = mono - pass_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_time_q <= '0;
    end else begin
      pass_time_q <= pass_time;
    end
  end

  always_ff @(posedge clk) begin
    due_q <= {
      due_q[1:0],
      (TIMEOUT_US != 0) && !idle[SDR_TIME_W-1] && (idle >= SDR_TIME_W'(TIMEOUT_US * 1000))
    };
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // never twice within the history, unless a take-any start forgot it
      if (taken && !consumed && live_q) begin
        assert (done_seq != tracked);
      end
      // take-any only after a reset, a take flag or the reset timeout, and
      // always at the timeout
      if (active_done && consumed) begin
        assert (take_q[2] || due_q[2]);
      end
      if (active_done && due_q[2]) begin
        assert (consumed);
      end
      assert (last_pass_q == pass_time_q);
      // The invariants below make the property inductive. The pipeline
      // holds at most the one operation the harness counts, and the tracked
      // number, while live, sits in the history of the state.
      assert (busy_q == {done, u_dut.s2_valid_q, u_dut.s1_valid_q});
      if (busy_q[0]) begin
        assert ((u_dut.s1_word_q == state) && (u_dut.s1_seq_q == seq_q[0]) &&
                (u_dut.s1_tagged_q == has_tag_q[0]) && (u_dut.s1_take_q == take_q[0]));
      end
      if (busy_q[1]) begin
        assert ((u_dut.s2_word_q == state) && (u_dut.s2_seq_q == seq_q[1]) &&
                (u_dut.s2_tagged_q == has_tag_q[1]) && (u_dut.s2_take_q == take_q[1]));
      end
      assert ((seen_q & frer_above(FRER_HIST_W'(HISTORY))) == frer_above(FRER_HIST_W'(HISTORY)));
      if (live_q && !MATCH) begin
        assert ((behind < SDR_SEQ_W'(HISTORY)) && seen_q[behind[4:0]]);
      end
      if (live_q && MATCH) begin
        assert (recov_seq_q == tracked);
      end
      // an operation without a tag or function passes and changes nothing
      if (done && !has_tag_q[2]) begin
        assert (pass && !consumed);
      end
    end
  end

endmodule
