// =============================================================================
// sdr_sched_guard.sv : overrun hold for preemptable closes
// =============================================================================

module sdr_sched_guard
  import sdr_pkg::*;
#(
    parameter  int unsigned WIRE_W = 24,
    parameter  int unsigned BASE_W = WIRE_W + 1,
    localparam int unsigned NCLS   = SDR_NUM_CLASSES,
    localparam int unsigned TX_W   = SDR_LEN_W + 7
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             active_i,
    input  logic                             gate_hold_i,
    input  logic [  NCLS-1:0]                open_i,
    input  logic [  NCLS-1:0][SDR_TTC_W-1:0] ttc_i,
    input  logic [  NCLS-1:0]                hold_close_i,
    input  logic [  NCLS-1:0][SDR_WIN_W-1:0] window_i,
    input  logic [  NCLS-1:0]                cur_mask_i,
    input  logic [  NCLS-1:0]                old_mask_i,
    input  logic [WIRE_W-1:0]                cur_diff_i,
    input  logic [WIRE_W-1:0]                old_diff_i,
    input  logic                             check_i,
    input  logic                             busy_i,
    input  logic                             pre_commit_i,
    input  logic [  TX_W-1:0]                commit_ns_i,
    input  logic [BASE_W-1:0]                lat_i,
    input  logic [BASE_W-1:0]                base_i,
    input  logic [  TX_W-1:0]                gap_ns_i,
    output logic                             hold_o,
    output logic                             release_o,
    output logic [WIRE_W-1:0]                rest_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  // Closes further ahead than 2^CLOSE_W ns are all alike here, because no
  // remainder is that long.
  localparam int unsigned CLOSE_W = BASE_W + 1;
  localparam int unsigned NEED_W = CLOSE_W + 1;

  // A window within 64 ns of the remainder may never pass the fit, because
  // the time to close trails by up to that much.
  localparam int unsigned AGE_NS = 64;

  // A release waits until no dispatch has changed the wire ends for as many
  // cycles as the release base and the fit results take to follow them.
  localparam logic [2:0] SETTLED = 3'd7;

  typedef logic [WIRE_W-1:0] left_t;

  function automatic left_t ahead(input logic [WIRE_W-1:0] diff);
    return diff[WIRE_W-1] ? '0 : diff;
  endfunction

  // ===========================================================================
  // Close per class and time left of the preemptable frames
  // ===========================================================================

  // A closed class counts as closing now.
  logic [NCLS-1:0][CLOSE_W-1:0] close_q;
  logic [NCLS-1:0] exempt_q;
  left_t cur_left_q;
  left_t old_left_q;
  left_t rest_cand_q;
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q     <= '0;
      exempt_q    <= '0;
      cur_left_q  <= '0;
      old_left_q  <= '0;
      rest_cand_q <= '0;
      check_q     <= 1'b0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        if (!open_i[c]) begin
          close_q[c] <= '0;
        end else if (ttc_i[c][SDR_TTC_W-1:CLOSE_W] != '0) begin
          close_q[c] <= '1;
        end else begin
          close_q[c] <= ttc_i[c][CLOSE_W-1:0];
        end
      end
      exempt_q   <= open_i & hold_close_i;
      cur_left_q <= ahead(cur_diff_i);
      old_left_q <= ahead(old_diff_i);
      check_q    <= check_i;
      if (check_i) begin
        rest_cand_q <= cur_left_q;
      end
    end
  end

  // ===========================================================================
  // Express frames that push a preemptable frame past its close
  // ===========================================================================

  // The check follows the wire end update of the express frame by a cycle,
  // so the time left already holds it. A close at a set-and-hold entry is
  // left to the list hold, which stops the frame before it.
  logic [NCLS-1:0] late;
  logic overrun;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      late[c] = !exempt_q[c] && (
          (cur_mask_i[c] && CLOSE_W'(cur_left_q) > close_q[c])
          || (old_mask_i[c] && CLOSE_W'(old_left_q) > close_q[c]));
    end
    overrun = check_q && (late != '0);
  end

  // ===========================================================================
  // Park and release
  // ===========================================================================

  logic gate_hold_q;
  logic park;
  logic [NCLS-1:0] mask;
  logic [2:0] settle_q;
  left_t rest_q;
  logic [NEED_W-1:0] need_q;
  logic [NEED_W-1:0] span_q;
  logic [NCLS-1:0] fit_q;
  logic [NCLS-1:0] short_q;
  logic [NCLS-1:0] seen_q;
  logic release_now;

  assign mask = cur_mask_i | old_mask_i;

  // A list hold that rises over preemptable frames parks them like an
  // overrun does, with all of their time left as the rest.
  assign park = active_i && !hold_o && (overrun || (gate_hold_i && !gate_hold_q && mask != '0));

  // The rest goes when every class of it is open with room for it. A class
  // whose longest window is too short for the rest alone, not counting the
  // express frames ahead of it, and classes that never
  // have room together, would hold it for ever. The rest therefore goes
  // without a short class, and once every class has had room since the
  // park it goes whenever one of them has room, although it then overruns
  // the close of another.
  assign release_now = hold_o && !gate_hold_i && !busy_i && (settle_q == SETTLED)
      && ((&(~mask | fit_q | short_q)) || ((&(~mask | seen_q)) && (mask & fit_q) != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_hold_q <= 1'b0;
      hold_o      <= 1'b0;
      release_o   <= 1'b0;
      settle_q    <= '0;
      rest_q      <= '0;
      need_q      <= '1;
      span_q      <= '1;
      fit_q       <= '0;
      short_q     <= '0;
      seen_q      <= '0;
    end else begin
      gate_hold_q <= gate_hold_i;
      release_o   <= 1'b0;
      need_q      <= NEED_W'(base_i) + NEED_W'(rest_q) + NEED_W'(gap_ns_i);
      span_q      <= NEED_W'(lat_i) + NEED_W'(rest_q) + NEED_W'(gap_ns_i) + NEED_W'(AGE_NS);
      for (int c = 0; c < NCLS; c++) begin
        fit_q[c]   <= NEED_W'(close_q[c]) >= need_q;
        short_q[c] <= !(&window_i[c]) && (NEED_W'(window_i[c]) < span_q);
      end
      if (busy_i) begin
        settle_q <= '0;
      end else if (settle_q != SETTLED) begin
        settle_q <= settle_q + 3'd1;
      end

      if (park) begin
        hold_o <= 1'b1;
        settle_q <= '0;
        seen_q <= '0;
        rest_q <= (overrun ? rest_cand_q : cur_left_q) + (pre_commit_i ? WIRE_W'(commit_ns_i) : '0);
      end else if (!active_i || release_now) begin
        hold_o    <= 1'b0;
        release_o <= hold_o;
      end else if (hold_o) begin
        if (pre_commit_i) begin
          rest_q <= rest_q + WIRE_W'(commit_ns_i);
        end
        if (!gate_hold_i && settle_q == SETTLED) begin
          seen_q <= seen_q | fit_q | short_q;
        end
      end
    end
  end

  assign rest_o = rest_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {active_i, gate_hold_i, check_i, busy_i, cur_mask_i, old_mask_i, hold_o}
  ))
  else $error("sdr_sched_guard: unknown preemptable state");
  a_park_with_frames :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> mask != '0)
  else $error("sdr_sched_guard: park without a preemptable frame");
  a_inactive_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !active_i |=> !hold_o)
  else $error("sdr_sched_guard: overrun hold without active preemption");
  a_list_hold_keeps :
  assert property (@(posedge clk) disable iff (!rst_n) hold_o && gate_hold_i && active_i |=> hold_o)
  else $error("sdr_sched_guard: rest released under the list hold");
`endif

endmodule
