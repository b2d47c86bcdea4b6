// =============================================================================
// sdr_psfp_gengine.sv : stream gate walk lane, sequence and datapath
// =============================================================================

module sdr_psfp_gengine
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter int unsigned LANE = 0,
    localparam int unsigned GATES = CFG.num_stream_gates,
    localparam int unsigned GROUPS = GATES / SG_LANES,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates),
    localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run_i,
    input  logic                     step_i,
    input  logic    [SDR_TIME_W-1:0] sched_i,
    input  logic    [SDR_TIME_W-1:0] ahead_i,
    input  logic    [SDR_TIME_W-1:0] soon_i,
    input  logic    [SDR_TIME_W-1:0] behind_i,
    output walk_e                    state_o,
    output logic    [    GATE_W-1:0] gate_o,
    // flags of the gates of this lane, by gate index over the lane count
    input  logic    [    GROUPS-1:0] stale_i,
    input  logic    [    GROUPS-1:0] oper_bank_i,
    input  logic    [    GROUPS-1:0] list_share_i,
    input  logic    [    GROUPS-1:0] param_share_i,
    input  logic    [    GROUPS-1:0] tc_valid_i,
    input  logic    [    GROUPS-1:0] tc_new_i,
    input  logic    [    GROUPS-1:0] recalc_i,
    input  logic    [    GROUPS-1:0] taken_i,
    input  logic                     watch_any_i,
    input  logic    [    GATE_W-1:0] watch_pick_i,
    input  logic                     new_any_i,
    input  logic    [    GATE_W-1:0] new_pick_i,
    output logic    [    GROUPS-1:0] tc_new_set_o,
    output logic    [    GROUPS-1:0] tc_new_clr_o,
    output logic    [    GROUPS-1:0] walk_take_o,
    output logic    [    GROUPS-1:0] realigned_o,
    output logic    [    GROUPS-1:0] watch_set_o,
    output logic    [    GROUPS-1:0] watch_clr_o,
    output logic                     watch_take_o,
    // realignment job and its list walk
    input  logic                     ph_valid_i,
    input  logic    [    GATE_W-1:0] ph_gate_i,
    input  logic                     job_busy_i,
    output logic                     ph_take_o,
    input  job_t                     job_i,
    input  logic                     found_i,
    input  gentry_t                  found_entry_i,
    input  logic    [SG_ENTRY_W-1:0] found_index_i,
    input  logic    [          31:0] left_i,
    input  logic    [          31:0] found_rest_i,
    input  logic                     found_reach_i,
    input  logic                     rl_lr_req_i,
    input  logic    [SG_ENTRY_W-1:0] rl_lr_entry_i,
    // RAMs
    output logic                     ap_req_o,
    output logic    [    GATE_W-1:0] ap_addr_o,
    input  logic                     ap_gnt_i,
    input  gparam_t                  ap_rdata_i,
    output logic                     op_req_o,
    output logic    [    GATE_W-1:0] op_addr_o,
    input  logic                     op_gnt_i,
    input  gparam_t                  op_rdata_i,
    output logic                     lr_req_o,
    output logic    [    LIST_W-1:0] lr_addr_o,
    input  logic                     lr_gnt_i,
    input  logic                     lr_ret_i,
    input  gentry_t                  lr_rdata_i,
    output logic                     tc_req_o,
    output logic    [    GATE_W-1:0] tc_addr_o,
    input  logic                     tc_gnt_i,
    input  logic    [SDR_TIME_W-1:0] tc_rdata_i,
    output logic                     rec_req_o,
    output logic                     rec_we_o,
    output logic    [    GATE_W-1:0] rec_addr_o,
    output grec_t                    rec_wdata_o,
    input  logic                     rec_gnt_i,
    input  grec_t                    rec_rdata_i,
    output logic                     fr_req_o,
    output logic                     fr_we_o,
    output front_t                   fr_wdata_o,
    input  front_t                   fr_rdata_i
);

  // ===========================================================================
  // Split 64-bit adder
  // ===========================================================================

  logic alu_go;
  logic [SDR_TIME_W-1:0] alu_a;
  logic [SDR_TIME_W-1:0] alu_b;
  logic alu_sub;
  walk_e alu_ret;
  logic [SDR_TIME_W-1:0] alu_sum;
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
      .sum_o (alu_sum)
  );

  // ===========================================================================
  // Record and list position datapath
  // ===========================================================================

  walk_e state;
  logic [GATE_W-1:0] gate;
  logic tc_known;
  logic [2:0] cap;
  grec_t rec;
  front_t front;
  front_t front_new;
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

  sdr_psfp_gstep u_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .state_i      (state),
      .sched_i      (sched_i),
      .ahead_i      (ahead_i),
      .soon_i       (soon_i),
      .behind_i     (behind_i),
      .taken_i      (taken_i[gate[GATE_W-1:SG_LANE_W]]),
      .list_share_i (list_share_i[gate[GATE_W-1:SG_LANE_W]]),
      .param_share_i(param_share_i[gate[GATE_W-1:SG_LANE_W]]),
      .tc_known_i   (tc_known),
      .rec_rdata_i  (rec_rdata_i),
      .fr_rdata_i   (fr_rdata_i),
      .ap_rdata_i   (ap_rdata_i),
      .op_rdata_i   (op_rdata_i),
      .lr_rdata_i   (lr_rdata_i),
      .tc_rdata_i   (tc_rdata_i),
      .cap_i        (cap),
      .job_i        (job_i),
      .found_i      (found_i),
      .found_entry_i(found_entry_i),
      .found_index_i(found_index_i),
      .left_i       (left_i),
      .found_rest_i (found_rest_i),
      .found_reach_i(found_reach_i),
      .alu_go_o     (alu_go),
      .alu_a_o      (alu_a),
      .alu_b_o      (alu_b),
      .alu_sub_o    (alu_sub),
      .alu_ret_o    (alu_ret),
      .alu_sum_i    (alu_sum),
      .alu_ge_i     (alu_ge),
      .rec_o        (rec),
      .front_o      (front),
      .front_new_o  (front_new),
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

  // ===========================================================================
  // Walk sequence
  // ===========================================================================

  sdr_psfp_gseq #(
      .CFG (CFG),
      .LANE(LANE)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_i        (run_i),
      .step_i       (step_i),
      .state_o      (state),
      .gate_o       (gate),
      .tc_known_o   (tc_known),
      .stale_i      (stale_i),
      .oper_bank_i  (oper_bank_i),
      .tc_valid_i   (tc_valid_i),
      .tc_new_i     (tc_new_i),
      .recalc_i     (recalc_i),
      .taken_i      (taken_i),
      .watch_any_i  (watch_any_i),
      .watch_pick_i (watch_pick_i),
      .new_any_i    (new_any_i),
      .new_pick_i   (new_pick_i),
      .tc_new_set_o (tc_new_set_o),
      .tc_new_clr_o (tc_new_clr_o),
      .walk_take_o  (walk_take_o),
      .realigned_o  (realigned_o),
      .watch_set_o  (watch_set_o),
      .watch_clr_o  (watch_clr_o),
      .watch_take_o (watch_take_o),
      .ph_valid_i   (ph_valid_i),
      .ph_gate_i    (ph_gate_i),
      .job_busy_i   (job_busy_i),
      .ph_take_o    (ph_take_o),
      .job_i        (job_i),
      .found_i      (found_i),
      .rl_lr_req_i  (rl_lr_req_i),
      .rl_lr_entry_i(rl_lr_entry_i),
      .alu_go_i     (alu_go),
      .alu_ret_i    (alu_ret),
      .alu_done_i   (alu_done),
      .alu_ge_i     (alu_ge),
      .rec_i        (rec),
      .front_i      (front),
      .front_new_i  (front_new),
      .rec_adv_i    (rec_adv),
      .front_out_i  (front_out),
      .param_admin_i(param_admin),
      .list_admin_i (list_admin),
      .advance_i    (advance),
      .take_now_i   (take_now),
      .near_tc_i    (near_tc),
      .next_passed_i(next_passed),
      .t_stretch_i  (t_stretch),
      .revisit_i    (revisit),
      .ap_req_o     (ap_req_o),
      .ap_addr_o    (ap_addr_o),
      .ap_gnt_i     (ap_gnt_i),
      .op_req_o     (op_req_o),
      .op_addr_o    (op_addr_o),
      .op_gnt_i     (op_gnt_i),
      .lr_req_o     (lr_req_o),
      .lr_addr_o    (lr_addr_o),
      .lr_gnt_i     (lr_gnt_i),
      .lr_ret_i     (lr_ret_i),
      .tc_req_o     (tc_req_o),
      .tc_addr_o    (tc_addr_o),
      .tc_gnt_i     (tc_gnt_i),
      .rec_req_o    (rec_req_o),
      .rec_we_o     (rec_we_o),
      .rec_addr_o   (rec_addr_o),
      .rec_wdata_o  (rec_wdata_o),
      .rec_gnt_i    (rec_gnt_i),
      .fr_req_o     (fr_req_o),
      .fr_we_o      (fr_we_o),
      .fr_wdata_o   (fr_wdata_o),
      .cap_o        (cap)
  );

  assign state_o = state;
  assign gate_o  = gate;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_own_gate :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != W_IDLE |-> gate[SG_LANE_W-1:0] == SG_LANE_W'(LANE))
  else $error("sdr_psfp_gengine: lane %0d walks gate %0d of another lane", LANE, gate);
`endif

endmodule
