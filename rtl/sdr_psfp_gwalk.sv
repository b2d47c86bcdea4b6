// =============================================================================
// sdr_psfp_gwalk.sv : stream gate walker, change times and realignment
// =============================================================================

module sdr_psfp_gwalk
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATES = CFG.num_stream_gates,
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
    input  logic            [     GATES-1:0] list_share_i,
    input  logic            [     GATES-1:0] param_share_i,
    input  logic            [     GATES-1:0] cancel_i,
    output logic            [     GATES-1:0] rebuild_o,
    output logic            [     GATES-1:0] takeover_o,
    output logic            [     GATES-1:0] realigned_o,
    output logic            [     GATES-1:0] change_taken_o,
    output logic                             ref_free_o,
    output logic                             ref_ready_o,
    // takeovers at the change time, ahead of the walk
    output logic            [     GATES-1:0] take_ready_o,
    output logic [SG_LANES-1:0][GATE_W-1:0] lane_gate_o,
    input  logic            [     GATES-1:0] bulk_take_i,
    // admin parameters
    output logic                             ap_req_o,
    output logic            [    GATE_W-1:0] ap_addr_o,
    input  logic                             ap_gnt_i,
    input  gparam_t                          ap_rdata_i,
    // oper parameters
    output logic                             op_req_o,
    output logic            [    GATE_W-1:0] op_addr_o,
    input  logic                             op_gnt_i,
    input  gparam_t                          op_rdata_i,
    // lists
    output logic                             lr_req_o,
    output logic            [    LIST_W-1:0] lr_addr_o,
    input  logic                             lr_gnt_i,
    input  gentry_t                          lr_rdata_i,
    // change times
    output logic                             tc_req_o,
    output logic            [    GATE_W-1:0] tc_addr_o,
    input  logic                             tc_gnt_i,
    input  logic            [SDR_TIME_W-1:0] tc_rdata_i,
    // change time unit, ahead of the walk on both RAMs
    output logic                             cc_ap_req_o,
    output logic            [    GATE_W-1:0] cc_ap_addr_o,
    input  logic                             cc_ap_gnt_i,
    output logic                             cc_tc_req_o,
    output logic            [    GATE_W-1:0] cc_tc_addr_o,
    output logic            [SDR_TIME_W-1:0] cc_tc_wdata_o,
    input  logic                             cc_tc_gnt_i,
    // records
    output logic                             rec_req_o,
    output logic                             rec_we_o,
    output logic            [    GATE_W-1:0] rec_addr_o,
    output grec_t                            rec_wdata_o,
    input  logic                             rec_gnt_i,
    input  grec_t                            rec_rdata_i
);

  // A record may advance before its current interval ends, once t_after is
  // this close and the current interval began longer ago than any descriptor
  // can be old, so a short interval cut at a change time is never missed.
  localparam logic [31:0] AHEAD_NS = 32'd8_000;

  // A record whose next change has passed but whose current interval is
  // still young is moved on once its end is this close, which leaves a lane
  // round to spare.
  localparam logic [31:0] SOON_NS = 32'd4_000;

  // ===========================================================================
  // Reference time and the window around the schedule time
  // ===========================================================================

  logic [SDR_TIME_W-1:0] ref_q;
  logic [SDR_TIME_W-1:0] step_ref_q;
  logic [SDR_TIME_W-1:0] ahead_q;
  logic [SDR_TIME_W-1:0] soon_q;
  logic [SDR_TIME_W-1:0] behind_q;

  sdr_psfp_gtime #(
      .CFG     (CFG),
      .AHEAD_NS(AHEAD_NS),
      .SOON_NS (SOON_NS)
  ) u_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_i     (now_i),
      .commit_i  (commit_i),
      .ref_o     (ref_q),
      .step_ref_o(step_ref_q),
      .ahead_o   (ahead_q),
      .soon_o    (soon_q),
      .behind_o  (behind_q)
  );

  // ===========================================================================
  // Realignment jobs
  // ===========================================================================

  logic ph_busy;
  logic ph_valid;
  logic job_take;
  logic [GATE_W-1:0] ph_gate;
  logic launch_want;
  logic launch_rd;
  logic rl_begin;
  logic rl_walk;
  logic rl_done;
  logic rl_lr_gnt;
  logic rl_lr_ret;
  logic [SG_ENTRY_W-1:0] rl_lr_ret_entry;
  logic walk_busy_q;
  logic [GATE_W-1:0] walk_gate_q;
  logic realign_any;
  logic [GATE_W-1:0] realign_pick;
  logic realign_any_q;
  logic [GATE_W-1:0] realign_pick_q;
  logic pick_ready;
  logic pick_admin;
  // the list walk keeps the phase, cycle and length of the job to itself
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rl_lr_req;
  logic [SG_ENTRY_W-1:0] rl_lr_entry;
  logic walk_found;
  gentry_t found_entry;
  logic [SG_ENTRY_W-1:0] found_index;
  logic [31:0] left_q;
  logic [31:0] found_rest;
  logic found_reach;

  // ===========================================================================
  // Per-gate flags and gate choice
  // ===========================================================================

  logic fr_req;
  logic fr_we;
  front_t fr_wdata;
  front_t fr_rdata;
  logic fr_init_q;
  logic [GATE_W-1:0] fr_init_gate_q;
  logic [GATE_W-1:0] fr_gate;

  // A gate whose next record edge is its change time, less than AHEAD_NS
  // away, is watched and gets every other visit, so the advance across the
  // change time follows it closely. A gate whose change time is new takes
  // those visits when no gate is watched, so the change enters its record
  // long before Tc even when every gate changes at once.
  logic [GATES-1:0] tc_valid_q;
  logic [GATES-1:0] tc_new_q;
  logic [GATES-1:0] recalc_q;
  logic [GATES-1:0] taken_q;
  logic [GATES-1:0] tc_known_set;
  logic [GATES-1:0] tc_new_set;
  logic [GATES-1:0] walk_new_set;
  logic [GATES-1:0] tc_new_clr;
  logic [GATES-1:0] walk_take;
  logic [GATES-1:0] takeover;
  logic [GATES-1:0] watch_set;
  logic [GATES-1:0] watch_clr;
  logic [SG_LANES-1:0] watch_take;
  logic [SG_LANES-1:0] watch_any;
  logic [SG_LANES-1:0][GATE_W-1:0] watch_pick;
  logic [SG_LANES-1:0] new_any;
  logic [SG_LANES-1:0][GATE_W-1:0] new_pick;
  logic cc_any;
  logic [GATE_W-1:0] cc_pick;
  logic cc_issue;
  logic cc_finish;
  logic [GATE_W-1:0] cc_finish_gate;
  logic cc_flush;

  sdr_psfp_gflags #(
      .CFG(CFG)
  ) u_flags (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_i        (now_i.step),
      .change_i      (change_i),
      .stale_i       (stale_i),
      .cancel_i      (cancel_i),
      .tc_valid_set_i(tc_known_set),
      .tc_new_set_i  (tc_new_set),
      .tc_new_clr_i  (tc_new_clr),
      .recalc_clr_i  (tc_known_set),
      .take_i        (takeover),
      .bulk_take_i   (bulk_take_i),
      .cc_issue_i      (cc_issue),
      .cc_finish_i     (cc_finish),
      .cc_finish_gate_i(cc_finish_gate),
      .cc_flush_i      (cc_flush),
      .front_we_i    (fr_req && fr_we && !fr_init_q),
      .front_gate_i  (fr_gate),
      .front_fresh_i (fr_wdata.fresh || fr_wdata.n_fresh),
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
      .taken_o       (taken_q),
      .take_ready_o  (take_ready_o),
      .cc_any_o      (cc_any),
      .cc_pick_o     (cc_pick),
      .realign_any_o (realign_any),
      .realign_pick_o(realign_pick),
      .watch_any_o   (watch_any),
      .watch_pick_o  (watch_pick),
      .new_any_o     (new_any),
      .new_pick_o    (new_pick)
  );

  // a cancel after the change time is known rebuilds the record, which may
  // already hold states of the cancelled list
  assign rebuild_o   = cancel_i & tc_valid_q;
  assign takeover       = walk_take | bulk_take_i;
  assign takeover_o     = takeover;
  assign tc_new_set     = walk_new_set | tc_known_set;
  assign change_taken_o = tc_known_set & change_i;

  // ===========================================================================
  // Change times
  // ===========================================================================

  sdr_psfp_gchange #(
      .CFG(CFG)
  ) u_change (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_i        (run_i),
      .step_i       (now_i.step),
      .commit_done_i(commit_i.done),
      .cancel_i     (|cancel_i),
      .ref_i        (ref_q),
      .step_ref_i   (step_ref_q),
      .pick_any_i   (cc_any),
      .pick_i       (cc_pick),
      .want_i       (change_i | recalc_q),
      .recalc_i     (recalc_q),
      .ref_free_o   (ref_free_o),
      .ref_ready_o  (ref_ready_o),
      .issue_o      (cc_issue),
      .finish_o     (cc_finish),
      .finish_gate_o(cc_finish_gate),
      .flush_o      (cc_flush),
      .ap_req_o     (cc_ap_req_o),
      .ap_addr_o    (cc_ap_addr_o),
      .ap_gnt_i     (cc_ap_gnt_i),
      .ap_rdata_i   (ap_rdata_i),
      .tc_req_o     (cc_tc_req_o),
      .tc_addr_o    (cc_tc_addr_o),
      .tc_wdata_o   (cc_tc_wdata_o),
      .tc_gnt_i     (cc_tc_gnt_i),
      .known_o      (tc_known_set)
  );

  // ===========================================================================
  // List position RAM
  // ===========================================================================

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
      .addr_i (fr_init_q ? fr_init_gate_q : fr_gate),
      .wdata_i(fr_init_q ? FRONT_STILL : fr_wdata),
      .rdata_o(fr_rdata)
  );

  // ===========================================================================
  // Phase unit and list walk of realignment jobs
  // ===========================================================================

  // The gate choice of the launcher is registered, because the search over
  // every gate does not fit before the parameter RAM address. The choice is
  // then a cycle old, so a gate that was realigned or taken by the walk in
  // that cycle is not launched.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_any_q  <= 1'b0;
      realign_pick_q <= '0;
    end else begin
      realign_any_q  <= realign_any;
      realign_pick_q <= realign_pick;
    end
  end

  assign pick_ready = realign_any_q && stale_i[realign_pick_q] &&
      !(walk_busy_q && walk_gate_q == realign_pick_q);
  assign pick_admin = param_share_i[realign_pick_q];

  sdr_psfp_grealign #(
      .CFG(CFG)
  ) u_realign (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_i         (run_i),
      .now_i         (now_i),
      .realign_any_i (pick_ready),
      .realign_pick_i(realign_pick_q),
      .pick_admin_i  (pick_admin),
      .launch_want_o (launch_want),
      .launch_rd_i   (launch_rd),
      .ap_rdata_i    (ap_rdata_i),
      .op_rdata_i    (op_rdata_i),
      .take_i        (job_take),
      .busy_o        (ph_busy),
      .valid_o       (ph_valid),
      .gate_o        (ph_gate),
      .walk_busy_o   (walk_busy_q),
      .walk_gate_o   (walk_gate_q),
      .job_o         (job_q),
      .begin_i       (rl_begin),
      .walk_i        (rl_walk),
      .done_i        (rl_done),
      .lr_req_o      (rl_lr_req),
      .lr_entry_o    (rl_lr_entry),
      .lr_gnt_i      (rl_lr_gnt),
      .lr_ret_i      (rl_lr_ret),
      .lr_ret_entry_i(rl_lr_ret_entry),
      .lr_rdata_i    (lr_rdata_i),
      .found_o       (walk_found),
      .found_entry_o (found_entry),
      .found_index_o (found_index),
      .left_o        (left_q),
      .rest_o        (found_rest),
      .reach_end_o   (found_reach)
  );

  // ===========================================================================
  // Walk lanes
  // ===========================================================================

  localparam int unsigned GROUPS = GATES / SG_LANES;

  // the flags of the gates of one lane, whose index modulo the lane count
  // is the lane number
  function automatic logic [GROUPS-1:0] lane_bits(input logic [GATES-1:0] flags, input int lane);
    logic [GROUPS-1:0] bits;
    for (int j = 0; j < GROUPS; j++) begin
      bits[j] = flags[j*SG_LANES+lane];
    end
    return bits;
  endfunction

  walk_e [SG_LANES-1:0] lane_state;
  logic [SG_LANES-1:0][GATE_W-1:0] lane_gate;
  logic [SG_LANES-1:0][GROUPS-1:0] lane_new_set;
  logic [SG_LANES-1:0][GROUPS-1:0] lane_new_clr;
  logic [SG_LANES-1:0][GROUPS-1:0] lane_take;
  logic [SG_LANES-1:0][GROUPS-1:0] lane_realigned;
  logic [SG_LANES-1:0][GROUPS-1:0] lane_watch_set;
  logic [SG_LANES-1:0][GROUPS-1:0] lane_watch_clr;
  logic [SG_LANES-1:0] lane_job_take;
  logic [SG_LANES-1:0] lane_ap_req;
  logic [SG_LANES-1:0][GATE_W-1:0] lane_ap_addr;
  logic [SG_LANES-1:0] lane_ap_gnt;
  logic [SG_LANES-1:0] lane_op_req;
  logic [SG_LANES-1:0][GATE_W-1:0] lane_op_addr;
  logic [SG_LANES-1:0] lane_op_gnt;
  logic [SG_LANES-1:0] lane_lr_req;
  logic [SG_LANES-1:0][LIST_W-1:0] lane_lr_addr;
  logic [SG_LANES-1:0] lane_lr_gnt;
  logic [SG_LANES-1:0] lane_lr_ret;
  logic [SG_LANES-1:0] lane_tc_req;
  logic [SG_LANES-1:0][GATE_W-1:0] lane_tc_addr;
  logic [SG_LANES-1:0] lane_tc_gnt;
  logic [SG_LANES-1:0] lane_rec_req;
  logic [SG_LANES-1:0] lane_rec_we;
  logic [SG_LANES-1:0][GATE_W-1:0] lane_rec_addr;
  grec_t [SG_LANES-1:0] lane_rec_wdata;
  logic [SG_LANES-1:0] lane_rec_gnt;
  logic [SG_LANES-1:0] lane_fr_req;
  logic [SG_LANES-1:0] lane_fr_we;
  front_t [SG_LANES-1:0] lane_fr_wdata;

  for (genvar lane = 0; lane < SG_LANES; lane++) begin : g_lane
    sdr_psfp_gengine #(
        .CFG (CFG),
        .LANE(lane)
    ) u_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .run_i        (run_i),
        .step_i       (now_i.step),
        .sched_i      (now_i.sched),
        .ahead_i      (ahead_q),
        .soon_i       (soon_q),
        .behind_i     (behind_q),
        .state_o      (lane_state[lane]),
        .gate_o       (lane_gate[lane]),
        .stale_i      (lane_bits(stale_i, lane)),
        .oper_bank_i  (lane_bits(oper_bank_i, lane)),
        .list_share_i (lane_bits(list_share_i, lane)),
        .param_share_i(lane_bits(param_share_i, lane)),
        .tc_valid_i   (lane_bits(tc_valid_q, lane)),
        .tc_new_i     (lane_bits(tc_new_q, lane)),
        .recalc_i     (lane_bits(recalc_q, lane)),
        .taken_i      (lane_bits(taken_q, lane)),
        .watch_any_i  (watch_any[lane]),
        .watch_pick_i (watch_pick[lane]),
        .new_any_i    (new_any[lane]),
        .new_pick_i   (new_pick[lane]),
        .tc_new_set_o (lane_new_set[lane]),
        .tc_new_clr_o (lane_new_clr[lane]),
        .walk_take_o  (lane_take[lane]),
        .realigned_o  (lane_realigned[lane]),
        .watch_set_o  (lane_watch_set[lane]),
        .watch_clr_o  (lane_watch_clr[lane]),
        .watch_take_o (watch_take[lane]),
        .ph_valid_i   (ph_valid),
        .ph_gate_i    (ph_gate),
        .job_busy_i   (walk_busy_q),
        .ph_take_o    (lane_job_take[lane]),
        .job_i        (job_q),
        .found_i      (walk_found),
        .found_entry_i(found_entry),
        .found_index_i(found_index),
        .left_i       (left_q),
        .found_rest_i (found_rest),
        .found_reach_i(found_reach),
        .rl_lr_req_i  (rl_lr_req),
        .rl_lr_entry_i(rl_lr_entry),
        .ap_req_o     (lane_ap_req[lane]),
        .ap_addr_o    (lane_ap_addr[lane]),
        .ap_gnt_i     (lane_ap_gnt[lane]),
        .ap_rdata_i   (ap_rdata_i),
        .op_req_o     (lane_op_req[lane]),
        .op_addr_o    (lane_op_addr[lane]),
        .op_gnt_i     (lane_op_gnt[lane]),
        .op_rdata_i   (op_rdata_i),
        .lr_req_o     (lane_lr_req[lane]),
        .lr_addr_o    (lane_lr_addr[lane]),
        .lr_gnt_i     (lane_lr_gnt[lane]),
        .lr_ret_i     (lane_lr_ret[lane]),
        .lr_rdata_i   (lr_rdata_i),
        .tc_req_o     (lane_tc_req[lane]),
        .tc_addr_o    (lane_tc_addr[lane]),
        .tc_gnt_i     (lane_tc_gnt[lane]),
        .tc_rdata_i   (tc_rdata_i),
        .rec_req_o    (lane_rec_req[lane]),
        .rec_we_o     (lane_rec_we[lane]),
        .rec_addr_o   (lane_rec_addr[lane]),
        .rec_wdata_o  (lane_rec_wdata[lane]),
        .rec_gnt_i    (lane_rec_gnt[lane]),
        .rec_rdata_i  (rec_rdata_i),
        .fr_req_o     (lane_fr_req[lane]),
        .fr_we_o      (lane_fr_we[lane]),
        .fr_wdata_o   (lane_fr_wdata[lane]),
        .fr_rdata_i   (fr_rdata)
    );
  end

  // ===========================================================================
  // Lane results
  // ===========================================================================

  always_comb begin
    walk_new_set   = '0;
    tc_new_clr     = '0;
    walk_take      = '0;
    realigned_o    = '0;
    watch_set      = '0;
    watch_clr      = '0;
    job_take       = 1'b0;
    rl_begin       = 1'b0;
    rl_walk        = 1'b0;
    rl_done        = 1'b0;
    rl_lr_gnt      = 1'b0;
    for (int lane = 0; lane < SG_LANES; lane++) begin
      for (int j = 0; j < GROUPS; j++) begin
        walk_new_set[j*SG_LANES+lane] = lane_new_set[lane][j];
        tc_new_clr[j*SG_LANES+lane]   = lane_new_clr[lane][j];
        walk_take[j*SG_LANES+lane]    = lane_take[lane][j];
        realigned_o[j*SG_LANES+lane]  = lane_realigned[lane][j];
        watch_set[j*SG_LANES+lane]    = lane_watch_set[lane][j];
        watch_clr[j*SG_LANES+lane]    = lane_watch_clr[lane][j];
      end
      job_take |= lane_job_take[lane];
      rl_begin |= lane_state[lane] == W_R_BEGIN;
      rl_walk |= lane_state[lane] == W_R_WALK;
      rl_done |= lane_state[lane] == W_R_WRITE && (job_q.stepped || lane_rec_gnt[lane]);
      rl_lr_gnt |= lane_state[lane] == W_R_WALK && lane_lr_gnt[lane];
    end
  end

  // ===========================================================================
  // RAM arbitration between the lanes
  // ===========================================================================

  // Each RAM goes round the lanes from the one after its last grant. The
  // front RAM follows the record RAM, which is read and written with it.
  function automatic logic [SG_LANES-1:0] round_pick(input logic [SG_LANES-1:0] req,
                                                     input logic [SG_LANE_W-1:0] after);
    logic [SG_LANES-1:0] pick;
    pick = '0;
    for (int n = SG_LANES; n >= 1; n--) begin
      if (req[SG_LANE_W'(int'(after) + n)]) begin
        pick = '0;
        pick[SG_LANE_W'(int'(after) + n)] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [SG_LANE_W-1:0] lane_of(input logic [SG_LANES-1:0] onehot);
    logic [SG_LANE_W-1:0] lane;
    lane = '0;
    for (int n = 0; n < SG_LANES; n++) begin
      if (onehot[n]) begin
        lane = SG_LANE_W'(n);
      end
    end
    return lane;
  endfunction

  logic [SG_LANE_W-1:0] ap_last_q;
  logic [SG_LANE_W-1:0] op_last_q;
  logic [SG_LANE_W-1:0] lr_last_q;
  logic [SG_LANE_W-1:0] tc_last_q;
  logic [SG_LANE_W-1:0] rec_last_q;
  logic [SG_LANES-1:0] ap_pick;
  logic [SG_LANES-1:0] op_pick;
  logic [SG_LANES-1:0] lr_pick;
  logic [SG_LANES-1:0] tc_pick;
  logic [SG_LANES-1:0] rec_pick;
  logic [SG_LANE_W-1:0] ap_lane;
  logic [SG_LANE_W-1:0] op_lane;
  logic [SG_LANE_W-1:0] lr_lane;
  logic [SG_LANE_W-1:0] tc_lane;
  logic [SG_LANE_W-1:0] rec_lane;
  logic lr_stage_q;
  logic [LIST_W-1:0] lr_addr_q;
  logic [SG_LANE_W-1:0] lr_stage_lane_q;
  logic lr_stage_walk_q;
  logic lr_ret_q;
  logic [SG_LANE_W-1:0] lr_ret_lane_q;
  logic lr_ret_walk_q;
  logic [SG_ENTRY_W-1:0] lr_ret_entry_q;
  logic lr_take;
  logic lr_issue;

  assign ap_pick  = round_pick(lane_ap_req, ap_last_q);
  assign op_pick  = round_pick(lane_op_req, op_last_q);
  assign lr_pick  = round_pick(lane_lr_req, lr_last_q);
  assign tc_pick  = round_pick(lane_tc_req, tc_last_q);
  assign rec_pick = round_pick(lane_rec_req, rec_last_q);
  assign ap_lane  = lane_of(ap_pick);
  assign op_lane  = lane_of(op_pick);
  assign lr_lane  = lane_of(lr_pick);
  assign tc_lane  = lane_of(tc_pick);
  assign rec_lane = lane_of(rec_pick);

  assign lane_ap_gnt  = ap_gnt_i ? ap_pick : '0;
  assign lane_op_gnt  = op_gnt_i ? op_pick : '0;
  assign lane_lr_gnt  = lr_take ? lr_pick : '0;
  assign lane_tc_gnt  = tc_gnt_i ? tc_pick : '0;
  assign lane_rec_gnt = rec_gnt_i ? rec_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_last_q  <= SG_LANE_W'(SG_LANES - 1);
      op_last_q  <= SG_LANE_W'(SG_LANES - 1);
      lr_last_q  <= SG_LANE_W'(SG_LANES - 1);
      tc_last_q  <= SG_LANE_W'(SG_LANES - 1);
      rec_last_q <= SG_LANE_W'(SG_LANES - 1);
    end else begin
      if (lane_ap_gnt != '0) ap_last_q <= ap_lane;
      if (lane_op_gnt != '0) op_last_q <= op_lane;
      if (lane_lr_gnt != '0) lr_last_q <= lr_lane;
      if (lane_tc_gnt != '0) tc_last_q <= tc_lane;
      if (lane_rec_gnt != '0) rec_last_q <= rec_lane;
    end
  end

  // ===========================================================================
  // List read stage
  // ===========================================================================

  // The list read of a lane is registered after the lane grant and goes to
  // the list and mask RAMs a cycle later, because the grant of eight lanes
  // and the list walk do not fit before those RAM addresses. The host may
  // still take the RAM in that cycle, so the stage holds its read until the
  // gate grants it and the data returns with the lane it belongs to.
  assign lr_issue = lr_stage_q && lr_gnt_i;
  assign lr_take  = !lr_stage_q || lr_gnt_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lr_stage_q <= 1'b0;
      lr_ret_q   <= 1'b0;
    end else begin
      lr_ret_q <= lr_issue;
      if (lr_take) begin
        lr_stage_q <= lane_lr_req != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lr_take && lane_lr_req != '0) begin
      lr_addr_q       <= lane_lr_addr[lr_lane];
      lr_stage_lane_q <= lr_lane;
      lr_stage_walk_q <= lane_state[lr_lane] == W_R_WALK;
    end
    if (lr_issue) begin
      lr_ret_lane_q  <= lr_stage_lane_q;
      lr_ret_walk_q  <= lr_stage_walk_q;
      lr_ret_entry_q <= lr_addr_q[SG_ENTRY_W-1:0];
    end
  end

  always_comb begin
    lane_lr_ret = '0;
    if (lr_ret_q && !lr_ret_walk_q) begin
      lane_lr_ret[lr_ret_lane_q] = 1'b1;
    end
  end

  assign rl_lr_ret       = lr_ret_q && lr_ret_walk_q;
  assign rl_lr_ret_entry = lr_ret_entry_q;

  // The launcher of realignment jobs reads the parameters of the next stale
  // gate in a cycle that no lane wants them.
  always_comb begin
    ap_req_o  = lane_ap_req != '0;
    ap_addr_o = lane_ap_addr[ap_lane];
    op_req_o  = lane_op_req != '0;
    op_addr_o = lane_op_addr[op_lane];
    if (pick_admin) begin
      launch_rd = launch_want && !ap_req_o && ap_gnt_i;
      if (launch_rd) begin
        ap_req_o  = 1'b1;
        ap_addr_o = realign_pick_q;
      end
    end else begin
      launch_rd = launch_want && !op_req_o && op_gnt_i;
      if (launch_rd) begin
        op_req_o  = 1'b1;
        op_addr_o = realign_pick_q;
      end
    end
  end

  assign lr_req_o    = lr_stage_q;
  assign lr_addr_o   = lr_addr_q;
  assign tc_req_o    = lane_tc_req != '0;
  assign tc_addr_o   = lane_tc_addr[tc_lane];
  assign rec_req_o   = lane_rec_req != '0;
  assign rec_we_o    = lane_rec_we[rec_lane];
  assign rec_addr_o  = lane_rec_addr[rec_lane];
  assign rec_wdata_o = lane_rec_wdata[rec_lane];
  assign fr_req      = lane_fr_req != '0;
  assign fr_we       = lane_fr_we[rec_lane];
  assign fr_wdata    = lane_fr_wdata[rec_lane];
  assign fr_gate     = lane_gate[rec_lane];
  assign lane_gate_o = lane_gate;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_list_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      lr_ret_q && !lr_ret_walk_q |-> lane_state[lr_ret_lane_q] == W_A_PARAM)
  else $error("sdr_psfp_gwalk: list data for lane %0d out of its advance", lr_ret_lane_q);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_take & bulk_take_i) == '0)
  else $error("sdr_psfp_gwalk: walk and takeover unit take one gate together");
`endif

endmodule
