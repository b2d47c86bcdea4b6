// =============================================================================
// sdr_psfp_gstep.sv : stream gate walker record and list position datapath
// =============================================================================

module sdr_psfp_gstep
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  walk_e                 state_i,
    input  logic [SDR_TIME_W-1:0] sched_i,
    input  logic [SDR_TIME_W-1:0] ahead_i,
    input  logic [SDR_TIME_W-1:0] soon_i,
    input  logic [SDR_TIME_W-1:0] behind_i,
    // flags of the gate being walked
    input  logic                  taken_i,
    input  logic                  list_share_i,
    input  logic                  param_share_i,
    input  logic                  tc_known_i,
    // RAM read data
    input  grec_t                 rec_rdata_i,
    input  front_t                fr_rdata_i,
    input  gparam_t               ap_rdata_i,
    input  gparam_t               op_rdata_i,
    input  gentry_t               lr_rdata_i,
    input  logic [SDR_TIME_W-1:0] tc_rdata_i,
    // parameters, entry and change time of an advance to capture
    input  logic [           2:0] cap_i,
    // realignment job and the entry its walk found
    // the list walk keeps the phase, cycle and length of the job to itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                  job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  found_i,
    input  gentry_t               found_entry_i,
    input  logic [SG_ENTRY_W-1:0] found_index_i,
    input  logic [          31:0] left_i,
    input  logic [          31:0] found_rest_i,
    input  logic                  found_reach_i,
    // split adder
    output logic                  alu_go_o,
    output logic [SDR_TIME_W-1:0] alu_a_o,
    output logic [SDR_TIME_W-1:0] alu_b_o,
    output logic                  alu_sub_o,
    output walk_e                 alu_ret_o,
    input  logic [SDR_TIME_W-1:0] alu_sum_i,
    input  logic                  alu_ge_i,
    // record and list position, and what the sequence decides by
    output grec_t                 rec_o,
    output front_t                front_o,
    output front_t                front_new_o,
    output grec_t                 rec_adv_o,
    output front_t                front_out_o,
    output logic                  param_admin_o,
    output logic                  list_admin_o,
    output logic                  advance_o,
    output logic                  take_now_o,
    output logic                  near_tc_o,
    output logic                  next_passed_o,
    output logic                  t_stretch_o,
    output logic                  revisit_o
);

  localparam int unsigned HALF_W = SDR_TIME_W / 2;

  // ===========================================================================
  // Registers
  // ===========================================================================

  grec_t rec_q;
  front_t front_q;
  front_t front_new_q;
  gparam_t param_q;
  logic new_enable_q;
  logic [31:0] new_cycle_q;
  gentry_t entry_q;
  gstate_t state_new_q;
  logic [SDR_TIME_W-1:0] tc_q;
  logic [SDR_TIME_W-1:0] bound_q;
  logic [SDR_TIME_W-1:0] start_q;
  logic [SG_ENTRY_W-1:0] walk_entry_q;
  logic [31:0] rest_q;
  logic reach_end_q;
  logic take_q;
  logic short_q;
  logic cut_ok_q;
  logic vis_high_gt_q;
  logic vis_high_eq_q;
  logic vis_low_ge_q;
  logic [2:0] ahead_high_gt_q;
  logic [2:0] ahead_high_eq_q;
  logic [2:0] ahead_low_ge_q;
  logic soon_high_gt_q;
  logic soon_high_eq_q;
  logic soon_low_ge_q;
  logic [1:0] t_at_q;
  logic [SG_ENTRY_W:0] entry_next;
  logic entry_last;
  logic take_now;
  logic t_stretch;
  logic [SDR_TIME_W-1:0] wrap_q;
  logic plain_q;
  logic behind_high_gt_q;
  logic behind_high_eq_q;
  logic behind_low_ge_q;

  // the list position at t_next, for a record cut back to end there and
  // filled again
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic front_t front_at_next(input front_t front);
    return
    '{
        still: front.n_still,
        fresh: front.n_fresh,
        tc_at: '0,
        entry: front.n_entry,
        cycle_end: front.n_cycle_end,
        n_still: front.n_still,
        n_fresh: front.n_fresh,
        n_entry: front.n_entry,
        n_cycle_end: front.n_cycle_end
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_next = {1'b0, front_q.entry} + (SG_ENTRY_W + 1)'(1);
  assign entry_last = (entry_next >= (SG_ENTRY_W + 1)'(param_q.len));
  assign take_now = !short_q && (front_q.tc_at == 2'd1);

  // the schedule time at the visit was at or after t_next
  assign next_passed_o = vis_high_gt_q || (vis_high_eq_q && vis_low_ge_q);

  // The change time is the next or the last edge of the record and less
  // than AHEAD_NS away. A record cut at Tc ends there, and the advance that
  // puts the new list behind Tc must follow soon after it is allowed.
  assign near_tc_o = tc_known_i &&
      (((front_q.tc_at == 2'd1) &&
        (ahead_high_gt_q[2] || (ahead_high_eq_q[2] && ahead_low_ge_q[2]))) ||
       ((front_q.tc_at == 2'd2) &&
        (ahead_high_gt_q[0] || (ahead_high_eq_q[0] && ahead_low_ge_q[0]))));

  // The record is short, or its current interval has ended, or it may
  // advance early. An advance drops the previous interval, so it waits
  // until the current one began AHEAD_NS ago or t_after is less than
  // SOON_NS away. An interval cut short at a change time then stays in the
  // record for the descriptors that are still that old.
  logic cur_aged;
  logic end_near;
  logic end_soon;

  assign cur_aged = ahead_high_gt_q[1] || (ahead_high_eq_q[1] && ahead_low_ge_q[1]);
  assign end_near = ahead_high_gt_q[0] || (ahead_high_eq_q[0] && ahead_low_ge_q[0]);
  assign end_soon = soon_high_gt_q || (soon_high_eq_q && soon_low_ge_q);
  assign advance_o = short_q || (next_passed_o && (cur_aged || end_soon)) ||
      (cur_aged && end_near && rec_q.t_after != '1);

  // Tc - t_next < OPER_CYCLE_EXT, with t_next a cycle start of the old list
  assign t_stretch  = (alu_sum_i[SDR_TIME_W-1:HALF_W] == '0) &&
      (alu_sum_i[HALF_W-1:0] < param_q.ext);

  // ===========================================================================
  // Parameter and list bank choice
  // ===========================================================================

  // A position in the new list is read from the admin bank until the gate
  // is taken over, and from the oper bank after. Parameters or a list that
  // the host left unwritten since the last takeover are the oper ones.
  logic new_list;
  logic param_admin_q;
  gparam_t param_rdata;

  assign new_list = front_q.fresh && !taken_i;
  assign param_admin_o = (state_i == W_A_PARAM && new_list) || param_share_i;
  assign list_admin_o = new_list && !list_share_i;
  assign param_rdata = param_admin_q ? ap_rdata_i : op_rdata_i;

  always_ff @(posedge clk) begin
    if (state_i == W_A_PARAM || state_i == W_T_OPRD) begin
      param_admin_q <= param_admin_o;
    end
  end

  // ===========================================================================
  // Advanced record and list position
  // ===========================================================================

  // A short record (t_next = t_after) is filled in place, any other shifts by
  // one interval.
  always_comb begin
    rec_adv_o = rec_q;
    if (short_q) begin
      rec_adv_o.s_next  = state_new_q;
      rec_adv_o.t_after = bound_q;
    end else begin
      rec_adv_o.t_prev  = rec_q.t_cur;
      rec_adv_o.s_prev  = rec_q.s_cur;
      rec_adv_o.t_cur   = rec_q.t_next;
      rec_adv_o.s_cur   = rec_q.s_next;
      rec_adv_o.t_next  = rec_q.t_after;
      rec_adv_o.s_next  = state_new_q;
      rec_adv_o.t_after = bound_q;
    end
    front_out_o = front_new_q;
    if (short_q) begin
      front_out_o.n_still     = front_q.n_still;
      front_out_o.n_fresh     = front_q.n_fresh;
      front_out_o.n_entry     = front_q.n_entry;
      front_out_o.n_cycle_end = front_q.n_cycle_end;
    end else begin
      front_out_o.n_still     = front_q.still;
      front_out_o.n_fresh     = front_q.fresh;
      front_out_o.n_entry     = front_q.entry;
      front_out_o.n_cycle_end = front_q.cycle_end;
    end
    if (take_q) begin
      front_out_o.tc_at = 2'd2;
    end else if (short_q) begin
      front_out_o.tc_at = (front_q.tc_at == 2'd2) ? 2'd1 : front_q.tc_at;
    end else if (front_q.tc_at != '0) begin
      front_out_o.tc_at = front_q.tc_at - 2'd1;
    end else begin
      front_out_o.tc_at = front_q.tc_at;
    end
    if (take_now) begin
      front_out_o.fresh   = 1'b0;
      front_out_o.n_fresh = 1'b0;
    end
  end

  // ===========================================================================
  // Adders beside the ALU
  // ===========================================================================

  // An advance needs the distance from t_after to the cycle end and the end
  // of the next cycle as well as the candidate end, so all three adds run
  // together and the advance takes one add time.
  logic side_go;
  logic [SDR_TIME_W-1:0] span_sum;
  logic span_ge;
  logic [SDR_TIME_W-1:0] wrap_sum;
  logic past_end;
  logic reach_end;
  logic [SDR_TIME_W-1:0] cand_bound;

  assign side_go = (state_i == W_A_CALC) && !front_q.still;

  sdr_psfp_galu u_span (
      .clk   (clk),
      .rst_n (rst_n),
      .go_i  (side_go),
      .a_i   (front_q.cycle_end),
      .b_i   (rec_q.t_after),
      .sub_i (1'b1),
      .done_o(),
      .ge_o  (span_ge),
      .sum_o (span_sum)
  );

  sdr_psfp_galu u_wrap (
      .clk   (clk),
      .rst_n (rst_n),
      .go_i  (side_go),
      .a_i   (front_q.cycle_end),
      .b_i   (SDR_TIME_W'(param_q.cycle)),
      .sub_i (1'b0),
      .done_o(),
      .ge_o  (),
      .sum_o (wrap_sum)
  );

  // t_after + interval >= cycle end, from the distance to the cycle end
  assign past_end = !span_ge ||
      ((span_sum[SDR_TIME_W-1:32] == '0) && (entry_q.interval >= span_sum[31:0]));
  assign reach_end = entry_last || past_end;
  assign cand_bound = reach_end ? front_q.cycle_end : alu_sum_i;

  // A plain advance that is still behind the schedule time is visited again.
  assign revisit_o = !plain_q || behind_high_gt_q || (behind_high_eq_q && behind_low_ge_q);

  // ===========================================================================
  // ALU operands
  // ===========================================================================

  always_comb begin
    alu_go_o  = 1'b0;
    alu_a_o   = '0;
    alu_b_o   = '0;
    alu_sub_o = 1'b0;
    alu_ret_o = W_IDLE;
    unique case (state_i)
      W_A_CALC: begin
        alu_go_o  = !front_q.still;
        alu_a_o   = rec_q.t_after;
        alu_b_o   = SDR_TIME_W'(entry_q.interval);
        alu_ret_o = W_A_CAND;
      end
      W_A_CAND: begin
        alu_go_o  = cut_ok_q;
        alu_a_o   = cand_bound;
        alu_b_o   = tc_q;
        alu_sub_o = 1'b1;
        alu_ret_o = W_A_CUT;
      end
      W_A_CUT: begin
        alu_go_o  = !alu_ge_i && reach_end_q;
        alu_a_o   = tc_q;
        alu_b_o   = front_q.cycle_end;
        alu_sub_o = 1'b1;
        alu_ret_o = W_A_EXT;
      end
      W_A_NEWC: begin
        alu_go_o  = 1'b1;
        alu_a_o   = bound_q;
        alu_b_o   = SDR_TIME_W'(ap_rdata_i.cycle);
        alu_ret_o = W_A_NEWF;
      end
      W_T_CAP: begin
        alu_go_o  = 1'b1;
        alu_a_o   = front_q.still ? tc_q : rec_q.t_next;
        alu_b_o   = front_q.still ? rec_q.t_cur : tc_q;
        alu_sub_o = 1'b1;
        alu_ret_o = front_q.still ? W_T_STILL : W_T_NXT;
      end
      W_T_NXT: begin
        alu_go_o  = alu_ge_i;
        alu_a_o   = tc_q;
        alu_b_o   = rec_q.t_cur;
        alu_sub_o = 1'b1;
        alu_ret_o = W_T_STILL;
      end
      W_T_OPCAP: begin
        alu_go_o  = 1'b1;
        alu_a_o   = tc_q;
        alu_b_o   = rec_q.t_next;
        alu_sub_o = 1'b1;
        alu_ret_o = W_T_EXT;
      end
      W_T_EXT: begin
        alu_go_o  = t_stretch;
        alu_a_o   = tc_q;
        alu_b_o   = SDR_TIME_W'(new_cycle_q);
        alu_ret_o = W_T_FR;
      end
      W_T_STILL: begin
        alu_go_o  = 1'b1;
        alu_a_o   = alu_ge_i ? tc_q : rec_q.t_cur;
        alu_b_o   = SDR_TIME_W'(new_cycle_q);
        alu_ret_o = W_T_FR;
      end
      W_R_T0: begin
        alu_go_o  = 1'b1;
        alu_a_o   = job_i.ref_time;
        alu_b_o   = SDR_TIME_W'(left_i);
        alu_sub_o = 1'b1;
        alu_ret_o = W_R_T1;
      end
      W_R_T1: begin
        alu_go_o  = !reach_end_q;
        alu_a_o   = job_i.ref_time;
        alu_b_o   = SDR_TIME_W'(rest_q);
        alu_ret_o = W_R_T2;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Register loads of the walk sequence
  // ===========================================================================

  always_ff @(posedge clk) begin

    // reads of an advance
    if (cap_i[0]) begin
      param_q <= param_rdata;
    end
    if (cap_i[1]) begin
      entry_q <= lr_rdata_i;
    end
    if (cap_i[2]) begin
      tc_q <= tc_rdata_i;
    end

    unique case (state_i)

      // visit
      W_V_CAP: begin
        rec_q <= rec_rdata_i;
        front_q <= fr_rdata_i;
        // all ones stands for no end, so a still record is never short
        short_q <= (rec_rdata_i.t_next == rec_rdata_i.t_after) && (rec_rdata_i.t_after != '1);
        // now >= t_next, in halves joined in the next state
        vis_high_gt_q <= sched_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W];
        vis_high_eq_q <= sched_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W];
        vis_low_ge_q <= sched_i[HALF_W-1:0] >= rec_rdata_i.t_next[HALF_W-1:0];
        // ahead >= t_next, behind >= t_cur and ahead >= t_after
        ahead_high_gt_q <= {
          ahead_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W],
          behind_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_cur[SDR_TIME_W-1:HALF_W],
          ahead_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_after[SDR_TIME_W-1:HALF_W]
        };
        ahead_high_eq_q <= {
          ahead_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W],
          behind_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_cur[SDR_TIME_W-1:HALF_W],
          ahead_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_after[SDR_TIME_W-1:HALF_W]
        };
        soon_high_gt_q <= soon_i[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_after[SDR_TIME_W-1:HALF_W];
        soon_high_eq_q <= soon_i[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_after[SDR_TIME_W-1:HALF_W];
        soon_low_ge_q <= soon_i[HALF_W-1:0] >= rec_rdata_i.t_after[HALF_W-1:0];
        ahead_low_ge_q <= {
          ahead_i[HALF_W-1:0] >= rec_rdata_i.t_next[HALF_W-1:0],
          behind_i[HALF_W-1:0] >= rec_rdata_i.t_cur[HALF_W-1:0],
          ahead_i[HALF_W-1:0] >= rec_rdata_i.t_after[HALF_W-1:0]
        };
      end

      // advance
      W_A_CALC: begin
        take_q <= 1'b0;
        plain_q <= 1'b0;
        cut_ok_q <= tc_known_i && !front_q.fresh;
        state_new_q <= front_q.still ? ctrl_state(
            param_q
        ) : entry_state(
            entry_q, front_q.entry
        );
        if (front_q.still) begin
          if (tc_known_i && !front_q.fresh) begin
            bound_q <= tc_q;
            take_q  <= 1'b1;
          end else begin
            bound_q     <= '1;
            front_new_q <= front_q;
          end
        end
      end
      W_A_CAND: begin
        reach_end_q <= reach_end;
        bound_q     <= cand_bound;
        wrap_q      <= wrap_sum;
        plain_q     <= !cut_ok_q && (front_q.tc_at == '0) && !short_q;
        // now >= t_after, the next edge of the advanced record
        behind_high_gt_q <= sched_i[SDR_TIME_W-1:HALF_W] > rec_q.t_after[SDR_TIME_W-1:HALF_W];
        behind_high_eq_q <= sched_i[SDR_TIME_W-1:HALF_W] == rec_q.t_after[SDR_TIME_W-1:HALF_W];
        behind_low_ge_q <= sched_i[HALF_W-1:0] >= rec_q.t_after[HALF_W-1:0];
        front_new_q <= '{
            still: 1'b0,
            fresh: front_q.fresh,
            tc_at: '0,
            entry: reach_end ? '0 : front_q.entry + SG_ENTRY_W'(1),
            cycle_end: reach_end ? wrap_sum : front_q.cycle_end,
            default: '0
        };
      end
      W_A_CUT: begin
        if (alu_ge_i) begin
          bound_q <= tc_q;
          take_q  <= 1'b1;
        end
      end
      W_A_EXT: begin
        // Tc - cycle end < OPER_CYCLE_EXT stretches the last entry to Tc
        if (t_stretch) begin
          bound_q <= tc_q;
          take_q  <= 1'b1;
        end
      end
      W_A_FRONT: begin
        front_new_q <= '{
            still: 1'b0,
            fresh: front_q.fresh,
            tc_at: '0,
            entry: reach_end_q ? '0 : front_q.entry + SG_ENTRY_W'(1),
            cycle_end: reach_end_q ? wrap_q : front_q.cycle_end,
            default: '0
        };
      end
      W_A_NEWC, W_T_CAP: begin
        new_enable_q <= ap_rdata_i.enable;
        new_cycle_q  <= ap_rdata_i.cycle;
      end
      W_A_NEWF: begin
        front_new_q <= '{
            still: !new_enable_q,
            fresh: 1'b1,
            tc_at: '0,
            entry: '0,
            cycle_end: new_enable_q ? alu_sum_i : '1,
            default: '0
        };
      end

      // a new change time enters the record
      W_T_AP: tc_q <= tc_rdata_i;
      W_T_NXT: begin
        if (!alu_ge_i && !(!next_passed_o && front_q.n_entry == '0 && !front_q.n_still &&
                           !front_q.n_fresh)) begin
          rec_q.t_after <= rec_q.t_next;
          front_q       <= front_at_next(front_q);
          short_q       <= 1'b1;
        end
      end
      W_T_OPCAP: param_q <= param_rdata;
      W_T_EXT: begin
        if (t_stretch) begin
          rec_q.t_next  <= tc_q;
          rec_q.t_after <= tc_q;
          t_at_q        <= 2'd1;
        end else begin
          rec_q.t_after <= rec_q.t_next;
          front_q       <= front_at_next(front_q);
          short_q       <= 1'b1;
        end
      end
      W_T_STILL: begin
        rec_q.t_next  <= alu_ge_i ? tc_q : rec_q.t_cur;
        rec_q.t_after <= alu_ge_i ? tc_q : rec_q.t_cur;
        t_at_q        <= 2'd1;
      end
      W_T_FR: begin
        front_new_q <= '{
            still: !new_enable_q,
            fresh: 1'b1,
            tc_at: t_at_q,
            entry: '0,
            cycle_end: new_enable_q ? alu_sum_i : '1,
            default: '0
        };
      end

      // realignment
      W_R_BEGIN: begin
        if (job_i.still) begin
          rec_q       <= grec_still(job_i.state);
          front_new_q <= FRONT_STILL;
        end
      end
      W_R_WALK: begin
        if (found_i) begin
          entry_q      <= found_entry_i;
          walk_entry_q <= found_index_i;
          rest_q       <= found_rest_i;
          reach_end_q  <= found_reach_i;
        end
      end
      W_R_T1: begin
        start_q <= alu_sum_i;
        bound_q <= job_i.cycle_end;
      end
      W_R_T2: bound_q <= alu_sum_i;
      W_R_PACK: begin
        rec_q <= '{
            stale: 1'b0,
            t_prev: start_q,
            t_cur: start_q,
            t_next: bound_q,
            t_after: bound_q,
            s_prev: entry_state(entry_q, walk_entry_q),
            s_cur: entry_state(entry_q, walk_entry_q),
            s_next: entry_state(entry_q, walk_entry_q)
        };
        front_new_q <= '{
            still: 1'b0,
            fresh: 1'b0,
            tc_at: '0,
            entry: reach_end_q ? '0 : walk_entry_q + SG_ENTRY_W'(1),
            cycle_end: reach_end_q ? job_i.next_end : job_i.cycle_end,
            default: '0
        };
      end
      default: begin
      end
    endcase
  end

  assign rec_o         = rec_q;
  assign front_o       = front_q;
  assign front_new_o   = front_new_q;
  assign take_now_o    = take_now;
  assign t_stretch_o   = t_stretch;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alu_return :
  assert property (@(posedge clk) disable iff (!rst_n) alu_go_o |-> (alu_ret_o != W_IDLE))
  else $error("sdr_psfp_gstep: add started with no state to return to");

  a_advance_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_i == W_A_WRITE) |-> (rec_adv_o.t_next <= rec_adv_o.t_after))
  else $error("sdr_psfp_gstep: advanced record ends before its next edge");
`endif

endmodule
