// =============================================================================
// sdr_psfp_grealign.sv : stream gate realignment jobs and list walk
// =============================================================================

module sdr_psfp_grealign
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             run_i,
    // the schedule time and its steps only
    /* verilator lint_off UNUSEDSIGNAL */
    input  sdr_now_t                         now_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // launcher: the oper parameters of the next stale gate
    input  logic                             realign_any_i,
    input  logic            [    GATE_W-1:0] realign_pick_i,
    input  logic                             pick_admin_i,
    output logic                             launch_want_o,
    input  logic                             launch_rd_i,
    input  gparam_t                          ap_rdata_i,
    input  gparam_t                          op_rdata_i,
    // jobs to the walk
    input  logic                             take_i,
    output logic                             busy_o,
    output logic                             valid_o,
    output logic            [    GATE_W-1:0] gate_o,
    output logic                             walk_busy_o,
    output logic            [    GATE_W-1:0] walk_gate_o,
    output job_t                             job_o,
    // oper list walk, one entry a cycle
    input  logic                             begin_i,
    input  logic                             walk_i,
    input  logic                             done_i,
    output logic                             lr_req_o,
    output logic            [SG_ENTRY_W-1:0] lr_entry_o,
    input  logic                             lr_gnt_i,
    input  logic                             lr_ret_i,
    input  logic            [SG_ENTRY_W-1:0] lr_ret_entry_i,
    input  gentry_t                          lr_rdata_i,
    output logic                             found_o,
    output gentry_t                          found_entry_o,
    output logic            [SG_ENTRY_W-1:0] found_index_o,
    output logic            [          31:0] left_o,
    output logic            [          31:0] rest_o,
    output logic                             reach_end_o
);

  typedef struct packed {
    logic [GATE_W-1:0] gate;
    logic still;
    gstate_t state;
    logic [SG_LEN_W-1:0] len;
  } ph_tag_t;

  // ===========================================================================
  // Phase unit and its launcher
  // ===========================================================================

  // The launcher reads the oper parameters of the next stale gate whenever
  // the walk leaves the parameter RAM free, so the phase of one gate is
  // formed while the walk places the record of the one before.
  logic ph_busy;
  logic ph_valid;
  logic ph_start;
  ph_tag_t ph_tag;
  ph_tag_t ph_tag_out;
  logic [31:0] ph_phase;
  logic [SDR_TIME_W-1:0] ph_ref;
  logic [SDR_TIME_W-1:0] ph_end;
  logic [SDR_TIME_W-1:0] ph_next_end;
  logic [31:0] ph_cycle;
  logic launch_go_q;
  logic launch_ap_q;
  logic [GATE_W-1:0] launch_gate_q;
  gparam_t launch_param;

  assign launch_want_o = run_i && realign_any_i && !ph_busy && !launch_go_q && !now_i.step;
  assign ph_start = launch_go_q && !now_i.step;
  assign launch_param = launch_ap_q ? ap_rdata_i : op_rdata_i;
  assign ph_tag = '{
          gate: launch_gate_q,
          still: !launch_param.enable || (launch_param.len == '0),
          state: ctrl_state(launch_param),
          len: launch_param.len
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_go_q <= 1'b0;
    end else begin
      launch_go_q <= launch_rd_i;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_rd_i) begin
      launch_gate_q <= realign_pick_i;
      launch_ap_q   <= pick_admin_i;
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
      .take_i    (take_i),
      .base_sec_i(launch_param.base_sec),
      .base_ns_i (launch_param.base_ns),
      .cycle_i   (launch_param.cycle),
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

  assign busy_o  = ph_busy;
  assign valid_o = ph_valid;
  assign gate_o  = ph_tag_out.gate;

  // ===========================================================================
  // Job and list walk
  // ===========================================================================

  logic walk_busy_q;
  logic [GATE_W-1:0] walk_gate_q;
  job_t job_q;
  logic [SG_ENTRY_W:0] rd_entry_q;
  logic rd_end_q;
  logic ent_valid_q;
  gentry_t ent_q;
  logic [SG_ENTRY_W:0] ent_index_q;
  logic [31:0] left_q;
  logic [31:0] gap_q;
  logic walk_tail;
  logic rd_take;

  assign lr_req_o   = walk_i && !rd_end_q;
  assign lr_entry_o = rd_entry_q[SG_ENTRY_W-1:0];
  assign rd_take    = lr_req_o && lr_gnt_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_gate_q <= '0;
      rd_end_q    <= 1'b0;
      ent_valid_q <= 1'b0;
    end else begin
      ent_valid_q <= lr_ret_i && walk_i;
      if (take_i) begin
        walk_busy_q <= 1'b1;
        walk_gate_q <= ph_tag_out.gate;
      end else if (done_i) begin
        walk_busy_q <= 1'b0;
      end
      if (begin_i) begin
        rd_end_q <= 1'b0;
      end else if (rd_take) begin
        rd_end_q <= (rd_entry_q + (SG_ENTRY_W + 1)'(1) == (SG_ENTRY_W + 1)'(job_q.len));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_i) begin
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
    ent_index_q <= {1'b0, lr_ret_entry_i};
    if (begin_i) begin
      rd_entry_q <= '0;
    end else if (rd_take) begin
      rd_entry_q <= rd_entry_q + (SG_ENTRY_W + 1)'(1);
    end
    if (begin_i) begin
      left_q <= job_q.phase;
      gap_q  <= job_q.cycle;
    end else if (walk_i && ent_valid_q && !found_o) begin
      left_q <= left_q - ent_q.interval;
      gap_q  <= gap_q - ent_q.interval;
    end
  end

  // the entry of the walk that holds the phase, or the last one, tested a
  // cycle after it leaves the list RAM
  assign walk_tail = (ent_index_q == (SG_ENTRY_W + 1)'(job_q.len) - (SG_ENTRY_W + 1)'(1));
  assign found_o = ent_valid_q && (walk_tail || (ent_q.interval > left_q));
  assign found_entry_o = ent_q;
  assign found_index_o = ent_index_q[SG_ENTRY_W-1:0];
  assign left_o = left_q;
  assign rest_o = ent_q.interval - left_q;
  assign reach_end_o = walk_tail || (ent_q.interval >= gap_q);
  assign walk_busy_o = walk_busy_q;
  assign walk_gate_o = walk_gate_q;
  assign job_o = job_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> ph_valid && !walk_busy_q)
  else $error("sdr_psfp_grealign: job taken with none ready or one running");

  a_launch_free :
  assert property (@(posedge clk) disable iff (!rst_n) launch_rd_i |-> launch_want_o)
  else $error("sdr_psfp_grealign: parameters read for no launch");
`endif

endmodule
