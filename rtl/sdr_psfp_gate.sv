// =============================================================================
// sdr_psfp_gate.sv : stream gate banks, host registers and lookup
// =============================================================================

module sdr_psfp_gate
  import sdr_pkg::*;
  import sdr_psfp_gate_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    parameter type ureg_req_t = sdr_ureg_req_t,
    parameter type ureg_rsp_t = sdr_ureg_rsp_t,
    localparam int unsigned GATE_W = $clog2(CFG.num_stream_gates)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              init_done_o,
    input  sdr_now_t                          now_i,
    // frame lookup, in a slot that the walker and host keep free
    input  logic                              lk_slot_i,
    input  logic                              lk_i,
    input  logic            [     GATE_W-1:0] lk_index_i,
    input  logic            [ SDR_TIME_W-1:0] lk_sched_i,
    output logic                              lk_valid_o,
    output logic                              lk_closed_o,
    output logic                              lk_realign_o,
    output logic                              lk_ipv_valid_o,
    output logic            [SDR_CLASS_W-1:0] lk_ipv_o,
    // commits and host
    input  sdr_commit_evt_t                   commit_i,
    input  logic                              host_fence_i,
    input  logic                              ureg_valid_i,
    output logic                              ureg_ready_o,
    input  ureg_req_t                         ureg_i,
    output logic                              ureg_rsp_valid_o,
    output ureg_rsp_t                         ureg_rsp_o,
    output sdr_bank_stat_t                    stat_o
);

  localparam int unsigned GATES = CFG.num_stream_gates;
  localparam int unsigned ENTRIES = CFG.stream_gate_len;
  localparam int unsigned LIST_W = 1 + GATE_W + SG_ENTRY_W;

  // ===========================================================================
  // Bank flags
  // ===========================================================================

  logic [GATES-1:0] written_q;
  logic [GATES-1:0] pending_q;
  logic [GATES-1:0] latched_q;
  logic [GATES-1:0] bad_q;
  logic [GATES-1:0] oper_bank_q;
  logic [GATES-1:0] list_share_q;
  logic [GATES-1:0] param_share_q;
  logic [GATES-1:0] stale_q;
  logic [GATES-1:0] change_q;
  logic [GATES-1:0] cancel_set;
  logic [GATES-1:0] written_set;
  logic [GATES-1:0] bad_set;
  logic [GATES-1:0] bad_clr;
  logic [GATES-1:0] takeover;
  logic [GATES-1:0] bulk_take;
  logic [GATES-1:0] take_ready;
  logic [GATES-1:0] rebuild;
  logic [GATES-1:0] realigned;
  logic [GATES-1:0] change_taken;
  logic [GATES-1:0] param_share_clr;
  logic [GATES-1:0] cp_done;
  logic ref_free;
  logic ref_ready;
  logic ref_wait;

  // A latched bank stays pending until its takeover. The change
  // request waits for the walker, which clears it when it takes the change
  // time or when a cancel withdraws it. Only the banks of the commit in
  // flight request a change at its done, because a bank of an earlier commit
  // that is still pending already has its change time, and a new request
  // would move it to the later reference or take the bank over twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q   <= '0;
      pending_q   <= '0;
      latched_q   <= '0;
      bad_q       <= '0;
      oper_bank_q <= '0;
      list_share_q <= '0;
      param_share_q <= '0;
      stale_q     <= '0;
      change_q    <= '0;
    end else begin
      written_q <= (written_q | written_set) & ~(commit_i.latch ? written_q : '0) &
          ~(host_fence_i ? ~pending_q : '0);
      pending_q <= (pending_q | (commit_i.latch ? written_q : '0)) & ~cancel_set & ~takeover;
      latched_q <= commit_i.done ? '0 :
          (latched_q | (commit_i.latch ? written_q : '0)) & ~cancel_set;
      bad_q <= (bad_q | bad_set) & ~bad_clr;
      // A takeover moves no data. The admin list reads the oper bank until
      // its background copy ends, and the oper parameters read the admin RAM
      // until the host next writes an admin parameter.
      oper_bank_q <= oper_bank_q ^ (takeover & ~list_share_q);
      list_share_q <= (list_share_q | takeover) & ~cp_done;
      param_share_q <= (param_share_q | takeover) & ~param_share_clr;
      stale_q <= now_i.step ? '1 : (stale_q & ~realigned) | rebuild;
      change_q <= (change_q | (commit_i.done ? latched_q & pending_q : '0)) & ~cancel_set &
          ~change_taken;
    end
  end

  // The commit engine holds the token of a commit that latched a bank until
  // a reference slot is free. The latch of this cycle is counted at once, so
  // the registered flag is high in the first cycle the engine looks at it.
  assign ref_wait = ((latched_q != '0) || (commit_i.latch && (written_q != '0))) &&
      !(ref_ready && !commit_i.done);

  // registered, because the takeover comes from the walker's state decode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_o <= '0;
    end else begin
      stat_o <= '{
          bad_bank: |(bad_q & written_q),
          realign: |stale_q,
          gate_change: |takeover,
          ref_wait: ref_wait
      };
    end
  end

  // ===========================================================================
  // RAMs: admin and oper parameters, lists, change times
  // ===========================================================================

  logic ap_req;
  logic ap_we;
  logic [GATE_W-1:0] ap_addr;
  gparam_t ap_wdata;
  gparam_t ap_rdata;
  logic op_req;
  logic op_we;
  logic [GATE_W-1:0] op_addr;
  gparam_t op_wdata;
  gparam_t op_rdata;
  logic lr_req;
  logic lr_we;
  logic [LIST_W-1:0] lr_addr;
  gentry_t lr_wdata;
  gentry_t lr_rdata;
  gentry_t lr_raw;
  logic tc_req;
  logic tc_we;
  logic [GATE_W-1:0] tc_addr;
  logic [SDR_TIME_W-1:0] tc_wdata;
  logic [SDR_TIME_W-1:0] tc_rdata;

  // walker side
  logic wk_ap_req;
  logic [GATE_W-1:0] wk_ap_addr;
  logic wk_op_req;
  logic [GATE_W-1:0] wk_op_addr;
  logic wk_lr_req;
  logic [LIST_W-1:0] wk_lr_addr;
  logic wk_tc_req;
  logic [GATE_W-1:0] wk_tc_addr;
  logic cc_ap_req;
  logic [GATE_W-1:0] cc_ap_addr;
  logic cc_ap_gnt;
  logic cc_tc_req;
  logic [GATE_W-1:0] cc_tc_addr;
  logic [SDR_TIME_W-1:0] cc_tc_wdata;
  logic cc_tc_gnt;
  logic wk_rec_req;
  logic wk_rec_we;
  logic [GATE_W-1:0] wk_rec_addr;
  grec_t wk_rec_wdata;
  grec_t rec_rdata;

  logic wk_ap_gnt;
  logic wk_op_gnt;
  logic wk_lr_gnt;
  logic wk_tc_gnt;
  logic wk_rec_gnt;

  // admin list copy and takeover unit
  logic cp_req;
  logic cp_we;
  logic [LIST_W-1:0] cp_addr;
  gentry_t cp_wdata;
  logic [ENTRIES-1:0] cp_mask;
  logic cp_gnt;
  logic tk_tc_req;
  logic [GATE_W-1:0] tk_tc_addr;
  logic tk_tc_gnt;
  logic [SG_LANES-1:0][GATE_W-1:0] lane_gate;

  // host side
  logic h_ap_req;
  logic h_ap_we;
  logic h_op_req;
  logic h_op_we;
  gparam_t h_op_wdata;
  logic h_copy_req;
  logic h_lr_req;
  logic h_lr_we;
  logic h_tc_req;
  logic h_rec_req;
  logic [GATE_W-1:0] h_gate;
  logic [LIST_W-1:0] h_lr_addr;
  logic [ENTRIES-1:0] h_mask_wdata;
  gparam_t h_ap_wdata;
  gentry_t h_lr_wdata;

  // The host comes first and the change time unit second, and the walker
  // waits for its grant. The list copy and the takeover unit take what the
  // others leave.
  logic init_q;
  logic [GATE_W:0] init_bank_q;
  logic rec_init_done;

  always_comb begin
    ap_req   = h_ap_req || cc_ap_req || wk_ap_req;
    ap_we    = h_ap_req && h_ap_we;
    ap_addr  = h_ap_req ? h_gate : cc_ap_req ? cc_ap_addr : wk_ap_addr;
    ap_wdata = h_ap_wdata;
    op_req   = h_op_req || wk_op_req;
    op_we    = h_op_req && h_op_we;
    op_addr  = h_op_req ? h_gate : wk_op_addr;
    op_wdata = h_op_wdata;
    lr_req   = h_lr_req || wk_lr_req || cp_req;
    lr_we    = h_lr_req ? h_lr_we : !wk_lr_req && cp_we;
    lr_addr  = h_lr_req ? h_lr_addr : wk_lr_req ? wk_lr_addr : cp_addr;
    lr_wdata = h_lr_req ? h_lr_wdata : cp_wdata;
    tc_req   = h_tc_req || cc_tc_req || wk_tc_req || tk_tc_req;
    tc_we    = !h_tc_req && cc_tc_req;
    tc_addr  = h_tc_req ? h_gate : cc_tc_req ? cc_tc_addr : wk_tc_req ? wk_tc_addr : tk_tc_addr;
    tc_wdata = cc_tc_wdata;
    if (init_q) begin
      ap_req   = 1'b1;
      ap_we    = 1'b1;
      ap_addr  = init_bank_q[GATE_W-1:0];
      ap_wdata = GPARAM_RESET;
      op_req   = 1'b1;
      op_we    = 1'b1;
      op_addr  = init_bank_q[GATE_W-1:0];
      op_wdata = GPARAM_RESET;
      tc_req   = 1'b1;
      tc_we    = 1'b1;
      tc_addr  = init_bank_q[GATE_W-1:0];
      tc_wdata = '0;
    end
  end

  // The sweep clears the entry masks of both banks, and the parameter RAMs
  // twice within it. The lists themselves are never swept: an entry reads
  // zero until its mask bit is set, so a reset takes 512 cycles, not 32,768.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q      <= 1'b1;
      init_bank_q <= '0;
    end else if (init_q) begin
      init_bank_q <= init_bank_q + (GATE_W + 1)'(1);
      if (init_bank_q == '1) begin
        init_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_q && rec_init_done;

  sdr_ram_sp #(
      .WIDTH       ($bits(gparam_t)),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_admin_ram (
      .clk    (clk),
      .req_i  (ap_req),
      .we_i   (ap_we),
      .addr_i (ap_addr),
      .wdata_i(ap_wdata),
      .rdata_o(ap_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       ($bits(gparam_t)),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_oper_ram (
      .clk    (clk),
      .req_i  (op_req),
      .we_i   (op_we),
      .addr_i (op_addr),
      .wdata_i(op_wdata),
      .rdata_o(op_rdata)
  );

  sdr_ram_sp #(
      .WIDTH       ($bits(gentry_t)),
      .DEPTH       (2 * GATES * ENTRIES),
      .READ_LATENCY(1)
  ) u_list_ram (
      .clk    (clk),
      .req_i  (lr_req && !init_q),
      .we_i   (lr_we),
      .addr_i (lr_addr),
      .wdata_i(lr_wdata),
      .rdata_o(lr_raw)
  );

  // written entries per bank, read with every list access
  logic mask_we;
  logic [ENTRIES-1:0] mask_wdata;
  logic [ENTRIES-1:0] mask_rdata;
  logic [SG_ENTRY_W-1:0] lr_entry_q;

  always_comb begin
    mask_we    = 1'b0;
    mask_wdata = '1;
    if (init_q) begin
      mask_we    = 1'b1;
      mask_wdata = '0;
    end else if (h_lr_req && h_lr_we) begin
      mask_we    = 1'b1;
      mask_wdata = h_mask_wdata;
    end else if (cp_done != '0) begin
      mask_we    = 1'b1;
      mask_wdata = cp_mask;
    end
  end

  sdr_ram_sp #(
      .WIDTH       (ENTRIES),
      .DEPTH       (2 * GATES),
      .READ_LATENCY(1)
  ) u_mask_ram (
      .clk    (clk),
      .req_i  (lr_req || init_q),
      .we_i   (mask_we),
      .addr_i (init_q ? init_bank_q : lr_addr[LIST_W-1:SG_ENTRY_W]),
      .wdata_i(mask_wdata),
      .rdata_o(mask_rdata)
  );

  always_ff @(posedge clk) begin
    lr_entry_q <= lr_addr[SG_ENTRY_W-1:0];
  end

  assign lr_rdata = mask_rdata[lr_entry_q] ? lr_raw : '0;

  sdr_ram_sp #(
      .WIDTH       (SDR_TIME_W),
      .DEPTH       (GATES),
      .READ_LATENCY(1)
  ) u_change_ram (
      .clk    (clk),
      .req_i  (tc_req),
      .we_i   (tc_we),
      .addr_i (tc_addr),
      .wdata_i(tc_wdata),
      .rdata_o(tc_rdata)
  );

  // ===========================================================================
  // Records and lookup
  // ===========================================================================

  logic rec_req;

  assign rec_req = h_rec_req || (wk_rec_req && wk_rec_gnt);

  sdr_psfp_grec #(
      .CFG(CFG)
  ) u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done_o   (rec_init_done),
      .lk_i          (lk_i),
      .lk_index_i    (lk_index_i),
      .lk_sched_i    (lk_sched_i),
      .lk_valid_o    (lk_valid_o),
      .lk_closed_o   (lk_closed_o),
      .lk_realign_o  (lk_realign_o),
      .lk_ipv_valid_o(lk_ipv_valid_o),
      .lk_ipv_o      (lk_ipv_o),
      .stale_i       (stale_q),
      .wk_req_i      (rec_req),
      .wk_we_i       (!h_rec_req && wk_rec_we),
      .wk_index_i    (h_rec_req ? h_gate : wk_rec_addr),
      .wk_wdata_i    (wk_rec_wdata),
      .wk_rdata_o    (rec_rdata)
  );

  // ===========================================================================
  // Walker
  // ===========================================================================


  assign cc_ap_gnt  = !h_ap_req && !init_q;
  assign cc_tc_gnt  = !h_tc_req && !init_q;
  assign wk_ap_gnt  = !h_ap_req && !cc_ap_req && !init_q;
  assign wk_op_gnt  = !h_op_req && !init_q;
  assign wk_lr_gnt  = !h_lr_req && !init_q;
  assign wk_tc_gnt  = !h_tc_req && !cc_tc_req && !init_q;
  assign wk_rec_gnt = !h_rec_req && !lk_slot_i && rec_init_done;
  assign cp_gnt     = !h_lr_req && !wk_lr_req && !init_q;
  assign tk_tc_gnt  = !h_tc_req && !cc_tc_req && !wk_tc_req && !init_q;

  sdr_psfp_gwalk #(
      .CFG(CFG)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_i         (init_done_o),
      .now_i         (now_i),
      .commit_i      (commit_i),
      .change_i      (change_q),
      .stale_i       (stale_q),
      .oper_bank_i   (oper_bank_q),
      .list_share_i  (list_share_q),
      .param_share_i (param_share_q),
      .cancel_i      (cancel_set),
      .rebuild_o     (rebuild),
      .takeover_o    (takeover),
      .realigned_o   (realigned),
      .change_taken_o(change_taken),
      .ref_free_o    (ref_free),
      .ref_ready_o   (ref_ready),
      .take_ready_o  (take_ready),
      .lane_gate_o   (lane_gate),
      .bulk_take_i   (bulk_take),
      .ap_req_o      (wk_ap_req),
      .ap_addr_o     (wk_ap_addr),
      .ap_gnt_i      (wk_ap_gnt),
      .ap_rdata_i    (ap_rdata),
      .op_req_o      (wk_op_req),
      .op_addr_o     (wk_op_addr),
      .op_gnt_i      (wk_op_gnt),
      .op_rdata_i    (op_rdata),
      .lr_req_o      (wk_lr_req),
      .lr_addr_o     (wk_lr_addr),
      .lr_gnt_i      (wk_lr_gnt),
      .lr_rdata_i    (lr_rdata),
      .tc_req_o      (wk_tc_req),
      .tc_addr_o     (wk_tc_addr),
      .tc_gnt_i      (wk_tc_gnt),
      .tc_rdata_i    (tc_rdata),
      .cc_ap_req_o   (cc_ap_req),
      .cc_ap_addr_o  (cc_ap_addr),
      .cc_ap_gnt_i   (cc_ap_gnt),
      .cc_tc_req_o   (cc_tc_req),
      .cc_tc_addr_o  (cc_tc_addr),
      .cc_tc_wdata_o (cc_tc_wdata),
      .cc_tc_gnt_i   (cc_tc_gnt),
      .rec_req_o     (wk_rec_req),
      .rec_we_o      (wk_rec_we),
      .rec_addr_o    (wk_rec_addr),
      .rec_wdata_o   (wk_rec_wdata),
      .rec_gnt_i     (wk_rec_gnt),
      .rec_rdata_i   (rec_rdata)
  );

  // ===========================================================================
  // Takeover at the change time
  // ===========================================================================

  sdr_psfp_gtake #(
      .CFG(CFG)
  ) u_take (
      .clk        (clk),
      .rst_n      (rst_n),
      .run_i      (init_done_o),
      .sched_i    (now_i.sched),
      .step_i     (now_i.step),
      .ready_i    (take_ready & pending_q),
      .lane_gate_i(lane_gate),
      .tc_req_o   (tk_tc_req),
      .tc_addr_o  (tk_tc_addr),
      .tc_gnt_i   (tk_tc_gnt),
      .tc_rdata_i (tc_rdata),
      .take_o     (bulk_take)
  );

  // ===========================================================================
  // Admin list copy
  // ===========================================================================

  sdr_psfp_grefill #(
      .CFG(CFG)
  ) u_copy (
      .clk        (clk),
      .rst_n      (rst_n),
      .share_i    (list_share_q),
      .req_i      (h_copy_req),
      .gate_i     (h_gate),
      .oper_bank_i(oper_bank_q),
      .done_o     (cp_done),
      .lr_req_o   (cp_req),
      .lr_we_o    (cp_we),
      .lr_addr_o  (cp_addr),
      .lr_wdata_o (cp_wdata),
      .lr_mask_o  (cp_mask),
      .lr_gnt_i   (cp_gnt),
      .lr_rdata_i (lr_rdata),
      .lr_mask_i  (mask_rdata)
  );

  // ===========================================================================
  // Host register access
  // ===========================================================================

  sdr_psfp_ghost #(
      .CFG       (CFG),
      .ureg_req_t(ureg_req_t),
      .ureg_rsp_t(ureg_rsp_t)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_i     (init_done_o),
      .lk_slot_i       (lk_slot_i),
      .sched_i         (now_i.sched),
      .ureg_valid_i    (ureg_valid_i),
      .ureg_ready_o    (ureg_ready_o),
      .ureg_i          (ureg_i),
      .ureg_rsp_valid_o(ureg_rsp_valid_o),
      .ureg_rsp_o      (ureg_rsp_o),
      .pending_i       (pending_q),
      .written_i       (written_q),
      .stale_i         (stale_q),
      .oper_bank_i     (oper_bank_q),
      .list_share_i    (list_share_q),
      .param_share_i   (param_share_q),
      .takeover_i      (takeover),
      .written_set_o   (written_set),
      .bad_set_o       (bad_set),
      .bad_clr_o       (bad_clr),
      .cancel_set_o    (cancel_set),
      .param_share_clr_o(param_share_clr),
      .copy_req_o      (h_copy_req),
      .gate_o          (h_gate),
      .ap_req_o        (h_ap_req),
      .ap_we_o         (h_ap_we),
      .ap_wdata_o      (h_ap_wdata),
      .op_req_o        (h_op_req),
      .op_we_o         (h_op_we),
      .op_wdata_o      (h_op_wdata),
      .lr_req_o        (h_lr_req),
      .lr_we_o         (h_lr_we),
      .lr_addr_o       (h_lr_addr),
      .lr_wdata_o      (h_lr_wdata),
      .mask_wdata_o    (h_mask_wdata),
      .tc_req_o        (h_tc_req),
      .rec_req_o       (h_rec_req),
      .ap_rdata_i      (ap_rdata),
      .op_rdata_i      (op_rdata),
      .lr_rdata_i      (lr_rdata),
      .mask_rdata_i    (mask_rdata),
      .tc_rdata_i      (tc_rdata),
      .rec_rdata_i     (rec_rdata)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_lookup_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lk_i |-> lk_slot_i)
  else $error("sdr_psfp_gate: lookup outside its slot");

  a_share_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (param_share_clr & pending_q) == '0)
  else $error("sdr_psfp_gate: admin bank of a pending gate unshared");

  a_ref_slot_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_i.done && (latched_q != '0) |-> ref_free)
  else $error("sdr_psfp_gate: commit done with every reference slot in use");

  a_takeover_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (takeover & ~pending_q) == '0)
  else $error("sdr_psfp_gate: takeover of a bank that is not pending");
`endif

endmodule
