// =============================================================================
// sdr_gcl_port.sv : gate engine of one MAC port
// =============================================================================

module sdr_gcl_port
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // schedule time and step of the next cycle, as the outputs are registered
    input  logic          [SDR_TIME_W-1:0] sched_i,
    input  logic                           step_i,
    // schedule time plus the config-change lead, a few cycles old
    input  logic          [SDR_TIME_W-1:0] sched_lead_i,
    input  logic          [          31:0] limit_i,
    // commit: latch, and done with its reference time
    input  logic                           latch_i,
    input  logic                           done_i,
    input  logic          [SDR_TIME_W-1:0] done_ref_i,
    input  logic                           host_fence_i,
    // register access, one at a time, answered by host_done_o
    input  logic                           host_valid_i,
    input  logic                           host_write_i,
    input  logic          [          13:0] host_off_i,
    input  logic          [          31:0] host_wdata_i,
    input  logic          [          31:0] host_interval_i,
    output logic                           host_done_o,
    output sdr_ureg_rsp_t                  host_rsp_o,
    output logic                           pending_o,
    // status
    output logic                           bad_bank_o,
    output logic                           realign_o,
    output logic                           gate_change_o,
    output sdr_gate_t                      gate_o
);

  localparam int unsigned NCLS = SDR_NUM_CLASSES;

  // walkers: 0 gate, 1 hold
  localparam int unsigned NWALK = 2;
  localparam int unsigned W_GATE = 0;
  localparam int unsigned W_HOLD = 1;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  gcl_params_t admin;
  gcl_params_t oper;
  gcl_params_t [1:0] params;
  logic oper_bank;
  logic written;
  logic pending;
  logic cancel;
  logic [SDR_TIME_W-1:0] change_time;
  logic change_known;
  logic change_live;
  logic change_refill;
  logic cap_valid;
  logic cap_exact;
  logic [SDR_TIME_W-1:0] cap;
  logic refill_done;
  logic takeover;
  logic cycle_started;
  logic gate_change;
  logic step_late;
  logic takeover_q;

  logic [NWALK-1:0] walk_restart;
  gcl_pos_t [NWALK-1:0] walk_pos;
  logic [NWALK-1:0] walk_emit;
  logic [NWALK-1:0] walk_stop;
  logic [NWALK-1:0] walk_rd_req;
  logic [NWALK-1:0][GCL_ADDR_W-1:0] walk_rd_addr;
  logic [NWALK-1:0] walk_rd_gnt;
  logic [NWALK-1:0] walk_ev_valid;
  gcl_event_t [NWALK-1:0] walk_ev;
  logic [NWALK-1:0] walk_ev_ready;
  logic [NWALK-1:0] walk_busy;
  logic walk_change;

  gcl_entry_t ram_rdata;
  logic seek_rd_req;
  logic [GCL_IDX_W-1:0] seek_rd_idx;
  logic seek_rd_gnt;
  logic search_rd_req;
  logic [GCL_IDX_W-1:0] search_rd_idx;
  logic search_rd_gnt;
  logic host_rd_req;
  logic host_wr_req;
  logic [GCL_ADDR_W-1:0] host_addr;
  gcl_entry_t host_entry;
  logic host_gnt;
  logic refill_valid;
  logic [GCL_IDX_W-1:0] refill_idx;

  logic realign_q;
  logic [NCLS-1:0] open;
  logic [NCLS-1:0] gates;
  logic [NCLS-1:0] opened;
  gcl_pos_t current;
  logic [GCL_IDX_W-1:0] current_idx;
  logic [31:0] current_off;
  logic [SDR_TIME_W-1:0] current_at;
  logic cut;
  logic cut_cancel;
  gcl_pos_t resume_pos;
  logic gate_settled;
  logic hold;
  logic hold_settled;

  always_comb begin
    params[0] = oper_bank ? admin : oper;
    params[1] = oper_bank ? oper : admin;
  end

  // ===========================================================================
  // Registers and admin bank
  // ===========================================================================

  sdr_gcl_host u_host (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_fence_i   (host_fence_i),
      .host_valid_i   (host_valid_i),
      .host_write_i   (host_write_i),
      .host_off_i     (host_off_i),
      .host_wdata_i   (host_wdata_i),
      .host_interval_i(host_interval_i),
      .host_done_o    (host_done_o),
      .host_rsp_o     (host_rsp_o),
      .ram_rd_req_o   (host_rd_req),
      .ram_wr_req_o   (host_wr_req),
      .ram_addr_o     (host_addr),
      .ram_entry_o    (host_entry),
      .ram_gnt_i      (host_gnt),
      .ram_rdata_i    (ram_rdata),
      .latch_i        (latch_i),
      .pending_i      (pending),
      .oper_i         (oper),
      .oper_bank_i    (oper_bank),
      .change_time_i  (change_time),
      .entry_i        (current_idx),
      .open_i         (gate_o.open),
      .hold_i         (gate_o.hold),
      .realign_i      (realign_q),
      .admin_o        (admin),
      .written_o      (written),
      .cancel_o       (cancel),
      .bad_bank_o     (bad_bank_o)
  );

  // ===========================================================================
  // Config change
  // ===========================================================================

  logic realign_walk;
  gcl_pos_t realign_pos;
  logic realign_ready;
  logic [SDR_TIME_W-1:0] cycle_start;

  sdr_gcl_change u_change (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_i        (sched_i),
      .step_i         (step_i),
      .sched_lead_i   (sched_lead_i),
      .latch_i        (latch_i),
      .done_i         (done_i),
      .done_ref_i     (done_ref_i),
      .admin_i        (admin),
      .written_i      (written),
      .cancel_i       (cancel),
      .takeover_i     (takeover),
      .refill_done_i  (refill_done),
      .realign_walk_i (realign_walk),
      .oper_o         (oper),
      .oper_bank_o    (oper_bank),
      .pending_o      (pending),
      .change_time_o  (change_time),
      .known_o        (change_live),
      .refill_o       (change_refill),
      .change_known_o (change_known),
      .gate_change_o  (gate_change),
      .cap_valid_o    (cap_valid),
      .cap_o          (cap),
      .cap_exact_o    (cap_exact),
      .realign_ready_o(realign_ready),
      .cycle_start_o  (cycle_start),
      .step_late_o    (step_late)
  );

  assign pending_o = pending;

  // ===========================================================================
  // List RAM
  // ===========================================================================

  sdr_gcl_list #(
      .NWALK(NWALK)
  ) u_list (
      .clk            (clk),
      .rst_n          (rst_n),
      .oper_bank_i    (oper_bank),
      .walk_rd_req_i  (walk_rd_req),
      .walk_rd_addr_i (walk_rd_addr),
      .walk_rd_gnt_o  (walk_rd_gnt),
      .host_rd_req_i  (host_rd_req),
      .host_wr_req_i  (host_wr_req),
      .host_addr_i    (host_addr),
      .host_entry_i   (host_entry),
      .host_gnt_o     (host_gnt),
      .seek_rd_req_i  (seek_rd_req),
      .seek_rd_idx_i  (seek_rd_idx),
      .seek_rd_gnt_o  (seek_rd_gnt),
      .search_rd_req_i(search_rd_req),
      .search_rd_idx_i(search_rd_idx),
      .search_rd_gnt_o(search_rd_gnt),
      .refill_i       (takeover_q),
      .refill_done_o  (refill_done),
      .refill_valid_o (refill_valid),
      .refill_idx_o   (refill_idx),
      .rdata_o        (ram_rdata)
  );

  // ===========================================================================
  // Longest windows
  // ===========================================================================

  logic [NCLS-1:0][SDR_WIN_W-1:0] window;
  logic [NCLS-1:0][SDR_WIN_W-1:0] hold_window;

  sdr_gcl_window u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .start_i      (takeover_q),
      .enable_i     (oper.enable),
      .gates_i      (oper.gates),
      .len_i        (oper.len),
      .cycle_i      (oper.cycle),
      .entry_valid_i(refill_valid),
      .entry_idx_i  (refill_idx),
      .entry_i      (ram_rdata),
      .window_o     (window),
      .hold_window_o(hold_window)
  );

  // ===========================================================================
  // Walkers
  // ===========================================================================

  for (genvar w = 0; w < NWALK; w++) begin : g_walk
    sdr_gcl_walk u_walk (
        .clk           (clk),
        .rst_n         (rst_n),
        .sched_i       (sched_i),
        .params_i      (params),
        .oper_bank_i   (oper_bank),
        .change_i      (walk_change),
        .change_time_i (change_time),
        .restart_i     (walk_restart[w]),
        .restart_pos_i (walk_pos[w]),
        .restart_emit_i(walk_emit[w]),
        .stop_i        (walk_stop[w]),
        .rd_req_o      (walk_rd_req[w]),
        .rd_addr_o     (walk_rd_addr[w]),
        .rd_gnt_i      (walk_rd_gnt[w]),
        .rd_data_i     (ram_rdata),
        .ev_valid_o    (walk_ev_valid[w]),
        .ev_o          (walk_ev[w]),
        .ev_ready_i    (walk_ev_ready[w]),
        .busy_o        (walk_busy[w])
    );
  end

  // ===========================================================================
  // Gate events and truncation
  // ===========================================================================

  logic realign_start;

  assign realign_start = step_i;

  sdr_gcl_gate u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .sched_i        (sched_i),
      .step_i         (step_i),
      .ev_valid_i     (walk_ev_valid[W_GATE]),
      .ev_i           (walk_ev[W_GATE]),
      .ev_ready_o     (walk_ev_ready[W_GATE]),
      .walk_busy_i    (walk_busy[W_GATE]),
      .oper_bank_i    (oper_bank),
      .oper_enable_i  (oper.enable),
      .oper_gates_i   (oper.gates),
      .oper_cycle_i   (oper.cycle),
      .oper_ext_i     (oper.ext),
      .change_time_i  (change_time),
      .change_known_i (change_known),
      .cancel_known_i (cancel && change_live),
      .cancel_i       (cancel && !change_refill),
      .realign_i      (realign_q),
      .realign_start_i(realign_start),
      .realign_walk_i (realign_walk),
      .realign_pos_i  (realign_pos),
      .open_o         (open),
      .gates_o        (gates),
      .opened_o       (opened),
      .current_o      (current),
      .current_idx_o  (current_idx),
      .current_off_o  (current_off),
      .current_at_o   (current_at),
      .takeover_o     (takeover),
      .cycle_start_o  (cycle_started),
      .settled_o      (gate_settled),
      .cut_o          (cut),
      .cut_cancel_o   (cut_cancel),
      .resume_pos_o   (resume_pos),
      .walk_change_o  (walk_change)
  );

  // ===========================================================================
  // Hold events
  // ===========================================================================

  logic seek_done;
  logic [GCL_IDX_W-1:0] seek_idx;
  logic [GCL_OFF_W-1:0] seek_off;
  logic seek_hold_seen;
  logic seek_hold_set;
  gcl_pos_t hold_resume_pos;
  logic hold_resume_emit;

  sdr_gcl_hold u_hold (
      .clk             (clk),
      .rst_n           (rst_n),
      .sched_i         (sched_i),
      .hold_adv_i      ({params[1].hold_adv, params[0].hold_adv}),
      .release_adv_i   ({params[1].release_adv, params[0].release_adv}),
      .ev_valid_i      (walk_ev_valid[W_HOLD]),
      .ev_at_i         (walk_ev[W_HOLD].at),
      .ev_op_i         (walk_ev[W_HOLD].op),
      .ev_pos_i        (walk_ev[W_HOLD].pos),
      .ev_ready_o      (walk_ev_ready[W_HOLD]),
      .walk_restart_i  (walk_restart[W_HOLD]),
      .walk_stop_i     (walk_stop[W_HOLD]),
      .walk_busy_i     (walk_busy[W_HOLD]),
      .oper_bank_i     (oper_bank),
      .oper_cycle_i    (oper.cycle),
      .oper_ext_i      (oper.ext),
      .change_time_i   (change_time),
      .current_i       (current),
      .cut_i           (cut),
      .cut_cancel_i    (cut_cancel),
      .realign_i       (realign_q),
      .realign_start_i (realign_start),
      .realign_walk_i  (realign_walk),
      .seek_done_i     (seek_done),
      .seek_hold_seen_i(seek_hold_seen),
      .seek_hold_set_i (seek_hold_set),
      .takeover_i      (takeover),
      .drop_i          (takeover && !admin.enable),
      .resume_pos_o    (hold_resume_pos),
      .resume_emit_o   (hold_resume_emit),
      .hold_o          (hold),
      .settled_o       (hold_settled)
  );

  // ===========================================================================
  // Realignment and walker control
  // ===========================================================================

  // After a step the seek finds the entry in force of the cycle in force,
  // one entry per cycle, and the walkers restart there.

  logic realign_end;
  logic realign_disabled_q;
  logic realign_walking_q;
  logic boot_q;
  logic [SDR_TIME_W-1:0] realign_start_q;

  sdr_gcl_seek u_seek (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched_i      (sched_i),
      .start_i      (realign_ready),
      .abort_i      (step_i),
      .cycle_start_i(cycle_start),
      .len_i        (oper.len),
      .cycle_i      (oper.cycle),
      .rd_req_o     (seek_rd_req),
      .rd_idx_o     (seek_rd_idx),
      .rd_gnt_i     (seek_rd_gnt),
      .rd_data_i    (ram_rdata),
      .done_o       (seek_done),
      .idx_o        (seek_idx),
      .off_o        (seek_off),
      .hold_seen_o  (seek_hold_seen),
      .hold_set_o   (seek_hold_set)
  );

  always_ff @(posedge clk) begin
    if (realign_ready) begin
      realign_start_q <= cycle_start;
    end
  end

  always_comb begin
    realign_pos = '0;
    realign_pos.bank = oper_bank;
    realign_pos.idx = realign_disabled_q ? '0 : seek_idx;
    realign_pos.start = realign_start_q;
    realign_pos.off = realign_disabled_q ? '0 : seek_off;
  end

  assign realign_walk = (seek_done && !step_i) || realign_disabled_q;

  // a realignment ends once the next gate event and the next hold event are
  // known to lie ahead, or the walkers have nothing more to give
  assign realign_end  = realign_walking_q && gate_settled && hold_settled && !realign_walk;

  always_comb begin
    walk_restart = '0;
    walk_stop = '0;
    walk_pos = {NWALK{current}};
    walk_emit = '1;

    // truncation restarts both walkers behind the events kept
    if (cut && !step_i) begin
      walk_restart[W_GATE] = 1'b1;
      walk_pos[W_GATE] = resume_pos;
      walk_emit[W_GATE] = 1'b0;
      walk_restart[W_HOLD] = 1'b1;
      walk_pos[W_HOLD] = hold_resume_pos;
      walk_emit[W_HOLD] = hold_resume_emit;
    end

    if (realign_start) begin
      walk_stop = '1;
    end else if (realign_walk || boot_q) begin
      walk_restart = '1;
      walk_pos = {NWALK{realign_pos}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_q <= 1'b0;
      realign_walking_q <= 1'b0;
      realign_disabled_q <= 1'b0;
      boot_q <= 1'b1;
    end else begin
      boot_q <= 1'b0;
      realign_disabled_q <= step_late && !oper.enable;

      // realignment with all gates closed
      if (realign_start) begin
        realign_q <= 1'b1;
        realign_walking_q <= 1'b0;
      end else if (realign_walk) begin
        realign_walking_q <= 1'b1;
      end else if (realign_end) begin
        realign_q <= 1'b0;
        realign_walking_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Close search and outputs
  // ===========================================================================

  logic [NCLS-1:0][SDR_TTC_W-1:0] ttc;
  logic [NCLS-1:0] ttc_final;
  logic [NCLS-1:0] hold_close;
  logic search_reset;

  // The search stays in reset through a realignment and starts afresh with
  // the gate state it leaves. A takeover resets it a cycle late, once the
  // entry in force and the oper registers belong to the new list. The
  // refill and the status flag take the same late copy, which keeps them
  // off the path from the schedule time to the gates.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takeover_q <= 1'b0;
    end else begin
      takeover_q <= gate_change;
    end
  end

  assign search_reset = realign_q || takeover_q || (cut && cut_cancel);

  // a disabled list keeps its gates until the change time, which the cap
  // gives
  sdr_gcl_close u_close (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched_i     (sched_i),
      .gates_i     (gates),
      .opened_i    (opened),
      .restart_i   (|opened),
      .reset_all_i (search_reset),
      .start_idx_i (current_idx),
      .start_off_i (current_off),
      .start_at_i  (current_at),
      .len_i       (oper.enable ? oper.len : '0),
      .cycle_i     (oper.cycle),
      .rd_req_o    (search_rd_req),
      .rd_idx_o    (search_rd_idx),
      .rd_gnt_i    (search_rd_gnt),
      .rd_data_i   (ram_rdata),
      .endless_i   (!oper.enable),
      .cap_valid_i (cap_valid),
      .cap_exact_i (cap_exact),
      .cap_i       (cap),
      .limit_i     (limit_i),
      .ttc_o       (ttc),
      .ttc_final_o (ttc_final),
      .hold_close_o(hold_close)
  );

  // Every output leaves from a flop. The engine runs on the time of the next
  // cycle, so each value lands in the cycle it was computed for.
  sdr_gate_t gate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q.open <= '1;
      gate_q.ttc <= '0;
      gate_q.ttc_final <= '0;
      gate_q.hold_close <= '0;
      gate_q.hold <= 1'b0;
      gate_q.takeover <= 1'b0;
      gate_q.cycle_start <= 1'b0;
      gate_q.window <= '1;
      gate_q.hold_window <= '1;
    end else begin
      gate_q.open <= open;
      gate_q.ttc <= realign_q ? '0 : ttc;
      gate_q.ttc_final <= realign_q ? '0 : ttc_final & open;
      gate_q.hold_close <= realign_q ? '0 : hold_close;
      gate_q.hold <= hold;
      gate_q.takeover <= takeover;
      gate_q.cycle_start <= cycle_started;
      gate_q.window <= window;
      gate_q.hold_window <= hold_window;
    end
  end

  assign gate_o = gate_q;

  // the status follows the registered gates
  logic realign_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      realign_out_q <= 1'b0;
    end else begin
      realign_out_q <= realign_q;
    end
  end

  assign realign_o = realign_out_q;
  assign gate_change_o = takeover_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_takeover_known :
  assert property (@(posedge clk) disable iff (!rst_n) takeover && !realign_q |-> change_live)
  else $error("sdr_gcl_port: takeover without a known change");

  a_closed_realign :
  assert property (@(posedge clk) disable iff (!rst_n) realign_q |-> (gate_o.open == '0))
  else $error("sdr_gcl_port: gates open while realigning");

  a_walk_restart_stop :
  assert property (@(posedge clk) disable iff (!rst_n) !(|(walk_restart & walk_stop)))
  else $error("sdr_gcl_port: walker restarted and stopped together");
`endif

endmodule
