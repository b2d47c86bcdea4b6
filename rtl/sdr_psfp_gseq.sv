// =============================================================================
// sdr_psfp_gseq.sv : stream gate walk sequence and its RAM requests
// =============================================================================

module sdr_psfp_gseq
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned LANE = 0,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates),
    localparam int unsigned GROUPS = GATES / SG_LANES,
    localparam int unsigned GROUP_W = GATE_W - SG_LANE_W,
    localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             run_i,
    input  logic                             step_i,
    output walk_e                            state_o,
    output logic            [    GATE_W-1:0] gate_o,
    output logic                             tc_known_o,
    // gate flags and choices
    input  logic            [    GROUPS-1:0] stale_i,
    input  logic            [    GROUPS-1:0] oper_bank_i,
    input  logic            [    GROUPS-1:0] tc_valid_i,
    input  logic            [    GROUPS-1:0] tc_new_i,
    input  logic            [    GROUPS-1:0] recalc_i,
    input  logic            [    GROUPS-1:0] taken_i,
    input  logic                             watch_any_i,
    input  logic            [    GATE_W-1:0] watch_pick_i,
    input  logic                             new_any_i,
    input  logic            [    GATE_W-1:0] new_pick_i,
    output logic            [    GROUPS-1:0] tc_new_set_o,
    output logic            [    GROUPS-1:0] tc_new_clr_o,
    output logic            [    GROUPS-1:0] walk_take_o,
    output logic            [    GROUPS-1:0] realigned_o,
    output logic            [    GROUPS-1:0] watch_set_o,
    output logic            [    GROUPS-1:0] watch_clr_o,
    output logic                             watch_take_o,
    // realignment jobs
    input  logic                             ph_valid_i,
    input  logic            [    GATE_W-1:0] ph_gate_i,
    input  logic                             job_busy_i,
    output logic                             ph_take_o,
    // the walk reads whether the job is still and was stepped only
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                             job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             found_i,
    input  logic                             rl_lr_req_i,
    input  logic            [SG_ENTRY_W-1:0] rl_lr_entry_i,
    // datapath
    input  logic                             alu_go_i,
    input  walk_e                            alu_ret_i,
    input  logic                             alu_done_i,
    input  logic                             alu_ge_i,
    input  grec_t                            rec_i,
    // the sequence reads the flags and entries of the list position only
    /* verilator lint_off UNUSEDSIGNAL */
    input  front_t                           front_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  front_t                           front_new_i,
    input  grec_t                            rec_adv_i,
    input  front_t                           front_out_i,
    input  logic                             param_admin_i,
    input  logic                             list_admin_i,
    input  logic                             advance_i,
    input  logic                             take_now_i,
    input  logic                             near_tc_i,
    input  logic                             next_passed_i,
    input  logic                             t_stretch_i,
    input  logic                             revisit_i,
    // RAM requests
    output logic                             ap_req_o,
    output logic            [    GATE_W-1:0] ap_addr_o,
    input  logic                             ap_gnt_i,
    output logic                             op_req_o,
    output logic            [    GATE_W-1:0] op_addr_o,
    input  logic                             op_gnt_i,
    output logic                             lr_req_o,
    output logic            [    LIST_W-1:0] lr_addr_o,
    input  logic                             lr_gnt_i,
    input  logic                             lr_ret_i,
    output logic                             tc_req_o,
    output logic            [    GATE_W-1:0] tc_addr_o,
    input  logic                             tc_gnt_i,
    output logic                             rec_req_o,
    output logic                             rec_we_o,
    output logic            [    GATE_W-1:0] rec_addr_o,
    output grec_t                            rec_wdata_o,
    input  logic                             rec_gnt_i,
    output logic                             fr_req_o,
    output logic                             fr_we_o,
    output front_t                           fr_wdata_o,
    // reads of an advance taken, for capture in the next cycle
    output logic            [           2:0] cap_o
);

  // Records are visited three times between two realignment jobs, so the
  // gates realigned first stay current while the rest wait.
  localparam logic [1:0] VISITS_PER_TURN = 2'd3;

  // ===========================================================================
  // Sequence state
  // ===========================================================================

  localparam logic [SG_LANE_W-1:0] LANE_BITS = SG_LANE_W'(LANE);

  walk_e state_q;
  walk_e ret_q;
  logic [GATE_W-1:0] gate_q;
  logic [GROUP_W-1:0] slot;
  logic [GROUP_W-1:0] visit_q;
  logic [1:0] turn_q;
  logic watch_turn_q;
  logic watch_go;
  logic new_go;
  logic tc_known_q;
  logic place_q;
  logic fsm_lr;
  logic [2:0] got_q;
  logic [2:0] got_now;
  logic [2:0] got_done;
  logic [2:0] cap_q;
  logic lr_asked_q;
  logic take_q;
  logic own_job;

  assign watch_go   = watch_any_i && !watch_turn_q;
  assign new_go     = new_any_i && !watch_turn_q;
  // flag vectors hold the gates of this lane only
  assign slot       = gate_q[GATE_W-1:SG_LANE_W];
  assign state_o    = state_q;
  assign gate_o     = gate_q;
  assign tc_known_o = tc_known_q;
  assign watch_take_o = (state_q == W_IDLE) && run_i && watch_go;
  // one job runs at a time, whichever lane holds it
  assign own_job = ph_valid_i && (ph_gate_i[SG_LANE_W-1:0] == LANE_BITS) && !job_busy_i;
  assign ph_take_o = (state_q == W_IDLE) && run_i && !watch_go && !new_go && own_job &&
      (turn_q == '0);
  assign cap_o = cap_q | {1'b0, lr_ret_i, 1'b0};

  // ===========================================================================
  // RAM requests
  // ===========================================================================

  always_comb begin
    ap_req_o = 1'b0;
    ap_addr_o = gate_q;
    op_req_o = 1'b0;
    op_addr_o = gate_q;
    fsm_lr = 1'b0;
    lr_addr_o = {list_admin_i ? !oper_bank_i[slot] : oper_bank_i[slot], gate_q, front_i.entry};
    tc_req_o = 1'b0;
    tc_addr_o = gate_q;
    rec_req_o = 1'b0;
    rec_we_o = 1'b0;
    rec_addr_o = gate_q;
    rec_wdata_o = rec_i;
    fr_req_o = 1'b0;
    fr_we_o = 1'b0;
    fr_wdata_o = front_new_i;
    unique case (state_q)
      W_V_READ: begin
        rec_req_o = 1'b1;
        fr_req_o    = rec_gnt_i;
      end
      // parameters, entry and change time of an advance, each read once
      W_A_PARAM: begin
        ap_req_o = param_admin_i && !got_q[0];
        op_req_o = !param_admin_i && !got_q[0];
        fsm_lr   = !front_i.still && !got_q[1] && !lr_asked_q;
        tc_req_o = tc_known_q && !got_q[2];
      end
      W_T_OPRD: begin
        ap_req_o = param_admin_i;
        op_req_o = !param_admin_i;
      end
      W_T_READ:                                 tc_req_o = 1'b1;
      W_A_NEWP, W_T_APRD:                       ap_req_o = 1'b1;
      W_A_WRITE, W_T_WRITE, W_R_WRITE: begin
        rec_req_o = !(state_q == W_R_WRITE && job_i.stepped);
        rec_we_o  = 1'b1;
        fr_req_o    = rec_gnt_i && rec_req_o;
        fr_we_o     = 1'b1;
        if (state_q == W_A_WRITE) begin
          rec_wdata_o = rec_adv_i;
          fr_wdata_o    = front_out_i;
        end else begin
          // these records end short, so both positions are the same
          fr_wdata_o.n_still     = front_new_i.still;
          fr_wdata_o.n_fresh     = front_new_i.fresh;
          fr_wdata_o.n_entry     = front_new_i.entry;
          fr_wdata_o.n_cycle_end = front_new_i.cycle_end;
        end
      end
      W_R_WALK: begin
        fsm_lr    = rl_lr_req_i;
        lr_addr_o = {oper_bank_i[slot], gate_q, rl_lr_entry_i};
      end
      default: begin
      end
    endcase
    lr_req_o = fsm_lr;
  end

  // Other lanes share the parameter, list and change time RAMs, so the
  // reads of an advance may be granted in different cycles. Each is taken
  // once and its data captured in the cycle after its grant. The list read
  // waits in the list read stage of the walker after its grant, so its data
  // is captured when it returns.
  assign got_now = {
    tc_req_o && tc_gnt_i,
    lr_ret_i,
    (ap_req_o && ap_gnt_i) || (op_req_o && op_gnt_i)
  };
  assign got_done = got_q | {!tc_known_q, front_i.still, 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= 1'b0;
    end else begin
      take_q <= state_q == W_A_WRITE && rec_gnt_i && take_now_i && !taken_i[slot] &&
          tc_valid_i[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_q      <= '0;
      cap_q      <= '0;
      lr_asked_q <= 1'b0;
    end else if (state_q == W_A_PARAM) begin
      got_q      <= got_q | got_now;
      cap_q      <= {got_now[2], 1'b0, got_now[0]};
      lr_asked_q <= lr_asked_q || (lr_req_o && lr_gnt_i);
    end else begin
      got_q      <= '0;
      cap_q      <= '0;
      lr_asked_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Walk sequence
  // ===========================================================================

  always_comb begin
    tc_new_set_o = '0;
    tc_new_clr_o = '0;
    walk_take_o  = '0;
    realigned_o  = '0;
    watch_set_o      = '0;
    watch_clr_o      = '0;
    if (state_q == W_V_CMP) begin
      watch_set_o[slot] = near_tc_i;
      watch_clr_o[slot] = !near_tc_i;
    end
    // The advance across the change time takes the gate over in the next
    // cycle, unless the takeover unit came first. The record grant depends
    // on the other lanes, so the takeover is registered to keep that path
    // out of the bank flags and the host cancel. A cancel in the write
    // cycle clears the change time and so drops the takeover.
    if (take_q && tc_valid_i[slot]) begin
      walk_take_o[slot] = 1'b1;
    end
    if ((state_q == W_T_WRITE || (state_q == W_A_WRITE && place_q)) && rec_gnt_i) begin
      tc_new_clr_o[slot] = 1'b1;
    end
    if (state_q == W_R_WRITE && rec_gnt_i && !job_i.stepped) begin
      realigned_o[slot] = 1'b1;
      tc_new_set_o[slot]  = tc_valid_i[slot] && !recalc_i[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= W_IDLE;
      ret_q        <= W_IDLE;
      visit_q      <= '0;
      gate_q       <= {GROUP_W'(0), LANE_BITS};
      tc_known_q   <= 1'b0;
      place_q      <= 1'b0;
      turn_q       <= '0;
      watch_turn_q <= 1'b0;
    end else begin
      // A change time that a step made stale is not cut into the record. The
      // recomputed one enters through the new change path, and a fresh front
      // written from the stale one would hide the takeover for good. The
      // flag is taken once per visit, because the change time unit may
      // store the gate's change time while the visit runs.
      if (state_q == W_V_CAP) begin
        tc_known_q <= tc_valid_i[slot] && !recalc_i[slot];
        place_q    <= 1'b0;
      end
      begin
        unique case (state_q)
          W_IDLE: begin
            if (!run_i) begin
              state_q <= W_IDLE;
            end else if (watch_go) begin
              watch_turn_q <= 1'b1;
              gate_q       <= watch_pick_i;
              state_q      <= W_V_READ;
            end else if (new_go) begin
              watch_turn_q <= 1'b1;
              gate_q       <= new_pick_i;
              state_q      <= W_V_READ;
            end else if (own_job && turn_q == '0) begin
              watch_turn_q <= 1'b0;
              turn_q       <= VISITS_PER_TURN;
              gate_q       <= ph_gate_i;
              state_q      <= W_R_BEGIN;
            end else begin
              watch_turn_q <= 1'b0;
              turn_q <= (turn_q == '0) ? '0 : turn_q - 2'd1;
              gate_q <= {visit_q, LANE_BITS};
              visit_q <= visit_q + GROUP_W'(1);
              state_q <= W_V_READ;
            end
          end
          W_ALU: begin
            if (alu_done_i) begin
              state_q <= ret_q;
            end
          end

          // visit: advance the record once its current interval has ended
          W_V_READ: begin
            if (rec_gnt_i) begin
              state_q <= W_V_CAP;
            end
          end
          // The stale flags follow a step by one cycle, so a visit captured
          // in the step cycle ends too. It would see the stepped time with
          // the change time still valid and could take the gate over early.
          W_V_CAP: begin
            if (stale_i[slot] || step_i) begin
              state_q <= W_IDLE;
            end else begin
              state_q <= W_V_CMP;
            end
          end
          // A new change time enters the record before any advance. An
          // advance that cut at it first would end an interval that starts
          // after the change time, which a short record after a step or an
          // interval longer than CONFIG_LEAD both give. A gate taken over
          // ahead of the walk first advances across its own change time, so
          // a change committed after that takeover never meets it, and a
          // change time that a step made stale waits for its recomputation.
          W_V_CMP: begin
            if (tc_new_i[slot] && tc_known_q && !taken_i[slot]) begin
              state_q <= W_T_READ;
            end else if (advance_i) begin
              state_q <= W_A_PARAM;
            end else begin
              state_q <= W_IDLE;
            end
          end

          // advance: state and end of the interval that starts at t_after.
          // It moves on a cycle after its last read, which keeps the lane
          // grants of the shared RAMs off the path to the lane state.
          W_A_PARAM: begin
            if (&got_done) begin
              state_q <= W_A_ENTRY;
            end
          end
          W_A_ENTRY: state_q <= W_A_CALC;
          W_A_CALC: begin
            if (front_i.still) begin
              state_q <= (tc_known_q && !front_i.fresh) ? W_A_NEWP : W_A_WRITE;
            end
          end
          // an advance with no change time to cut at is complete here
          W_A_CAND: state_q <= W_A_WRITE;
          W_A_CUT: state_q <= alu_ge_i ? W_A_NEWP : W_A_FRONT;
          W_A_EXT: state_q <= t_stretch_i ? W_A_NEWP : W_A_FRONT;
          W_A_FRONT, W_A_NEWF: state_q <= W_A_WRITE;
          W_A_NEWP: begin
            if (ap_gnt_i) begin
              state_q <= W_A_NEWC;
            end
          end
          // A record written by any path but a plain advance is visited
          // again at once, so a short one is filled and the change time is
          // followed. A plain advance is visited again only when it is
          // still behind, and otherwise waits for its turn.
          W_A_WRITE: begin
            if (rec_gnt_i) begin
              state_q <= (revisit_i || place_q) ? W_V_READ : W_IDLE;
            end
          end

          // a new change time enters the record
          W_T_READ: begin
            if (tc_gnt_i) begin
              state_q <= W_T_AP;
            end
          end
          W_T_AP: state_q <= W_T_APRD;
          W_T_APRD: begin
            if (ap_gnt_i) begin
              state_q <= W_T_CAP;
            end
          end
          // A cycle start at t_next that has passed already began its cycle,
          // so only one still ahead may be stretched to Tc. A record cut
          // back to end at t_next is filled in the same visit, because a
          // short record written here would drop the frames that arrive
          // after t_next until the next visit.
          W_T_NXT: begin
            if (!alu_ge_i && !next_passed_i && front_i.n_entry == '0 && !front_i.n_still &&
                !front_i.n_fresh) begin
              state_q <= W_T_OPRD;
            end else if (!alu_ge_i) begin
              place_q <= 1'b1;
              state_q <= W_A_PARAM;
            end
          end
          // a cycle of the old list starts at t_next, which the extension
          // may skip by stretching the current interval to Tc
          W_T_OPRD: begin
            if (param_admin_i ? ap_gnt_i : op_gnt_i) begin
              state_q <= W_T_OPCAP;
            end
          end
          W_T_EXT: begin
            if (!t_stretch_i) begin
              place_q <= 1'b1;
              state_q <= W_A_PARAM;
            end
          end
          W_T_FR: state_q <= W_T_WRITE;
          W_T_WRITE: begin
            if (rec_gnt_i) begin
              state_q <= W_V_READ;
            end
          end

          // realignment: walk the oper list from the start of the cycle that
          // holds the reference time, one entry a cycle
          W_R_BEGIN: state_q <= job_i.still ? W_R_WRITE : W_R_WALK;
          W_R_WALK: begin
            if (found_i) begin
              state_q <= W_R_T0;
            end
          end
          W_R_T1, W_R_T2: state_q <= W_R_PACK;
          W_R_PACK: state_q <= W_R_WRITE;
          // a step during the walk leaves the gate stale for another round
          W_R_WRITE: begin
            if (job_i.stepped) begin
              state_q <= W_IDLE;
            end else if (rec_gnt_i) begin
              state_q <= W_V_READ;
            end
          end
          default: state_q <= W_IDLE;
        endcase
      end
      if (alu_go_i) begin
        ret_q   <= alu_ret_i;
        state_q <= W_ALU;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_req_o && rec_we_o && rec_gnt_i |-> (rec_wdata_o.t_prev <= rec_wdata_o.t_cur) &&
      (rec_wdata_o.t_cur <= rec_wdata_o.t_next) && (rec_wdata_o.t_next <= rec_wdata_o.t_after))
  else $error("sdr_psfp_gseq: record edges out of order");
`endif

endmodule
