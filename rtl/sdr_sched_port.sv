// =============================================================================
// sdr_sched_port.sv : express and preemptable dispatchers of one port
// =============================================================================

module sdr_sched_port
  import sdr_pkg::*;
#(
    parameter bit HAS_PRE = 1'b1,
    localparam int unsigned NCLS = SDR_NUM_CLASSES
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // only the strip, latency, class map, ps per byte and shaper fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_port_cfg_t                   port_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [  SDR_LEN_W-1:0] max_frame_len_i,
    // the takeover and cycle start marks feed only the overrun hold
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_gate_t                       gate_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            pmac_active_i,
    input  logic          [            7:0] elapsed_ns_i,
    input  logic          [       NCLS-1:0] hoq_valid_i,
    input  sdr_hoq_t      [       NCLS-1:0] hoq_i,
    input  logic                            exp_idle_i,
    input  logic                            pre_idle_i,
    input  logic                            exp_done_i,
    input  logic                            pre_done_i,
    output logic                            req_valid_o,
    output logic                            req_pre_o,
    output logic          [SDR_CLASS_W-1:0] req_class_o,
    output logic                            req_discard_o,
    input  logic                            grant_i,
    input  logic                            accept_i,
    input  logic                            accept_pre_i,
    output logic                            hold_o,
    output logic                            discarded_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned EXP = 0;
  localparam int unsigned PRE = 1;
  localparam int unsigned WIRE_W = 24;
  localparam int unsigned TX_W = SDR_LEN_W + 7;
  localparam int unsigned LAT_W = TX_W + 1;
  localparam int unsigned BASE_W = WIRE_W + 1;
  localparam int unsigned SUM_W = BASE_W + 1;
  localparam int unsigned INFLIGHT = 4;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT + 1);
  localparam int unsigned CLS_CNT_W = $clog2(2 * INFLIGHT + 1);
  localparam int unsigned COOL_W = 4;

  // Dispatch to the first byte on the wire, with margin for arbitration
  // waits and for the registered time-to-close and wire-free inputs.
  localparam int unsigned DISPATCH_NS = 128;

  // Longest part of a preemptable frame that the MAC merge cannot cut
  // (124 bytes), plus FCS, preamble and gap.
  localparam int unsigned TAIL_BYTES = 124 + SDR_WIRE_OVERHEAD;

  // A started preemptable part less than T(44) from its end has fewer than
  // 52 bytes of frame data left besides FCS and gap, which the MAC merge can
  // no longer cut.
  localparam int unsigned RETIRE_BYTES = 44 + SDR_WIRE_OVERHEAD;

  // A dispatch reaches the fit checks of the next one through the wire
  // update, wire end, time left, base, sum or slack, fit and eligibility
  // registers. Both sides of the port wait that long before they dispatch
  // again. A frame dispatched before its own time was known waits for the
  // time unit as well.
  localparam logic [COOL_W-1:0] COOL_CYCLES = COOL_W'(6);
  localparam logic [COOL_W-1:0] COOL_SLOW = COOL_W'(11);

  // Cycles from an opening during which a class whose time to close is not
  // final yet holds back the lower classes of its side. This covers the
  // close search over about a hundred entries, and a search that keeps
  // falling back cannot stop the lower classes for longer.
  localparam int unsigned PRIO_WAIT = 128;
  localparam int unsigned AGE_W = $clog2(PRIO_WAIT + 1);

  typedef enum logic [2:0] {
    OP_QUEUE  = 3'd0,
    OP_COMMIT = 3'd1,
    OP_MAX    = 3'd2,
    OP_TAIL   = 3'd3,
    OP_GAP    = 3'd4,
    OP_RETIRE = 3'd5
  } op_e;

  typedef struct packed {
    op_e kind;
    logic [SDR_CLASS_W-1:0] cls;
    logic [SDR_LEN_W-1:0] bytes;
  } op_tag_t;

  function automatic logic [SDR_CLASS_W-1:0] top_class(input logic [NCLS-1:0] mask);
    logic [SDR_CLASS_W-1:0] idx;
    idx = '0;
    for (int c = 0; c < NCLS; c++) begin
      if (mask[c]) begin
        idx = SDR_CLASS_W'(c);
      end
    end
    return idx;
  endfunction

  // a class of the first mask above every class of the second
  function automatic logic outranked(input logic [NCLS-1:0] waiting, input logic [NCLS-1:0] cand);
    logic result;
    result = 1'b0;
    for (int c = 0; c < NCLS; c++) begin
      if (waiting[c] && (cand >> c) == '0) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // time to close holds at least the sum
  function automatic logic fits(input logic [SDR_TTC_W-1:0] ttc, input logic [SUM_W-1:0] sum);
    return (ttc[SDR_TTC_W-1:SUM_W] != '0) || (ttc[SUM_W-1:0] >= sum);
  endfunction

  // ===========================================================================
  // Gate inputs
  // ===========================================================================

  // A class counts as open only while both the registered and the delayed
  // open state say so. The delayed copy lines up with the fit results, which
  // come a cycle after the registered time to close, so a gate that opens
  // with a short time to close never passes on a stale fit.

  logic [NCLS-1:0] open_q;
  logic [NCLS-1:0] open_fit_q;
  logic [NCLS-1:0] head_seen_q;
  logic [NCLS-1:0][SDR_TTC_W-1:0] ttc_q;
  logic [NCLS-1:0] ttc_final_q;
  logic [NCLS-1:0][AGE_W-1:0] open_age_q;
  logic [NCLS-1:0] hold_close_q;
  logic gate_hold;
  logic overrun_hold;
  logic held;
  logic pmac_active_q;
  logic pmac_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= '0;
      open_fit_q    <= '0;
      head_seen_q   <= '0;
      ttc_q         <= '0;
      ttc_final_q   <= '0;
      open_age_q    <= '0;
      hold_close_q  <= '0;
      pmac_active_q <= 1'b0;
    end else begin
      open_q        <= gate_i.open;
      open_fit_q    <= open_q;
      head_seen_q   <= hoq_valid_i;
      ttc_q         <= gate_i.ttc;
      ttc_final_q   <= gate_i.ttc_final;
      hold_close_q  <= gate_i.hold_close;
      pmac_active_q <= pmac_active_i && HAS_PRE;
      for (int c = 0; c < NCLS; c++) begin
        if (!gate_i.open[c]) begin
          open_age_q[c] <= '0;
        end else if (open_age_q[c] != AGE_W'(PRIO_WAIT)) begin
          open_age_q[c] <= open_age_q[c] + 1'b1;
        end
      end
    end
  end

  // The list hold goes to the pin in the cycle the gate engine changes it,
  // and the dispatchers see it in the same cycle.
  assign gate_hold = gate_i.hold && HAS_PRE;
  assign held = gate_hold || overrun_hold;
  assign hold_o = held;
  assign pmac_change = (pmac_active_i && HAS_PRE) != pmac_active_q;

  // ===========================================================================
  // Slots, in-flight frames and the class map
  // ===========================================================================

  logic [1:0] slot_valid_q;
  logic [1:0] slot_granted_q;
  logic [1:0][SDR_CLASS_W-1:0] slot_class_q;
  logic [1:0] slot_discard_q;
  logic [NCLS-1:0] accepted_q;
  logic [NCLS-1:0] pending;
  logic [NCLS-1:0] map_q;
  logic [NCLS-1:0][CLS_CNT_W-1:0] cls_cnt_q;
  logic [1:0][COOL_W-1:0] cool_q;

  logic [1:0] ctx_idle;
  logic [1:0] ctx_done;
  logic [1:0] load;
  logic load_any;
  logic [SDR_CLASS_W-1:0] load_class;
  logic [1:0] discard;
  logic [SDR_CLASS_W-1:0] discard_class;
  logic [1:0][SDR_CLASS_W-1:0] done_class;
  logic [1:0][INFLIGHT_W-1:0] inflight;
  logic [1:0] inflight_ready;
  logic [1:0] inflight_valid;
  logic [NCLS-1:0] map_target;
  logic [NCLS-1:0] map_update;

  assign ctx_idle = {pre_idle_i && HAS_PRE, exp_idle_i};
  assign ctx_done = {pre_done_i && HAS_PRE, exp_done_i};
  assign load_any = |load;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      pending[c] = accepted_q[c]
          || (slot_valid_q[EXP] && slot_class_q[EXP] == SDR_CLASS_W'(c))
          || (slot_valid_q[PRE] && slot_class_q[PRE] == SDR_CLASS_W'(c));
    end
  end

  // class of every dispatched frame until its context reports it sent
  for (genvar s = 0; s < 2; s++) begin : g_inflight
    sdr_fifo #(
        .T    (logic [SDR_CLASS_W-1:0]),
        .DEPTH(INFLIGHT)
    ) u_inflight (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush_i    (1'b0),
        .in_valid_i (load[s]),
        .in_ready_o (inflight_ready[s]),
        .in_data_i  (load_class),
        .out_valid_o(inflight_valid[s]),
        .out_ready_i(ctx_done[s]),
        .out_data_o (done_class[s]),
        .count_o    (inflight[s])
    );
  end

  // A class moves to its new side only while none of its frames is in flight
  // on either side, so its frames never reorder across the two contexts.
  assign map_target = HAS_PRE ? port_cfg_i.preempt_map : '0;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      map_update[c] = (map_target[c] != map_q[c]) && (cls_cnt_q[c] == '0)
          && !(load_any && load_class == SDR_CLASS_W'(c));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q     <= '0;
      cls_cnt_q <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        if (map_update[c]) begin
          map_q[c] <= map_target[c];
        end
        cls_cnt_q[c] <= cls_cnt_q[c]
            + CLS_CNT_W'(load_any && load_class == SDR_CLASS_W'(c))
            - CLS_CNT_W'(ctx_done[EXP] && done_class[EXP] == SDR_CLASS_W'(c))
            - CLS_CNT_W'(ctx_done[PRE] && done_class[PRE] == SDR_CLASS_W'(c));
      end
    end
  end

  // slots hold a selection until the dequeue is accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_granted_q <= '0;
      slot_class_q   <= '0;
      slot_discard_q <= '0;
      accepted_q     <= '0;
      discarded_o    <= 1'b0;
    end else begin
      discarded_o <= accept_i && slot_discard_q[accept_pre_i];
      for (int c = 0; c < NCLS; c++) begin
        if (!hoq_valid_i[c]) begin
          accepted_q[c] <= 1'b0;
        end
      end
      if (grant_i) begin
        slot_granted_q[req_pre_o] <= 1'b1;
      end
      if (accept_i) begin
        slot_valid_q[accept_pre_i] <= 1'b0;
        slot_granted_q[accept_pre_i] <= 1'b0;
        accepted_q[slot_class_q[accept_pre_i]] <= 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        if (load[s]) begin
          slot_valid_q[s]   <= 1'b1;
          slot_class_q[s]   <= load_class;
          slot_discard_q[s] <= 1'b0;
        end else if (discard[s]) begin
          slot_valid_q[s]   <= 1'b1;
          slot_class_q[s]   <= discard_class;
          slot_discard_q[s] <= 1'b1;
        end
      end
    end
  end

  // request to the port arbiter, express first
  always_comb begin
    req_valid_o   = 1'b0;
    req_pre_o     = 1'b0;
    req_class_o   = slot_class_q[EXP];
    req_discard_o = slot_discard_q[EXP];
    if (slot_valid_q[EXP] && !slot_granted_q[EXP]) begin
      req_valid_o = 1'b1;
    end else if (slot_valid_q[PRE] && !slot_granted_q[PRE]) begin
      req_valid_o   = 1'b1;
      req_pre_o     = 1'b1;
      req_class_o   = slot_class_q[PRE];
      req_discard_o = slot_discard_q[PRE];
    end
  end

  // ===========================================================================
  // Wire bytes of each queue head
  // ===========================================================================

  logic [NCLS-1:0][SDR_LEN_W-1:0] wire_bytes_q;
  logic [SDR_LEN_W-1:0] max_bytes_q;

  logic [NCLS-1:0][SDR_LEN_W-1:0] edited_len;

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      edited_len[c] = hoq_i[c].len
          - ((port_cfg_i.vlan_strip && hoq_i[c].vlan_tagged) ? SDR_LEN_W'(SDR_VLAN_TAG_BYTES) : '0)
          + (hoq_i[c].rtag_push ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0)
          - (hoq_i[c].rtag_pop ? SDR_LEN_W'(SDR_RTAG_BYTES) : '0);
      if (edited_len[c] < SDR_LEN_W'(SDR_MIN_FRAME)) begin
        edited_len[c] = SDR_LEN_W'(SDR_MIN_FRAME);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCLS; c++) begin
      wire_bytes_q[c] <= edited_len[c] + SDR_LEN_W'(SDR_WIRE_OVERHEAD);
    end
    max_bytes_q <= max_frame_len_i + SDR_LEN_W'(SDR_RTAG_BYTES + SDR_WIRE_OVERHEAD);
  end

  // ===========================================================================
  // Transmission times
  // ===========================================================================

  logic [NCLS-1:0] tx_valid_q;
  logic [NCLS-1:0][TX_W-1:0] tx_ns_q;
  logic [NCLS-1:0] calc_busy_q;
  logic [NCLS-1:0] calc_stale_q;
  logic [TX_W-1:0] max_ns_q;
  logic [TX_W-1:0] tail_ns_q;
  logic [TX_W-1:0] gap_ns_q;
  logic [TX_W-1:0] retire_ns_q;
  logic [3:0] refresh_q;

  logic op_valid;
  logic [SDR_LEN_W-1:0] op_bytes;
  op_tag_t op_tag;
  logic res_valid;
  logic [TX_W-1:0] res_ns;
  op_tag_t res_tag;
  logic [NCLS-1:0] need;
  logic res_queue;
  logic res_commit;

  // wire bytes are registered, so a head is sized from its second cycle on
  assign need = hoq_valid_i & head_seen_q & ~tx_valid_q & ~calc_busy_q;

  // Commits go first, then new heads, then a slow refresh of every value so
  // that a rewritten ps per byte takes effect.
  always_comb begin
    op_valid = 1'b0;
    op_bytes = wire_bytes_q[load_class];
    op_tag   = '{kind: OP_COMMIT, cls: load_class, bytes: op_bytes};
    if (load_any) begin
      op_valid = 1'b1;
    end else if (need != '0) begin
      op_valid = 1'b1;
      op_bytes = wire_bytes_q[top_class(need)];
      op_tag   = '{kind: OP_QUEUE, cls: top_class(need), bytes: op_bytes};
    end else if (refresh_q == 4'd8) begin
      op_valid = 1'b1;
      op_bytes = max_bytes_q;
      op_tag   = '{kind: OP_MAX, cls: '0, bytes: op_bytes};
    end else if (refresh_q == 4'd9) begin
      op_valid = 1'b1;
      op_bytes = SDR_LEN_W'(TAIL_BYTES);
      op_tag   = '{kind: OP_TAIL, cls: '0, bytes: op_bytes};
    end else if (refresh_q == 4'd10) begin
      op_valid = 1'b1;
      op_bytes = SDR_LEN_W'(SDR_WIRE_OVERHEAD);
      op_tag   = '{kind: OP_GAP, cls: '0, bytes: op_bytes};
    end else if (refresh_q == 4'd11) begin
      op_valid = 1'b1;
      op_bytes = SDR_LEN_W'(RETIRE_BYTES);
      op_tag   = '{kind: OP_RETIRE, cls: '0, bytes: op_bytes};
    end else if (hoq_valid_i[refresh_q[2:0]] && head_seen_q[refresh_q[2:0]]
        && !calc_busy_q[refresh_q[2:0]]) begin
      op_valid = 1'b1;
      op_bytes = wire_bytes_q[refresh_q[2:0]];
      op_tag   = '{kind: OP_QUEUE, cls: refresh_q[2:0], bytes: op_bytes};
    end
  end

  sdr_sched_txtime #(
      .TAG_T  (op_tag_t),
      .BYTES_W(SDR_LEN_W)
  ) u_txtime (
      .clk          (clk),
      .rst_n        (rst_n),
      .ps_per_byte_i(port_cfg_i.ps_per_byte),
      .in_valid_i   (op_valid),
      .in_bytes_i   (op_bytes),
      .in_tag_i     (op_tag),
      .out_valid_o  (res_valid),
      .out_ns_o     (res_ns),
      .out_tag_o    (res_tag)
  );

  assign res_queue  = res_valid && res_tag.kind == OP_QUEUE;
  assign res_commit = res_valid && res_tag.kind == OP_COMMIT;

  // A result for a head that left while it was computed is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid_q   <= '0;
      calc_busy_q  <= '0;
      calc_stale_q <= '0;
      max_ns_q     <= '1;
      tail_ns_q    <= '1;
      gap_ns_q     <= '1;
      retire_ns_q  <= '0;
      refresh_q    <= '0;
    end else begin
      if (!load_any && need == '0) begin
        refresh_q <= (refresh_q == 4'd11) ? '0 : refresh_q + 4'd1;
      end
      for (int c = 0; c < NCLS; c++) begin
        if (calc_busy_q[c] && !hoq_valid_i[c]) begin
          calc_stale_q[c] <= 1'b1;
        end
        if (res_queue && res_tag.cls == SDR_CLASS_W'(c)) begin
          calc_busy_q[c] <= 1'b0;
          if (!calc_stale_q[c] && hoq_valid_i[c]) begin
            tx_valid_q[c] <= 1'b1;
          end
        end
        if (op_valid && op_tag.kind == OP_QUEUE && op_tag.cls == SDR_CLASS_W'(c)) begin
          calc_busy_q[c]  <= 1'b1;
          calc_stale_q[c] <= 1'b0;
        end
        if (!hoq_valid_i[c]) begin
          tx_valid_q[c] <= 1'b0;
        end
      end
      if (res_valid && res_tag.kind == OP_MAX) begin
        max_ns_q <= res_ns;
      end
      if (res_valid && res_tag.kind == OP_TAIL) begin
        tail_ns_q <= res_ns;
      end
      if (res_valid && res_tag.kind == OP_GAP) begin
        gap_ns_q <= res_ns;
      end
      // The time unit may round up by 1 ns, which the limit must not.
      if (res_valid && res_tag.kind == OP_RETIRE) begin
        retire_ns_q <= (res_ns == '0) ? '0 : res_ns - TX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_queue) begin
      tx_ns_q[res_tag.cls] <= res_ns;
    end
  end

  // ===========================================================================
  // Wire-free time
  // ===========================================================================

  // Wire ends are kept against a local ns clock that wraps at 2^24. Each end
  // is pulled up to now plus the dispatch latency whenever it falls behind,
  // so the signed difference never wraps.
  localparam int unsigned ALL = 0;
  localparam int unsigned EXP_ONLY = 1;

  logic [WIRE_W-1:0] now_q;
  logic [WIRE_W-1:0] nowlat_q;
  logic [LAT_W-1:0] lat_q;
  logic [LAT_W-1:0] lat_tail_q;
  logic [1:0][WIRE_W-1:0] wire_end_q;
  logic [1:0][WIRE_W-1:0] wire_diff;
  logic [1:0][WIRE_W-1:0] start_q;
  logic [1:0][WIRE_W-1:0] left_q;
  logic [1:0] commit_q;
  logic [TX_W-1:0] commit_ns_q;
  logic commit_gap_q;
  logic [1:0] defer_q;
  logic defer_gap_q;
  logic load_known;
  logic pre_busy;
  logic pre_guard;
  logic pre_commit;
  logic exp_push;

  // end of the preemptable frames on the wire, and of those before the last
  logic [WIRE_W-1:0] pre_end_q;
  logic [WIRE_W-1:0] old_end_q;
  logic [WIRE_W-1:0] pre_diff;
  logic [WIRE_W-1:0] old_diff;
  logic [NCLS-1:0] cur_mask_q;
  logic [NCLS-1:0] old_mask_q;
  logic [NCLS-1:0] cur_keep;
  logic [NCLS-1:0] old_keep;
  logic pre_live;
  logic pre_gone;
  logic [WIRE_W-1:0] now_retire_q;
  logic [WIRE_W-1:0] pre_near_diff;
  logic [WIRE_W-1:0] old_near_diff;
  logic pre_near;
  logic old_near;
  logic exp_pending;
  logic [NCLS-1:0] cls_busy;
  logic pre_alive;
  logic old_alive;
  // the guard inputs are left unread on a port without a preemptable side
  /* verilator lint_off UNUSEDSIGNAL */
  logic check_q;
  logic [BASE_W-1:0] rest_base_q;
  logic [NCLS-1:0][TX_W-1:0] head_ns;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rest_release;
  logic rest_escape;
  logic [NCLS-1:0] rest_room;
  logic [WIRE_W-1:0] rest_ns;
  logic [WIRE_W-1:0] rest_old_ns;
  logic [WIRE_W-1:0] rest_end;
  logic [WIRE_W-1:0] rest_diff;

  // uncut tail of a preemptable frame that a hold has not stopped yet
  logic held_q;
  logic [WIRE_W-1:0] tail_end_q;
  logic [WIRE_W-1:0] tail_diff;
  logic tail_wait;

  assign pre_diff   = pre_end_q - now_q;
  assign old_diff   = old_end_q - now_q;
  assign tail_diff  = tail_end_q - now_q;
  assign pre_gone   = pre_diff[WIRE_W-1] || (pre_diff == '0);
  assign tail_wait  = !tail_diff[WIRE_W-1] && (tail_diff != '0);
  assign pre_live   = (cur_mask_q | old_mask_q) != '0;
  assign rest_end   = start_q[EXP_ONLY] + rest_ns;
  assign rest_diff  = rest_end - wire_end_q[ALL];

  // Ends within the retire limit of now. The limit is taken against the
  // time of the cycle before, which only retires a part later.
  assign pre_near_diff = pre_end_q - now_retire_q;
  assign old_near_diff = old_end_q - now_retire_q;
  assign pre_near   = pre_near_diff[WIRE_W-1] || (pre_near_diff == '0);
  assign old_near   = old_near_diff[WIRE_W-1] || (old_near_diff == '0);

  // A preemptable frame may be on the wire until its estimated end has
  // passed, well after the MAC took its last beat, and also after its class
  // has left the masks. Its uncut tail delays express frames until a hold
  // has stopped it.
  assign pre_busy   = (pre_live || !pre_gone) && (!held || tail_wait);

  // A frame whose own time is known goes onto the wire ends at once. One
  // dispatched on the longest frame time waits for the result of the time
  // unit, so that no wire end carries more than the frame.
  assign load_known = tx_valid_q[load_class];

  // Express frames that preempt a preemptable frame in flight delay its end
  // by T(L_e) + T(0).
  assign pre_guard  = pmac_active_q && pre_live && !held;
  assign pre_commit = commit_q[ALL] && !commit_q[EXP_ONLY];
  assign exp_push   = commit_q[EXP_ONLY] && commit_gap_q;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      wire_diff[w] = wire_end_q[w] - nowlat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= '0;
      nowlat_q     <= '0;
      now_retire_q <= '0;
      lat_q        <= '0;
      lat_tail_q   <= '0;
      wire_end_q   <= '0;
      start_q      <= '0;
      left_q       <= '0;
      commit_q     <= '0;
      commit_ns_q  <= '0;
      commit_gap_q <= 1'b0;
      defer_q      <= '0;
      defer_gap_q  <= 1'b0;
    end else begin
      now_q        <= now_q + WIRE_W'(elapsed_ns_i);
      lat_q        <= LAT_W'(DISPATCH_NS) + LAT_W'(port_cfg_i.tx_latency_ns);
      lat_tail_q   <= lat_q + LAT_W'(tail_ns_q);
      nowlat_q     <= now_q + WIRE_W'(lat_q);
      now_retire_q <= now_q + WIRE_W'(retire_ns_q);
      commit_q     <= '0;
      commit_ns_q  <= tx_ns_q[load_class];
      commit_gap_q <= load[EXP] && pre_guard;
      if (load_any && load_known) begin
        commit_q <= {load[EXP], load_any};
      end else if (load_any) begin
        defer_q     <= {load[EXP], load_any};
        defer_gap_q <= load[EXP] && pre_guard;
      end else if (res_commit && defer_q != '0) begin
        commit_q     <= defer_q;
        commit_ns_q  <= res_ns;
        commit_gap_q <= defer_gap_q;
        defer_q      <= '0;
      end
      for (int w = 0; w < 2; w++) begin
        start_q[w] <= wire_diff[w][WIRE_W-1] ? nowlat_q : wire_end_q[w];
        left_q[w]  <= wire_diff[w][WIRE_W-1] ? '0 : wire_diff[w];
        if (commit_q[w]) begin
          wire_end_q[w] <= start_q[w] + WIRE_W'(commit_ns_q)
              + ((w == ALL && commit_gap_q) ? WIRE_W'(gap_ns_q) : '0);
        end else if (w == ALL && rest_release && !rest_diff[WIRE_W-1]) begin
          wire_end_q[w] <= rest_end;
        end else if (wire_diff[w][WIRE_W-1]) begin
          // An idle wire end follows now, not now plus the latency, so that a
          // lowered TX_LATENCY applies at once; following at all keeps the
          // difference from wrapping.
          wire_end_q[w] <= now_q;
        end
      end
    end
  end

  // A released rest starts after the express frames dispatched meanwhile.
  // While the rest is parked both ends follow now, and the rest itself is
  // kept by the guard. An express frame pushes only an end that it can still
  // precede on the wire, so a class whose frames are gone is not kept alive
  // by the pushes of later express frames.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_end_q   <= '0;
      old_end_q   <= '0;
      cur_mask_q  <= '0;
      old_mask_q  <= '0;
      check_q     <= 1'b0;
      rest_base_q <= '0;
      held_q      <= 1'b0;
      tail_end_q  <= '0;
    end else begin
      check_q     <= exp_push && !overrun_hold;
      rest_base_q <= BASE_W'(lat_q) + BASE_W'(left_q[EXP_ONLY]);

      if (rest_release) begin
        pre_end_q <= rest_end;
        old_end_q <= start_q[EXP_ONLY] + rest_old_ns;
      end else if (overrun_hold) begin
        pre_end_q <= now_q;
        old_end_q <= now_q;
      end else begin
        if (pre_commit) begin
          pre_end_q <= start_q[ALL] + WIRE_W'(commit_ns_q);
        end else if (exp_push && pre_alive) begin
          pre_end_q <= pre_end_q + WIRE_W'(commit_ns_q) + WIRE_W'(gap_ns_q);
        end else if (pre_diff[WIRE_W-1]) begin
          pre_end_q <= now_q;
        end
        if (load[PRE]) begin
          old_end_q <= pre_end_q;
        end else if (exp_push && old_alive) begin
          old_end_q <= old_end_q + WIRE_W'(commit_ns_q) + WIRE_W'(gap_ns_q);
        end else if (old_diff[WIRE_W-1]) begin
          old_end_q <= now_q;
        end
      end

      if (load[PRE]) begin
        old_mask_q <= old_keep | cur_keep;
        cur_mask_q <= NCLS'(1) << load_class;
      end else begin
        old_mask_q <= old_keep;
        cur_mask_q <= cur_keep;
      end

      held_q <= held;
      if (held && !held_q) begin
        tail_end_q <= now_q + WIRE_W'(tail_ns_q);
      end else if (!tail_wait) begin
        tail_end_q <= now_q;
      end
    end
  end

  // A class leaves the masks once every beat of its frames is accepted and
  // its end is within the retire limit, where no express frame can precede
  // what is left. A parked rest keeps its classes, also in the release
  // cycle, in which the ends still follow now and take the end of the rest
  // only at its close. No class leaves while an express frame has not yet
  // pushed the ends, because it may already have cut the frame.
  assign exp_pending = load[EXP] || commit_q[EXP_ONLY] || defer_q[EXP_ONLY];

  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      cls_busy[c] = cls_cnt_q[c] != '0;
      cur_keep[c] = cur_mask_q[c] && (overrun_hold || rest_release || exp_pending || !pre_near
          || cls_busy[c]);
      old_keep[c] = old_mask_q[c] && (overrun_hold || rest_release || exp_pending || !old_near
          || cls_busy[c]);
    end
  end

  assign pre_alive = cur_keep != '0;
  assign old_alive = old_keep != '0;

  // ===========================================================================
  // Fit check and eligibility
  // ===========================================================================

  logic [1:0][BASE_W-1:0] base_q;
  logic [1:0][SUM_W-1:0] sum_fast_q;
  logic [NCLS-1:0][SUM_W-1:0] sum_exact_q;
  logic [NCLS-1:0] sum_exact_ok_q;
  logic [NCLS-1:0] fit_fast_q;
  logic [NCLS-1:0] fit_exact_q;
  logic [NCLS-1:0][TX_W-1:0] part_ns_q;
  logic [NCLS-1:0] part_own_q;
  logic [NCLS-1:0][SUM_W-1:0] sum_part_q;
  logic [NCLS-1:0] sum_part_own_q;
  logic [NCLS-1:0] part_on_q;
  logic [NCLS-1:0] fit_part_q;
  logic [NCLS-1:0] elig_q;
  logic [NCLS-1:0] final_fit_q;
  logic [NCLS-1:0] unsure_q;
  logic [NCLS-1:0] room_q;
  logic [NCLS-1:0] credit_ok;

  // Partial fit at a set-and-hold close: a preemptable frame needs only
  // T(min(L_e, 124)) before the close, because the hold stops the rest. The
  // part is taken as T(124) until the head's own time is known, and a result
  // counts only while hold_close and the head's time stay valid through the
  // three registered stages.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_ns_q      <= '1;
      part_own_q     <= '0;
      sum_part_q     <= '1;
      sum_part_own_q <= '0;
      part_on_q      <= '0;
      fit_part_q     <= '0;
    end else begin
      for (int c = 0; c < NCLS; c++) begin
        part_own_q[c] <= tx_valid_q[c] && (tx_ns_q[c] < tail_ns_q);
        part_ns_q[c] <= (tx_valid_q[c] && (tx_ns_q[c] < tail_ns_q)) ? tx_ns_q[c] : tail_ns_q;
        sum_part_q[c] <= SUM_W'(base_q[PRE]) + SUM_W'(part_ns_q[c]);
        sum_part_own_q[c] <= part_own_q[c] && tx_valid_q[c];
        part_on_q[c] <= pmac_active_q && map_q[c] && hold_close_q[c];
        fit_part_q[c] <= part_on_q[c] && pmac_active_q && map_q[c] && hold_close_q[c]
            && (!sum_part_own_q[c] || tx_valid_q[c]) && fits(
            ttc_q[c], sum_part_q[c]
        );
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q         <= '1;
      sum_fast_q     <= '1;
      sum_exact_q    <= '1;
      sum_exact_ok_q <= '0;
      fit_fast_q     <= '0;
      fit_exact_q    <= '0;
      elig_q         <= '0;
      room_q         <= '0;
    end else begin
      base_q[PRE] <= BASE_W'(lat_q) + BASE_W'(left_q[ALL]);
      if (pmac_active_q) begin
        base_q[EXP] <= BASE_W'(pre_busy ? lat_tail_q : lat_q) + BASE_W'(left_q[EXP_ONLY]);
      end else begin
        base_q[EXP] <= BASE_W'(lat_q) + BASE_W'(left_q[ALL]);
      end
      for (int s = 0; s < 2; s++) begin
        sum_fast_q[s] <= SUM_W'(base_q[s]) + SUM_W'(max_ns_q);
      end
      for (int c = 0; c < NCLS; c++) begin
        sum_exact_q[c] <= SUM_W'(base_q[map_q[c]]) + SUM_W'(tx_ns_q[c]);
        sum_exact_ok_q[c] <= tx_valid_q[c];
        fit_fast_q[c] <= fits(ttc_q[c], sum_fast_q[map_q[c]]);
        fit_exact_q[c] <= sum_exact_ok_q[c] && tx_valid_q[c] && fits(ttc_q[c], sum_exact_q[c]);
        elig_q[c] <= hoq_valid_i[c] && !pending[c] && open_q[c] && open_fit_q[c] && credit_ok[c]
            && (fit_fast_q[c] || fit_exact_q[c] || fit_part_q[c]);
        room_q[c] <= !map_q[c] || rest_room[c];
      end
    end
  end

  // waiting class whose fit follows a time to close that is not final
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_fit_q <= '0;
      unsure_q    <= '0;
    end else begin
      final_fit_q <= ttc_final_q;
      for (int c = 0; c < NCLS; c++) begin
        unsure_q[c] <= hoq_valid_i[c] && !pending[c] && open_q[c] && open_fit_q[c] && credit_ok[c]
            && !final_fit_q[c] && (open_age_q[c] < AGE_W'(PRIO_WAIT));
      end
    end
  end

  // ===========================================================================
  // Credit-based shapers
  // ===========================================================================

  sdr_sched_cbs u_cbs (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable_i        (port_cfg_i.cbs_en),
      .idle_slope_i    (port_cfg_i.idle_slope),
      .elapsed_ns_i    (elapsed_ns_i),
      .waiting_i       (hoq_valid_i),
      .open_i          (open_q),
      .dispatch_i      (load_any),
      .dispatch_class_i(load_class),
      .sent_valid_i    (res_commit),
      .sent_class_i    (res_tag.cls),
      .sent_ns_i       (res_ns),
      .sent_bytes_i    (res_tag.bytes),
      .ready_o         (credit_ok)
  );

  // ===========================================================================
  // Overrun hold
  // ===========================================================================

  // A head whose own time is not known yet is taken at the longest frame.
  always_comb begin
    for (int c = 0; c < NCLS; c++) begin
      head_ns[c] = tx_valid_q[c] ? tx_ns_q[c] : max_ns_q;
    end
  end

  if (HAS_PRE) begin : g_guard
    sdr_sched_guard #(
        .WIRE_W(WIRE_W),
        .BASE_W(BASE_W)
    ) u_guard (
        .clk          (clk),
        .rst_n        (rst_n),
        .active_i     (pmac_active_q),
        .gate_hold_i  (gate_hold),
        .open_i       (gate_i.open),
        .ttc_i        (gate_i.ttc),
        .hold_close_i (gate_i.hold_close),
        .takeover_i   (gate_i.takeover),
        .cycle_start_i(gate_i.cycle_start),
        .window_i     (gate_i.window),
        .hold_window_i(gate_i.hold_window),
        .cur_mask_i   (cur_mask_q),
        .old_mask_i   (old_mask_q),
        .cur_diff_i   (pre_diff),
        .old_diff_i   (old_diff),
        .check_i      (check_q),
        .busy_i       (load_any || commit_q != '0 || defer_q != '0),
        .pre_load_i   (load[PRE]),
        .pre_commit_i (pre_commit),
        .commit_ns_i  (commit_ns_q),
        .base_i       (rest_base_q),
        .lat_i        (lat_q),
        .head_ns_i    (head_ns),
        .gap_ns_i     (gap_ns_q),
        .tail_ns_i    (tail_ns_q),
        .hold_o       (overrun_hold),
        .release_o    (rest_release),
        .escape_o     (rest_escape),
        .room_o       (rest_room),
        .rest_o       (rest_ns),
        .rest_old_o   (rest_old_ns)
    );
  end else begin : g_no_guard
    assign overrun_hold = 1'b0;
    assign rest_release = 1'b0;
    assign rest_escape  = 1'b0;
    assign rest_room    = '1;
    assign rest_ns      = '0;
    assign rest_old_ns  = '0;
  end

  // ===========================================================================
  // Heads too long for every window
  // ===========================================================================

  logic [NCLS-1:0] never;
  logic [NCLS-1:0] discard_cand;

  sdr_sched_window #(
      .LAT_W(LAT_W)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .window_i     (gate_i.window),
      .hold_window_i(gate_i.hold_window),
      .pmac_active_i(pmac_active_q),
      .pre_map_i    (map_q),
      .lat_i        (lat_q),
      .tx_valid_i   (tx_valid_q),
      .tx_ns_i      (tx_ns_q),
      .tail_ns_i    (tail_ns_q),
      .never_o      (never)
  );

  assign discard_cand = never & hoq_valid_i & tx_valid_q & ~pending & ~elig_q;

  // ===========================================================================
  // Selection
  // ===========================================================================

  // Dispatch spacing. A released rest moves the wire ends like a dispatch
  // does, so both sides wait as after one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cool_q <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (cool_q[s] != '0) begin
          cool_q[s] <= cool_q[s] - COOL_W'(1);
        end
      end
      if (load_any) begin
        cool_q <= '{default: load_known ? COOL_CYCLES : COOL_SLOW};
      end else if (((|map_update) || pmac_change || rest_release) && cool_q[EXP] < COOL_CYCLES) begin
        cool_q <= '{default: COOL_CYCLES};
      end
    end
  end

  logic [NCLS-1:0] exp_cand;
  logic [NCLS-1:0] pre_cand;
  logic [1:0] side_free;
  logic [1:0] side_quiet;
  logic exp_fetching;
  logic top_pre;
  logic top_room;
  logic pre_room;

  assign exp_cand = elig_q & ~map_q;
  assign pre_cand = elig_q & map_q;
  assign exp_fetching = slot_valid_q[EXP] || !ctx_idle[EXP];
  assign top_pre = map_q[top_class(elig_q)];

  // A preemptable class that waits for room for its rest holds back the
  // classes below it, so the rest check never turns into a priority
  // inversion.
  assign top_room = room_q[top_class(elig_q)];
  assign pre_room = room_q[top_class(pre_cand)];

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      side_free[s]  = !slot_valid_q[s] && ctx_idle[s] && inflight_ready[s] && (cool_q[s] == '0)
          && !rest_release;
      side_quiet[s] = !slot_valid_q[s] && (inflight[s] == '0);
    end
  end

  // Without active preemption the highest class over both sides goes, and
  // only while the other side has nothing in flight. A side waits while a
  // higher class that it serves is unsure of its fit.
  always_comb begin
    load = '0;
    if (pmac_active_q) begin
      load[EXP] = (exp_cand != '0) && side_free[EXP] && !outranked(unsure_q & ~map_q, exp_cand);
      load[PRE] = (exp_cand == '0) && (pre_cand != '0) && pre_room && !exp_fetching && !held
          && !rest_escape && side_free[PRE] && !outranked(unsure_q & map_q, pre_cand);
    end else if (elig_q != '0 && !outranked(unsure_q, elig_q)) begin
      load[EXP] = !top_pre && side_free[EXP] && side_quiet[PRE];
      load[PRE] = top_pre && top_room && side_free[PRE] && side_quiet[EXP];
    end
    load_class = load[PRE] ? top_class(pre_cand) : top_class(exp_cand);
  end

  // A discard takes a free slot of its side when no frame is dispatched. It
  // reads no beat, so it leaves the wire ends, shapers and in-flight counts
  // alone.
  always_comb begin
    discard = '0;
    if (!load_any) begin
      if ((discard_cand & ~map_q) != '0 && side_free[EXP]) begin
        discard[EXP] = 1'b1;
      end else if ((discard_cand & map_q) != '0 && side_free[PRE]) begin
        discard[PRE] = 1'b1;
      end
    end
    discard_class = discard[PRE] ? top_class(discard_cand & map_q) : top_class(discard_cand & ~map_q);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(load[EXP] && load[PRE]))
  else $error("sdr_sched_port: both sides loaded in one cycle");
  a_discard_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard != '0 |-> !load_any && $onehot(discard) && !elig_q[discard_class])
  else $error("sdr_sched_port: discard together with a dispatch or of an eligible class");
  if (!HAS_PRE) begin : g_no_pre_assert
    a_no_pre_side :
    assert property (@(posedge clk) disable iff (!rst_n) !load[PRE] && map_q == '0)
    else $error("sdr_sched_port: preemptable dispatch on a port without one");
  end
  a_pre_held :
  assert property (@(posedge clk) disable iff (!rst_n) pmac_active_q && held |-> !load[PRE])
  else $error("sdr_sched_port: preemptable dispatch during hold");
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) load_any |=> !load_any [* COOL_CYCLES])
  else $error("sdr_sched_port: dispatch before the previous one reached the fit checks");
  a_defer_alone :
  assert property (@(posedge clk) disable iff (!rst_n) defer_q != '0 |-> !load_any)
  else $error("sdr_sched_port: dispatch while the wire end of the last one is pending");
  a_release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rest_release |-> commit_q == '0)
  else $error("sdr_sched_port: parked rest released beside a wire end update");
  a_accept_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_i |-> slot_valid_q[accept_pre_i] && slot_granted_q[accept_pre_i])
  else $error("sdr_sched_port: accept without a granted slot");
  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n) grant_i |-> req_valid_o)
  else $error("sdr_sched_port: grant without request");
  a_load_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_any |-> elig_q[load_class] && hoq_valid_i[load_class])
  else $error("sdr_sched_port: dispatch of an ineligible class");
  a_exp_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_done[EXP] |-> inflight_valid[EXP])
  else $error("sdr_sched_port: express frame sent with none in flight");
  a_pre_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_done[PRE] |-> inflight_valid[PRE])
  else $error("sdr_sched_port: preemptable frame sent with none in flight");
  for (genvar c = 0; c < NCLS; c++) begin : g_map_assert
    a_head_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept_i && slot_class_q[accept_pre_i] == SDR_CLASS_W'(c) |=> !hoq_valid_i[c])
    else $error("sdr_sched_port: class %0d head still valid after its dequeue", c);
    a_map_stable :
    assert property (@(posedge clk) disable iff (!rst_n) cls_cnt_q[c] != '0 |=> $stable(map_q[c]))
    else $error("sdr_sched_port: class %0d remapped with a frame in flight", c);
    a_pre_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
        map_q[c] && cls_cnt_q[c] != '0 |-> cur_mask_q[c] || old_mask_q[c])
    else $error("sdr_sched_port: class %0d preemptable frame in flight outside the masks", c);
    a_cnt_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(cls_cnt_q[c]) <= 2 * INFLIGHT)
    else $error("sdr_sched_port: class %0d in-flight count out of range", c);
  end
`endif

endmodule
