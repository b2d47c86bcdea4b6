// =============================================================================
// sdr_psfp_gwalk.sv : stream gate walker, change times and realignment
// =============================================================================

module sdr_psfp_gwalk
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned ENTRIES = CFG.stream_gate_len,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates),
    localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             run_i,
    // the walker reads the schedule time and the commit done event only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_now_t                         now_i,
    input  sdr_commit_evt_t                  commit_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // bank flags of the gate unit
    input  logic            [     GATES-1:0] change_i,
    input  logic            [     GATES-1:0] stale_i,
    input  logic            [     GATES-1:0] oper_bank_i,
    input  logic            [     GATES-1:0] cancel_i,
    output logic            [     GATES-1:0] refill_o,
    output logic            [     GATES-1:0] rebuild_o,
    output logic            [     GATES-1:0] takeover_o,
    output logic            [     GATES-1:0] refilled_o,
    output logic            [     GATES-1:0] realigned_o,
    output logic            [     GATES-1:0] change_taken_o,
    // admin parameters
    output logic                             ap_req_o,
    output logic            [    GATE_W-1:0] ap_addr_o,
    input  logic                             ap_gnt_i,
    input  gparam_t                          ap_rdata_i,
    // oper parameters
    output logic                             op_req_o,
    output logic                             op_we_o,
    output logic            [    GATE_W-1:0] op_addr_o,
    output gparam_t                          op_wdata_o,
    input  logic                             op_gnt_i,
    input  gparam_t                          op_rdata_i,
    // lists
    output logic                             lr_req_o,
    output logic                             lr_we_o,
    output logic            [    LIST_W-1:0] lr_addr_o,
    output gentry_t                          lr_wdata_o,
    input  logic                             lr_gnt_i,
    input  gentry_t                          lr_rdata_i,
    output logic            [   ENTRIES-1:0] lr_mask_o,
    input  logic            [   ENTRIES-1:0] lr_mask_i,
    // change times
    output logic                             tc_req_o,
    output logic                             tc_we_o,
    output logic            [    GATE_W-1:0] tc_addr_o,
    output logic            [SDR_TIME_W-1:0] tc_wdata_o,
    input  logic                             tc_gnt_i,
    input  logic            [SDR_TIME_W-1:0] tc_rdata_i,
    // records
    output logic                             rec_req_o,
    output logic                             rec_we_o,
    output logic            [    GATE_W-1:0] rec_addr_o,
    output grec_t                            rec_wdata_o,
    input  logic                             rec_gnt_i,
    input  grec_t                            rec_rdata_i
);

  localparam int unsigned HALF_W = SDR_TIME_W / 2;
  localparam logic [31:0] LEAD_NS = 32'(CFG.config_change_lead_ns);
  // A record may advance before its current interval ends, once t_after is
  // this close and the current interval began longer ago than any descriptor
  // can be old, so a short interval cut at a change time is never missed.
  localparam logic [31:0] AHEAD_NS = 32'd8_000;
  // Records are visited three times between two realignment jobs, so the
  // gates realigned first stay current while the rest wait.
  localparam logic [1:0] VISITS_PER_TURN = 2'd3;

  // List position at t_after of the record, and the n_ copy at t_next, from
  // which a change time that comes late recomputes the next interval. fresh
  // marks a position in the admin bank (the list that takes over), and tc_at
  // places the change time in the record (2 at t_after, 1 at t_next).
  typedef struct packed {
    logic still;
    logic fresh;
    logic [1:0] tc_at;
    logic [SG_ENTRY_W-1:0] entry;
    logic [SDR_TIME_W-1:0] cycle_end;
    logic n_still;
    logic n_fresh;
    logic [SG_ENTRY_W-1:0] n_entry;
    logic [SDR_TIME_W-1:0] n_cycle_end;
  } front_t;

  localparam front_t FRONT_STILL = '{
      still: 1'b1,
      fresh: 1'b0,
      tc_at: '0,
      entry: '0,
      cycle_end: '1,
      n_still: 1'b1,
      n_fresh: 1'b0,
      n_entry: '0,
      n_cycle_end: '1
  };

  typedef enum logic [5:0] {
    W_IDLE,
    W_ALU,
    W_V_READ,
    W_V_CAP,
    W_V_CMP,
    W_A_PARAM,
    W_A_ENTRY,
    W_A_ENTRD,
    W_A_TC,
    W_A_TCRD,
    W_A_CALC,
    W_A_CAND,
    W_A_END,
    W_A_CUT,
    W_A_EXT,
    W_A_FRONT,
    W_A_WRAP,
    W_A_NEWP,
    W_A_NEWC,
    W_A_NEWF,
    W_A_WRITE,
    W_TAKE_RD,
    W_TAKE_CAP,
    W_TAKE_WR,
    W_T_READ,
    W_T_AP,
    W_T_APRD,
    W_T_CAP,
    W_T_NXT,
    W_T_OPRD,
    W_T_OPCAP,
    W_T_EXT,
    W_T_STILL,
    W_T_FR,
    W_T_WRITE,
    W_CC_PARAM,
    W_CC_GO,
    W_CC_STORE,
    W_R_BEGIN,
    W_R_WALK,
    W_R_T0,
    W_R_T1,
    W_R_T2,
    W_R_PACK,
    W_R_WRITE
  } walk_e;

  // a realignment job from the phase unit to the walk
  typedef struct packed {
    logic [GATE_W-1:0] gate;
    logic still;
    gstate_t state;
    logic [SG_LEN_W-1:0] len;
  } ph_tag_t;

  typedef struct packed {
    logic stepped;
    logic still;
    gstate_t state;
    logic [SG_LEN_W-1:0] len;
    logic [31:0] cycle;
    logic [31:0] phase;
    logic [SDR_TIME_W-1:0] ref_time;
    logic [SDR_TIME_W-1:0] cycle_end;
    logic [SDR_TIME_W-1:0] next_end;
  } job_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gstate_t ctrl_state(input gparam_t p);
    return '{entry: '0, open: p.open, ipv_valid: p.ipv_valid, ipv: p.ipv};
  endfunction

  function automatic gstate_t entry_state(input gentry_t e, input logic [SG_ENTRY_W-1:0] index);
    return '{entry: index, open: e.open, ipv_valid: e.ipv_valid, ipv: e.ipv};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Split 64-bit adder
  // ===========================================================================

  // Every 64-bit add or subtract runs as a low half and then a high half.
  // After a subtract, alu_carry_q = 1 means a >= b.
  logic alu_go;
  logic [SDR_TIME_W-1:0] alu_a;
  logic [SDR_TIME_W-1:0] alu_b;
  logic alu_sub;
  walk_e alu_ret;
  logic [1:0] alu_step_q;
  logic [SDR_TIME_W-1:0] alu_a_q;
  logic [SDR_TIME_W-1:0] alu_b_q;
  logic alu_carry_q;
  logic [SDR_TIME_W-1:0] alu_sum_q;
  logic [HALF_W:0] alu_half;
  logic alu_done;
  logic alu_ge;

  assign alu_half = (alu_step_q == 2'd1) ?
      {1'b0, alu_a_q[HALF_W-1:0]} + {1'b0, alu_b_q[HALF_W-1:0]} + (HALF_W + 1)'(alu_carry_q) :
      {1'b0, alu_a_q[SDR_TIME_W-1:HALF_W]} + {1'b0, alu_b_q[SDR_TIME_W-1:HALF_W]} +
      (HALF_W + 1)'(alu_carry_q);
  assign alu_done = (alu_step_q == 2'd2);
  assign alu_ge = alu_carry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_step_q  <= '0;
      alu_carry_q <= 1'b0;
    end else if (alu_go) begin
      alu_step_q  <= 2'd1;
      alu_carry_q <= alu_sub;
    end else if (alu_step_q != 2'd0) begin
      alu_step_q  <= (alu_step_q == 2'd1) ? 2'd2 : 2'd0;
      alu_carry_q <= alu_half[HALF_W];
    end
  end

  always_ff @(posedge clk) begin
    if (alu_go) begin
      alu_a_q <= alu_a;
      alu_b_q <= alu_sub ? ~alu_b : alu_b;
    end
    if (alu_step_q == 2'd1) begin
      alu_sum_q[HALF_W-1:0] <= alu_half[HALF_W-1:0];
    end
    if (alu_step_q == 2'd2) begin
      alu_sum_q[SDR_TIME_W-1:HALF_W] <= alu_half[HALF_W-1:0];
    end
  end

  // ===========================================================================
  // Change time unit
  // ===========================================================================

  logic cc_start;
  logic [SDR_SEC_W-1:0] cc_sec;
  logic [SDR_NS_W-1:0] cc_ns;
  logic [31:0] cc_cycle;
  logic [SDR_TIME_W-1:0] cc_ref;
  logic cc_busy;
  logic cc_done;
  logic [SDR_TIME_W-1:0] cc_change;

  sdr_gate_cc u_cc (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (cc_start),
      .base_sec_i(cc_sec),
      .base_ns_i (cc_ns),
      .cycle_i   (cc_cycle),
      .ref_i     (cc_ref),
      .busy_o    (cc_busy),
      .done_o    (cc_done),
      .change_o  (cc_change)
  );

  // ===========================================================================
  // Reference time of changes
  // ===========================================================================

  // R = commit time + lead, or schedule time + lead after a step, added in
  // two halves
  logic [SDR_TIME_W-1:0] ref_q;
  logic [SDR_TIME_W-1:0] ref_base_q;
  logic [1:0] ref_step_q;
  logic ref_carry_q;
  logic [HALF_W:0] ref_low;

  assign ref_low = {1'b0, ref_base_q[HALF_W-1:0]} + {1'b0, LEAD_NS};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_q       <= '0;
      ref_base_q  <= '0;
      ref_step_q  <= '0;
      ref_carry_q <= 1'b0;
    end else begin
      ref_step_q <= {ref_step_q[0], commit_i.done || now_i.step};
      if (commit_i.done) begin
        ref_base_q <= commit_i.done_time;
      end else if (now_i.step) begin
        ref_base_q <= now_i.sched;
      end
      if (ref_step_q[0]) begin
        ref_q[HALF_W-1:0] <= ref_low[HALF_W-1:0];
        ref_carry_q       <= ref_low[HALF_W];
      end
      if (ref_step_q[1]) begin
        ref_q[SDR_TIME_W-1:HALF_W] <= ref_base_q[SDR_TIME_W-1:HALF_W] + HALF_W'(ref_carry_q);
      end
    end
  end

  // ===========================================================================
  // Schedule time ahead and behind, added in two halves
  // ===========================================================================

  logic [HALF_W:0] ahead_low_q;
  logic [HALF_W:0] behind_low_q;
  logic [HALF_W-1:0] now_high_q;
  logic [SDR_TIME_W-1:0] ahead_q;
  logic [SDR_TIME_W-1:0] behind_q;

  always_ff @(posedge clk) begin
    ahead_low_q  <= {1'b0, now_i.sched[HALF_W-1:0]} + {1'b0, AHEAD_NS};
    behind_low_q <= {1'b0, now_i.sched[HALF_W-1:0]} - {1'b0, AHEAD_NS};
    now_high_q   <= now_i.sched[SDR_TIME_W-1:HALF_W];
    ahead_q      <= {now_high_q + HALF_W'(ahead_low_q[HALF_W]), ahead_low_q[HALF_W-1:0]};
    behind_q     <= {now_high_q - HALF_W'(behind_low_q[HALF_W]), behind_low_q[HALF_W-1:0]};
  end

  // ===========================================================================
  // Realignment phase unit and its launcher
  // ===========================================================================

  // The launcher reads the oper parameters of the next stale gate whenever
  // the walk leaves the parameter RAM free, so the phase of one gate is
  // formed while the walk places the record of the one before.
  logic ph_busy;
  logic ph_valid;
  logic ph_take;
  logic ph_start;
  logic [GATE_W-1:0] ph_gate;
  ph_tag_t ph_tag;
  ph_tag_t ph_tag_out;
  logic [31:0] ph_phase;
  logic [SDR_TIME_W-1:0] ph_ref;
  logic [SDR_TIME_W-1:0] ph_end;
  logic [SDR_TIME_W-1:0] ph_next_end;
  logic [31:0] ph_cycle;
  logic launch_want;
  logic launch_rd;
  logic launch_go_q;
  logic [GATE_W-1:0] launch_gate_q;
  logic walk_busy_q;
  logic [GATE_W-1:0] walk_gate_q;
  logic realign_any;
  logic [GATE_W-1:0] realign_pick;

  assign launch_want = run_i && realign_any && !ph_busy && !launch_go_q && !now_i.step;
  assign ph_start = launch_go_q && !now_i.step;
  assign ph_tag = '{
          gate: launch_gate_q,
          still: !op_rdata_i.enable || (op_rdata_i.len == '0),
          state: ctrl_state(op_rdata_i),
          len: op_rdata_i.len
      };
  assign ph_gate = ph_tag_out.gate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_go_q <= 1'b0;
    end else begin
      launch_go_q <= launch_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_rd) begin
      launch_gate_q <= realign_pick;
    end
  end

  sdr_psfp_gphase #(
      .tag_t(ph_tag_t)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (ph_start),
      .skip_i    (ph_tag.still),
      .abort_i   (now_i.step),
      .take_i    (ph_take),
      .base_sec_i(op_rdata_i.base_sec),
      .base_ns_i (op_rdata_i.base_ns),
      .cycle_i   (op_rdata_i.cycle),
      .ref_i     (now_i.sched),
      .tag_i     (ph_tag),
      .busy_o    (ph_busy),
      .valid_o   (ph_valid),
      .cycle_o   (ph_cycle),
      .phase_o   (ph_phase),
      .ref_o     (ph_ref),
      .end_o     (ph_end),
      .end_next_o(ph_next_end),
      .tag_o     (ph_tag_out)
  );

  // ===========================================================================
  // Per-gate flags and gate choice
  // ===========================================================================

  // A gate whose next record edge is its change time, less than AHEAD_NS
  // away, is watched and gets every other visit. The takeover and the admin
  // refill then follow the change time by a few hundred cycles, not by a
  // whole round of visits, which alone takes over 1,024 cycles.
  logic [GATES-1:0] tc_valid_q;
  logic [GATES-1:0] tc_new_q;
  logic [GATES-1:0] recalc_q;
  logic [GATES-1:0] refill_q;
  logic [GATES-1:0] tc_valid_set;
  logic [GATES-1:0] tc_valid_clr;
  logic [GATES-1:0] tc_new_set;
  logic [GATES-1:0] tc_new_clr;
  logic [GATES-1:0] recalc_clr;
  logic [GATES-1:0] refill_set;
  logic [GATES-1:0] refill_clr;
  logic [GATES-1:0] watch_set;
  logic [GATES-1:0] watch_clr;
  logic watch_take;
  logic watch_any;
  logic [GATE_W-1:0] watch_pick;
  logic watch_turn_q;
  logic watch_go;
  logic cc_any;
  logic cc_go;
  logic [GATE_W-1:0] cc_pick;

  sdr_psfp_gflags #(
      .CFG(CFG)
  ) u_flags (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_i        (now_i.step),
      .change_i      (change_i),
      .stale_i       (stale_i),
      .cancel_i      (cancel_i),
      .tc_valid_set_i(tc_valid_set),
      .tc_valid_clr_i(tc_valid_clr),
      .tc_new_set_i  (tc_new_set),
      .tc_new_clr_i  (tc_new_clr),
      .recalc_clr_i  (recalc_clr),
      .refill_set_i  (refill_set),
      .refill_clr_i  (refill_clr),
      .watch_set_i   (watch_set),
      .watch_clr_i   (watch_clr),
      .watch_take_i  (watch_take),
      .phase_busy_i  (ph_busy),
      .phase_gate_i  (ph_gate),
      .walk_busy_i   (walk_busy_q),
      .walk_gate_i   (walk_gate_q),
      .tc_valid_o    (tc_valid_q),
      .tc_new_o      (tc_new_q),
      .recalc_o      (recalc_q),
      .refill_o      (refill_q),
      .cc_any_o      (cc_any),
      .cc_pick_o     (cc_pick),
      .realign_any_o (realign_any),
      .realign_pick_o(realign_pick),
      .watch_any_o   (watch_any),
      .watch_pick_o  (watch_pick)
  );

  assign refill_o   = refill_q;

  // a cancel after the change time is known rebuilds the record, which may
  // already hold states of the cancelled list
  assign rebuild_o  = cancel_i & tc_valid_q;
  assign takeover_o = refill_set;
  assign refilled_o = refill_clr;
  assign watch_go   = watch_any && !watch_turn_q;

  // ===========================================================================
  // List position RAM
  // ===========================================================================

  logic fr_req;
  logic fr_we;
  front_t fr_wdata;
  front_t fr_rdata;
  logic fr_init_q;
  logic [GATE_W-1:0] fr_init_gate_q;
  logic [GATE_W-1:0] gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_init_q      <= 1'b1;
      fr_init_gate_q <= '0;
    end else if (fr_init_q) begin
      fr_init_gate_q <= fr_init_gate_q + GATE_W'(1);
      if (fr_init_gate_q == GATE_W'(GATES - 1)) begin
        fr_init_q <= 1'b0;
      end
    end
  end

  sdr_ram_sp #(
      .WIDTH       ($bits(front_t)),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_front_ram (
      .clk    (clk),
      .req_i  (fr_init_q || fr_req),
      .we_i   (fr_init_q || fr_we),
      .addr_i (fr_init_q ? fr_init_gate_q : gate_q),
      .wdata_i(fr_init_q ? FRONT_STILL : fr_wdata),
      .rdata_o(fr_rdata)
  );

  // ===========================================================================
  // Walk state
  // ===========================================================================

  walk_e state_q;
  walk_e ret_q;
  logic [GATE_W-1:0] visit_q;
  grec_t rec_q;
  front_t front_q;
  front_t front_new_q;
  gparam_t param_q;
  gparam_t new_param_q;
  gentry_t entry_q;
  gstate_t state_new_q;
  logic [SDR_TIME_W-1:0] tc_q;
  logic [SDR_TIME_W-1:0] cand_q;
  logic [SDR_TIME_W-1:0] bound_q;
  logic [SDR_TIME_W-1:0] start_q;
  logic [SG_ENTRY_W-1:0] walk_entry_q;
  job_t job_q;
  logic [31:0] left_q;
  logic [31:0] gap_q;
  logic [31:0] rest_q;
  logic [SG_ENTRY_W:0] rd_entry_q;
  logic rd_end_q;
  logic data_q;
  logic [SG_ENTRY_W:0] data_entry_q;
  logic ent_valid_q;
  gentry_t ent_q;
  logic [SG_ENTRY_W:0] ent_index_q;
  logic walk_tail;
  logic walk_found;
  logic reach_end_q;
  logic take_q;
  logic short_q;
  logic cut_ok_q;
  logic [1:0] turn_q;
  logic vis_high_gt_q;
  logic vis_high_eq_q;
  logic vis_low_ge_q;
  logic [2:0] ahead_high_gt_q;
  logic [2:0] ahead_high_eq_q;
  logic [2:0] ahead_low_ge_q;
  logic near_tc;
  logic next_passed;
  logic cc_pend_q;
  logic cc_res_q;
  logic cc_stepped_q;
  logic [GATE_W-1:0] cc_gate_q;
  logic [SG_ENTRY_W:0] entry_next;
  logic entry_last;
  logic take_now;
  logic tc_known;
  logic t_stretch;
  logic fsm_lr;
  logic cc_store;
  logic [1:0] t_at_q;
  grec_t rec_adv;
  front_t front_out;

  // A change time starts ahead of realignment jobs and visits, because the
  // unit then runs beside them and a step must not delay a takeover.
  assign cc_go = !cc_pend_q && cc_any;
  assign watch_take = (state_q == W_IDLE) && run_i && !cc_res_q && watch_go;

  // a result is kept only if no step came and the gate still wants it
  assign cc_store = (change_i[gate_q] || recalc_q[gate_q]) && !cc_stepped_q;

  assign entry_next = {1'b0, front_q.entry} + (SG_ENTRY_W + 1)'(1);
  assign entry_last = (entry_next >= (SG_ENTRY_W + 1)'(param_q.len));
  assign take_now = !short_q && (front_q.tc_at == 2'd1);

  // the schedule time at the visit was at or after t_next
  assign next_passed = vis_high_gt_q || (vis_high_eq_q && vis_low_ge_q);

  // the change time is the next edge of the record and less than AHEAD_NS away
  assign near_tc = (front_q.tc_at == 2'd1) && tc_known &&
      (ahead_high_gt_q[2] || (ahead_high_eq_q[2] && ahead_low_ge_q[2]));

  // A change time that a step made stale is not cut into the record. The
  // recomputed one enters through the new change path, and a fresh front
  // written from the stale one would hide the takeover for good.
  assign tc_known = tc_valid_q[gate_q] && !recalc_q[gate_q];

  // Tc - t_next < OPER_CYCLE_EXT, with t_next a cycle start of the old list
  assign t_stretch  = (alu_sum_q[SDR_TIME_W-1:HALF_W] == '0) &&
      (alu_sum_q[HALF_W-1:0] < param_q.ext);

  // the entry of the walk that holds the phase, or the last one, tested a
  // cycle after it leaves the list RAM
  assign walk_tail = (ent_index_q == (SG_ENTRY_W + 1)'(job_q.len) - (SG_ENTRY_W + 1)'(1));
  assign walk_found = ent_valid_q && (walk_tail || (ent_q.interval > left_q));
  assign ph_take = (state_q == W_IDLE) && run_i && !cc_res_q && !watch_go && !cc_go && ph_valid &&
      (turn_q == '0);

  // ===========================================================================
  // Realignment walk
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_gate_q <= '0;
      rd_end_q    <= 1'b0;
      data_q      <= 1'b0;
      ent_valid_q <= 1'b0;
    end else begin
      ent_valid_q <= data_q && (state_q == W_R_WALK);
      if (ph_take) begin
        walk_busy_q <= 1'b1;
        walk_gate_q <= ph_gate;
      end else if (state_q == W_R_WRITE && (job_q.stepped || rec_gnt_i)) begin
        walk_busy_q <= 1'b0;
      end
      data_q <= (state_q == W_R_WALK) && fsm_lr && lr_gnt_i;
      if (state_q == W_R_BEGIN) begin
        rd_end_q <= 1'b0;
      end else if (state_q == W_R_WALK && fsm_lr && lr_gnt_i) begin
        rd_end_q <= (rd_entry_q + (SG_ENTRY_W + 1)'(1) == (SG_ENTRY_W + 1)'(job_q.len));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ph_take) begin
      job_q <= '{
          stepped: now_i.step,
          still: ph_tag_out.still,
          state: ph_tag_out.state,
          len: ph_tag_out.len,
          cycle: ph_cycle,
          phase: ph_phase,
          ref_time: ph_ref,
          cycle_end: ph_end,
          next_end: ph_next_end
      };
    end else if (now_i.step) begin
      job_q.stepped <= 1'b1;
    end
    ent_q       <= lr_rdata_i;
    ent_index_q <= data_entry_q;
    if (state_q == W_R_BEGIN) begin
      rd_entry_q <= '0;
    end else if (state_q == W_R_WALK && fsm_lr && lr_gnt_i) begin
      rd_entry_q   <= rd_entry_q + (SG_ENTRY_W + 1)'(1);
      data_entry_q <= rd_entry_q;
    end
  end

  // ===========================================================================
  // RAM requests
  // ===========================================================================

  logic rf_req;
  logic rf_we;
  logic [LIST_W-1:0] rf_addr;
  gentry_t rf_wdata;
  logic rf_gnt;

  assign rf_gnt = lr_gnt_i && !fsm_lr;

  always_comb begin
    ap_req_o = 1'b0;
    ap_addr_o = gate_q;
    op_req_o = 1'b0;
    op_we_o = 1'b0;
    op_addr_o = gate_q;
    op_wdata_o = new_param_q;
    fsm_lr = 1'b0;
    lr_addr_o = {front_q.fresh ? !oper_bank_i[gate_q] : oper_bank_i[gate_q], gate_q, front_q.entry};
    tc_req_o = 1'b0;
    tc_we_o = 1'b0;
    tc_addr_o = gate_q;
    tc_wdata_o = cc_change;
    rec_req_o = 1'b0;
    rec_we_o = 1'b0;
    rec_addr_o = gate_q;
    rec_wdata_o = rec_q;
    fr_req = 1'b0;
    fr_we = 1'b0;
    fr_wdata = front_new_q;
    unique case (state_q)
      W_V_READ: begin
        rec_req_o = 1'b1;
        fr_req    = rec_gnt_i;
      end
      W_A_PARAM: begin
        ap_req_o = front_q.fresh;
        op_req_o = !front_q.fresh;
      end
      W_A_ENTRD:                     fsm_lr = !front_q.still;
      W_A_TCRD, W_T_READ:            tc_req_o = 1'b1;
      W_A_NEWP, W_T_APRD, W_TAKE_RD: ap_req_o = 1'b1;
      W_CC_PARAM:                    ap_req_o = 1'b1;
      W_A_WRITE, W_T_WRITE, W_R_WRITE: begin
        rec_req_o = !(state_q == W_R_WRITE && job_q.stepped);
        rec_we_o  = 1'b1;
        fr_req    = rec_gnt_i && rec_req_o;
        fr_we     = 1'b1;
        if (state_q == W_A_WRITE) begin
          rec_wdata_o = rec_adv;
          fr_wdata    = front_out;
        end else begin
          // these records end short, so both positions are the same
          fr_wdata.n_still     = front_new_q.still;
          fr_wdata.n_fresh     = front_new_q.fresh;
          fr_wdata.n_entry     = front_new_q.entry;
          fr_wdata.n_cycle_end = front_new_q.cycle_end;
        end
      end
      W_TAKE_WR: begin
        op_req_o = 1'b1;
        op_we_o  = 1'b1;
      end
      W_T_OPRD:                      op_req_o = 1'b1;
      W_CC_STORE: begin
        tc_req_o = cc_store;
        tc_we_o  = 1'b1;
      end
      W_R_WALK: begin
        fsm_lr    = !rd_end_q;
        lr_addr_o = {oper_bank_i[gate_q], gate_q, rd_entry_q[SG_ENTRY_W-1:0]};
      end
      default: begin
      end
    endcase

    // the launcher takes the oper parameters when the walk leaves them free
    launch_rd = launch_want && !op_req_o && op_gnt_i;
    if (launch_rd) begin
      op_req_o  = 1'b1;
      op_addr_o = realign_pick;
    end

    // the admin bank refill takes the list RAM when the walk leaves it free
    lr_req_o   = fsm_lr || rf_req;
    lr_we_o    = !fsm_lr && rf_we;
    lr_wdata_o = rf_wdata;
    if (!fsm_lr && rf_req) begin
      lr_addr_o = rf_addr;
    end
  end

  // ===========================================================================
  // Advanced record and list position
  // ===========================================================================

  // A short record (t_next = t_after) is filled in place, any other shifts by
  // one interval.
  always_comb begin
    rec_adv = rec_q;
    if (short_q) begin
      rec_adv.s_next  = state_new_q;
      rec_adv.t_after = bound_q;
    end else begin
      rec_adv.t_prev  = rec_q.t_cur;
      rec_adv.s_prev  = rec_q.s_cur;
      rec_adv.t_cur   = rec_q.t_next;
      rec_adv.s_cur   = rec_q.s_next;
      rec_adv.t_next  = rec_q.t_after;
      rec_adv.s_next  = state_new_q;
      rec_adv.t_after = bound_q;
    end
    front_out = front_new_q;
    if (short_q) begin
      front_out.n_still     = front_q.n_still;
      front_out.n_fresh     = front_q.n_fresh;
      front_out.n_entry     = front_q.n_entry;
      front_out.n_cycle_end = front_q.n_cycle_end;
    end else begin
      front_out.n_still     = front_q.still;
      front_out.n_fresh     = front_q.fresh;
      front_out.n_entry     = front_q.entry;
      front_out.n_cycle_end = front_q.cycle_end;
    end
    if (take_q) begin
      front_out.tc_at = 2'd2;
    end else if (short_q) begin
      front_out.tc_at = (front_q.tc_at == 2'd2) ? 2'd1 : front_q.tc_at;
    end else if (front_q.tc_at != '0) begin
      front_out.tc_at = front_q.tc_at - 2'd1;
    end else begin
      front_out.tc_at = front_q.tc_at;
    end
    if (take_now) begin
      front_out.fresh   = 1'b0;
      front_out.n_fresh = 1'b0;
    end
  end

  // ===========================================================================
  // Admin bank refill
  // ===========================================================================

  sdr_psfp_grefill #(
      .CFG(CFG)
  ) u_refill (
      .clk        (clk),
      .rst_n      (rst_n),
      .refill_i   (refill_q),
      .oper_bank_i(oper_bank_i),
      .done_o     (refill_clr),
      .lr_req_o   (rf_req),
      .lr_we_o    (rf_we),
      .lr_addr_o  (rf_addr),
      .lr_wdata_o (rf_wdata),
      .lr_mask_o  (lr_mask_o),
      .lr_gnt_i   (rf_gnt),
      .lr_rdata_i (lr_rdata_i),
      .lr_mask_i  (lr_mask_i)
  );

  // ===========================================================================
  // ALU operands
  // ===========================================================================

  always_comb begin
    alu_go  = 1'b0;
    alu_a   = '0;
    alu_b   = '0;
    alu_sub = 1'b0;
    alu_ret = W_IDLE;
    unique case (state_q)
      W_A_CALC: begin
        alu_go  = !front_q.still;
        alu_a   = rec_q.t_after;
        alu_b   = SDR_TIME_W'(entry_q.interval);
        alu_ret = W_A_CAND;
      end
      W_A_CAND: begin
        alu_go  = 1'b1;
        alu_a   = alu_sum_q;
        alu_b   = front_q.cycle_end;
        alu_sub = 1'b1;
        alu_ret = W_A_END;
      end
      W_A_END: begin
        alu_go  = cut_ok_q;
        alu_a   = (entry_last || alu_ge) ? front_q.cycle_end : cand_q;
        alu_b   = tc_q;
        alu_sub = 1'b1;
        alu_ret = W_A_CUT;
      end
      W_A_CUT: begin
        alu_go  = !alu_ge && reach_end_q;
        alu_a   = tc_q;
        alu_b   = front_q.cycle_end;
        alu_sub = 1'b1;
        alu_ret = W_A_EXT;
      end
      W_A_FRONT: begin
        alu_go  = reach_end_q;
        alu_a   = front_q.cycle_end;
        alu_b   = SDR_TIME_W'(param_q.cycle);
        alu_ret = W_A_WRAP;
      end
      W_A_NEWC: begin
        alu_go  = 1'b1;
        alu_a   = bound_q;
        alu_b   = SDR_TIME_W'(ap_rdata_i.cycle);
        alu_ret = W_A_NEWF;
      end
      W_T_CAP: begin
        alu_go  = 1'b1;
        alu_a   = front_q.still ? tc_q : rec_q.t_next;
        alu_b   = front_q.still ? rec_q.t_cur : tc_q;
        alu_sub = 1'b1;
        alu_ret = front_q.still ? W_T_STILL : W_T_NXT;
      end
      W_T_NXT: begin
        alu_go  = alu_ge;
        alu_a   = tc_q;
        alu_b   = rec_q.t_cur;
        alu_sub = 1'b1;
        alu_ret = W_T_STILL;
      end
      W_T_OPCAP: begin
        alu_go  = 1'b1;
        alu_a   = tc_q;
        alu_b   = rec_q.t_next;
        alu_sub = 1'b1;
        alu_ret = W_T_EXT;
      end
      W_T_EXT: begin
        alu_go  = t_stretch;
        alu_a   = tc_q;
        alu_b   = SDR_TIME_W'(new_param_q.cycle);
        alu_ret = W_T_FR;
      end
      W_T_STILL: begin
        alu_go  = 1'b1;
        alu_a   = alu_ge ? tc_q : rec_q.t_cur;
        alu_b   = SDR_TIME_W'(new_param_q.cycle);
        alu_ret = W_T_FR;
      end
      W_R_T0: begin
        alu_go  = 1'b1;
        alu_a   = job_q.ref_time;
        alu_b   = SDR_TIME_W'(left_q);
        alu_sub = 1'b1;
        alu_ret = W_R_T1;
      end
      W_R_T1: begin
        alu_go  = !reach_end_q;
        alu_a   = job_q.ref_time;
        alu_b   = SDR_TIME_W'(rest_q);
        alu_ret = W_R_T2;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Walk sequence
  // ===========================================================================

  always_comb begin
    cc_start = (state_q == W_CC_GO);
    cc_sec   = ap_rdata_i.base_sec;
    cc_ns    = ap_rdata_i.base_ns;
    cc_cycle = ap_rdata_i.cycle;
    cc_ref   = ref_q;
  end

  always_comb begin
    tc_valid_set   = '0;
    tc_valid_clr   = '0;
    tc_new_set     = '0;
    tc_new_clr     = '0;
    recalc_clr     = '0;
    refill_set     = '0;
    realigned_o    = '0;
    change_taken_o = '0;
    watch_set      = '0;
    watch_clr      = '0;
    if (state_q == W_V_CMP) begin
      watch_set[gate_q] = near_tc;
      watch_clr[gate_q] = !near_tc;
    end
    if (state_q == W_TAKE_WR && op_gnt_i) begin
      refill_set[gate_q]   = 1'b1;
      tc_valid_clr[gate_q] = 1'b1;
    end
    if (state_q == W_T_WRITE && rec_gnt_i) begin
      tc_new_clr[gate_q] = 1'b1;
    end
    if (state_q == W_CC_STORE && cc_store && tc_gnt_i) begin
      tc_valid_set[gate_q]   = 1'b1;
      tc_new_set[gate_q]     = 1'b1;
      recalc_clr[gate_q]     = 1'b1;
      change_taken_o[gate_q] = change_i[gate_q];
    end
    if (state_q == W_R_WRITE && rec_gnt_i && !job_q.stepped) begin
      realigned_o[gate_q] = 1'b1;
      tc_new_set[gate_q]  = tc_valid_q[gate_q] && !recalc_q[gate_q];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= W_IDLE;
      ret_q        <= W_IDLE;
      visit_q      <= '0;
      gate_q       <= '0;
      cc_pend_q    <= 1'b0;
      cc_res_q     <= 1'b0;
      cc_stepped_q <= 1'b0;
      cc_gate_q    <= '0;
      turn_q       <= '0;
      watch_turn_q <= 1'b0;
    end else begin
      if (now_i.step) begin
        cc_stepped_q <= 1'b1;
      end
      if (cc_done) begin
        cc_res_q <= 1'b1;
      end
      begin
        unique case (state_q)
          W_IDLE: begin
            if (!run_i) begin
              state_q <= W_IDLE;
            end else if (cc_res_q) begin
              cc_res_q  <= 1'b0;
              cc_pend_q <= 1'b0;
              gate_q    <= cc_gate_q;
              state_q   <= W_CC_STORE;
            end else if (watch_go) begin
              watch_turn_q <= 1'b1;
              gate_q       <= watch_pick;
              state_q      <= W_V_READ;
            end else if (cc_go) begin
              watch_turn_q <= 1'b0;
              cc_gate_q    <= cc_pick;
              gate_q       <= cc_pick;
              cc_stepped_q <= 1'b0;
              state_q      <= W_CC_PARAM;
            end else if (ph_valid && turn_q == '0) begin
              watch_turn_q <= 1'b0;
              turn_q       <= VISITS_PER_TURN;
              gate_q       <= ph_gate;
              state_q      <= W_R_BEGIN;
            end else begin
              watch_turn_q <= 1'b0;
              turn_q <= (turn_q == '0) ? '0 : turn_q - 2'd1;
              gate_q <= visit_q;
              visit_q <= visit_q + GATE_W'(1);
              state_q <= W_V_READ;
            end
          end
          W_ALU: begin
            if (alu_done) begin
              state_q <= ret_q;
            end
          end

          // visit: advance the record once its current interval has ended
          W_V_READ: begin
            if (rec_gnt_i) begin
              state_q <= W_V_CAP;
            end
          end
          W_V_CAP: begin
            rec_q <= rec_rdata_i;
            front_q <= fr_rdata;
            // all ones stands for no end, so a still record is never short
            short_q <= (rec_rdata_i.t_next == rec_rdata_i.t_after) && (rec_rdata_i.t_after != '1);
            // now >= t_next, in halves joined in the next state
            vis_high_gt_q <= now_i.sched[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W];
            vis_high_eq_q <= now_i.sched[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W];
            vis_low_ge_q <= now_i.sched[HALF_W-1:0] >= rec_rdata_i.t_next[HALF_W-1:0];
            // ahead >= t_next, behind >= t_cur and ahead >= t_after
            ahead_high_gt_q <= {
              ahead_q[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W],
              behind_q[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_cur[SDR_TIME_W-1:HALF_W],
              ahead_q[SDR_TIME_W-1:HALF_W] > rec_rdata_i.t_after[SDR_TIME_W-1:HALF_W]
            };
            ahead_high_eq_q <= {
              ahead_q[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_next[SDR_TIME_W-1:HALF_W],
              behind_q[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_cur[SDR_TIME_W-1:HALF_W],
              ahead_q[SDR_TIME_W-1:HALF_W] == rec_rdata_i.t_after[SDR_TIME_W-1:HALF_W]
            };
            ahead_low_ge_q <= {
              ahead_q[HALF_W-1:0] >= rec_rdata_i.t_next[HALF_W-1:0],
              behind_q[HALF_W-1:0] >= rec_rdata_i.t_cur[HALF_W-1:0],
              ahead_q[HALF_W-1:0] >= rec_rdata_i.t_after[HALF_W-1:0]
            };
            if (stale_i[gate_q] || (cc_pend_q && cc_gate_q == gate_q)) begin
              state_q <= W_IDLE;
            end else begin
              state_q <= W_V_CMP;
            end
          end
          // A new change time enters the record before any advance. An
          // advance that cut at it first would end an interval that starts
          // after the change time, which a short record after a step or an
          // interval longer than CONFIG_LEAD both give.
          W_V_CMP: begin
            if (tc_new_q[gate_q]) begin
              state_q <= W_T_READ;
            end else if (vis_high_gt_q || (vis_high_eq_q && vis_low_ge_q) || short_q ||
                         (&(ahead_high_gt_q[1:0] | (ahead_high_eq_q[1:0] & ahead_low_ge_q[1:0])) &&
                          rec_q.t_after != '1)) begin
              state_q <= W_A_PARAM;
            end else begin
              state_q <= W_IDLE;
            end
          end

          // advance: state and end of the interval that starts at t_after
          W_A_PARAM: begin
            if (front_q.fresh ? ap_gnt_i : op_gnt_i) begin
              state_q <= W_A_ENTRY;
            end
          end
          W_A_ENTRY: begin
            param_q <= front_q.fresh ? ap_rdata_i : op_rdata_i;
            state_q <= W_A_ENTRD;
          end
          W_A_ENTRD: begin
            if (front_q.still || lr_gnt_i) begin
              state_q <= W_A_TC;
            end
          end
          W_A_TC: begin
            entry_q <= lr_rdata_i;
            state_q <= W_A_TCRD;
          end
          W_A_TCRD: begin
            if (tc_gnt_i) begin
              state_q <= W_A_CALC;
            end
          end
          W_A_CALC: begin
            tc_q <= tc_rdata_i;
            take_q <= 1'b0;
            cut_ok_q <= tc_known && !front_q.fresh;
            state_new_q <= front_q.still ? ctrl_state(
                param_q
            ) : entry_state(
                entry_q, front_q.entry
            );
            if (front_q.still) begin
              if (tc_known && !front_q.fresh) begin
                bound_q <= tc_rdata_i;
                take_q  <= 1'b1;
                state_q <= W_A_NEWP;
              end else begin
                bound_q     <= '1;
                front_new_q <= front_q;
                state_q     <= W_A_WRITE;
              end
            end
          end
          W_A_CAND: begin
            cand_q  <= alu_sum_q;
            state_q <= W_A_END;
          end
          W_A_END: begin
            reach_end_q <= entry_last || alu_ge;
            bound_q     <= (entry_last || alu_ge) ? front_q.cycle_end : cand_q;
            state_q     <= W_A_FRONT;
          end
          W_A_CUT: begin
            if (alu_ge) begin
              bound_q <= tc_q;
              take_q  <= 1'b1;
              state_q <= W_A_NEWP;
            end else begin
              state_q <= W_A_FRONT;
            end
          end
          W_A_EXT: begin
            // Tc - cycle end < OPER_CYCLE_EXT stretches the last entry to Tc
            if (alu_sum_q[SDR_TIME_W-1:HALF_W] == '0 && alu_sum_q[HALF_W-1:0] < param_q.ext) begin
              bound_q <= tc_q;
              take_q  <= 1'b1;
              state_q <= W_A_NEWP;
            end else begin
              state_q <= W_A_FRONT;
            end
          end
          W_A_FRONT: begin
            front_new_q <= '{
                still: 1'b0,
                fresh: front_q.fresh,
                tc_at: '0,
                entry: front_q.entry + SG_ENTRY_W'(1),
                cycle_end: front_q.cycle_end,
                default: '0
            };
            state_q <= W_A_WRITE;
          end
          W_A_WRAP: begin
            front_new_q <= '{
                still: 1'b0,
                fresh: front_q.fresh,
                tc_at: '0,
                entry: '0,
                cycle_end: alu_sum_q,
                default: '0
            };
            state_q <= W_A_WRITE;
          end
          W_A_NEWP: begin
            if (ap_gnt_i) begin
              state_q <= W_A_NEWC;
            end
          end
          W_A_NEWC: new_param_q <= ap_rdata_i;
          W_A_NEWF: begin
            front_new_q <= '{
                still: !new_param_q.enable,
                fresh: 1'b1,
                tc_at: '0,
                entry: '0,
                cycle_end: new_param_q.enable ? alu_sum_q : '1,
                default: '0
            };
            state_q <= W_A_WRITE;
          end
          // a record written by any path is visited again at once, so a
          // short one is filled and one that is behind catches up
          W_A_WRITE: begin
            if (rec_gnt_i) begin
              state_q <= take_now ? W_TAKE_RD : W_V_READ;
            end
          end

          // takeover: the oper registers take the admin values
          W_TAKE_RD: begin
            if (ap_gnt_i) begin
              state_q <= W_TAKE_CAP;
            end
          end
          W_TAKE_CAP: begin
            new_param_q <= ap_rdata_i;
            state_q     <= W_TAKE_WR;
          end
          W_TAKE_WR: begin
            if (op_gnt_i) begin
              state_q <= W_V_READ;
            end
          end

          // a new change time enters the record
          W_T_READ: begin
            if (tc_gnt_i) begin
              state_q <= W_T_AP;
            end
          end
          W_T_AP: begin
            tc_q    <= tc_rdata_i;
            state_q <= W_T_APRD;
          end
          W_T_APRD: begin
            if (ap_gnt_i) begin
              state_q <= W_T_CAP;
            end
          end
          W_T_CAP:   new_param_q <= ap_rdata_i;
          // A cycle start at t_next that has passed already began its cycle,
          // so only one still ahead may be stretched to Tc.
          W_T_NXT: begin
            if (!alu_ge && !next_passed && front_q.n_entry == '0 && !front_q.n_still &&
                !front_q.n_fresh) begin
              state_q <= W_T_OPRD;
            end else if (!alu_ge) begin
              rec_q.t_after <= rec_q.t_next;
              front_new_q <= '{
                  still: front_q.n_still,
                  fresh: front_q.n_fresh,
                  tc_at: '0,
                  entry: front_q.n_entry,
                  cycle_end: front_q.n_cycle_end,
                  n_still: front_q.n_still,
                  n_fresh: front_q.n_fresh,
                  n_entry: front_q.n_entry,
                  n_cycle_end: front_q.n_cycle_end
              };
              state_q <= W_T_WRITE;
            end
          end
          // a cycle of the old list starts at t_next, which the extension
          // may skip by stretching the current interval to Tc
          W_T_OPRD: begin
            if (op_gnt_i) begin
              state_q <= W_T_OPCAP;
            end
          end
          W_T_OPCAP: param_q <= op_rdata_i;
          W_T_EXT: begin
            if (t_stretch) begin
              rec_q.t_next  <= tc_q;
              rec_q.t_after <= tc_q;
              t_at_q        <= 2'd1;
            end else begin
              rec_q.t_after <= rec_q.t_next;
              front_new_q <= '{
                  still: front_q.n_still,
                  fresh: front_q.n_fresh,
                  tc_at: '0,
                  entry: front_q.n_entry,
                  cycle_end: front_q.n_cycle_end,
                  n_still: front_q.n_still,
                  n_fresh: front_q.n_fresh,
                  n_entry: front_q.n_entry,
                  n_cycle_end: front_q.n_cycle_end
              };
              state_q <= W_T_WRITE;
            end
          end
          W_T_STILL: begin
            rec_q.t_next  <= alu_ge ? tc_q : rec_q.t_cur;
            rec_q.t_after <= alu_ge ? tc_q : rec_q.t_cur;
            t_at_q        <= 2'd1;
          end
          W_T_FR: begin
            front_new_q <= '{
                still: !new_param_q.enable,
                fresh: 1'b1,
                tc_at: t_at_q,
                entry: '0,
                cycle_end: new_param_q.enable ? alu_sum_q : '1,
                default: '0
            };
            state_q <= W_T_WRITE;
          end
          W_T_WRITE: begin
            if (rec_gnt_i) begin
              state_q <= W_V_READ;
            end
          end

          // change time and realignment start
          W_CC_PARAM: begin
            if (ap_gnt_i) begin
              state_q <= W_CC_GO;
            end
          end
          W_CC_GO: begin
            cc_pend_q <= 1'b1;
            state_q   <= W_IDLE;
          end
          W_CC_STORE: begin
            if (tc_gnt_i || !tc_req_o) begin
              state_q <= W_IDLE;
            end
          end

          // realignment: walk the oper list from the start of the cycle that
          // holds the reference time, one entry a cycle
          W_R_BEGIN: begin
            left_q <= job_q.phase;
            gap_q  <= job_q.cycle;
            if (job_q.still) begin
              rec_q       <= grec_still(job_q.state);
              front_new_q <= FRONT_STILL;
              state_q     <= W_R_WRITE;
            end else begin
              state_q <= W_R_WALK;
            end
          end
          W_R_WALK: begin
            if (walk_found) begin
              entry_q      <= ent_q;
              walk_entry_q <= ent_index_q[SG_ENTRY_W-1:0];
              rest_q       <= ent_q.interval - left_q;
              reach_end_q  <= walk_tail || (ent_q.interval >= gap_q);
              state_q      <= W_R_T0;
            end else if (ent_valid_q) begin
              left_q <= left_q - ent_q.interval;
              gap_q  <= gap_q - ent_q.interval;
            end
          end
          W_R_T1: begin
            start_q <= alu_sum_q;
            bound_q <= job_q.cycle_end;
            state_q <= W_R_PACK;
          end
          W_R_T2: begin
            bound_q <= alu_sum_q;
            state_q <= W_R_PACK;
          end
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
                cycle_end: reach_end_q ? job_q.next_end : job_q.cycle_end,
                default: '0
            };
            state_q <= W_R_WRITE;
          end
          // a step during the walk leaves the gate stale for another round
          W_R_WRITE: begin
            if (job_q.stepped) begin
              state_q <= W_IDLE;
            end else if (rec_gnt_i) begin
              state_q <= W_V_READ;
            end
          end
          default: state_q <= W_IDLE;
        endcase
      end
      if (alu_go) begin
        ret_q   <= alu_ret;
        state_q <= W_ALU;
      end
    end
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alu_idle :
  assert property (@(posedge clk) disable iff (!rst_n) alu_go |-> (alu_step_q == '0))
  else $error("sdr_psfp_gwalk: add started while one runs");

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_req_o && rec_we_o && rec_gnt_i |-> (rec_wdata_o.t_prev <= rec_wdata_o.t_cur) &&
      (rec_wdata_o.t_cur <= rec_wdata_o.t_next) && (rec_wdata_o.t_next <= rec_wdata_o.t_after))
  else $error("sdr_psfp_gwalk: record edges out of order");

  a_cc_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cc_busy |-> cc_pend_q)
  else $error("sdr_psfp_gwalk: change time unit busy with no gate waiting for it");

  a_one_cc :
  assert property (@(posedge clk) disable iff (!rst_n) cc_start |-> !cc_pend_q)
  else $error("sdr_psfp_gwalk: change time unit started twice");

`endif

endmodule
