// =============================================================================
// sdr_sched_guard.sv : overrun hold for preemptable closes
// =============================================================================

module sdr_sched_guard
  import sdr_pkg::*;
#(
    parameter  int unsigned WIRE_W = 24,
    parameter  int unsigned BASE_W = WIRE_W + 1,
    localparam int unsigned NCLS   = SDR_NUM_CLASSES,
    localparam int unsigned TX_W   = SDR_LEN_W + 7,
    localparam int unsigned LAT_W  = TX_W + 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             active_i,
    input  logic                             gate_hold_i,
    input  logic [  NCLS-1:0]                open_i,
    input  logic [  NCLS-1:0][SDR_TTC_W-1:0] ttc_i,
    input  logic [  NCLS-1:0]                hold_close_i,
    input  logic                             takeover_i,
    input  logic                             cycle_start_i,
    input  logic [  NCLS-1:0][SDR_WIN_W-1:0] window_i,
    input  logic [  NCLS-1:0][SDR_WIN_W-1:0] hold_window_i,
    input  logic [  NCLS-1:0]                cur_mask_i,
    input  logic [  NCLS-1:0]                old_mask_i,
    input  logic [WIRE_W-1:0]                cur_diff_i,
    input  logic [WIRE_W-1:0]                old_diff_i,
    input  logic                             check_i,
    input  logic                             busy_i,
    input  logic                             pre_load_i,
    input  logic                             pre_commit_i,
    input  logic [  TX_W-1:0]                commit_ns_i,
    input  logic [BASE_W-1:0]                base_i,
    input  logic [ LAT_W-1:0]                lat_i,
    input  logic [  NCLS-1:0][     TX_W-1:0] head_ns_i,
    input  logic [  TX_W-1:0]                gap_ns_i,
    input  logic [  TX_W-1:0]                tail_ns_i,
    output logic                             hold_o,
    output logic                             release_o,
    output logic                             escape_o,
    output logic [  NCLS-1:0]                room_o,
    output logic [WIRE_W-1:0]                rest_o,
    output logic [WIRE_W-1:0]                rest_old_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  // Closes further ahead than 2^CLOSE_W ns are all alike here, because no
  // remainder is that long.
  localparam int unsigned CLOSE_W = BASE_W + 1;
  localparam int unsigned NEED_W = CLOSE_W + 1;
  localparam int unsigned SUM_W = WIRE_W + 1;

  // A release, and a rest check that passes, wait until no dispatch has
  // changed the wire ends for as many cycles as their registered stages
  // take to follow them.
  localparam logic [2:0] SETTLED = 3'd7;

  // room left for the age of the time to close
  localparam int unsigned MARGIN_NS = 64;

  typedef logic [WIRE_W-1:0] left_t;
  typedef logic [SUM_W-1:0] sum_t;

  function automatic left_t ahead(input logic [WIRE_W-1:0] diff);
    return diff[WIRE_W-1] ? '0 : diff;
  endfunction

  function automatic left_t least(input sum_t a, input sum_t b);
    return left_t'((a < b) ? a : b);
  endfunction

  // ===========================================================================
  // Close per class and time left of the preemptable frames
  // ===========================================================================

  // A closed class counts as closing now.
  logic [NCLS-1:0][CLOSE_W-1:0] close_q;
  logic [NCLS-1:0] exempt_q;
  left_t cur_left_q;
  left_t old_left_q;
  left_t cur_cand_q;
  left_t old_cand_q;
  logic check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q    <= '0;
      exempt_q   <= '0;
      cur_left_q <= '0;
      old_left_q <= '0;
      cur_cand_q <= '0;
      old_cand_q <= '0;
      check_q    <= 1'b0;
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
        cur_cand_q <= cur_left_q;
        old_cand_q <= old_left_q;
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
  // Wire time bound of the preemptable frames
  // ===========================================================================

  left_t bounded_cur_q;
  left_t bounded_old_q;
  logic  release_now;

  // Each part is bounded by the transmission times of its frames as well as
  // by its end. A frame cut at a legal point has sent at least 60 bytes, more
  // than the 24 bytes that its next fragment adds, so T(L_e) covers what is
  // left of it after a resume. The older part is capped by its end when the
  // newest frame joins, so it cannot grow across a long run of frames. A
  // release loads the rests it let go, because their ends then restart a
  // dispatch latency late and still hold the pushes of the express frames
  // that the rests absorbed.
  left_t bound_cur_q;
  left_t bound_old_q;
  sum_t  bound_sum_q;
  sum_t  bound_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_cur_q <= '0;
      bound_old_q <= '0;
      bound_sum_q <= '0;
      bound_cap_q <= '0;
    end else begin
      bound_sum_q <= SUM_W'(bound_old_q) + SUM_W'(bound_cur_q);
      bound_cap_q <= SUM_W'(cur_left_q) + SUM_W'(gap_ns_i);
      if (pre_commit_i) begin
        bound_cur_q <= WIRE_W'(commit_ns_i);
        bound_old_q <= (old_mask_i == '0) ? '0 : least(bound_sum_q, bound_cap_q);
      end else if (release_now) begin
        bound_cur_q <= (bounded_cur_q > bounded_old_q) ? bounded_cur_q - bounded_old_q : '0;
        bound_old_q <= bounded_old_q;
      end else begin
        if (cur_mask_i == '0) begin
          bound_cur_q <= '0;
        end
        if (old_mask_i == '0) begin
          bound_old_q <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Park and release
  // ===========================================================================

  // The rest of every part is the lower of its time to its end, plus T(0)
  // for the fragment that the resume adds, and its bound. Every recorded
  // class must be open with room for the part up to the end of its own
  // frames: the newest class for the whole rest and the older classes for
  // the older part. A class whose close is a set-and-hold entry needs room
  // for T(124) only, because the list hold stops the rest before it.
  logic gate_hold_q;
  logic park;
  logic [NCLS-1:0] mask;
  logic [2:0] settle_q;
  left_t rest_cur_q;
  left_t rest_old_q;
  sum_t padded_cur_q;
  sum_t padded_old_q;
  logic [NEED_W-1:0] need_cur_q;
  logic [NEED_W-1:0] need_old_q;
  logic [NEED_W-1:0] need_part_q;
  logic [NCLS-1:0] fit_cur_q;
  logic [NCLS-1:0] fit_old_q;
  logic [NCLS-1:0] fit_part_q;
  logic [NCLS-1:0] ready;

  logic escape_req_q;
  logic escape_force_q;
  logic escape_go;
  logic escape_q;

  assign mask = cur_mask_i | old_mask_i;

  // A list hold that rises over preemptable frames parks them like an
  // overrun does, with all of their time left as the rest. A rest let go
  // after a takeover is not parked again.
  assign park = active_i && !hold_o && !escape_q
      && (overrun || (gate_hold_i && !gate_hold_q && mask != '0));

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      ready[c] = open_i[c] && (!cur_mask_i[c] || fit_cur_q[c] || fit_part_q[c])
          && (!old_mask_i[c] || fit_old_q[c] || fit_part_q[c]);
    end
  end

  assign release_now = hold_o && !gate_hold_i && !busy_i && (settle_q == SETTLED)
      && (escape_go || (&(~mask | ready)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_hold_q   <= 1'b0;
      hold_o        <= 1'b0;
      release_o     <= 1'b0;
      settle_q      <= '0;
      rest_cur_q    <= '0;
      rest_old_q    <= '0;
      padded_cur_q  <= '1;
      padded_old_q  <= '1;
      bounded_cur_q <= '1;
      bounded_old_q <= '1;
      need_cur_q    <= '1;
      need_old_q    <= '1;
      need_part_q   <= '1;
      fit_cur_q     <= '0;
      fit_old_q     <= '0;
      fit_part_q    <= '0;
    end else begin
      gate_hold_q <= gate_hold_i;
      release_o <= 1'b0;

      // rests, bounded, then against every close
      padded_cur_q <= SUM_W'(rest_cur_q) + SUM_W'(gap_ns_i);
      padded_old_q <= SUM_W'(rest_old_q) + SUM_W'(gap_ns_i);
      bounded_cur_q <= least(padded_cur_q, bound_sum_q);
      bounded_old_q <= least(padded_old_q, SUM_W'(bound_old_q));
      need_cur_q <= NEED_W'(base_i) + NEED_W'(bounded_cur_q);
      need_old_q <= NEED_W'(base_i) + NEED_W'(bounded_old_q);
      need_part_q <= NEED_W'(base_i) + NEED_W'(tail_ns_i);
      for (int c = 0; c < NCLS; c++) begin
        fit_cur_q[c]  <= NEED_W'(close_q[c]) >= need_cur_q;
        fit_old_q[c]  <= NEED_W'(close_q[c]) >= need_old_q;
        fit_part_q[c] <= exempt_q[c] && (NEED_W'(close_q[c]) >= need_part_q);
      end

      if (busy_i) begin
        settle_q <= '0;
      end else if (settle_q != SETTLED) begin
        settle_q <= settle_q + 3'd1;
      end

      if (park) begin
        hold_o <= 1'b1;
        settle_q <= '0;
        rest_cur_q <= (overrun ? cur_cand_q : cur_left_q)
            + (pre_commit_i ? WIRE_W'(commit_ns_i) : '0);
        rest_old_q <= overrun ? old_cand_q : old_left_q;
      end else if (!active_i || release_now) begin
        hold_o    <= 1'b0;
        release_o <= hold_o;
      end else if (hold_o && pre_commit_i) begin
        // a frame dispatched just before the park lands behind the rest
        rest_cur_q <= rest_cur_q + WIRE_W'(commit_ns_i);
        rest_old_q <= rest_cur_q;
      end
    end
  end

  assign rest_o     = bounded_cur_q;
  assign rest_old_o = bounded_old_q;

  // ===========================================================================
  // Rest check of a preemptable dispatch
  // ===========================================================================

  // A preemptable head joins the rest that a park would hold now. It goes
  // only where that rest and the head after it could be released at once
  // with the margin: every recorded class needs room for the rest, the
  // class of the head for the rest and the head, and a set-and-hold close
  // for T(124). The check applies while another class is recorded, and
  // also while the bound of the older part still holds the time of a class
  // that has left, because that time would otherwise count against the
  // class of the head at the release.
  logic [LAT_W-1:0] lat_margin_q;
  logic mixed_q;
  left_t cut_q;
  logic [NEED_W-1:0] room_rest_q;
  logic [NEED_W-1:0] room_tail_q;
  logic [NCLS-1:0][NEED_W-1:0] room_head_q;
  logic [NCLS-1:0] room_old_q;
  logic [NCLS-1:0] room_old_late_q;
  logic [NCLS-1:0] room_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_margin_q    <= '1;
      cut_q           <= '1;
      room_rest_q     <= '1;
      room_tail_q     <= '1;
      room_head_q     <= '1;
      room_old_q      <= '0;
      room_old_late_q <= '0;
      room_new_q      <= '0;
      mixed_q         <= 1'b0;
    end else begin
      mixed_q <= (old_mask_i != '0) && (mixed_q || ((old_mask_i & ~cur_mask_i) != '0));
      lat_margin_q <= lat_i + LAT_W'(MARGIN_NS);
      cut_q <= least(bound_sum_q, bound_cap_q);
      room_rest_q <= NEED_W'(lat_margin_q) + NEED_W'(cut_q);
      room_tail_q <= NEED_W'(lat_margin_q) + NEED_W'(tail_ns_i);
      for (int c = 0; c < NCLS; c++) begin
        room_head_q[c] <= room_rest_q + NEED_W'(head_ns_i[c]);
        room_old_q[c] <= (NEED_W'(close_q[c]) >= room_rest_q)
            || (exempt_q[c] && (NEED_W'(close_q[c]) >= room_tail_q));
        room_new_q[c] <= (NEED_W'(close_q[c]) >= room_head_q[c])
            || (exempt_q[c] && (NEED_W'(close_q[c]) >= room_tail_q));
      end
      room_old_late_q <= room_old_q;
    end
  end

  // The masks and bounds of a dispatch reach the result over several
  // cycles, so every class waits for it to settle while a class is
  // recorded.
  logic settled;

  assign settled = (settle_q == SETTLED) && !busy_i;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      logic [NCLS-1:0] others;
      others = mask & ~(NCLS'(1) << c);
      room_o[c] = (mask == '0) || (settled && ((others == '0 && !mixed_q)
          || (room_new_q[c] && (&(~others | room_old_late_q)))));
    end
  end

  // ===========================================================================
  // Rests recorded across a takeover
  // ===========================================================================

  // The parts recorded at a takeover were dispatched under the old list, so
  // the new one need not give them room. Such a rest is let go once the
  // window measurement shows a class too long for its part, or, for a rest
  // of two or more classes, once a cycle of the new list has started while
  // it was parked. A rest of one class with room in its window is left to
  // the normal release. A rest let go goes while every recorded class is
  // open, at once where a class never opens, and at the next cycle start
  // whatever its gates show, because the new list need not open its classes
  // together. It then goes alone and is not parked again until its classes
  // leave.
  logic armed_cur_q;
  logic armed_old_q;
  logic armed_cur;
  logic armed_old;
  logic [NEED_W-1:0] part_cur_q;
  logic [NEED_W-1:0] part_old_q;
  logic [NEED_W-1:0] part_cur_tail_q;
  logic [NEED_W-1:0] part_old_tail_q;
  logic [NCLS-1:0] short_cur_q;
  logic [NCLS-1:0] short_old_q;
  logic [NCLS-1:0] shut;
  logic hopeless;
  logic several;
  logic new_cycle;

  function automatic logic in_window(input logic [SDR_WIN_W-1:0] window,
                                     input logic [NEED_W-1:0] need_ns);
    return (&window) || (NEED_W'(window) >= need_ns);
  endfunction

  function automatic logic too_long(
      input logic [SDR_WIN_W-1:0] window, input logic [SDR_WIN_W-1:0] hold_window,
      input logic [NEED_W-1:0] need_ns, input logic [NEED_W-1:0] tail_ns);
    return !in_window(window, need_ns) && !in_window(hold_window, tail_ns);
  endfunction

  function automatic left_t lower(input left_t a, input logic [TX_W-1:0] b);
    return (a < WIRE_W'(b)) ? a : WIRE_W'(b);
  endfunction

  always_comb begin
    armed_cur = armed_cur_q && (cur_mask_i != '0);
    armed_old = armed_old_q && (old_mask_i != '0);
    if (pre_load_i) begin
      armed_old = armed_old || armed_cur;
      armed_cur = 1'b0;
    end
    if (takeover_i) begin
      armed_cur = pre_load_i || (cur_mask_i != '0);
      armed_old = pre_load_i ? (mask != '0) : (old_mask_i != '0);
    end
  end

  assign hopeless  = ((cur_mask_i & short_cur_q) != '0) || ((old_mask_i & short_old_q) != '0);
  assign several   = (mask & (mask - NCLS'(1))) != '0;
  assign new_cycle = cycle_start_i && !takeover_i;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      shut[c] = window_i[c] == '0;
    end
  end

  assign escape_go = escape_req_q && (escape_force_q || ((mask & ~open_i) == '0)
      || ((mask & shut) != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_cur_q     <= 1'b0;
      armed_old_q     <= 1'b0;
      part_cur_q      <= '1;
      part_old_q      <= '1;
      part_cur_tail_q <= '1;
      part_old_tail_q <= '1;
      short_cur_q     <= '0;
      short_old_q     <= '0;
      escape_req_q    <= 1'b0;
      escape_force_q  <= 1'b0;
      escape_q        <= 1'b0;
    end else begin
      armed_cur_q <= armed_cur;
      armed_old_q <= armed_old;

      // the head frame rule of the window check, applied to each part
      part_cur_q <= NEED_W'(lat_margin_q) + NEED_W'(bounded_cur_q);
      part_old_q <= NEED_W'(lat_margin_q) + NEED_W'(bounded_old_q);
      part_cur_tail_q <= NEED_W'(lat_margin_q) + NEED_W'(lower(bounded_cur_q, tail_ns_i));
      part_old_tail_q <= NEED_W'(lat_margin_q) + NEED_W'(lower(bounded_old_q, tail_ns_i));
      for (int c = 0; c < NCLS; c++) begin
        short_cur_q[c] <= too_long(window_i[c], hold_window_i[c], part_cur_q, part_cur_tail_q);
        short_old_q[c] <= too_long(window_i[c], hold_window_i[c], part_old_q, part_old_tail_q);
      end

      if (!active_i || release_now) begin
        escape_req_q   <= 1'b0;
        escape_force_q <= 1'b0;
      end else if (escape_req_q) begin
        escape_force_q <= escape_force_q || new_cycle;
      end else if (hold_o && (armed_cur_q || armed_old_q)
          && ((hopeless && settle_q == SETTLED) || (new_cycle && several))) begin
        escape_req_q <= 1'b1;
      end

      if (!active_i || (mask == '0 && !hold_o)) begin
        escape_q <= 1'b0;
      end else if (release_now && escape_go) begin
        escape_q <= 1'b1;
      end
    end
  end

  assign escape_o = escape_q;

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
  a_release_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_now && !escape_force_q && (mask & shut) == '0 |-> (mask & ~open_i) == '0)
  else $error("sdr_sched_guard: rest released with a recorded class closed");
  a_escape_armed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      escape_req_q
  ) |-> $past(
      armed_cur_q || armed_old_q
  ))
  else $error("sdr_sched_guard: rest let go without a takeover");
  a_escape_no_park :
  assert property (@(posedge clk) disable iff (!rst_n) escape_q |-> !park)
  else $error("sdr_sched_guard: rest parked again after a takeover let it go");
`endif

endmodule
