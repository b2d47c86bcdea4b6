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
    // takeovers at the change time, ahead of the walk
    output logic            [     GATES-1:0] take_ready_o,
    output logic            [    GATE_W-1:0] walk_gate_o,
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


  // ===========================================================================
  // Split 64-bit adder
  // ===========================================================================

  logic alu_go;
  logic [SDR_TIME_W-1:0] alu_a;
  logic [SDR_TIME_W-1:0] alu_b;
  logic alu_sub;
  walk_e alu_ret;
  logic [SDR_TIME_W-1:0] alu_sum_q;
  logic alu_done;
  logic alu_ge;

  sdr_psfp_galu u_alu (
      .clk   (clk),
      .rst_n (rst_n),
      .go_i  (alu_go),
      .a_i   (alu_a),
      .b_i   (alu_b),
      .sub_i (alu_sub),
      .done_o(alu_done),
      .ge_o  (alu_ge),
      .sum_o (alu_sum_q)
  );

  // ===========================================================================
  // Reference time and the window around the schedule time
  // ===========================================================================

  logic [SDR_TIME_W-1:0] ref_q;
  logic [SDR_TIME_W-1:0] step_ref_q;
  logic [SDR_TIME_W-1:0] ahead_q;
  logic [SDR_TIME_W-1:0] behind_q;

  sdr_psfp_gtime #(
      .CFG     (CFG),
      .AHEAD_NS(AHEAD_NS)
  ) u_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .now_i     (now_i),
      .commit_i  (commit_i),
      .ref_o     (ref_q),
      .step_ref_o(step_ref_q),
      .ahead_o   (ahead_q),
      .behind_o  (behind_q)
  );

  // ===========================================================================
  // Realignment jobs
  // ===========================================================================

  logic ph_busy;
  logic ph_valid;
  logic ph_take;
  logic [GATE_W-1:0] ph_gate;
  logic launch_want;
  logic launch_rd;
  logic walk_busy_q;
  logic [GATE_W-1:0] walk_gate_q;
  logic realign_any;
  logic [GATE_W-1:0] realign_pick;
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
  logic [GATE_W-1:0] gate_q;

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
  logic watch_take;
  logic watch_any;
  logic [GATE_W-1:0] watch_pick;
  logic new_any;
  logic [GATE_W-1:0] new_pick;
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
      .front_gate_i  (gate_q),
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
  assign walk_gate_o    = gate_q;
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
      .addr_i (fr_init_q ? fr_init_gate_q : gate_q),
      .wdata_i(fr_init_q ? FRONT_STILL : fr_wdata),
      .rdata_o(fr_rdata)
  );

  // ===========================================================================
  // Walk sequence and datapath
  // ===========================================================================

  walk_e state_q;
  logic tc_known;
  grec_t rec_q;
  front_t front_q;
  front_t front_new_q;
  grec_t rec_adv;
  front_t front_out;
  logic param_admin;
  logic list_admin;
  logic advance;
  logic take_now;
  logic near_tc;
  logic next_passed;
  logic t_stretch;
  logic revisit;

  sdr_psfp_grealign #(
      .CFG(CFG)
  ) u_realign (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_i         (run_i),
      .now_i         (now_i),
      .realign_any_i (realign_any),
      .realign_pick_i(realign_pick),
      .pick_admin_i  (param_share_i[realign_pick]),
      .launch_want_o (launch_want),
      .launch_rd_i   (launch_rd),
      .ap_rdata_i    (ap_rdata_i),
      .op_rdata_i    (op_rdata_i),
      .take_i        (ph_take),
      .busy_o        (ph_busy),
      .valid_o       (ph_valid),
      .gate_o        (ph_gate),
      .walk_busy_o   (walk_busy_q),
      .walk_gate_o   (walk_gate_q),
      .job_o         (job_q),
      .begin_i       (state_q == W_R_BEGIN),
      .walk_i        (state_q == W_R_WALK),
      .done_i        (state_q == W_R_WRITE && (job_q.stepped || rec_gnt_i)),
      .lr_req_o      (rl_lr_req),
      .lr_entry_o    (rl_lr_entry),
      .lr_gnt_i      (lr_gnt_i),
      .lr_rdata_i    (lr_rdata_i),
      .found_o       (walk_found),
      .found_entry_o (found_entry),
      .found_index_o (found_index),
      .left_o        (left_q),
      .rest_o        (found_rest),
      .reach_end_o   (found_reach)
  );

  // ===========================================================================
  // Record and list position datapath
  // ===========================================================================

  sdr_psfp_gstep u_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .state_i      (state_q),
      .sched_i      (now_i.sched),
      .ahead_i      (ahead_q),
      .behind_i     (behind_q),
      .taken_i      (taken_q[gate_q]),
      .list_share_i (list_share_i[gate_q]),
      .param_share_i(param_share_i[gate_q]),
      .tc_known_i   (tc_known),
      .rec_rdata_i  (rec_rdata_i),
      .fr_rdata_i   (fr_rdata),
      .ap_rdata_i   (ap_rdata_i),
      .op_rdata_i   (op_rdata_i),
      .lr_rdata_i   (lr_rdata_i),
      .tc_rdata_i   (tc_rdata_i),
      .job_i        (job_q),
      .found_i      (walk_found),
      .found_entry_i(found_entry),
      .found_index_i(found_index),
      .left_i       (left_q),
      .found_rest_i (found_rest),
      .found_reach_i(found_reach),
      .alu_go_o     (alu_go),
      .alu_a_o      (alu_a),
      .alu_b_o      (alu_b),
      .alu_sub_o    (alu_sub),
      .alu_ret_o    (alu_ret),
      .alu_sum_i    (alu_sum_q),
      .alu_ge_i     (alu_ge),
      .rec_o        (rec_q),
      .front_o      (front_q),
      .front_new_o  (front_new_q),
      .rec_adv_o    (rec_adv),
      .front_out_o  (front_out),
      .param_admin_o(param_admin),
      .list_admin_o (list_admin),
      .advance_o    (advance),
      .take_now_o   (take_now),
      .near_tc_o    (near_tc),
      .next_passed_o(next_passed),
      .t_stretch_o  (t_stretch),
      .revisit_o    (revisit)
  );

  sdr_psfp_gseq #(
      .CFG(CFG)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_i         (run_i),
      .step_i        (now_i.step),
      .state_o       (state_q),
      .gate_o        (gate_q),
      .tc_known_o    (tc_known),
      .stale_i       (stale_i),
      .oper_bank_i   (oper_bank_i),
      .param_share_i (param_share_i),
      .tc_valid_i    (tc_valid_q),
      .tc_new_i      (tc_new_q),
      .recalc_i      (recalc_q),
      .taken_i       (taken_q),
      .watch_any_i   (watch_any),
      .watch_pick_i  (watch_pick),
      .new_any_i     (new_any),
      .new_pick_i    (new_pick),
      .tc_new_set_o  (walk_new_set),
      .tc_new_clr_o  (tc_new_clr),
      .walk_take_o   (walk_take),
      .realigned_o   (realigned_o),
      .watch_set_o   (watch_set),
      .watch_clr_o   (watch_clr),
      .watch_take_o  (watch_take),
      .ph_valid_i    (ph_valid),
      .ph_gate_i     (ph_gate),
      .ph_take_o     (ph_take),
      .launch_want_i (launch_want),
      .realign_pick_i(realign_pick),
      .launch_rd_o   (launch_rd),
      .job_i         (job_q),
      .found_i       (walk_found),
      .rl_lr_req_i   (rl_lr_req),
      .rl_lr_entry_i (rl_lr_entry),
      .alu_go_i      (alu_go),
      .alu_ret_i     (alu_ret),
      .alu_done_i    (alu_done),
      .alu_ge_i      (alu_ge),
      .rec_i         (rec_q),
      .front_i       (front_q),
      .front_new_i   (front_new_q),
      .rec_adv_i     (rec_adv),
      .front_out_i   (front_out),
      .param_admin_i (param_admin),
      .list_admin_i  (list_admin),
      .advance_i     (advance),
      .take_now_i    (take_now),
      .near_tc_i     (near_tc),
      .next_passed_i (next_passed),
      .t_stretch_i   (t_stretch),
      .revisit_i     (revisit),
      .ap_req_o      (ap_req_o),
      .ap_addr_o     (ap_addr_o),
      .ap_gnt_i      (ap_gnt_i),
      .op_req_o      (op_req_o),
      .op_addr_o     (op_addr_o),
      .op_gnt_i      (op_gnt_i),
      .lr_req_o      (lr_req_o),
      .lr_addr_o     (lr_addr_o),
      .lr_gnt_i      (lr_gnt_i),
      .tc_req_o      (tc_req_o),
      .tc_addr_o     (tc_addr_o),
      .tc_gnt_i      (tc_gnt_i),
      .rec_req_o     (rec_req_o),
      .rec_we_o      (rec_we_o),
      .rec_addr_o    (rec_addr_o),
      .rec_wdata_o   (rec_wdata_o),
      .rec_gnt_i     (rec_gnt_i),
      .fr_req_o      (fr_req),
      .fr_we_o       (fr_we),
      .fr_wdata_o    (fr_wdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) (walk_take & bulk_take_i) == '0)
  else $error("sdr_psfp_gwalk: walk and takeover unit take one gate together");
`endif

endmodule
